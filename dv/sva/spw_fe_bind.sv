bind spw_fe spw_fe_chk u_chk (.*);
bind spw_fe spw_fe_skid_chk u_skid_chk (.*);
