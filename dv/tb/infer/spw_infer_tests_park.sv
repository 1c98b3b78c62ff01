// a parked store while E comes round twice

// Load A misses on W while AR is held, store S parks on W's MSHR, and after
// one acquire load C of the same word parks behind S. Fifteen more acquires
// bring E round to the epoch of S a second time, unless the design holds
// them. A release and a store to the flag follow once AR is let go. The
// flag is written through, so another tile must never see it before the
// data of S.
task axi_parked_store_round(int round);
  int set = 40 + round;
  bit [SPW_ADDR_W-1:0] w = cache_addr(32'h7a00 + round, set);
  bit [SPW_ADDR_W-1:0] flag = cache_addr(32'h7a80 + round, set + 100);
  bit [31:0] base = 32'h5a00_0000 + 32'(round << 8);
  bit [31:0] flag_new = 32'hf1a9_5a00 + 32'(round);
  string what = $sformatf("parked store on the line round %0d", round);
  spw_req a = load_words(w + 32, 1);
  spw_req s = store_words(w + 16, 1, base + 32'h4);
  spw_req c = load_words(w + 16, 1);
  spw_req flag_store = store_words(flag, 1, flag_new);
  spw_req acqs[$];
  spw_req rel;
  longint held_at;
  bit watch = 1'b1;

  wait_epoch_quiet();
  axi.tile_write(1, w + 32, base + 32'h20);
  axi.tile_write(1, flag, 32'h0);

  // another tile polls the flag
  fork
    while (watch) begin
      @(negedge vif.clk);
      if (axi.tile_read(flag) == flag_new && axi.tile_read(w + 16) != base + 32'h4)
        fail($sformatf("%s: L2 holds the new flag with %h at %h", what, axi.tile_read(w + 16),
                       w + 16));
    end
  join_none

  axi.hold_ar = 1'b1;
  held_at = env.cycle;
  send(a);
  send(s);
  acqs.push_back(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  send(acqs[0]);
  send(c);
  for (int n = 1; n < 2 * SPW_EPOCHS; n++) begin
    acqs.push_back(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
    send(acqs[n]);
  end
  rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  send(rel);
  send(flag_store);

  while (still_open(acqs) != 0 && env.cycle < held_at + 2000) cycles(1);
  cycles(20);
  if (a.done || s.done) fail({what, ": A or S answered while AR was held"});
  $display("%s: %0d of 16 acquires answered when AR is let go at %0d", what,
           acqs.size() - still_open(acqs), env.cycle);
  axi.hold_ar = 1'b0;

  wait_answer(a, 3000, {what, ", A"});
  wait_answer(s, 3000, {what, ", S"});
  wait_answer(c, 3000, {what, ", C"});
  foreach (acqs[n]) wait_answer(acqs[n], 3000, $sformatf("%s, acquire %0d", what, n + 1));
  wait_answer(rel, 3000, {what, ", release"});
  if (axi.tile_read(w + 16) != base + 32'h4)
    fail($sformatf("%s: release answered with %h at %h", what, axi.tile_read(w + 16), w + 16));
  wait_answer(flag_store, 3000, {what, ", flag store"});
  drain();
  axi_settle();
  watch = 1'b0;
  cycles(1);
  if (rel.fence_err) fail({what, ": release completed with an error"});
  expect_word(a, 0, base + 32'h20, what);
  expect_word(c, 0, base + 32'h4, what);
  if (axi.tile_read(flag) != flag_new) fail({what, ": the flag never reached L2"});
  $display("%s: A answered %0d, S %0d, C %0d, last acquire %0d, release %0d", what, a.done_at,
           s.done_at, c.done_at, acqs[$].done_at, rel.done_at);
endtask

task axi_parked_store_wrap();
  carve(1);
  axi.set_latency(20, 20, 30, 30);
  for (int round = 0; round < 2; round++) axi_parked_store_round(round);
endtask
