bind spw_amo spw_cover_amo #(.TRAINING(TRAINING)) u_cover (.*);
