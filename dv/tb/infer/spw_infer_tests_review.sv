// more than 64 writes outstanding with B 200 cycles after W, one of them failing

// `stores` 32-lane stores to lines never loaded each send 32 one-beat
// writes, and write `failing` (counted from 0 in AW order) gets SLVERR.
task axi_write_cap_round(int stores, int failing, int round);
  string what = $sformatf("write %0d of %0d failing", failing + 1, 32 * stores);
  spw_req sent[$];
  spw_req rel;
  int first = axi.log.size();
  int writes;
  longint last_b = 0;
  bit [SPW_ADDR_W-1:0] failed;
  bit [31:0] low;
  bit [31:0] high;

  clear_errors();
  axi.fail_write_at = axi.aw_count + failing;
  for (int k = 0; k < stores; k++) begin
    spw_req st = new(SPW_OP_STORE);
    for (int lane = 0; lane < SPW_LANES; lane++)
      st.set_lane(lane, cache_addr(32'h7a00 + 8 * round + k, 32 * k + lane, lane % 16),
                  32'h19d0_0000 + 32'(round << 12) + 32'(32 * k + lane));
    send(st);
    sent.push_back(st);
  end
  rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  send(rel);
  foreach (sent[k]) wait_answer(sent[k], 5000, what);
  wait_answer(rel, 5000, {what, ", release"});
  axi_settle();
  axi.fail_write_at = -1;

  writes = axi.log.size() - first;
  if (writes != 32 * stores) fail($sformatf("%s: %0d writes for %0d stored blocks", what, writes, 32 * stores));
  failed = axi.log[first+failing].addr;
  for (int i = first; i < axi.log.size(); i++)
    if (axi.block_b_at[axi.log[i].block()] > last_b) last_b = axi.block_b_at[axi.log[i].block()];
  if (rel.done_at <= last_b)
    fail($sformatf("%s: release answered at %0d, the last B taken at %0d", what, rel.done_at, last_b));
  if (!rel.fence_err) fail({what, ": release completed without rsp_fence_err"});
  reg_expect(REG_ERR_STATUS, 32'hff, 32'h20, what);
  reg_read(REG_ERR_ADDR_LO, low);
  reg_read(REG_ERR_ADDR_HI, high);
  $display("%s: ERR_ADDR %h, failed block %h, release answered %0d, last B %0d, at most %0d writes open",
           what, {high[7:0], low}, failed, rel.done_at, last_b, axi.max_writes_open);
  if (({high[7:0], low} >> 6) != (failed >> 6))
    fail($sformatf("%s: ERR_ADDR %h, the failed write was to block %h", what, {high[7:0], low},
                   failed));
  clear_errors();
endtask

task axi_write_cap();
  carve(2);
  axi.set_latency(20, 20, 200, 200);
  axi_write_cap_round(3, 0, 0);
  axi_write_cap_round(3, 48, 1);
  axi_write_cap_round(5, 80, 2);
  axi_write_cap_round(5, 100, 3);
endtask
