rtl/spw_fe.v
dv/sva/spw_fe_chk.sv
dv/sva/spw_fe_bind.sv
dv/unit/fe/tb_fe.sv
