rtl/spw_write_hold.v
rtl/spw_wb.v
rtl/spw_fence.v
dv/sva/spw_wb_chk.sv
dv/sva/spw_wb_bind.sv
dv/sva/spw_fence_chk.sv
dv/sva/spw_fence_bind.sv
dv/unit/wb_fence/tb_wb_fence.sv
