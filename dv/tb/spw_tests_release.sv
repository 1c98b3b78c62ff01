// release bound, judged from acceptance

// newest READ of a line accepted at the port, 0 if none
function longint newest_line_read(longint line);
  return l2.newest_read_at.exists(line) ? l2.newest_read_at[line] : 0;
endfunction

// The later of the release's acceptance and the moment every older load
// group has sent its READ and every older store has been performed. It is
// printed beside the bound, which is judged from acceptance. The testbench
// takes the moment at the ports once the older lanes are answered: a store
// lane at its answer, and the lanes of an older load on one line at the
// newest READ of that line accepted between the load's acceptance and their
// answer. Where there is none, the load waited on a READ sent before it.
// Call before the release is accepted, so that no READ is missed.
task release_moment(spw_req rel, output longint start);
  spw_req owners[$];
  longint lines[$];
  longint reads[longint][$];

  wait_accepted(rel);
  start = rel.accepted_at;

  // older lanes still open at acceptance
  for (int id = 0; id < NUM_IDS; id++) begin
    spw_req r = sb.by_id[id];
    if (r == null || !r.accepted || r.done || r.seq >= rel.seq) continue;
    if (r.op != SPW_OP_LOAD && r.op != SPW_OP_STORE) continue;
    for (int lane = 0; lane < SPW_LANES; lane++) begin
      longint line = r.op == SPW_OP_STORE ? -1 : line_of(r.addr[lane]);
      bit known = 1'b0;
      if (!r.open[lane] || r.region[lane] != REGION_CACHE) continue;
      foreach (owners[n]) if (owners[n] == r && lines[n] == line) known = 1'b1;
      if (known) continue;
      owners.push_back(r);
      lines.push_back(line);
      if (line >= 0 && !reads.exists(line)) reads[line].push_back(newest_line_read(line));
    end
  end

  while (owners.size() != 0) begin
    foreach (reads[line])
      if (newest_line_read(line) != reads[line][$]) reads[line].push_back(newest_line_read(line));
    for (int n = owners.size() - 1; n >= 0; n--) begin
      spw_req r = owners[n];
      longint answered;
      longint at;
      bit open = 1'b0;
      for (int lane = 0; lane < SPW_LANES; lane++)
        if (r.open[lane] && r.region[lane] == REGION_CACHE &&
            (lines[n] < 0 || line_of(r.addr[lane]) == lines[n]))
          open = 1'b1;
      if (open) continue;
      answered = r.done ? r.done_at : env.cycle - 1;
      at = answered;
      if (lines[n] >= 0) begin
        at = r.accepted_at;
        foreach (reads[lines[n]][k])
          if (reads[lines[n]][k] >= r.accepted_at && reads[lines[n]][k] <= answered &&
              reads[lines[n]][k] > at)
            at = reads[lines[n]][k];
      end
      if (at > start) start = at;
      owners.delete(n);
      lines.delete(n);
    end
    if (owners.size() != 0) @(negedge vif.clk);
  end
endtask

// cycles from the moment to the release's response, with the moment as cycle 0
function int release_from(spw_req rel, longint start);
  return int'(rel.done_at - start) + 1;
endfunction

task fifo_occupancy(output int occupancy);
  bit [31:0] status;
  reg_read(REG_STATUS, status);
  occupancy = int'(status[22:16]);
endtask

// DR-24: a claim between the replays of two parked stores

