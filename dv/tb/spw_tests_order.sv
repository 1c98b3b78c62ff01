// helpers

// words 0, 1, 16 and 17, so that both halves of the line are dirty
function spw_req store_halves(bit [SPW_ADDR_W-1:0] line, bit [31:0] value);
  spw_req r = new(SPW_OP_STORE);
  r.set_lane(0, line, value);
  r.set_lane(1, line + 4, value + 1);
  r.set_lane(2, line + 64, value + 2);
  r.set_lane(3, line + 68, value + 3);
  return r;
endfunction

// a bounded wait that names the hang instead of leaving it to the watchdog
task wait_answer(spw_req r, int limit, string what);
  longint start = env.cycle;
  while (!r.done) begin
    if (env.cycle > start + limit) begin
      $display("open requests:%s", sb.open_summary());
      fail($sformatf("%s: request id %0d accepted at %0d still open at cycle %0d", what, r.id,
                     r.accepted_at, env.cycle));
    end
    @(negedge vif.clk);
  end
endtask

// 32 lanes on 32 fresh lines; accepted with exactly 32 FIFO slots free, it
// fills the FIFO and starts the early write-back of the oldest line
function spw_req fifo_filler(int tag, int first_set);
  spw_req r = new(SPW_OP_STORE);
  for (int lane = 0; lane < SPW_LANES; lane++)
    r.set_lane(lane, cache_addr(tag, first_set + lane), 32'hf111_0000 + 32'(lane));
  return r;
endfunction

// every WRITE to the line logged since `from` was accepted before its first READ
task expect_writes_first(bit [SPW_ADDR_W-1:0] address, int from, int min_writes, string what);
  int read_index = log_first(SPW_L2_READ, address, from);
  int count = 0;
  if (read_index < 0) fail($sformatf("%s: no READ of %h", what, address));
  for (int i = from; i < l2.log.size(); i++)
    if (l2.log[i].kind == SPW_L2_WRITE && line_of(l2.log[i].addr) == line_of(address)) begin
      count++;
      if (i > read_index)
        fail($sformatf("%s: WRITE %h accepted at %0d, after READ %h at %0d", what, l2.log[i].addr,
                       l2.log[i].accepted_at, address, l2.log[read_index].accepted_at));
    end
  if (count < min_writes)
    fail($sformatf("%s: %0d WRITEs of %h before its READ, expected %0d", what, count, address,
                   min_writes));
endtask

