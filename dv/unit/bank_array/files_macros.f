+define+SPW_SRAM_MACROS
dv/unit/bank_array/fakeram_512x8.sv
dv/unit/bank_array/fakeregfile_128x64.sv
dv/unit/bank_array/fakeregfile_64x64.sv
dv/unit/bank_array/fakeregfile_32x46.sv
rtl/spw_sram_1rw_be.v
rtl/spw_sram_1r1w.v
rtl/spw_bank.v
rtl/spw_bank_array.v
rtl/spw_xbar.v
dv/sva/spw_bank_array_chk.sv
dv/sva/spw_bank_array_bind.sv
dv/unit/bank_array/sram_1r1w_check.sv
dv/unit/bank_array/tb_bank_array.sv
