bind spw_mshr spw_cover_mshr #(
    .MSHRS   (MSHRS),
    .PARK    (PARK),
    .PAYLOADS(PAYLOADS),
    .WB_PEND (WB_PEND),
    .ST_W    (ST_W),
    .RD_WAIT (ST_RD_WAIT),
    .RD_SENT (ST_RD_SENT)
) u_cover (.*);
