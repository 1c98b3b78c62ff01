bind spw_wt spw_wt_chk #(.PEND(PEND)) u_chk (.*);
