bind spw_regs spw_regs_chk u_chk (.*);
