rtl/spw_sram_1r1w.v
rtl/spw_fill_stage.v
rtl/spw_park_pool.v
rtl/spw_mshr.v
dv/sva/spw_mshr_chk.sv
dv/sva/spw_mshr_bind.sv
dv/unit/tag_mshr/tb_tag_mshr.sv
