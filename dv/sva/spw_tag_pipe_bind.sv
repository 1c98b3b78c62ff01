bind spw_tag_pipe spw_tag_pipe_chk #(.TRAINING(TRAINING)) u_chk (.*);
