rtl/spw_amo_alu.v
dv/sva/spw_amo_alu_chk.sv
dv/sva/spw_amo_alu_bind.sv
dv/unit/amo_alu/amo_alu_ref.c
dv/unit/amo_alu/tb_amo_alu.sv
