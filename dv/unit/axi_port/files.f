rtl/spw_rst_sync.v
rtl/spw_axi_port.v
dv/sva/spw_axi_port_chk.sv
dv/sva/spw_axi_port_bind.sv
dv/unit/axi_port/tb_axi_port.sv
