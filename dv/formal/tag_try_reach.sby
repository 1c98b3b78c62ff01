[options]
mode cover
depth 4

[engines]
smtbmc yices

[script]
read_slang -DCOVER_TRY -I include spw_sram_1r1w.v spw_plru.v spw_tag_store.v spw_tag_arb.v spw_tag_pipe.v spw_tag_pipe_formal.sv --top spw_tag_pipe_formal
prep -top spw_tag_pipe_formal

[files]
include/spw_params.vh ../../rtl/include/spw_params.vh
include/spw_ops.vh ../../rtl/include/spw_ops.vh
spw_sram_1r1w.v ../../rtl/spw_sram_1r1w.v
spw_plru.v ../../rtl/spw_plru.v
spw_tag_store.v ../../rtl/spw_tag_store.v
spw_tag_arb.v ../../rtl/spw_tag_arb.v
spw_tag_pipe.v ../../rtl/spw_tag_pipe.v
spw_tag_pipe_formal.sv
