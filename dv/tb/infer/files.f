dv/tb/spw_l1d_if.sv
dv/tb/spw_tb_pkg.sv
dv/tb/infer/spw_axi_model.sv
dv/tb/infer/spw_infer_tests.sv
dv/tb/infer/tb_spw_l1d_infer.sv
