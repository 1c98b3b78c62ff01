bind spw_l2_mux spw_l2_mux_chk #(
    .OUTSTANDING_W(OUTSTANDING_W),
    .DATA_W(DATA_W)
) u_chk (.*);
