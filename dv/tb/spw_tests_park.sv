// the read side of the L2 port held, and another tile's view of L2

virtual function void hold_reads(bit on);
  l2.hold_requests = on;
endfunction

virtual function void peer_write(bit [SPW_ADDR_W-1:0] address, bit [31:0] value);
  l2.tile_write(1, address, value);
endfunction

virtual function bit [31:0] peer_read(bit [SPW_ADDR_W-1:0] address);
  return l2.tile_read(address);
endfunction

// a parked store while E comes round twice

// Load A misses on W while the L2 request channel is held (AR in the
// inference build). Store S then
// parks on W's MSHR (line case) or, with the one way of its set pending,
// on the set (set case, where W is already dirty). After one acquire, load C
// of W parks behind S, and fifteen more acquires bring E round to the epoch
// of S a second time, unless the design holds them. A release, a store to
// the flag and a second release follow once the channel is let go. Another
// tile must never see the new flag before the data of S.
task parked_store_round(bit on_set, int round);
  int set = 40 + round;
  bit [SPW_ADDR_W-1:0] w = cache_addr(32'h7a00 + round, set);
  bit [SPW_ADDR_W-1:0] s_word = on_set ? cache_addr(32'h7a40 + round, set, 4) : w + 16;
  bit [SPW_ADDR_W-1:0] flag = cache_addr(32'h7a80 + round, set + 100);
  bit [31:0] base = 32'h5a00_0000 + 32'(round << 8);
  bit [31:0] flag_new = 32'hf1a9_5a00 + 32'(round);
  string what = $sformatf("parked store on the line round %0d", round);
  spw_req a = load_words(w + 32, 1);
  spw_req s = store_words(s_word, 1, base + 32'h4);
  spw_req c = load_words(on_set ? w : w + 16, 1);
  spw_req flag_store = store_words(flag, 1, flag_new);
  spw_req acqs[$];
  spw_req rel;
  spw_req rel_flag;
  longint held_at;
  bit watch = 1'b1;

  if (on_set) what = $sformatf("parked store on the set round %0d", round);
  device_release();
  wait_epoch_quiet();
  peer_write(w + 32, base + 32'h20);
  peer_write(flag, 32'h0);
  if (on_set) do_req(store_words(w, 1, base));

  // another tile polls the flag
  fork
    while (watch) begin
      @(negedge vif.clk);
      if (peer_read(flag) == flag_new && peer_read(s_word) != base + 32'h4)
        fail($sformatf("%s: L2 holds the new flag with %h at %h", what, peer_read(s_word),
                       s_word));
    end
  join_none

  hold_reads(1'b1);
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
  rel_flag = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  send(rel_flag);

  while (still_open(acqs) != 0 && env.cycle < held_at + 2000) cycles(1);
  cycles(20);
  if (a.done || s.done) fail({what, ": A or S answered while the L2 request channel was held"});
  $display("%s: %0d of 16 acquires answered when the channel is let go at %0d", what,
           acqs.size() - still_open(acqs), env.cycle);
  hold_reads(1'b0);

  wait_answer(a, 3000, {what, ", A"});
  wait_answer(s, 3000, {what, ", S"});
  wait_answer(c, 3000, {what, ", C"});
  foreach (acqs[n]) wait_answer(acqs[n], 3000, $sformatf("%s, acquire %0d", what, n + 1));
  wait_answer(rel, 3000, {what, ", release"});
  if (peer_read(s_word) != base + 32'h4)
    fail($sformatf("%s: release answered with %h at %h", what, peer_read(s_word), s_word));
  wait_answer(rel_flag, 3000, {what, ", flag release"});
  drain();
  watch = 1'b0;
  cycles(1);
  if (rel.fence_err || rel_flag.fence_err) fail({what, ": release completed with an error"});
  expect_word(a, 0, base + 32'h20, what);
  expect_word(c, 0, on_set ? base : base + 32'h4, what);
  if (peer_read(flag) != flag_new) fail({what, ": the flag never reached L2"});
  $display("%s: A answered %0d, S %0d, C %0d, last acquire %0d, release %0d, flag release %0d",
           what, a.done_at, s.done_at, c.done_at, acqs[$].done_at, rel.done_at, rel_flag.done_at);
endtask

task parked_store_wrap();
  carve(1);
  l2.set_latency(20, 20, 60, 60);
  for (int round = 0; round < 2; round++) parked_store_round(1'b0, round);
  for (int round = 2; round < 4; round++) parked_store_round(1'b1, round);
  device_release();
endtask