// The WRITEs of one word since `from`, in acceptance order, carry `first`
// and then `last`, never `first` after `last`, and end with `last`.
task expect_word_writes(bit [SPW_ADDR_W-1:0] address, bit [31:0] first, bit [31:0] last, int from,
                        string what);
  int offset = int'(address[5:0]);
  bit [31:0] previous;
  bit seen_last = 1'b0;
  int count = 0;
  for (int i = from; i < l2.log.size(); i++) begin
    spw_l2_op op = l2.log[i];
    bit [31:0] word;
    if (op.kind != SPW_L2_WRITE || op.block(0) != longint'(address >> 6)) continue;
    if (op.mask[offset+:4] == 4'h0) continue;
    if (op.mask[offset+:4] != 4'hf)
      fail($sformatf("%s: WRITE at %0d carries bytes %b of word %h", what, op.accepted_at,
                     op.mask[offset+:4], address));
    word = op.data[8*offset+:32];
    count++;
    if (word == last) seen_last = 1'b1;
    else if (word != first)
      fail($sformatf("%s: WRITE at %0d carries %h to %h, stored values %h then %h", what,
                     op.accepted_at, word, address, first, last));
    else if (seen_last)
      fail($sformatf("%s: WRITE at %0d carries the old %h to %h after the new %h", what,
                     op.accepted_at, word, address, last));
    previous = word;
  end
  if (!seen_last || previous != last)
    fail($sformatf("%s: %0d WRITEs of %h, the new value %h %s", what, count, address, last,
                   seen_last ? "was overwritten" : "was never written"));
  expect_l2(address, last, what);
endtask

function int log_first_atomic(bit [SPW_ADDR_W-1:0] address, int from);
  for (int i = from; i < l2.log.size(); i++)
    if (l2.log[i].kind == SPW_L2_ATOMIC && l2.log[i].addr == address) return i;
  return -1;
endfunction

// DR-16: a load misses on X while WRITE X waits at the L2 port, then an acquire

// X is written by write-validate in both halves and is captured either by
// the early write-back of a full FIFO or by the eviction of a store to its
// set. Loads of other lines are offered first, so that their READs fill the
// port slices and the second WRITE of X is still in the write-back buffer
// when E advances.
task dr16_case(bit evict, int fillers, int delay, int round, bit acquire = 1'b1);
  int set = 170 + round;
  bit [SPW_ADDR_W-1:0] x = cache_addr(32'h6000 + round, set);
  bit [SPW_ADDR_W-1:0] w = cache_addr(32'h6040 + round, set);
  bit [SPW_ADDR_W-1:0] y = cache_addr(32'h6080 + round, set);
  bit [31:0] mine = 32'h16d0_0000 + 32'(round << 8);
  bit [31:0] fresh = 32'h16f0_0000 + 32'(round);
  string what = $sformatf("%s%s round %0d (%0d fillers, %0d cycles)", evict ? "DR-16 eviction" :
                          "DR-16 claim", acquire ? "" : " without acquire", round, fillers, delay);
  spw_req p;
  spw_req later;
  int start;

  // X dirty and the oldest FIFO entry, or the PLRU victim of its set
  device_release();
  do_req(store_halves(x, mine));
  if (evict) do_req(load_words(w, 1));
  else dirty_lines(SPW_STORE_ADMIT - 1, 32'h6100 + round, 0);

  // WRITE X captured behind held READs
  start = l2.log.size();
  l2.hold_requests = 1'b1;
  for (int n = 0; n < fillers; n++) send(load_words(cache_addr(32'h6200 + round, 100 + n), 1));
  cycles(fillers + 8);
  if (evict) begin
    do_req(store_words(y, 1, mine + 32'h80));
  end else begin
    do_req(fifo_filler(32'h6140 + round, 32));
    cycles(10);
    expect_occupancy(SPW_FIFO - 1, {what, ": early write-back of X"});
  end
  cycles(10);

  // P misses on X in epoch e, then E advances
  p = new(SPW_OP_LOAD);
  p.set_lane(0, x);
  p.set_lane(1, x + 64);
  p.set_lane(2, x + 20);
  send(p);
  wait_accepted(p);
  cycles(10);
  if (acquire) begin
    l2.tile_write(1, x + 20, fresh);
    device_acquire();
    later = load_words(x + 20, 1);
    send(later);
  end
  cycles(delay);
  if (p.done) fail({what, ": P answered while the L2 request channel was held"});

  l2.hold_requests = 1'b0;
  wait_answer(p, 3000, what);
  if (acquire) wait_answer(later, 3000, what);
  drain();
  expect_word(p, 0, mine, what);
  expect_word(p, 1, mine + 2, what);
  if (acquire) expect_word(later, 0, fresh, {what, ", load after the acquire"});
  expect_writes_first(x, start, 2, what);
  $display("%s: P answered %0d cycles after acceptance, READ X at log %0d", what, p.latency(),
           log_first(SPW_L2_READ, x, start));
endtask

task dr16_claim_acquire();
  int round = 0;
  carve(2);
  l2.set_latency(10, 20, 60, 60);
  for (int fillers = 0; fillers <= 4; fillers += 2)
    for (int delay = 0; delay <= 30; delay += 30) begin
      dr16_case(1'b0, fillers, delay, round);
      round++;
    end
  device_release();
endtask

task dr16_evict_acquire();
  int round = 0;
  carve(2);
  l2.set_latency(10, 20, 60, 60);
  for (int fillers = 0; fillers <= 4; fillers += 2)
    for (int delay = 0; delay <= 30; delay += 30) begin
      dr16_case(1'b1, fillers, delay, 8 + round);
      round++;
    end
  device_release();
endtask

// the DR-16 cases with no acquire, so that P and WRITE X share the epoch
// that reset leaves in E; rule 3 must never hold WRITE X behind P
task write_hold_same_epoch();
  int round = 0;
  carve(2);
  l2.set_latency(10, 20, 60, 60);
  for (int evict = 0; evict <= 1; evict++)
    for (int fillers = 0; fillers <= 4; fillers += 4) begin
      dr16_case(evict[0], fillers, 30, 16 + round, 1'b0);
      round++;
    end
  device_release();
endtask

// a write-back entry of epoch e held while E wraps onto e

// X is evicted dirty by a store to its one-way set while the L2 request
// channel is held, and R0 misses on X in the same epoch. Eight acquires
// bring E back to e, which marks the entry and R0 old. R1 then needs a new
// READ of X, and R2 misses on another line.
task old_epoch_wrap_wb();
  int round = 0;
  carve(1);
  l2.set_latency(10, 20, 60, 60);
  for (int fillers = 0; fillers <= 3; fillers += 3)
    for (int delay = 0; delay <= 40; delay += 40) begin
      int set = 180 + round;
      bit [SPW_ADDR_W-1:0] x = cache_addr(32'h6400 + round, set);
      bit [SPW_ADDR_W-1:0] y = cache_addr(32'h6440 + round, set);
      bit [SPW_ADDR_W-1:0] z = cache_addr(32'h6480 + round, set - 60);
      bit [31:0] mine = 32'h0e00_0000 + 32'(round << 8);
      bit [31:0] fresh = 32'h0ef0_0000 + 32'(round);
      string what = $sformatf("wrap round %0d (%0d fillers, %0d cycles)", round, fillers, delay);
      spw_req r0 = new(SPW_OP_LOAD);
      spw_req r1 = new(SPW_OP_LOAD);
      spw_req r2;
      spw_req acq;
      int start;
      int x_read;
      int z_read;

      device_release();
      wait_epoch_quiet();
      $display("%s: starts at cycle %0d", what, env.cycle);
      do_req(store_halves(x, mine));

      start = l2.log.size();
      l2.hold_requests = 1'b1;
      for (int n = 0; n < fillers; n++) send(load_words(cache_addr(32'h64c0 + round, 100 + n), 1));
      cycles(fillers + 8);
      do_req(store_words(y, 1, mine + 32'h80));
      r0.set_lane(0, x);
      r0.set_lane(1, x + 64);
      send(r0);
      wait_accepted(r0);
      cycles(10);

      // E wraps onto the epoch of the entry and of R0
      l2.tile_write(1, x + 20, fresh);
      for (int n = 0; n < SPW_EPOCHS; n++) begin
        acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE);
        send(acq);
      end
      r1.set_lane(0, x + 4);
      r1.set_lane(1, x + 20);
      r2 = load_words(z, 1);
      send(r1);
      send(r2);
      wait_answer(acq, 2000, {what, ", eighth acquire"});
      cycles(delay);
      if (r0.done) fail({what, ": R0 answered while the L2 request channel was held"});

      l2.hold_requests = 1'b0;
      wait_answer(r0, 5000, {what, ", R0"});
      wait_answer(r1, 5000, {what, ", R1"});
      wait_answer(r2, 5000, {what, ", R2"});
      drain();
      expect_word(r0, 0, mine, what);
      expect_word(r0, 1, mine + 2, what);
      expect_word(r1, 0, mine + 1, what);
      expect_word(r1, 1, fresh, {what, ", R1 after the acquires"});

      // rule 2 for X, rule 3 for the READ of R2
      expect_writes_first(x, start, 2, what);
      x_read = log_first(SPW_L2_READ, x, start);
      z_read = log_first(SPW_L2_READ, z, start);
      if (z_read < 0) fail($sformatf("%s: no READ of %h", what, z));
      if (l2.log[z_read].accepted_at <= l2.log[x_read].answered_at)
        fail($sformatf("%s: READ of R2 accepted at %0d, R0's READ of X answered at %0d", what,
                       l2.log[z_read].accepted_at, l2.log[x_read].answered_at));
      if (reads_of(x) < 2) fail($sformatf("%s: %0d READs of X, R1 needs its own", what, reads_of(x)));
      round++;
    end
  device_release();
endtask

// R2-5: a far atomic behind a flag load parked on a full set

// The flag load parks on a set whose one way is pending, an acquire follows,
// then a device-scope add of 0 to the data word. Another tile writes data
// and then flag. In the first four rounds it does so while the flag load is
// still parked. In the last four, L2 takes 120 cycles for the flag READ and
// 4 for an ATOMIC to the data line, and the writes land after the flag READ
// is accepted, so an ATOMIC sent before the flag is answered would be
// performed first.
task far_atomic_parked_load();
  carve(1);
  l2.set_latency(10, 10, 60, 60);
  for (int round = 0; round < 8; round++) begin
    bit reorder = round >= 4;
    int delay = (round % 4) * 10;
    int set = 40 + round;
    bit [SPW_ADDR_W-1:0] pend = cache_addr(32'h6600 + round, set);
    bit [SPW_ADDR_W-1:0] flag = cache_addr(32'h6640 + round, set);
    bit [SPW_ADDR_W-1:0] data = cache_addr(32'h6680 + round, set + 100, 3);
    bit [31:0] flag_new = 32'hf1a9_0000 + 32'(round);
    bit [31:0] data_new = 32'hda7a_0000 + 32'(round);
    string what = $sformatf("far atomic round %0d", round);
    spw_req r1;
    spw_req a;
    int start = l2.log.size();
    int flag_read;
    int atomic;
    bit seen;

    if (round % 2 == 1) do_req(load_words(data, 1));
    hold_fill(pend);
    send(load_words(pend, 1));
    wait_read(pend, start, 100, seen);
    if (!seen) fail({what, ": no READ of the pending line"});
    r1 = load_words(flag, 1);
    send(r1);
    send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
    a = amo_new(SPW_AMO_ADD, SPW_SCOPE_DEVICE);
    amo_lane(a, 0, data, 32'h0);
    send(a);
    wait_accepted(a);

    if (reorder) begin
      l2.line_read_lat[line_of(flag)] = 120;
      l2.line_atomic_lat[line_of(data)] = 4;
      cycles(20);
      free_fill(pend);
      wait_read(flag, start, 400, seen);
      if (!seen) fail({what, ": the flag load never sent its READ"});
      cycles(10 + delay);
      l2.tile_write(1, data, data_new);
      l2.tile_write(1, flag, flag_new);
    end else begin
      cycles(20 + delay);
      if (log_first(SPW_L2_READ, flag, start) >= 0) fail({what, ": the flag load did not park"});
      l2.tile_write(1, data, data_new);
      l2.tile_write(1, flag, flag_new);
      cycles(10);
      free_fill(pend);
    end
    wait_answer(r1, 2000, {what, ", flag load"});
    wait_answer(a, 2000, {what, ", atomic"});
    drain();

    flag_read = log_first(SPW_L2_READ, flag, start);
    atomic = log_first_atomic(data, start);
    if (flag_read < 0) fail({what, ": no READ of the flag line"});
    if (atomic < 0) fail({what, ": no ATOMIC reached L2"});
    if (l2.log[atomic].accepted_at <= l2.log[flag_read].answered_at)
      fail($sformatf("%s: ATOMIC accepted at %0d, the flag READ answered at %0d", what,
                     l2.log[atomic].accepted_at, l2.log[flag_read].answered_at));
    if (r1.data[0] == flag_new && a.data[0] != data_new)
      fail($sformatf("%s: flag new, atomic returned the old data %h", what, a.data[0]));
    $display("%s: flag %h data %h, flag READ answered %0d, ATOMIC accepted %0d", what, r1.data[0],
             a.data[0], l2.log[flag_read].answered_at, l2.log[atomic].accepted_at);
    l2.line_read_lat.delete(line_of(flag));
    l2.line_atomic_lat.delete(line_of(data));
  end
endtask

// a store re-dirties a line whose claim has passed T and whose WRITE is unacknowledged

// During a release: M is claimed by the early write-back of a full FIFO
// with WRITE M held at the port, a load misses on M and a store to M parks
// on its MSHR, and a device release follows. READ M goes once WRITE M is
// accepted. L2 performs WRITEs at once but acknowledges them `ack_delay`
// cycles later, so the fill of M and the replay of the parked store come
// before WRITE M is acknowledged, and the release claims M a second time.
task draining_release_case(int ack_delay, int round);
  bit [SPW_ADDR_W-1:0] m = cache_addr(32'h6e00 + round, 201 + round);
  bit [31:0] old_value = 32'h0dd0_0000 + 32'(round << 8);
  bit [31:0] new_value = 32'h0ee0_0000 + 32'(round << 8);
  string what = $sformatf("store to a draining line, release round %0d", round);
  spw_req ld;
  spw_req st;
  spw_req rel;
  int start;
  int first_write;
  int read_index;

  l2.set_latency(10, 10, 10, 10);
  l2.write_ack_delay = ack_delay;
  device_release();
  do_req(store_words(m, 4, old_value));
  dirty_lines(SPW_STORE_ADMIT - 1, 32'h6e40 + round, 0);
  start = l2.log.size();
  l2.hold_writes = 1'b1;
  do_req(fifo_filler(32'h6e80 + round, 32));
  cycles(10);

  ld = load_words(m, 3, 8);
  send(ld);
  st = store_words(m, 2, new_value);
  st.set_lane(2, m + 16, new_value + 4);
  send(st);
  rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  send(rel);
  cycles(30);
  if (rel.done) fail({what, ": release completed while WRITE M was held"});
  l2.hold_writes = 1'b0;
  wait_answer(rel, 3000, what);
  drain();
  l2.write_ack_delay = 0;
  if (rel.fence_err) fail({what, ": release completed with an error"});

  expect_word(ld, 0, old_value, what);
  expect_word(ld, 1, old_value + 2, what);
  first_write = log_first(SPW_L2_WRITE, m, start);
  read_index = log_first(SPW_L2_READ, m, start);
  if (first_write < 0 || read_index < first_write)
    fail($sformatf("%s: first WRITE M at log %0d, READ M at log %0d", what, first_write, read_index));
  if (l2.log[first_write].answered_at <= l2.log[read_index].answered_at)
    fail($sformatf("%s: case not reached, WRITE M acknowledged at %0d before the fill of M at %0d",
                   what, l2.log[first_write].answered_at, l2.log[read_index].answered_at));
  expect_word_writes(m, old_value, new_value, start, what);
  expect_word_writes(m + 4, old_value + 1, new_value + 1, start, what);
  expect_word_writes(m + 8, old_value + 2, old_value + 2, start, what);
  expect_word_writes(m + 12, old_value + 3, old_value + 3, start, what);
  expect_word_writes(m + 16, new_value + 4, new_value + 4, start, what);
  $display("%s: fill of M %0d, WRITE M acknowledged %0d, release answered %0d", what,
           l2.log[read_index].answered_at, l2.log[first_write].answered_at, rel.done_at);
endtask

// During the early write-back: X is the oldest line when the FIFO fills, and
// a store to X is offered at once. It waits for 32 free slots while the
// engine claims 31 more lines, and lands on X while WRITE X is held or
// unacknowledged.
task draining_early_case(int write_lat, int hold, int round);
  bit [SPW_ADDR_W-1:0] x = cache_addr(32'h7000 + round, 205 + round);
  bit [31:0] old_value = 32'h0aa0_0000 + 32'(round << 8);
  bit [31:0] new_value = 32'h0bb0_0000 + 32'(round << 8);
  string what = $sformatf("store to a draining line, early write-back round %0d", round);
  spw_req st;
  int start;
  int first_write;

  l2.set_latency(10, 10, write_lat, write_lat);
  device_release();
  do_req(store_words(x, 4, old_value));
  dirty_lines(SPW_STORE_ADMIT - 1, 32'h7040 + round, 0);
  start = l2.log.size();
  if (hold != 0) l2.hold_writes = 1'b1;
  do_req(fifo_filler(32'h7080 + round, 32));
  st = store_words(x, 2, new_value);
  st.set_lane(2, x + 16, new_value + 4);
  send(st);
  if (hold != 0) begin
    cycles(hold);
    l2.hold_writes = 1'b0;
  end
  wait_answer(st, 2000, what);

  first_write = log_first(SPW_L2_WRITE, x, start);
  if (first_write < 0) fail({what, ": X was not written back before the store to it"});
  if (l2.log[first_write].answered_at != 0 && l2.log[first_write].answered_at <= st.done_at)
    fail($sformatf("%s: case not reached, WRITE X acknowledged at %0d before the store at %0d",
                   what, l2.log[first_write].answered_at, st.done_at));
  device_release();
  expect_word_writes(x, old_value, new_value, start, what);
  expect_word_writes(x + 4, old_value + 1, new_value + 1, start, what);
  expect_word_writes(x + 8, old_value + 2, old_value + 2, start, what);
  expect_word_writes(x + 12, old_value + 3, old_value + 3, start, what);
  expect_word_writes(x + 16, new_value + 4, new_value + 4, start, what);
  $display("%s: WRITE X accepted %0d, store answered %0d, WRITE X acknowledged %0d", what,
           l2.log[first_write].accepted_at, st.done_at, l2.log[first_write].answered_at);
endtask

task store_to_draining_line();
  carve(4);
  draining_release_case(100, 0);
  draining_release_case(300, 1);
  draining_early_case(150, 0, 0);
  draining_early_case(400, 0, 1);
  draining_early_case(150, 30, 2);
endtask

// a failed WRITE among several outstanding names its own block in ERR_ADDR

// The release writes back `count` blocks with WRITE_ACKs returned in
// acceptance order, and the ack of the middle one carries the error.
task err_addr_write();
  int counts[3] = '{3, 5, 8};
  carve(2);
  l2.write_acks_in_order = 1'b1;
  l2.set_latency(10, 10, 100, 100);
  foreach (counts[round]) begin
    int middle = counts[round] / 2;
    spw_req st = new(SPW_OP_STORE);
    spw_req rel;
    int first;
    int seen = 0;
    int open = 0;
    bit [SPW_ADDR_W-1:0] failed = '0;
    bit [31:0] low;
    bit [31:0] high;
    string what = $sformatf("WRITE error %0d of %0d", middle + 1, counts[round]);

    device_release();
    clear_errors();
    for (int n = 0; n < counts[round]; n++)
      st.set_lane(n, cache_addr(32'h6c00 + round, 20 + n, (n % 2) * 16), 32'h6c00_0000 + 32'(n));
    do_req(st);
    first = l2.log.size();
    l2.fail_write_at = l2.writes + middle;
    rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
    send(rel);
    wait_answer(rel, 2000, what);
    l2.fail_write_at = -1;

    for (int i = first; i < l2.log.size(); i++)
      if (l2.log[i].kind == SPW_L2_WRITE) begin
        if (seen == middle) failed = l2.log[i].addr;
        seen++;
      end
    if (seen != counts[round]) fail($sformatf("%s: %0d WRITEs from the release", what, seen));
    for (int i = first; i < l2.log.size(); i++)
      if (l2.log[i].kind == SPW_L2_WRITE && l2.log[i].addr == failed) begin
        foreach (l2.log[k])
          if (k >= first && l2.log[k].kind == SPW_L2_WRITE &&
              l2.log[k].accepted_at <= l2.log[i].answered_at &&
              l2.log[k].answered_at >= l2.log[i].answered_at)
            open++;
      end
    if (open < 2) fail($sformatf("%s: only %0d WRITEs outstanding at the failed ack", what, open));
    if (!rel.fence_err) fail({what, ": release completed without rsp_fence_err"});
    reg_expect(REG_ERR_STATUS, 32'hff, 32'h20, what);
    reg_read(REG_ERR_ADDR_LO, low);
    reg_read(REG_ERR_ADDR_HI, high);
    if (({high[7:0], low} >> 6) != (failed >> 6))
      fail($sformatf("%s: ERR_ADDR %h, the failed WRITE was to block %h (%0d outstanding)", what,
                     {high[7:0], low}, failed, open));
    $display("%s: ERR_ADDR %h, failed block %h, %0d WRITEs outstanding at its ack", what,
             {high[7:0], low}, failed, open);
    clear_errors();
  end
  device_release();
endtask
