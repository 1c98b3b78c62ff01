bind spw_mshr spw_mshr_chk #(
    .MSHRS   (MSHRS),
    .PARK    (PARK),
    .PAYLOADS(PAYLOADS)
) u_chk (.*);
