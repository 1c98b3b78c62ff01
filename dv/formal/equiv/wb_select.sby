[tasks]
full
reduced

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
full: read_slang --no-implicit-memories -I include spw_write_hold.v spw_write_hold_gold.v spw_wb.v spw_wb_gold.v spw_wb_select_miter.sv --top spw_wb_select_miter
reduced: read_slang --no-implicit-memories -I include spw_write_hold.v spw_write_hold_gold.v spw_wb.v spw_wb_gold.v spw_wb_select_miter.sv --top spw_wb_select_miter -G FIFO=32 -G WBB=2
prep -top spw_wb_select_miter

[files]
include/spw_params.vh
include/spw_ops.vh
spw_write_hold.v
spw_write_hold_gold.v
spw_wb.v
spw_wb_gold.v
spw_wb_select_miter.sv
