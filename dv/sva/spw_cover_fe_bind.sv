bind spw_fe spw_cover_fe u_cover (.*);
