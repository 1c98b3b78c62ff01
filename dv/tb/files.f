dv/tb/spw_l1d_if.sv
dv/tb/spw_tb_pkg.sv
dv/tb/tb_spw_l1d.sv
