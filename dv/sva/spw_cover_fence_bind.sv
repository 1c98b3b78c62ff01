bind spw_fence spw_cover_fence #(.TRAINING(TRAINING)) u_cover (.*);
