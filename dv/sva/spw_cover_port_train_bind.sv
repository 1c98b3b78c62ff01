bind spw_l1d_train spw_cover_port u_cover (.*);
