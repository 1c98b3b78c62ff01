[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -DCHECK_ONCE -I include spw_write_hold.v spw_wb.v spw_wb_formal.sv --top spw_wb_formal
prep -top spw_wb_formal

[files]
include/spw_params.vh ../../rtl/include/spw_params.vh
include/spw_ops.vh ../../rtl/include/spw_ops.vh
spw_write_hold.v ../../rtl/spw_write_hold.v
spw_wb.v ../../rtl/spw_wb.v
spw_wb_formal.sv
