dv/sva/spw_bank_array_chk.sv
dv/sva/spw_bank_array_bind.sv
dv/sva/spw_fe_chk.sv
dv/sva/spw_fe_bind.sv
dv/sva/spw_tag_pipe_chk.sv
dv/sva/spw_tag_pipe_bind.sv
dv/sva/spw_mshr_chk.sv
dv/sva/spw_mshr_bind.sv
dv/sva/spw_wb_chk.sv
dv/sva/spw_wb_bind.sv
dv/sva/spw_fence_chk.sv
dv/sva/spw_fence_bind.sv
dv/sva/spw_amo_alu_chk.sv
dv/sva/spw_amo_alu_bind.sv
dv/sva/spw_amo_chk.sv
dv/sva/spw_amo_bind.sv
dv/sva/spw_l2_mux_chk.sv
dv/sva/spw_l2_mux_bind.sv
dv/sva/spw_regs_chk.sv
dv/sva/spw_regs_bind.sv
dv/sva/spw_l2_port_chk.sv
dv/sva/spw_l2_port_bind.sv
dv/sva/spw_cover_core.sv
dv/sva/spw_cover_core_bind.sv
dv/sva/spw_cover_mshr.sv
dv/sva/spw_cover_mshr_bind.sv
dv/sva/spw_cover_fence.sv
dv/sva/spw_cover_fence_bind.sv
dv/sva/spw_cover_fe.sv
dv/sva/spw_cover_fe_bind.sv
dv/sva/spw_cover_amo.sv
dv/sva/spw_cover_amo_bind.sv
dv/sva/spw_cover_wb.sv
dv/sva/spw_cover_wb_bind.sv
dv/sva/spw_cover_l2_port.sv
dv/sva/spw_cover_l2_port_bind.sv
dv/sva/spw_cover_port.sv
dv/sva/spw_cover_port_train_bind.sv
