bind spw_amo_alu spw_amo_alu_chk u_chk (.*);
