bind spw_wt spw_cover_wt u_cover (.*);
