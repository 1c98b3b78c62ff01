bind spw_fe spw_fe_chk #(.LANES(LANES)) u_chk (.*);
bind spw_fe spw_fe_skid_chk #(.LANES(LANES)) u_skid_chk (.*);
