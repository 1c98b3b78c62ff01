bind spw_wb spw_cover_wb u_cover (.*);
