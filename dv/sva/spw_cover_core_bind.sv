bind spw_core spw_cover_core u_cover (.*);