// Load A misses on clean line L and its fill is held. Store S1 (word 0),
// `loads` loads and store S2 (word 1) park on L's MSHR, with an acquire
// before the loads when `rerequest` is set, so that the MSHR sends a second
// READ for them. `dirty` other lines are in the FIFO ahead of L, which
// moves the claim of L along the replays. The fill is let go once the
// release is accepted.
task parked_claim_round(bit rerequest, int loads, int dirty, int round);
  int set = 100 + round;
  bit [SPW_ADDR_W-1:0] line = cache_addr(32'h7d00 + round, set);
  bit [31:0] base = 32'h24d0_0000 + 32'(round << 8);
  string what = $sformatf("claim between parked stores round %0d (%0d loads, %0d lines ahead)",
                          round, loads, dirty);
  spw_req a = load_words(line + 32, 1);
  spw_req s1 = store_words(line, 1, base);
  spw_req s2 = store_words(line + 4, 1, base + 1);
  spw_req s3 = store_words(line + 8, 1, base + 2);
  spw_req middle[$];
  spw_req rel;
  int first;

  device_release();
  wait_epoch_quiet();
  l2.tile_write(1, line + 32, base + 32'h20);
  for (int n = 0; n < dirty; n++) do_req(store_words(cache_addr(32'h7d80 + round, set + 40 + n), 1, base + 32'h80));
  if (rerequest) what = {what, " with a re-request"};
  first = l2.log.size();

  hold_fill(line);
  send(a);
  while (line_read_at(line) == 0) cycles(1);
  send(s1);
  if (rerequest) send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  for (int n = 0; n < loads; n++) begin
    middle.push_back(load_words(line + 36 + SPW_ADDR_W'(4 * n), 1));
    send(middle[n]);
  end
  send(s2);
  rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  send(rel);
  wait_accepted(rel);
  cycles(2);
  free_fill(line);

  wait_answer(a, 2000, {what, ", A"});
  wait_answer(s1, 2000, {what, ", S1"});
  foreach (middle[n]) wait_answer(middle[n], 2000, $sformatf("%s, load %0d", what, n));
  wait_answer(s2, 2000, {what, ", S2"});
  wait_answer(rel, 2000, {what, ", release"});
  if (rel.fence_err) fail({what, ": release completed with an error"});
  expect_l2(line, base, {what, ", S1 at the release"});
  expect_l2(line + 4, base + 1, {what, ", S2 at the release"});
  if (rerequest && reads_of(line) < 2)
    fail($sformatf("%s: %0d READs of the line, the loads after the acquire need a second", what,
                   reads_of(line)));

  // the line must be written back again after its next store
  do_req(s3);
  device_release();
  expect_l2(line + 8, base + 2, {what, ", S3 at the second release"});
  $display("%s: release accepted %0d answered %0d, %0d WRITEs of the line", what, rel.accepted_at,
           rel.done_at, count_l2(SPW_L2_WRITE, line, first));
  drain();
endtask

function int count_l2(bit [SPW_L2_TYPE_W-1:0] kind, bit [SPW_ADDR_W-1:0] address, int from);
  int count = 0;
  for (int i = from; i < l2.log.size(); i++)
    if (l2.log[i].kind == kind && line_of(l2.log[i].addr) == line_of(address)) count++;
  return count;
endfunction

task dr24_claim_parked_store();
  int round = 0;
  carve(2);
  l2.set_latency(20, 20, 60, 60);
  for (int rerequest = 0; rerequest < 2; rerequest++)
    for (int loads = 1; loads <= 2; loads++)
      for (int dirty = 0; dirty <= 3; dirty++) parked_claim_round(rerequest[0], loads, dirty, round++);
endtask

// DR-25: a claim of a pending line whose READ waits under rule 3

// L is dirty in word 0 and in the FIFO. Load A misses on X with its fill
// held, an acquire follows, load B misses on word 8 of L, so L turns pending
// and B's READ waits for A, and a second acquire follows. Then either a
// device release drains the FIFO, or, with L the oldest of 63 lines, a store
// waits for FIFO room and the early write-back claims L. A's fill goes 150
// cycles later. Both L's READ and its WRITE must go and everything answer.
task unsent_read_claim_round(bit early, int round);
  int set = 140 + round;
  bit [SPW_ADDR_W-1:0] line = cache_addr(32'h7e00 + round, set);
  bit [SPW_ADDR_W-1:0] x = cache_addr(32'h7e40 + round, set + 20);
  bit [31:0] base = 32'h25d0_0000 + 32'(round << 8);
  string what = $sformatf("claim of a line with its READ unsent, round %0d", round);
  spw_req a = load_words(x, 1);
  spw_req b = load_words(line + 32, 1);
  spw_req acq1 = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE);
  spw_req acq2 = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE);
  spw_req last;
  int first;
  int occupancy;

  what = {what, early ? " with early write-back" : " with a release"};
  device_release();
  wait_epoch_quiet();
  l2.tile_write(1, line + 32, base + 32'h20);
  do_req(store_words(line, 1, base));
  if (early) dirty_lines(SPW_FIFO - 2, 32'h7e80 + round, 0);
  fifo_occupancy(occupancy);
  if (occupancy != (early ? SPW_FIFO - 1 : 1))
    fail($sformatf("%s: FIFO occupancy %0d before the loads", what, occupancy));
  first = l2.log.size();

  hold_fill(x);
  send(a);
  while (line_read_at(x) == 0) cycles(1);
  send(acq1);
  send(b);
  send(acq2);
  if (early) last = store_words(cache_addr(32'h7ec0 + round, 250), 1, base + 32'h40);
  else last = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  send(last);
  cycles(150);
  if (log_first(SPW_L2_READ, line, first) >= 0)
    fail({what, ": B sent its READ while the older load A was unanswered"});
  if (b.done) fail({what, ": B answered before its READ was sent"});
  free_fill(x);

  wait_answer(a, 2000, {what, ", A"});
  wait_answer(b, 2000, {what, ", B"});
  wait_answer(acq1, 2000, {what, ", first acquire"});
  wait_answer(acq2, 2000, {what, ", second acquire"});
  wait_answer(last, 3000, {what, ", last request"});
  if (!early && last.fence_err) fail({what, ": release completed with an error"});
  if (log_first(SPW_L2_READ, line, first) < 0) fail({what, ": B never sent its READ"});
  if (log_first(SPW_L2_WRITE, line, first) < 0) fail({what, ": L was never written back"});
  expect_word(b, 0, base + 32'h20, what);
  device_release();
  expect_l2(line, base, what);
  $display("%s: A answered %0d, READ of L at %0d, WRITE of L at %0d, last request answered %0d",
           what, a.done_at, l2.log[log_first(SPW_L2_READ, line, first)].accepted_at,
           l2.log[log_first(SPW_L2_WRITE, line, first)].accepted_at, last.done_at);
  drain();
endtask

task dr25_claim_unsent_read();
  carve(2);
  l2.set_latency(20, 20, 60, 60);
  for (int round = 0; round < 2; round++) unsent_read_claim_round(1'b0, round);
  for (int round = 2; round < 4; round++) unsent_read_claim_round(1'b1, round);
endtask

// DR-26: acquire, miss, acquire, release with the FIFO full

// Load A misses in epoch 0 and load B in epoch 1, so B's READ waits about
// 60 cycles for A's fill. A second acquire makes every claim of the release
// epoch 2, and its WRITEs wait for B's READ.
task dr26_release_after_acquires();
  bit [SPW_ADDR_W-1:0] x = cache_addr(32'h7f00, 200);
  bit [SPW_ADDR_W-1:0] y = cache_addr(32'h7f40, 210);
  spw_req a = load_words(x, 1);
  spw_req b = load_words(y, 1);
  spw_req rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  longint moment;
  int occupancy;

  carve(4);
  l2.set_latency(60, 60, 60, 60);
  fill_dirty(SPW_FIFO, 32'h2000);
  fifo_occupancy(occupancy);

  send(a);
  send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  send(b);
  send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  send(rel);
  release_moment(rel, moment);
  wait_answer(rel, 2000, "release after two acquires");
  if (rel.fence_err) fail("release after two acquires completed with an error");
  if (line_read_at(y) <= rel.accepted_at)
    fail($sformatf("B sent its READ at %0d, before the release was accepted at %0d",
                   line_read_at(y), rel.accepted_at));
  $display("release after two acquires: FIFO %0d, accepted at %0d, READ of B at %0d, moment %0d, answered at %0d",
           occupancy, rel.accepted_at, line_read_at(y), moment, rel.done_at);
  inform($sformatf("release_two_acquires_occ%0d_from_moment", occupancy), release_from(rel, moment));
  measure_release($sformatf("release_two_acquires_occ%0d", occupancy), rel.latency(),
                  2 * occupancy + 72);
  drain();
endtask

// DR-27: an acquire offered behind a request that waits in issue

// Offers `blocker`, then the acquire and the load once the blocker has been
// accepted and has waited in issue for 4 cycles. Keeps the wait for `hold`
// cycles after the acquire is offered.
task blocked_round(string what, spw_req blocker, spw_req acq, spw_req hit, int hold);
  while (!blocker.accepted) cycles(1);
  cycles(4);
  send(acq);
  send(hit);
  cycles(hold);
  if (blocker.done) fail({what, ": the blocked request was answered while its wait was kept"});
endtask

task blocked_round_end(string what, spw_req acq, spw_req hit, inout int worst);
  wait_answer(hit, 2000, {what, ", load"});
  wait_answer(acq, 2000, {what, ", acquire"});
  expect_word(hit, 0, 32'h0be0_0000, what);
  $display("%s: acquire offered %0d accepted %0d, load passed T in cycle %0d", what, acq.offered_at,
           acq.accepted_at, t_pass_after(acq, hit));
  if (t_pass_after(acq, hit) > worst) worst = t_pass_after(acq, hit);
endtask

// Four stores parked on lines with fills in flight hold every payload slot,
// and a fifth store to such a line waits for one.
task payload_wait_round(int round, inout int worst);
  string what = $sformatf("acquire behind a store waiting for a payload slot, round %0d", round);
  bit [SPW_ADDR_W-1:0] lines[SPW_PAYLOADS + 1];
  bit [31:0] base = 32'h27a0_0000 + 32'(round << 8);
  spw_req miss = new(SPW_OP_LOAD);
  spw_req stores[$];
  spw_req acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_CLUSTER);
  spw_req hit = load_words(dirty_probe(), 1);

  wait_epoch_quiet();
  foreach (lines[n]) begin
    lines[n] = cache_addr(32'h7b00 + round, 100 + n);
    hold_line_fill(lines[n]);
    miss.set_lane(n, lines[n] + 32);
  end
  send(miss);
  foreach (lines[n]) while (line_read_at(lines[n]) == 0) cycles(1);
  foreach (lines[n]) begin
    stores.push_back(store_words(lines[n], 1, base + 32'(n)));
    send(stores[n]);
  end
  blocked_round(what, stores[SPW_PAYLOADS], acq, hit, 100 + 7 * round);
  foreach (lines[n]) release_line_fill(lines[n]);
  blocked_round_end(what, acq, hit, worst);
  foreach (stores[n]) wait_answer(stores[n], 2000, what);
  wait_answer(miss, 2000, what);
  drain();
endtask

// Dirty lines are evicted one store at a time while the L2 port refuses
// WRITEs, until a store is still unanswered 10 cycles later, which is the
// store that waits in issue for a write-back buffer entry.
task buffer_wait_round(int round, inout int worst);
  string what = $sformatf("acquire behind a store waiting for a write-back buffer entry, round %0d",
                          round);
  bit [31:0] base = 32'h27b0_0000 + 32'(round << 8);
  spw_req dirty = new(SPW_OP_STORE);
  spw_req stores[$];
  spw_req blocker;
  spw_req acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_CLUSTER);
  spw_req hit = load_words(dirty_probe(), 1);

  wait_epoch_quiet();
  for (int n = 0; n < 16; n++) dirty.set_lane(n, cache_addr(32'h7c00 + round, 110 + n), base + 32'(n));
  do_req(dirty);
  l2.hold_writes = 1'b1;
  for (int n = 0; n < 16 && blocker == null; n++) begin
    spw_req store = store_words(cache_addr(32'h7c40 + round, 110 + n), 1, base + 32'h10 + 32'(n));
    send(store);
    stores.push_back(store);
    cycles(10);
    if (!store.done) blocker = store;
  end
  if (blocker == null) fail({what, ": 16 evicting stores answered with WRITEs refused"});
  blocked_round(what, blocker, acq, hit, 100 + 7 * round);
  l2.hold_writes = 1'b0;
  blocked_round_end(what, acq, hit, worst);
  $display("%s: eviction %0d waited", what, stores.size());
  foreach (stores[n]) wait_answer(stores[n], 2000, what);
  drain();
endtask

// A far atomic on a partly dirty line must write the line back before its
// ATOMIC goes, and the L2 request channel is held.
task atomic_wait_round(int round, inout int worst);
  string what = $sformatf("acquire behind a far atomic, round %0d", round);
  bit [SPW_ADDR_W-1:0] line = cache_addr(32'h7c80 + round, 120 + round);
  spw_req amo = amo_new(SPW_AMO_ADD, SPW_SCOPE_DEVICE);
  spw_req acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_CLUSTER);
  spw_req hit = load_words(dirty_probe(), 1);

  wait_epoch_quiet();
  do_req(store_words(line, 1, 32'h27c0_0000 + 32'(round)));
  amo_lane(amo, 0, line + 4, 32'h11);
  l2.hold_requests = 1'b1;
  send(amo);
  blocked_round(what, amo, acq, hit, 100 + 7 * round);
  l2.hold_requests = 1'b0;
  blocked_round_end(what, acq, hit, worst);
  wait_answer(amo, 2000, what);
  drain();
endtask

task dr27_acquire_behind_wait();
  int worst_payload = 0;
  int worst_buffer = 0;
  int worst_atomic = 0;
  carve(1);
  set_fill_latency(20);
  do_req(store_words(dirty_probe(), 1, 32'h0be0_0000));
  for (int round = 0; round < 3; round++) payload_wait_round(round, worst_payload);
  for (int round = 0; round < 3; round++) buffer_wait_round(round, worst_buffer);
  for (int round = 0; round < 3; round++) atomic_wait_round(round, worst_atomic);
  measure("acquire_issue_behind_payload_wait", worst_payload, 3);
  measure("acquire_issue_behind_buffer_wait", worst_buffer, 3);
  measure("acquire_issue_behind_far_atomic", worst_atomic, 3);
  device_release();
endtask

// release with a dirty line whose fill is in flight

// One dirty line, a load miss on its clean bytes, and the release offered
// `gap` cycles after the load. The rounds must include one whose release is
// accepted in the cycle after the line's READ.
task release_pending_read_sent();
  int worst = 0;
  int worst_moment = 0;
  bit exact = 1'b0;
  carve(2);
  l2.set_latency(60, 60, 60, 60);
  for (int gap = 0; gap < 8; gap++) begin
    bit [SPW_ADDR_W-1:0] line = cache_addr(32'h7f80 + gap, 60 + gap);
    bit [31:0] value = 32'h28a0_0000 + 32'(gap);
    spw_req miss = load_words(line + 32, 1);
    spw_req rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
    longint moment;
    int occupancy;
    device_release();
    do_req(store_words(line, 1, value));
    fifo_occupancy(occupancy);
    if (occupancy != 1) fail($sformatf("FIFO occupancy %0d with one dirty line", occupancy));
    send(miss);
    cycles(gap);
    send(rel);
    release_moment(rel, moment);
    wait_answer(rel, 1000, "release with one pending dirty line");
    if (rel.fence_err) fail("release with one pending dirty line completed with an error");
    $display("release %0d cycles after the miss: READ at %0d, release accepted %0d, moment %0d, answered %0d (%0d cycles from acceptance, %0d from the moment)",
             gap, line_read_at(line), rel.accepted_at, moment, rel.done_at, rel.latency(),
             release_from(rel, moment));
    if (rel.accepted_at == line_read_at(line) + 1) exact = 1'b1;
    if (rel.latency() > worst) worst = rel.latency();
    if (release_from(rel, moment) > worst_moment) worst_moment = release_from(rel, moment);
    wait_answer(miss, 1000, "load of the pending dirty line");
    expect_l2(line, value, "release with one pending dirty line");
  end
  if (!exact) fail("no round had its release accepted in the cycle after the READ");
  inform("release_occ1_pending1_from_moment", worst_moment);
  measure_release("release_occ1_pending1", worst, 2 * 1 + 72);
endtask

// The FIFO at 64 with its eight oldest lines pending on fills in flight
task release_full_pending_fills();
  spw_req miss = new(SPW_OP_LOAD);
  spw_req rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  longint moment;
  int occupancy;
  carve(4);
  l2.set_latency(60, 60, 60, 60);
  dirty_lines(SPW_FIFO / 2, 32'h7fc0, 0, 1, SPW_LANES);
  for (int lane = 0; lane < 8; lane++) miss.set_lane(lane, cache_addr(32'h7fc0, lane, 8));
  send(miss);
  do_req(fifo_filler(32'h7fc1, SPW_FIFO / 2));
  fifo_occupancy(occupancy);
  send(rel);
  release_moment(rel, moment);
  wait_answer(rel, 1000, "release with eight pending dirty lines");
  if (rel.fence_err) fail("release with eight pending dirty lines completed with an error");
  if (miss.first_beat_at != 0 && miss.first_beat_at <= rel.accepted_at)
    fail("a fill of a pending dirty line was answered before the release was accepted");
  $display("release with eight pending dirty lines: FIFO %0d, accepted %0d, moment %0d, answered %0d",
           occupancy, rel.accepted_at, moment, rel.done_at);
  inform($sformatf("release_occ%0d_pending8_from_moment", occupancy), release_from(rel, moment));
  measure_release($sformatf("release_occ%0d_pending8", occupancy), rel.latency(),
                  2 * occupancy + 72);
  drain();
endtask

// C-14: the claim of a pending line once its fill has passed T

// H is dirty in word 0 and `ahead` older lines are in the FIFO before it.
// A load of word 1 misses on H, and a second load of word 1 and a store to
// word 0 park on its MSHR, then a load of another line and a release. The
// fill goes `offset` cycles after the release is accepted, so over the
// rounds the claim of H lands before and after the fill.
task claim_after_fill_round(int ahead, int offset, int round);
  int set = 20 + round;
  bit [SPW_ADDR_W-1:0] h = cache_addr(32'h8100 + round, set);
  bit [SPW_ADDR_W-1:0] c = cache_addr(32'h8140 + round, set + 100);
  bit [31:0] base = 32'h14a0_0000 + 32'(round << 8);
  string what = $sformatf("claim after the fill round %0d (%0d lines ahead, fill %0d cycles after the release)",
                          round, ahead, offset);
  spw_req first_load = load_words(h + 4, 1);
  spw_req second_load = load_words(h + 4, 1);
  spw_req store = store_words(h, 1, base + 2);
  spw_req other = load_words(c, 1);
  spw_req rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);

  device_release();
  wait_epoch_quiet();
  l2.tile_write(1, h + 4, base + 32'h40);
  for (int n = 0; n < ahead; n++) do_req(store_words(cache_addr(32'h8180 + round, set + 40 + n), 1, base + 32'h80));
  do_req(store_words(h, 1, base + 1));
  hold_fill(h);
  send(first_load);
  while (line_read_at(h) == 0) cycles(1);
  send(second_load);
  send(store);
  send(other);
  send(rel);
  wait_accepted(rel);
  cycles(offset);
  free_fill(h);

  wait_answer(first_load, 2000, what);
  wait_answer(second_load, 2000, what);
  wait_answer(store, 2000, what);
  wait_answer(other, 2000, what);
  wait_answer(rel, 2000, {what, ", release"});
  if (rel.fence_err) fail({what, ": release completed with an error"});
  expect_l2(h, base + 2, what);
  expect_word(first_load, 0, base + 32'h40, what);
  expect_word(second_load, 0, base + 32'h40, what);
  drain();
endtask

task model_c14_claim_after_fill();
  int round = 0;
  carve(2);
  l2.set_latency(20, 20, 60, 60);
  for (int ahead = 0; ahead <= 6; ahead += 2)
    for (int offset = 0; offset <= 3; offset += 3) claim_after_fill_round(ahead, offset, round++);
endtask

// C-15: the sequence of DR-25 with the release
task model_c15_claim_unsent_read();
  carve(2);
  l2.set_latency(20, 20, 60, 60);
  for (int round = 4; round < 6; round++) unsent_read_claim_round(1'b0, round);
endtask

// release moment tracked beside a test that must let fills go meanwhile
longint tracked_moment = -1;

task track_release(spw_req rel);
  longint moment;
  release_moment(rel, moment);
  tracked_moment = moment;
endtask

// C-16: a claim while a load of an older epoch waits to re-request the line

// Variant 0: H dirty in word 0, a load of word 1 misses with its fill held,
// an acquire, a load of word 1 parks on the MSHR in epoch 1, an acquire, a
// release, and the fill 20 cycles after the release is accepted. Variant 1
// has a held miss on X first and H clean, and a store to H parks after the
// first acquire; the fill of H goes before that of X. Variant 2 puts H
// oldest of 63 lines and ends with a store that waits for FIFO room instead
// of the release. Variant 3 parks a store to word 2 behind the epoch-1 load.
// The line must be read twice before it is written back.
task rerequest_claim_round(int variant, int round);
  int set = 150 + round;
  bit [SPW_ADDR_W-1:0] h = cache_addr(32'h8200 + round, set);
  bit [SPW_ADDR_W-1:0] x = cache_addr(32'h8240 + round, set + 30);
  bit [31:0] base = 32'h16a0_0000 + 32'(round << 8);
  string what = $sformatf("claim before a re-request, variant %0d, round %0d", variant, round);
  spw_req first_load = load_words(h + 4, 1);
  spw_req second_load = load_words(h + 4, 1);
  spw_req x_load = load_words(x, 1);
  spw_req store = store_words(h, 1, base);
  spw_req behind = store_words(h + 8, 1, base + 3);
  spw_req acq1 = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE);
  spw_req acq2 = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE);
  spw_req last;
  int first;
  int occupancy;
  int read_index;
  int reread_index;
  int write_index;

  device_release();
  wait_epoch_quiet();
  l2.tile_write(1, h + 4, base + 32'h40);
  if (variant != 1) do_req(store);
  if (variant == 2) dirty_lines(SPW_FIFO - 2, 32'h8280 + round, 0);
  fifo_occupancy(occupancy);
  first = l2.log.size();

  hold_fill(h);
  if (variant == 1) begin
    hold_fill(x);
    send(x_load);
  end
  send(first_load);
  while (line_read_at(h) == 0 || (variant == 1 && line_read_at(x) == 0)) cycles(1);
  send(acq1);
  if (variant == 1) send(store);
  send(second_load);
  if (variant == 3) send(behind);
  send(acq2);
  if (variant == 2) last = store_words(cache_addr(32'h82c0 + round, 250), 1, base + 32'h50);
  else last = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  send(last);
  if (variant == 0) begin
    tracked_moment = -1;
    fork
      track_release(last);
    join_none
  end
  if (variant != 2) wait_accepted(last);
  cycles(20);
  free_fill(h);
  if (variant == 1) begin
    cycles(10);
    free_fill(x);
  end

  wait_answer(first_load, 2000, {what, ", first load"});
  wait_answer(second_load, 2000, {what, ", epoch-1 load"});
  wait_answer(store, 2000, {what, ", store"});
  if (variant == 1) wait_answer(x_load, 2000, {what, ", load of X"});
  if (variant == 3) wait_answer(behind, 2000, {what, ", store behind"});
  wait_answer(acq1, 2000, {what, ", first acquire"});
  wait_answer(acq2, 2000, {what, ", second acquire"});
  wait_answer(last, 3000, {what, ", last request"});
  if (variant != 2 && last.fence_err) fail({what, ": release completed with an error"});

  // READ H, the epoch-1 READ H, then WRITE H
  read_index = log_first(SPW_L2_READ, h, first);
  reread_index = read_index < 0 ? -1 : log_first(SPW_L2_READ, h, read_index + 1);
  write_index = log_first(SPW_L2_WRITE, h, first);
  if (reread_index < 0) fail({what, ": the epoch-1 load never re-requested the line"});
  if (write_index < 0) fail({what, ": the line was never written back"});
  if (write_index < reread_index)
    fail($sformatf("%s: WRITE of the line accepted at %0d, before its epoch-1 READ at %0d", what,
                   l2.log[write_index].accepted_at, l2.log[reread_index].accepted_at));
  expect_word(first_load, 0, base + 32'h40, what);
  device_release();
  expect_l2(h, base, what);
  if (variant == 3) expect_l2(h + 8, base + 3, what);
  if (variant == 0) begin
    while (tracked_moment < 0) cycles(1);
    $display("%s: FIFO %0d, release accepted %0d, moment %0d, answered %0d", what, occupancy,
             last.accepted_at, tracked_moment, last.done_at);
    inform($sformatf("release_rerequest_occ%0d_r%0d_from_moment", occupancy, round),
           release_from(last, tracked_moment));
    measure_release($sformatf("release_rerequest_occ%0d_r%0d", occupancy, round), last.latency(),
                    2 * occupancy + 72);
  end
  drain();
endtask

task model_c16_claim_rerequest();
  int round = 0;
  carve(2);
  l2.set_latency(20, 20, 60, 60);
  for (int variant = 0; variant < 4; variant++)
    for (int n = 0; n < 2; n++) rerequest_claim_round(variant, round++);
endtask

// release with evictions held in the write-back buffer

// One way. Load A misses in epoch 0 with its fill held, an acquire, load B
// misses in epoch 1 and its READ waits for A, and a second acquire. Three
// loads of epoch 2 then evict dirty lines whose WRITEs wait for B's READ,
// and a 32-lane store fills the FIFO, which claims its oldest line into the
// last buffer entry. A device release follows, and A's fill goes 100 cycles
// later.
task release_held_evictions();
  bit [SPW_ADDR_W-1:0] x = cache_addr(32'h8400, 200);
  bit [SPW_ADDR_W-1:0] y = cache_addr(32'h8440, 210);
  spw_req a = load_words(x, 1);
  spw_req b = load_words(y, 1);
  spw_req evicting = new(SPW_OP_LOAD);
  spw_req rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  longint moment;
  int occupancy;

  carve(1);
  l2.set_latency(60, 60, 60, 60);
  dirty_lines(SPW_FIFO / 2 + 3, 32'h8480, 100, 1, SPW_LANES);
  for (int lane = 0; lane < 3; lane++) evicting.set_lane(lane, cache_addr(32'h84c0, 100 + lane, 4));

  hold_fill(x);
  send(a);
  while (line_read_at(x) == 0) cycles(1);
  send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  send(b);
  send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  send(evicting);
  cycles(20);
  fifo_occupancy(occupancy);
  if (occupancy != SPW_FIFO / 2) fail($sformatf("FIFO occupancy %0d after three evictions", occupancy));
  do_req(fifo_filler(32'h8500, 140));
  cycles(10);
  fifo_occupancy(occupancy);
  send(rel);
  fork
    begin
      cycles(100);
      free_fill(x);
    end
  join_none
  release_moment(rel, moment);
  wait_answer(rel, 2000, "release with held evictions");
  if (rel.fence_err) fail("release with held evictions completed with an error");
  $display("release with held evictions: FIFO %0d, accepted %0d, READ of B at %0d, moment %0d, answered %0d",
           occupancy, rel.accepted_at, line_read_at(y), moment, rel.done_at);
  inform($sformatf("release_held_evictions_occ%0d_from_moment", occupancy), release_from(rel, moment));
  inform($sformatf("release_held_evictions_occ%0d_from_epoch1_read", occupancy),
         release_from(rel, line_read_at(y)));
  measure_release($sformatf("release_held_evictions_occ%0d", occupancy), rel.latency(),
                  2 * occupancy + 72);
  drain();
endtask

// the load after a wide acquire behind full bank write queues

// One way. Store P has `groups` lanes in word 0 of lines in even sets, each
// evicting a dirty line that the round before left, so bank 0 of the even
// half gains an entry per group. With `staged` set, fill F of a line whose word 0 has one dirty byte
// is let go `offset` cycles from P's offer. A device acquire and a load of
// the dirty word in bank 0 follow P.
task queue_acquire_round(int groups, bit staged, int offset, int round, inout int worst);
  string what = $sformatf("acquire behind full write queues, %0d groups%s, offset %0d, round %0d",
                          groups, staged ? " and a fill" : "", offset, round);
  bit [SPW_ADDR_W-1:0] f = cache_addr(32'h8600 + round, 60);
  spw_req p = new(SPW_OP_STORE);
  spw_req f_load = load_words(f, 1);
  spw_req acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE);
  spw_req hit = load_words(dirty_probe(), 1);

  wait_epoch_quiet();
  for (int lane = 0; lane < groups; lane++)
    p.set_lane(lane, cache_addr(32'h8541 + round, 2 * (10 + lane)), 32'h8540_0000 + 32'(round << 8) + 32'(lane));
  if (staged) begin
    do_req(store_words(f, 1, 32'h0000_00f1 + 32'(round << 8), 4, 4'b0001));
    hold_fill(f);
    send(f_load);
    while (line_read_at(f) == 0) cycles(1);
    cycles(5);
  end
  if (staged && offset < 0) begin
    free_fill(f);
    cycles(-offset);
  end
  send(p);
  send(acq);
  send(hit);
  if (staged && offset >= 0) begin
    cycles(offset);
    free_fill(f);
  end
  wait_answer(hit, 2000, what);
  wait_answer(acq, 2000, what);
  wait_answer(p, 2000, what);
  if (staged) wait_answer(f_load, 2000, what);
  expect_word(hit, 0, 32'h0be0_0000, what);
  $display("%s: P accepted %0d answered %0d, acquire accepted %0d, load passed T in cycle %0d", what,
           p.accepted_at, p.done_at, acq.accepted_at, t_pass_after(acq, hit));
  if (t_pass_after(acq, hit) > worst) worst = t_pass_after(acq, hit);
  drain();
endtask

task acquire_full_write_queue();
  int worst_fill = 0;
  int worst_groups = 0;
  int round = 0;
  spw_req victims = new(SPW_OP_STORE);
  carve(1);
  set_fill_latency(20);
  do_req(store_words(dirty_probe(), 1, 32'h0be0_0000));
  for (int lane = 0; lane < 8; lane++) victims.set_lane(lane, cache_addr(32'h8540, 2 * (10 + lane)), 32'h8540_0000);
  do_req(victims);

  // each round's P leaves its lines dirty for the next
  for (int groups = 3; groups <= 4; groups++)
    for (int offset = -6; offset <= 4; offset++) queue_acquire_round(groups, 1'b1, offset, round++, worst_fill);
  for (int groups = 4; groups <= 8; groups++) queue_acquire_round(groups, 1'b0, 0, round++, worst_groups);
  measure("acquire_issue_full_queue_fill_staged", worst_fill, 3);
  measure("acquire_issue_full_queue_groups", worst_groups, 3);
  device_release();
endtask

// a tile acquire while a claim and two staged fills wait

// The FIFO is at 32 with the dirty word newest, and two misses are held. A
// 32-lane store fills the FIFO, which makes the engine claim its oldest
// line, the two fills are let go `offset` cycles from the store's offer, and
// a tile acquire and a load of the dirty word follow the store.
task tile_acquire_claim_round(int offset, int round, inout int worst);
  string what = $sformatf("tile acquire with a claim and staged fills, offset %0d", offset);
  spw_req acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_TILE);
  spw_req hit = load_words(dirty_probe(), 1);
  spw_req filler = fifo_filler(32'h8700 + round, 64);
  device_release();
  dirty_lines(SPW_FIFO / 2 - 1, 32'h8680 + round, 0, 1, SPW_LANES);
  do_req(store_words(dirty_probe(), 1, 32'h0be0_0000));
  expect_occupancy(SPW_FIFO / 2, what);
  hold_misses(2, 120 + 2 * round);
  send(filler);
  send(acq);
  send(hit);
  cycles(offset);
  free_held();
  wait_answer(hit, 2000, what);
  wait_answer(acq, 2000, what);
  wait_answer(filler, 2000, what);
  expect_word(hit, 0, 32'h0be0_0000, what);
  $display("%s: store accepted %0d, acquire accepted %0d, load passed T in cycle %0d", what,
           filler.accepted_at, acq.accepted_at, t_pass_after(acq, hit));
  if (t_pass_after(acq, hit) > worst) worst = t_pass_after(acq, hit);
endtask

task tile_acquire_claim_staged();
  int worst = 0;
  carve(2);
  set_fill_latency(20);
  for (int offset = 0; offset <= 10; offset++) tile_acquire_claim_round(offset, offset, worst);
  measure("tile_acquire_issue_claim_fills_staged", worst, 3);
  device_release();
endtask

// the load after a wide acquire, write queue filled by evictions and a fill

// One way. Store P has `groups` lanes in bank `bank` of lines in sets of one
// parity, each evicting the dirty line that an earlier round left there.
// Fill F of a line with one dirty byte in that bank is held past its READ
// latency and let go `offset` cycles after P is queued (before it when
// negative). A device acquire, queued with P or `delay` cycles after P's
// last group can have issued, and a dirty-word load of the same bank follow.
// With `parked` set a second load of F parks behind the first, so its replay
// reads the bank some cycles after the fill.
task queue_fill_round(int groups, int bank, bit odd, int offset, int delay, bit parked, int round,
                      inout int worst, inout int late);
  string what = $sformatf("acquire behind a filled write queue, %0d groups, bank %0d of the %s half, offset %0d, delay %0d%s",
                          groups, bank, odd ? "odd" : "even", offset, delay,
                          parked ? ", parked load" : "");
  bit [SPW_ADDR_W-1:0] f = cache_addr(32'h8a00 + round, 64 + odd, 4 * bank);
  spw_req p = new(SPW_OP_STORE);
  spw_req f_load = load_words(f, 1);
  spw_req f_second = load_words(f + 4, 1);
  spw_req acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE);
  spw_req hit = load_words(cache_addr(32'h8900, 230 + odd, 4 * bank + 3), 1);
  int issue;

  wait_epoch_quiet();
  l2_drain();
  for (int lane = 0; lane < groups; lane++)
    p.set_lane(lane, cache_addr(32'h8800 + round, 2 * (10 + lane) + odd, 4 * bank),
               32'h8800_0000 + 32'(round << 8) + 32'(lane));
  do_req(store_words(f, 1, 32'h0000_00f1 + 32'(round << 8), 4, 4'b0001));
  hold_fill(f);
  send(f_load);
  if (parked) send(f_second);
  while (line_read_at(f) == 0) cycles(1);
  cycles(40);

  if (offset < 0) begin
    free_fill(f);
    cycles(-offset);
  end
  send(p);
  if (delay > 0) begin
    wait_accepted(p);
    cycles(groups + delay);
  end
  send(acq);
  send(hit);
  if (offset >= 0) begin
    cycles(offset);
    free_fill(f);
  end
  wait_answer(hit, 2000, what);
  wait_answer(acq, 2000, what);
  wait_answer(p, 2000, what);
  wait_answer(f_load, 2000, what);
  if (parked) wait_answer(f_second, 2000, what);
  expect_word(hit, 0, 32'h8900_0000 + 32'(bank), what);
  issue = t_pass_after(acq, hit);
  $display("%s: acquire accepted %0d cycles after P, fill passed T in cycle %0d%s, load passed T in cycle %0d",
           what, acq.accepted_at - p.accepted_at, t_pass_after(acq, f_load),
           parked ? $sformatf(", replay in cycle %0d", t_pass_after(acq, f_second)) : "", issue);
  if (issue > worst) worst = issue;
  if (issue > 3) late++;
  drain();
endtask

task acquire_queue_fill_sweep();
  int worst = 0;
  int late = 0;
  int rounds = 0;
  carve(1);
  set_fill_latency(20);
  for (int odd = 0; odd < 2; odd++)
    for (int bank = 0; bank < 8; bank += 5) begin
      spw_req victims = new(SPW_OP_STORE);
      do_req(store_words(cache_addr(32'h8900, 230 + odd, 4 * bank + 3), 1, 32'h8900_0000 + 32'(bank)));
      for (int lane = 0; lane < 8; lane++)
        victims.set_lane(lane, cache_addr(32'h87ff, 2 * (10 + lane) + odd, 4 * bank), 32'h87ff_0000);
      do_req(victims);

      for (int groups = 2; groups <= 5; groups++)
        for (int offset = -8; offset <= 8; offset++)
          queue_fill_round(groups, bank, odd[0], offset, 0, 1'b0, rounds++, worst, late);
      for (int delay = 1; delay <= 2; delay++)
        for (int offset = -4; offset <= 8; offset++)
          queue_fill_round(3, bank, odd[0], offset, delay, 1'b0, rounds++, worst, late);
    end

  // a replay instead of the fill in the idle cycle, even half, bank 0
  for (int groups = 2; groups <= 5; groups++)
    for (int offset = -10; offset <= 4; offset++)
      queue_fill_round(groups, 0, 1'b0, offset, 0, 1'b1, rounds++, worst, late);
  $display("acquire behind a filled write queue: %0d of %0d rounds put the load in T after cycle 3",
           late, rounds);
  measure("acquire_issue_queue_fill", worst, 3);
  device_release();
endtask

// release behind write-back buffer lines held under rule 3, both halves dirty

// words 0 and 16 of `count` lines from `first_set`, so each line sends two WRITEs
function void add_halves(spw_req r, int tag, int first_set, int count, int value, ref int lane);
  for (int n = 0; n < count; n++) begin
    r.set_lane(lane++, cache_addr(tag, first_set + n, 0), 32'(value + 2 * n));
    r.set_lane(lane++, cache_addr(tag, first_set + n, 16), 32'(value + 2 * n + 1));
  end
endfunction

task dirty_halves(int tag, int first_set, int count);
  for (int first = 0; first < count; first += 16) begin
    spw_req s = new(SPW_OP_STORE);
    int lane = 0;
    add_halves(s, tag, first_set + first, count - first < 16 ? count - first : 16,
               int'(32'hb0b0_0000) + (tag << 8) + first, lane);
    do_req(s);
  end
endtask

// One way. `evictions` victims and `older` other lines are dirty in both
// halves. Load A misses in epoch 0 with its fill held, an acquire, load B
// misses on `loads` lines in epoch 1 and its READs wait for A, and a second
// acquire. Store Q then writes both halves of `newer` new lines and, last, of
// a new line in each victim's set, so the victims' WRITEs wait in the
// write-back buffer for B's READs. With `filler` set, a 32-lane store of
// word 0 of fresh lines follows and fills the FIFO. A device release follows,
// and A's fill goes 100 cycles after it is accepted. With `plain` set there
// is no load A and no acquire, and B is sent right ahead of the release.
// With `acks_first` the L2 model answers a ready WRITE_ACK ahead of any other
// response.
task held_halves_round(int evictions, int older, int newer, bit filler, int loads, bit plain,
                       bit acks_first, int round, inout int excess, inout int excess_one_load);
  string what = plain ? $sformatf("release behind misses, %0d lines, %0d loads sent with it", older, loads)
      : $sformatf("release behind held lines, %0d evictions, %0d + %0d lines%s, %0d epoch-1 loads",
                  evictions, older, newer, filler ? " and a filler" : "", loads);
  string suffix = acks_first ? "_acks_first" : "";
  int tag = 32'h9000 + 4 * round;
  bit [SPW_ADDR_W-1:0] x = cache_addr(tag + 3, 200);
  spw_req a = load_words(x, 1);
  spw_req b = load_words(cache_addr(tag + 3, 210), loads, 1 << 7);
  spw_req q = new(SPW_OP_STORE);
  spw_req rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  longint moment;
  int first;
  int occupancy;
  int over;
  int writes = 0;
  longint last_write = 0;
  longint last_read = 0;
  int lane = 0;

  device_release();
  wait_epoch_quiet();
  l2_drain();
  if (evictions != 0) dirty_halves(tag, 0, evictions);
  if (older != 0) dirty_halves(tag, 10, older);
  add_halves(q, tag + 1, 50, newer, int'(32'hc0c0_0080) + (round << 8), lane);
  add_halves(q, tag + 1, 0, evictions, int'(32'hc0c0_0000) + (round << 8), lane);

  if (!plain) begin
    hold_fill(x);
    send(a);
    while (line_read_at(x) == 0) cycles(1);
    send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
    send(b);
    send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  end
  if (lane != 0) begin
    send(q);
    wait_answer(q, 2000, what);
  end
  if (filler) begin
    spw_req fill_up = fifo_filler(tag + 2, 70);
    send(fill_up);
    wait_answer(fill_up, 2000, what);
  end
  cycles(10);
  fifo_occupancy(occupancy);
  first = l2.log.size();
  l2.acks_first = acks_first;
  if (plain) send(b);
  send(rel);
  if (!plain)
    fork
      begin
        wait_accepted(rel);
        cycles(100);
        free_fill(x);
      end
    join_none
  release_moment(rel, moment);
  wait_answer(rel, 2000, what);
  if (rel.fence_err) fail({what, ": release completed with an error"});
  for (int i = first; i < l2.log.size(); i++) begin
    if (l2.log[i].kind == SPW_L2_READ && line_of(l2.log[i].addr) != line_of(x))
      last_read = l2.log[i].accepted_at;
    if (l2.log[i].kind == SPW_L2_WRITE && l2.log[i].accepted_at >= moment &&
        l2.log[i].accepted_at <= rel.done_at) begin
      writes++;
      last_write = l2.log[i].accepted_at;
    end
  end
  $display("%s%s: FIFO %0d, accepted %0d, last READ of B at %0d, moment %0d, %0d WRITEs after it, last at +%0d, answered %0d: %0d cycles from acceptance, %0d from the moment",
           what, acks_first ? ", WRITE_ACKs first" : "", occupancy, rel.accepted_at, last_read, moment, writes, last_write - moment,
           rel.done_at, rel.latency(), release_from(rel, moment));
  over = rel.latency() - (2 * occupancy + 72);
  if (over > excess) excess = over;
  if (loads == 1 && over > excess_one_load) excess_one_load = over;
  l2.acks_first = 1'b0;
  measure_release(plain ? $sformatf("release_misses_halves_occ%0d_both%0d_loads%0d%s", occupancy, older, loads, suffix)
                  : $sformatf("release_held_halves_e%0d_occ%0d_loads%0d%s", evictions, occupancy, loads, suffix),
                  rel.latency(), 2 * occupancy + 72);
  if (!plain) wait_answer(a, 2000, what);
  wait_answer(b, 2000, what);
  drain();
endtask

task release_held_halves_sweep();
  int excess = -1000;
  int excess_one_load = -1000;
  int round = 0;
  carve(1);
  l2.set_latency(60, 60, 60, 60);
  for (int acks_first = 0; acks_first < 2; acks_first++)
    for (int loads = 1; loads <= 16; loads = loads == 1 ? 4 : 2 * loads) begin
      for (int evictions = 0; evictions <= 4; evictions += 4) begin
        held_halves_round(evictions, 0, 0, 1'b0, loads, 1'b0, acks_first[0], round++, excess,
                          excess_one_load);
        held_halves_round(evictions, 12, 0, 1'b0, loads, 1'b0, acks_first[0], round++, excess,
                          excess_one_load);
        held_halves_round(evictions, 32 - evictions, 0, 1'b0, loads, 1'b0, acks_first[0], round++,
                          excess, excess_one_load);
      end
      held_halves_round(4, 28, 12, 1'b0, loads, 1'b0, acks_first[0], round++, excess, excess_one_load);
      held_halves_round(3, 29, 0, 1'b1, loads, 1'b0, acks_first[0], round++, excess, excess_one_load);
    end
  $display("release behind held lines: largest excess over 2 x occupancy + 72 is %0d cycles, %0d with one epoch-1 load",
           excess, excess_one_load);
  device_release();
endtask

// The same drain with misses sent just ahead of the release and nothing held
// under rule 3. Their READ_DATA comes back among the WRITE_ACKs.
task release_misses_halves_sweep();
  int excess = -1000;
  int unused = 0;
  int round = 80;
  carve(1);
  l2.set_latency(60, 60, 60, 60);
  for (int acks_first = 0; acks_first < 2; acks_first++)
    for (int loads = 4; loads <= 32; loads *= 2) begin
      held_halves_round(0, 12, 0, 1'b0, loads, 1'b1, acks_first[0], round++, excess, unused);
      held_halves_round(0, 32, 0, 1'b0, loads, 1'b1, acks_first[0], round++, excess, unused);
      held_halves_round(0, 0, 0, 1'b1, loads, 1'b1, acks_first[0], round++, excess, unused);
      held_halves_round(0, 32, 0, 1'b1, loads, 1'b1, acks_first[0], round++, excess, unused);
    end
  $display("release behind misses: largest excess over 2 x occupancy + 72 is %0d cycles", excess);
  device_release();
endtask

// release behind a stream of fills and load replays

// `dirty` lines are in the FIFO, and 16 lines have their fills held, each
// with `groups` load groups parked on its MSHR (four fill the park pool).
// Every READ is sent before the release, so only the dirty lines hold it.
// The fills go `offset` cycles after the release is accepted. With four
// groups a line, the 64 fill and replay ops take the tag slot about once a
// cycle, and the rounds place that stream over the last WRITE_ACK. L2
// answers WRITE_ACKs first, so the read data does not delay them.
task replay_stream_round(int dirty, int groups, int offset, int round, inout int worst);
  int tag = 32'h9800 + 4 * round;
  string what = $sformatf("release behind a fill and replay stream round %0d (%0d dirty, %0d groups a line, fills %0d cycles after acceptance)",
                          round, dirty, groups, offset);
  spw_req loads[$];
  spw_req rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  longint start;
  int occupancy;
  bit sent;

  device_release();
  wait_epoch_quiet();
  l2_drain();
  fill_dirty(dirty, tag);
  for (int k = 0; k < groups; k++) begin
    spw_req r = new(SPW_OP_LOAD);
    for (int lane = 0; lane < 16; lane++) r.set_lane(lane, cache_addr(tag + 1, 100 + lane, 3 + 5 * k));
    loads.push_back(r);
  end
  for (int lane = 0; lane < 16; lane++) hold_fill(cache_addr(tag + 1, 100 + lane));
  foreach (loads[k]) send(loads[k]);
  foreach (loads[k]) wait_accepted(loads[k]);
  do begin
    sent = 1'b1;
    for (int lane = 0; lane < 16; lane++)
      if (line_read_at(cache_addr(tag + 1, 100 + lane)) == 0) sent = 1'b0;
    cycles(1);
  end while (!sent);
  cycles(10);
  fifo_occupancy(occupancy);
  l2.acks_first = 1'b1;
  send(rel);
  fork
    begin
      wait_accepted(rel);
      cycles(offset);
      for (int lane = 0; lane < 16; lane++) free_fill(cache_addr(tag + 1, 100 + lane));
    end
  join_none
  release_moment(rel, start);
  wait_answer(rel, 2000, what);
  if (rel.fence_err) fail({what, ": release completed with an error"});
  foreach (loads[k]) wait_answer(loads[k], 2000, what);
  $display("%s: FIFO %0d, accepted %0d, answered %0d: %0d cycles (%0d from the moment), first load beat at +%0d",
           what, occupancy, rel.accepted_at, rel.done_at, rel.latency(), release_from(rel, start),
           loads[0].first_beat_at - rel.accepted_at);
  if (rel.latency() - (2 * occupancy + 72) > worst) worst = rel.latency() - (2 * occupancy + 72);
  measure_release($sformatf("release_replay_stream_occ%0d_groups%0d_offset%0d", occupancy, groups, offset),
                  rel.latency(), 2 * occupancy + 72);
  l2.acks_first = 1'b0;
  drain();
endtask

task release_replay_stream();
  int worst = -1000;
  int round = 0;
  carve(2);
  l2.set_latency(60, 60, 60, 60);
  for (int groups = 1; groups <= 4; groups += 3)
    for (int offset = 20; offset <= 70; offset += 10)
      replay_stream_round(1, groups, offset, round++, worst);
  for (int offset = 100; offset <= 160; offset += 30)
    replay_stream_round(SPW_FIFO, 4, offset, round++, worst);
  $display("release behind a fill and replay stream: largest excess over 2 x occupancy + 72 is %0d cycles",
           worst);
  device_release();
endtask
