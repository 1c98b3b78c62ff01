[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -DCHECK_SET_PARK -DMSHR_LEMMAS -DPOOL_LEMMAS -I include spw_sram_1r1w.v spw_fill_stage.v spw_park_pool.v spw_mshr.v spw_mshr_formal.sv --top spw_mshr_formal
prep -top spw_mshr_formal

[files]
include/spw_params.vh ../../rtl/include/spw_params.vh
include/spw_ops.vh ../../rtl/include/spw_ops.vh
spw_sram_1r1w.v ../../rtl/spw_sram_1r1w.v
spw_fill_stage.v ../../rtl/spw_fill_stage.v
spw_park_pool.v ../../rtl/spw_park_pool.v
spw_mshr.v ../../rtl/spw_mshr.v
spw_mshr_formal.sv
