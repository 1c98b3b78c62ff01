bind spw_fe spw_fe_chk u_chk (.*);
