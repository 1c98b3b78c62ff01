bind spw_mshr spw_mshr_chk #(
    .MSHRS   (MSHRS),
    .PARK    (PARK),
    .PAYLOADS(PAYLOADS),
    .WB_PEND (WB_PEND)
) u_chk (
    .*,
    .ent_valid(u_pool.ent_valid),
    .ent_store(u_pool.ent_store),
    .ent_on_set(u_pool.ent_on_set),
    .ent_sent(u_pool.ent_sent),
    .ent_old(u_pool.ent_old),
    .ent_epoch(u_pool.ent_epoch),
    .ent_mshr(u_pool.ent_mshr),
    .ent_pay(u_pool.ent_pay),
    .pay_valid(u_pool.pay_valid),
    .sp_fly_q(u_pool.sp_fly_q),
    .sp_entry_q(u_pool.sp_entry_q),
    .park_entry(u_pool.park_entry)
);
