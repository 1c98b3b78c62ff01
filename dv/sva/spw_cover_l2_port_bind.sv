bind spw_l2_port spw_cover_l2_port u_cover (.*);
