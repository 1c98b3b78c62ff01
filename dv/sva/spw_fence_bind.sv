bind spw_fence spw_fence_chk #(.TRAINING(TRAINING)) u_chk (.*);
