bind spw_mshr spw_mshr_chk #(
    .MSHRS   (MSHRS),
    .PARK    (PARK),
    .PAYLOADS(PAYLOADS),
    .WB_PEND (WB_PEND)
) u_chk (.*);
