bind spw_axi_port spw_cover_axi_port #(
    .WQ_W    (WQ_W),
    .WQ_DEPTH(WQ_DEPTH)
) u_cover (.*);
