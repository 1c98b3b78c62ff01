[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -I include spw_write_hold.v spw_wb.v spw_wb_mutant.v spw_wb_sent_miter.sv --top spw_wb_sent_miter
prep -top spw_wb_sent_miter

[files]
include/spw_params.vh
include/spw_ops.vh
spw_write_hold.v
spw_wb.v
spw_wb_mutant.v
spw_wb_sent_miter.sv
