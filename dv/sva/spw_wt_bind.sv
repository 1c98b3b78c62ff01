bind spw_wt spw_wt_chk u_chk (.*);
