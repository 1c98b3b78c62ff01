bind spw_l2_port spw_l2_port_chk #(.OUTSTANDING_W(OUTSTANDING_W)) u_chk (.*);
