bind spw_wb spw_wb_chk u_chk (.*);
