// DR-17: acquire and hit pairs at one request per cycle while a fill is staged

// Load A misses on X and its fill is held. The stream runs for about 1,000
// cycles and the fill is let go `offset` cycles into it. A must be answered
// within the one-bank lane bound plus one sweep wait after its last fill
// beat. Returns that figure.
task acquire_stream_round(int offset, int round, output int answered_after);
  bit [SPW_ADDR_W-1:0] x = cache_addr(32'h7400 + round, 90 + round);
  bit [31:0] value = 32'h17a0_0000 + 32'(round);
  string what = $sformatf("acquire stream round %0d (fill after %0d cycles)", round, offset);
  spw_req a = load_words(x, 1);
  spw_req pairs[$];
  longint start;
  longint fill_at;
  bit freed = 1'b0;
  int worst_issue = 0;

  wait_epoch_quiet();
  l2.tile_write(1, x, value);
  hold_fill(x);
  send(a);
  wait_accepted(a);
  while (line_read_at(x) == 0) cycles(1);

  start = env.cycle;
  while (env.cycle < start + 1000) begin
    spw_req acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_CLUSTER);
    spw_req hit = load_words(dirty_probe(), 1);
    send(acq);
    send(hit);
    pairs.push_back(acq);
    pairs.push_back(hit);
    if (!freed && env.cycle >= start + offset) begin
      free_fill(x);
      freed = 1'b1;
    end
  end
  if (!freed) free_fill(x);

  wait_answer(a, 40000, what);
  for (int n = 0; n < pairs.size(); n += 2) begin
    wait_done(pairs[n+1]);
    if (pairs[n+1].data[0] != 32'h0be0_0000)
      fail($sformatf("%s: dirty word returned %h", what, pairs[n+1].data[0]));
    if (t_pass_after(pairs[n], pairs[n+1]) > worst_issue)
      worst_issue = t_pass_after(pairs[n], pairs[n+1]);
  end
  drain();
  expect_word(a, 0, value, what);
  fill_at = line_fill_at(x);
  answered_after = int'(a.done_at - fill_at);
  $display("%s: %0d pairs, last fill beat at %0d, A answered at %0d (%0d cycles later), stream ended at %0d, worst pair issue %0d",
           what, pairs.size() / 2, fill_at, a.done_at, answered_after, pairs[$].done_at,
           worst_issue);
endtask

task dr17_acquire_stream();
  int offsets[4] = '{0, 1, 100, 401};
  int worst = 0;
  carve(2);
  set_fill_latency(20);
  do_req(store_words(dirty_probe(), 1, 32'h0be0_0000));
  foreach (offsets[round]) begin
    int after;
    acquire_stream_round(offsets[round], round, after);
    if (after > worst) worst = after;
  end
  measure("acquire_stream_older_load_after_fill", worst, 36 + 260);
endtask

// An early op passed by an acquire and the request behind it, with another
// acquire right after them. Pattern 0 sends acquire, acquire, load; pattern 1
// acquire, scratchpad store, acquire, load; pattern 2 acquire, scratchpad
// load, acquire, load. Every acquire followed directly by a load is measured.

// Load A misses on X and its fill is held, then let go `offset` cycles into a
// burst of the pattern sent twice. The burst has four acquires and starts
// with E on the floor, so no acquire waits for the sweep. Returns whether an acquire
// accepted after the fill went ahead of A.
task acquire_passed_round(int pattern, int offset, int round, inout int worst_issue,
                          inout int worst_answer, output bit passed);
  bit [SPW_ADDR_W-1:0] x = cache_addr(32'h7700 + round, 40 + round % 32);
  string what = $sformatf("acquire after a passed op, pattern %0d, fill after %0d cycles",
                          pattern, offset);
  spw_req a = load_words(x, 1);
  spw_req burst[$];
  longint start;
  longint fill_at;

  wait_epoch_quiet();
  hold_line_fill(x);
  send(a);
  wait_accepted(a);
  while (line_read_at(x) == 0) cycles(1);
  cycles(30);

  for (int n = 0; n < 2; n++) begin
    burst.push_back(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_CLUSTER));
    if (pattern == 1)
      burst.push_back(store_words(spad_addr(32'h9000 + 8 * round + 4 * n), 1, 32'h5700_0000 + 32'(round)));
    else if (pattern == 2) burst.push_back(load_words(spad_addr(32'h9000 + 8 * round + 4 * n), 1));
    burst.push_back(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_CLUSTER));
    burst.push_back(load_words(dirty_probe(), 1));
  end

  start = env.cycle;
  foreach (burst[n]) send(burst[n]);
  while (env.cycle < start + offset) cycles(1);
  release_line_fill(x);

  wait_answer(a, 5000, what);
  foreach (burst[n]) wait_answer(burst[n], 5000, what);
  fill_at = line_fill_at(x);
  passed = 1'b0;
  for (int n = 0; n + 1 < burst.size(); n++) begin
    if (burst[n].op != SPW_OP_FENCE) continue;
    if (burst[n].accepted_at > fill_at && burst[n].done_at < a.done_at) passed = 1'b1;
    if (burst[n+1].op != SPW_OP_LOAD) continue;
    if (t_pass_after(burst[n], burst[n+1]) > worst_issue)
      worst_issue = t_pass_after(burst[n], burst[n+1]);
    $display("%s: acquire %0d accepted at %0d, load passed T in cycle %0d", what, n,
             burst[n].accepted_at, t_pass_after(burst[n], burst[n+1]));
  end
  foreach (burst[n])
    if (burst[n].op == SPW_OP_LOAD && burst[n].addr[0] == dirty_probe() && burst[n].data[0] != 32'h0be0_0000)
      fail($sformatf("%s: dirty word returned %h", what, burst[n].data[0]));
  if (int'(a.done_at - fill_at) > worst_answer) worst_answer = int'(a.done_at - fill_at);
  $display("%s: last fill beat at %0d, A answered at %0d, acquire passed it %0d", what, fill_at,
           a.done_at, passed);
  drain();
endtask

task acquire_after_passed();
  int round = 0;
  carve(2);
  set_fill_latency(20);
  do_req(store_words(dirty_probe(), 1, 32'h0be0_0000));
  for (int pattern = 0; pattern < 3; pattern++) begin
    int worst_issue = 0;
    int worst_answer = 0;
    int passes = 0;
    for (int offset = 0; offset <= 10; offset++) begin
      bit passed;
      acquire_passed_round(pattern, offset, round++, worst_issue, worst_answer, passed);
      passes += int'(passed);
    end
    if (passes == 0)
      fail($sformatf("acquire after a passed op, pattern %0d: no acquire went ahead of the staged fill",
                     pattern));
    measure($sformatf("acquire_passed_issue_pattern%0d", pattern), worst_issue, 3);
    measure($sformatf("acquire_passed_older_load_after_fill_pattern%0d", pattern), worst_answer,
            36 + 260);
  end
endtask

// DR-18: acquire-bound measurements at tile scope

task tile_acquire_hit(string what, inout int worst_issue);
  spw_req acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_TILE);
  spw_req hit = load_words(dirty_probe(), 1);
  longint start = env.cycle;
  send(acq);
  send(hit);

  // a load that waits for a held fill would hang, so the fills go after 600 cycles
  while (!hit.done && env.cycle < start + 600) cycles(1);
  if (!hit.done) foreach (held_lines[i]) release_line_fill(held_lines[i]);
  wait_done(hit);
  wait_done(acq);
  if (hit.data[0] != 32'h0be0_0000) fail($sformatf("%s: dirty word returned %h", what, hit.data[0]));
  $display("%s: hit passed T in cycle %0d, acquire answered in cycle %0d", what,
           t_pass_after(acq, hit), acq.latency());
  if (t_pass_after(acq, hit) > worst_issue) worst_issue = t_pass_after(acq, hit);
endtask

// a fill with 1 primary and 19 secondaries gets its data `offset` cycles
// before the tile-scope acquire is offered
task tile_acquire_train(int offset, int round, inout int worst_issue);
  spw_req acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_TILE);
  spw_req hit = load_words(dirty_probe(), 1);
  bit [SPW_ADDR_W-1:0] train = cache_addr(32'h7480 + round, 180);
  spw_req parked[$];
  hold_line_fill(train);
  for (int n = 0; n < 20; n++) begin
    parked.push_back(load_words(train + SPW_ADDR_W'(4 * n), 1));
    send(parked[n]);
  end
  while (env.driver.busy() || line_read_at(train) == 0) cycles(1);
  cycles(8);
  release_line_fill(train);
  cycles(offset);
  send(acq);
  send(hit);
  wait_done(hit);
  wait_done(acq);
  foreach (parked[n]) wait_done(parked[n]);
  $display("tile acquire, train offset %0d: fill answered at edge %0d, hit passed T in cycle %0d, acquire answered in cycle %0d",
           offset, int'(line_fill_at(train) - acq.accepted_at), t_pass_after(acq, hit),
           acq.latency());
  if (t_pass_after(acq, hit) > worst_issue) worst_issue = t_pass_after(acq, hit);
  drain();
endtask

task dr18_tile_acquire_train();
  int in_flight[2] = '{0, 32};
  int worst_train = 0;
  carve(2);
  set_fill_latency(60);
  do_req(store_words(dirty_probe(), 1, 32'h0be0_0000));

  foreach (in_flight[n]) begin
    int worst = 0;
    hold_misses(in_flight[n], 64);
    tile_acquire_hit($sformatf("tile acquire with %0d misses", in_flight[n]), worst);
    free_held();
    measure($sformatf("tile_acquire_issue_misses%0d", in_flight[n]), worst, 3);
  end

  for (int offset = 0; offset <= 8; offset++) tile_acquire_train(offset, offset, worst_train);
  measure("tile_acquire_issue_replay_train", worst_train, 3);
endtask

// DR-20: one-bank hits with every MSHR busy and fills staged every two cycles

// The 32 held misses have only their primaries, so each is about to free
// once its fill is staged. Their fills are let go from `first` cycles after
// the load's acceptance, one every two cycles, which is the READ_DATA rate.
task one_bank_fills_busy_round(int first, int round, output int latency);
  spw_req r = new(SPW_OP_LOAD);
  spw_req dirty = new(SPW_OP_STORE);
  int freed = 0;
  for (int lane = 0; lane < SPW_LANES; lane++) begin
    r.set_lane(lane, cache_addr(32'h7500 + 8 * round + lane % 4, 16 * round + (lane / 4) * 2, 8));
    dirty.set_lane(lane, r.addr[lane], 32'h20d0_0000 + 32'(lane) + 32'(round << 8));
  end

  // a write-through store updates only a line that is present
  if (!has_dirty_bytes()) begin
    spw_req warm = new(SPW_OP_LOAD);
    warm.mask = r.mask;
    warm.addr = r.addr;
    do_req(warm);
  end
  do_req(dirty);
  hold_misses(SPW_MSHRS, 129);
  send(r);
  wait_accepted(r);

  while (!r.done) begin
    if (freed < held_lines.size() && env.cycle >= r.accepted_at + first + 2 * freed) begin
      release_line_fill(held_lines[freed]);
      freed++;
    end
    @(negedge vif.clk);
  end
  latency = r.latency();
  for (int lane = 0; lane < SPW_LANES; lane++)
    expect_word(r, lane, 32'h20d0_0000 + 32'(lane) + 32'(round << 8),
                $sformatf("one bank with fills, round %0d", round));
  $display("one bank with fills from cycle %0d: %0d fills let go, load answered in cycle %0d",
           first, freed, latency);
  free_held();
  do_req(fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE));
endtask

task dr20_one_bank_fills_busy();
  int worst = 0;
  int round = 0;
  carve(4);
  set_fill_latency(60);
  for (int first = 2; first <= 6; first++) begin
    int latency;
    one_bank_fills_busy_round(first, round++, latency);
    if (latency > worst) worst = latency;
  end
  measure("one_bank_fills_staged_mshrs_busy", worst, 36);
endtask

// DR-21: acquire and load pairs back to back

// Seven pairs from E on the floor, so no acquire waits for the sweep. Every
// other load misses on a line never read, and with every MSHR busy its try
// is returned. The loads between them hit a dirty word and show their T
// pass at the ports.
task acquire_pairs_round(bit busy, int round, inout int worst_issue);
  spw_req acqs[$];
  spw_req loads[$];
  string what = $sformatf("acquire pairs round %0d (MSHRs %s)", round, busy ? "busy" : "free");
  wait_epoch_quiet();
  if (busy) hold_misses(SPW_MSHRS, 64);
  for (int n = 0; n < SPW_EPOCHS - 1; n++) begin
    spw_req acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE);
    spw_req ld;
    if (n % 2 == 0) ld = load_words(dirty_probe(), 1);
    else ld = load_words(cache_addr(32'h7600 + round, 140 + n), 1);
    send(acq);
    send(ld);
    acqs.push_back(acq);
    loads.push_back(ld);
  end

  // returned misses need an MSHR, so the held fills go after 200 cycles
  cycles(200);
  foreach (held_lines[i]) release_line_fill(held_lines[i]);
  held_lines.delete();
  foreach (loads[n]) wait_answer(loads[n], 3000, what);
  foreach (acqs[n]) wait_answer(acqs[n], 3000, what);
  drain();
  for (int n = 0; n < loads.size(); n += 2) begin
    expect_word(loads[n], 0, 32'h0be0_0000, what);
    $display("%s: pair %0d acquire accepted at %0d, hit passed T in cycle %0d", what, n,
             acqs[n].accepted_at, t_pass_after(acqs[n], loads[n]));
    if (t_pass_after(acqs[n], loads[n]) > worst_issue) worst_issue = t_pass_after(acqs[n], loads[n]);
  end
endtask

task dr21_acquire_after_try();
  int worst_free = 0;
  int worst_busy = 0;
  carve(2);
  set_fill_latency(60);
  do_req(store_words(dirty_probe(), 1, 32'h0be0_0000));
  for (int round = 0; round < 3; round++) acquire_pairs_round(1'b0, round, worst_free);
  for (int round = 3; round < 6; round++) acquire_pairs_round(1'b1, round, worst_busy);
  measure("acquire_pairs_issue_mshrs_free", worst_free, 3);
  measure("acquire_pairs_issue_mshrs_busy", worst_busy, 3);
endtask

// DR-22: sixteen acquires while the L2 request channel is held

// Case A: X is evicted dirty by a store to its one-way set, P misses on X
// after an acquire, and fifteen more acquires bring E back onto the epoch of
// the write-back entry. A release follows.
task old_mark_hang(int round);
  int set = 60 + round;
  bit [SPW_ADDR_W-1:0] x = cache_addr(32'h7700 + round, set);
  bit [SPW_ADDR_W-1:0] y = cache_addr(32'h7740 + round, set);
  bit [31:0] mine = 32'h22a0_0000 + 32'(round << 8);
  string what = $sformatf("old mark case A round %0d", round);
  spw_req p = new(SPW_OP_LOAD);
  spw_req acqs[$];
  spw_req rel;
  longint held_at;
  int start;

  device_release();
  wait_epoch_quiet();
  do_req(store_halves(x, mine));
  start = l2.log.size();
  l2.hold_requests = 1'b1;
  held_at = env.cycle;
  do_req(store_words(y, 1, mine + 32'h80));
  acqs.push_back(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  send(acqs[0]);
  p.set_lane(0, x);
  p.set_lane(1, x + 64);
  send(p);
  for (int n = 1; n < 2 * SPW_EPOCHS; n++) begin
    acqs.push_back(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
    send(acqs[n]);
  end
  rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  send(rel);

  // the sixteenth advance needs a third sweep, so the hold lasts until it or 2,000 cycles
  while (still_open(acqs) != 0 && env.cycle < held_at + 2000) cycles(1);
  cycles(20);
  if (p.done) fail({what, ": P answered while the L2 request channel was held"});
  $display("%s: %0d of 16 acquires answered when the channel is let go at %0d", what,
           acqs.size() - still_open(acqs), env.cycle);
  l2.hold_requests = 1'b0;
  wait_answer(p, 3000, {what, ", P"});
  foreach (acqs[n]) wait_answer(acqs[n], 3000, $sformatf("%s, acquire %0d", what, n + 1));
  wait_answer(rel, 3000, {what, ", release"});
  drain();
  if (rel.fence_err) fail({what, ": release completed with an error"});
  expect_word(p, 0, mine, what);
  expect_word(p, 1, mine + 2, what);
  expect_writes_first(x, start, 2, what);
  expect_l2(y, mine + 32'h80, what);
endtask

function int still_open(spw_req reqs[$]);
  int count = 0;
  foreach (reqs[n]) count += int'(!reqs[n].done);
  return count;
endfunction

// Case B: the flag misses in epoch e, an acquire, the data misses in e+1,
// fifteen more acquires. Once data's READ is answered the other tile writes
// data and then flag, so flag new with data old is forbidden.
task old_mark_message(int round);
  bit [SPW_ADDR_W-1:0] flag = cache_addr(32'h7800 + round, 70 + round);
  bit [SPW_ADDR_W-1:0] data = cache_addr(32'h7840 + round, 200 + round, 5);
  bit [31:0] flag_new = 32'hf1a9_2200 + 32'(round);
  bit [31:0] data_new = 32'hda7a_2200 + 32'(round);
  string what = $sformatf("old mark case B round %0d", round);
  spw_req r1 = load_words(flag, 1);
  spw_req r2 = load_words(data, 1);
  spw_req acqs[$];
  longint held_at;
  longint data_answered;
  longint start;
  int first = l2.log.size();

  wait_epoch_quiet();
  l2.tile_write(1, flag, 32'h0);
  l2.tile_write(1, data, 32'h0);
  l2.hold_requests = 1'b1;
  held_at = env.cycle;
  send(r1);
  acqs.push_back(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  send(acqs[0]);
  send(r2);
  for (int n = 1; n < 2 * SPW_EPOCHS; n++) begin
    acqs.push_back(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
    send(acqs[n]);
  end
  while (still_open(acqs) != 0 && env.cycle < held_at + 2000) cycles(1);
  cycles(20);
  if (r1.done || r2.done) fail({what, ": a load answered while the L2 request channel was held"});
  l2.hold_requests = 1'b0;

  // the producer writes as soon as the data READ is answered
  start = env.cycle;
  while (line_fill_at(data) <= held_at) begin
    if (env.cycle > start + 3000) fail({what, ": the data READ was never answered"});
    @(negedge vif.clk);
  end
  data_answered = line_fill_at(data);
  l2.tile_write(1, data, data_new);
  l2.tile_write(1, flag, flag_new);

  wait_answer(r1, 3000, {what, ", flag load"});
  wait_answer(r2, 3000, {what, ", data load"});
  foreach (acqs[n]) wait_answer(acqs[n], 3000, $sformatf("%s, acquire %0d", what, n + 1));
  drain();
  $display("%s: flag %h data %h, READ flag at log %0d answered %0d, READ data at log %0d answered %0d",
           what, r1.data[0], r2.data[0], log_first(SPW_L2_READ, flag, first), line_fill_at(flag),
           log_first(SPW_L2_READ, data, first), data_answered);
  if (r1.data[0] == flag_new && r2.data[0] != data_new)
    fail($sformatf("%s: flag new, data old %h after the acquire", what, r2.data[0]));
  if (line_fill_at(flag) > data_answered)
    fail($sformatf("%s: READ flag answered at %0d after READ data at %0d", what,
                   line_fill_at(flag), data_answered));
endtask

task dr22_old_mark_wrap();
  carve(1);
  l2.set_latency(20, 20, 60, 60);
  for (int round = 0; round < 2; round++) old_mark_hang(round);
  for (int round = 0; round < 2; round++) old_mark_message(round);
  device_release();
endtask

// DR-23: a set-parked load and a full write-back buffer of a newer epoch

// One way. L is dirty in word 0 and A misses on word 8 with its fill held,
// so L stays pending. P to another line of L's set parks on the set. After
// an acquire, stores to four other sets evict their dirty lines into the
// buffer, and their WRITEs wait for P. A's fill then lets L leave pending,
// still dirty, and P's replay must evict L.
task dr23_set_park_wb_full();
  int set = 30;
  bit [SPW_ADDR_W-1:0] l = cache_addr(32'h7900, set);
  bit [SPW_ADDR_W-1:0] other = cache_addr(32'h7940, set, 3);
  bit [31:0] base = 32'h23d0_0000;
  string what = "set park behind a full write-back buffer";
  spw_req a = load_words(l + 32, 1);
  spw_req p = load_words(other, 1);
  spw_req stores[$];
  spw_req rel;
  int first;

  carve(1);
  l2.set_latency(20, 20, 60, 60);
  for (int n = 0; n < 4; n++) do_req(store_halves(cache_addr(32'h7980, set + 10 + n), base + 32'(n << 4)));
  do_req(store_words(l, 1, base + 32'h100));
  device_acquire();
  wait_epoch_quiet();
  first = l2.log.size();

  // L pending, P parked on the set
  hold_fill(l);
  send(a);
  while (line_read_at(l) == 0) cycles(1);
  send(p);
  cycles(20);
  if (log_first(SPW_L2_READ, other, first) >= 0) fail({what, ": P sent its READ with its set pending"});

  // four evictions of the next epoch
  device_acquire();
  for (int n = 0; n < 4; n++) begin
    spw_req s = store_words(cache_addr(32'h79c0, set + 10 + n), 1, base + 32'h200 + 32'(n));
    send(s);
    stores.push_back(s);
  end
  cycles(30);

  free_fill(l);
  rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  send(rel);
  wait_answer(a, 2000, {what, ", A"});
  wait_answer(p, 2000, {what, ", P"});
  foreach (stores[n]) wait_answer(stores[n], 2000, $sformatf("%s, store %0d", what, n));
  wait_answer(rel, 2000, {what, ", release"});
  drain();
  if (rel.fence_err) fail({what, ": release completed with an error"});
  expect_l2(l, base + 32'h100, what);
  for (int n = 0; n < 4; n++) begin
    expect_l2(cache_addr(32'h7980, set + 10 + n), base + 32'(n << 4), what);
    expect_l2(cache_addr(32'h79c0, set + 10 + n), base + 32'h200 + 32'(n), what);
  end
  $display("%s: A answered %0d, P answered %0d, release answered %0d", what, a.done_at, p.done_at,
           rel.done_at);
endtask
