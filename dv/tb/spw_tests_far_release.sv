// Message passing through a release after a far atomic. L2 performs the
// ATOMIC on X 300 cycles after accepting it, while WRITE F goes to another
// block and is acknowledged after 60. A consumer tile that sees F = 1 must
// also see the result of the atomic in X.
task far_release_case(bit [SPW_AMO_W-1:0] op, int x_word, int f_place, int round);
  bit [SPW_ADDR_W-1:0] x = cache_addr(32'h7400 + round, 90 + round, x_word);
  bit [SPW_ADDR_W-1:0] f;
  bit [31:0] x_old = op == SPW_AMO_FADD ? 32'h3f80_0000 : 32'h0000_1000 + 32'(round);
  bit [31:0] operand = op == SPW_AMO_FADD ? 32'h4000_0000 : 32'h0000_0100;
  bit [31:0] x_new = op == SPW_AMO_FADD ? 32'h4040_0000 : x_old + operand;
  bit [31:0] flag = 32'h0000_0001;
  string what;
  spw_req atomic;
  spw_req first;
  spw_req second;
  spw_req store;
  int start = l2.log.size();
  int x_index;
  int f_index;
  int occupancy;
  longint answered;
  longint after;
  bit seen = 1'b0;

  // F in another set, or in the other block of a line near X
  if (f_place == 0) f = cache_addr(32'h7480 + round, 150 + round, 2);
  else f = cache_addr(32'h7400 + round, 90 + round, (x_word + 16) % 32);
  what = $sformatf("round %0d (%s, X word %0d, F %s)", round,
                   op == SPW_AMO_FADD ? string'("FADD") : string'("ADD"), x_word,
                   f_place == 0 ? string'("in another set") : string'("in the other block"));
  l2.tile_write(1, x, x_old);
  l2.tile_write(1, f, 32'h0);
  fifo_occupancy(occupancy);

  // producer
  l2.block_atomic_lat[longint'(x >> 6)] = 300;
  atomic = amo_new(op, SPW_SCOPE_DEVICE);
  amo_lane(atomic, 0, x, operand);
  first = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  send(atomic);
  send(first);
  fork
    begin
      wait_done(first);
      store = store_words(f, 1, flag);
      send(store);
      wait_done(store);
      second = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
      send(second);
      wait_done(second);
    end

    // consumer
    begin
      longint limit = env.cycle + 3000;
      while (!seen && env.cycle < limit) begin
        if (l2.tile_read(f) == flag) begin
          bit [31:0] x_seen = l2.tile_read(x);
          seen = 1'b1;
          if (x_seen != x_new)
            fail($sformatf("%s: consumer read F = 1 and then X = %h at cycle %0d, expected %h",
                           what, x_seen, env.cycle, x_new));
        end
        @(negedge vif.clk);
      end
    end
  join
  if (!seen) fail({what, ": F = 1 never reached L2"});
  wait_answer(atomic, 2000, {what, ", atomic on X"});
  drain();
  l2.block_atomic_lat.delete(longint'(x >> 6));

  // order at the L2 port
  x_index = log_first_atomic(x, start);
  f_index = log_first(SPW_L2_WRITE, f, start);
  if (f_place != 0)
    for (int i = start; i < l2.log.size(); i++)
      if (l2.log[i].kind == SPW_L2_WRITE && l2.log[i].addr == (f & ~SPW_ADDR_W'(63))) f_index = i;
  if (x_index < 0) fail({what, ": no ATOMIC of X reached L2"});
  if (f_index < 0) fail({what, ": no WRITE of F reached L2"});
  answered = l2.log[x_index].answered_at;
  if (first.done_at < answered)
    fail($sformatf("%s: release completed at %0d, before the ATOMIC of X (accepted at %0d) was answered at %0d",
                   what, first.done_at, l2.log[x_index].accepted_at, answered));
  if (l2.log[f_index].accepted_at < answered)
    fail($sformatf("%s: WRITE F accepted at %0d, before the ATOMIC of X was answered at %0d", what,
                   l2.log[f_index].accepted_at, answered));
  if (atomic.data[0] != x_old)
    fail($sformatf("%s: atomic on X returned %h, expected %h", what, atomic.data[0], x_old));

  // release timing
  after = first.accepted_at > answered ? first.accepted_at : answered;
  inform($sformatf("release_after_far_atomic_r%0d_from_atomic_answer", round), first.done_at - after + 1);
  measure_release($sformatf("release_after_far_atomic_r%0d_occ%0d", round, occupancy), first.latency(),
                  2 * occupancy + 72);
endtask

task release_after_far_atomic();
  int round = 0;
  int words[3] = '{0, 13, 31};
  carve(2);
  l2.set_latency(10, 10, 60, 60);
  for (int fadd = 0; fadd < 2; fadd++)
    for (int k = 0; k < 3; k++)
      for (int f_place = 0; f_place < 2; f_place++) begin
        far_release_case(fadd ? SPW_AMO_FADD : SPW_AMO_ADD, words[k], f_place, round);
        round++;
      end
endtask

// A far ATOMIC after a system acquire whose FENCE cannot be sent, because
// fifteen FENCEs are already outstanding. L2 holds each FENCE_ACK for
// fence_lat cycles, longer than the sweeps that two epoch wraps take.
task far_atomic_system_fence();
  carve(2);
  l2.set_latency(10, 10, 60, 60);
  l2.fence_lat = 2500;
  for (int gap = 0; gap < 4; gap++) begin
    bit [SPW_ADDR_W-1:0] x = cache_addr(32'h7600 + gap, 20 + gap, 5 + gap);
    string what = $sformatf("gap %0d", gap);
    int start = l2.log.size();
    int fence_index = -1;
    int x_index;
    int fences_before;
    spw_req last;
    spw_req atomic;

    // fifteen FENCEs outstanding
    for (int n = 0; n < 15; n++) begin
      spw_req acquire = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_SYSTEM);
      longint limit = env.cycle + 200;
      fences_before = l2.fences;
      do_req(acquire);
      while (l2.fences == fences_before) begin
        if (env.cycle > limit) fail($sformatf("%s: FENCE of system acquire %0d not sent", what, n));
        @(negedge vif.clk);
      end
    end

    // the held acquire and the atomic
    fences_before = l2.fences;
    last = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_SYSTEM);
    atomic = amo_new(SPW_AMO_ADD, SPW_SCOPE_DEVICE);
    amo_lane(atomic, 0, x, 32'h1);
    send(last);
    cycles(gap);
    send(atomic);
    wait_done(last);
    if (l2.fences != fences_before)
      fail($sformatf("%s: the sixteenth FENCE was sent at once, so fifteen were not outstanding",
                     what));
    wait_answer(atomic, 6000, {what, ", atomic on X"});
    drain();
    l2_drain();

    x_index = log_first_atomic(x, start);
    for (int i = l2.log.size() - 1; i >= start; i--)
      if (l2.log[i].kind == SPW_L2_FENCE && l2.log[i].fence_kind == SPW_FENCE_ACQUIRE &&
          l2.log[i].accepted_at >= last.accepted_at) fence_index = i;
    if (x_index < 0) fail({what, ": no ATOMIC of X reached L2"});
    if (fence_index < 0) fail({what, ": no FENCE acquire after the sixteenth acquire"});
    if (l2.log[x_index].accepted_at <= l2.log[fence_index].accepted_at)
      fail($sformatf("%s: ATOMIC of X accepted at %0d, ahead of the FENCE acquire accepted at %0d",
                     what, l2.log[x_index].accepted_at, l2.log[fence_index].accepted_at));
    $display("%s: FENCE acquire accepted %0d, ATOMIC of X accepted %0d", what,
             l2.log[fence_index].accepted_at, l2.log[x_index].accepted_at);
  end
  l2.fence_lat = 10;
endtask

// One acquire of eight (or nine) lands near the cycle in which a set-park
// replay (or an MSHR re-request) is offered after READ A is answered. The
// port cannot see that cycle, so the latency of READ A is swept around the
// moment the last acquire is sent.
task epoch_adv_case(bit rerequest, int lag, int round);
  int set = 20 + round;
  bit [SPW_ADDR_W-1:0] a = cache_addr(32'h7800 + round, set, 1);
  bit [SPW_ADDR_W-1:0] f = rerequest ? cache_addr(32'h7800 + round, set, 9)
                                     : cache_addr(32'h7880 + round, set, 3);
  bit [SPW_ADDR_W-1:0] d = cache_addr(32'h7900 + round, set + 128, 4);
  int acquires = rerequest ? 9 : 8;
  int hold = 500;
  string what = $sformatf("%s, READ A latency %0d (lag %0d)",
                          rerequest ? string'("re-request") : string'("set-park replay"),
                          hold + lag, lag);
  spw_req load_a;
  spw_req load_f;
  spw_req load_d;
  spw_req last;
  int start = l2.log.size();
  int a_index;
  int d_index;
  longint sent_at;
  bit wrote = 1'b0;

  $display("%0d %s: start", env.cycle, what);
  l2.tile_write(1, d, 32'h0);
  l2.tile_write(1, f, 32'h0);
  l2.line_read_lat[line_of(a)] = hold + lag;

  // miss on A, then F parks behind it
  load_a = load_words(a, 1);
  send(load_a);
  sent_at = env.cycle;
  while (log_first(SPW_L2_READ, a, start) < 0) begin
    if (env.cycle > sent_at + 500) fail({what, ": no READ of A reached L2"});
    @(negedge vif.clk);
  end
  a_index = log_first(SPW_L2_READ, a, start);
  if (rerequest) send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  load_f = load_words(f, 1);
  send(load_f);

  // acquires before the last, with D after the first
  for (int n = rerequest ? 1 : 0; n < acquires - 1; n++) begin
    send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
    if (n == (rerequest ? 1 : 0)) begin
      load_d = load_words(d, 1);
      send(load_d);
    end
  end
  wait_until(l2.log[a_index].accepted_at + hold);
  last = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE);
  send(last);

  // the producer writes D and then F once the READ of D is answered
  sent_at = env.cycle;
  while (!(load_a.done && load_f.done && load_d.done)) begin
    d_index = log_first(SPW_L2_READ, d, start);
    if (!wrote && d_index >= 0 && l2.log[d_index].answered_at != 0) begin
      l2.tile_write(1, d, 32'h1);
      l2.tile_write(1, f, 32'h1);
      wrote = 1'b1;
    end
    if (env.cycle > sent_at + 4000) begin
      $display("open requests:%s", sb.open_summary());
      fail($sformatf("%s: loads still open at cycle %0d (A %0d, F %0d, D %0d)", what, env.cycle,
                     load_a.done, load_f.done, load_d.done));
    end
    @(negedge vif.clk);
  end
  drain();
  l2.line_read_lat.delete(line_of(a));
  $display("%s: READ A answered %0d, last acquire accepted %0d, F %h, D %h", what,
           l2.log[a_index].answered_at, last.accepted_at, load_f.data[0], load_d.data[0]);
endtask

// +half=0 runs only the set-park replays, +half=1 only the re-requests
task epoch_adv_replay_old();
  int round = 0;
  int half = -1;
  void'($value$plusargs("half=%d", half));
  carve(1);
  l2.set_latency(10, 10, 60, 60);
  for (int rerequest = 0; rerequest < 2; rerequest++)
    for (int lag = -40; lag <= 12; lag++) begin
      if (half < 0 || half == rerequest) epoch_adv_case(1'(rerequest), lag, round);
      round++;
    end
endtask
