bind spw_l1d_infer spw_cover_port u_cover (.*);
