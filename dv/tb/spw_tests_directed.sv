// helpers

task read_status(output int occupancy, output int epoch, output int floor_epoch,
                 output bit sweeping);
  bit [31:0] status;
  reg_read(REG_STATUS, status);
  occupancy = status[22:16];
  epoch = status[10:8];
  floor_epoch = status[14:12];
  sweeping = status[15];
endtask

task expect_occupancy(int expected, string what);
  int occupancy;
  int epoch;
  int floor_epoch;
  bit sweeping;
  read_status(occupancy, epoch, floor_epoch, sweeping);
  if (occupancy != expected)
    fail($sformatf("%s: FIFO occupancy %0d, expected %0d", what, occupancy, expected));
endtask

// no sweep running and the epoch back on the floor
task wait_epoch_quiet();
  int occupancy;
  int epoch;
  int floor_epoch;
  bit sweeping;
  int polls = 0;
  do begin
    read_status(occupancy, epoch, floor_epoch, sweeping);
    if (++polls > 3000) fail($sformatf("epoch %0d never settled on floor %0d", epoch, floor_epoch));
  end while (sweeping || epoch != floor_epoch);
endtask

// word 0 of `count` lines in sets first_set, first_set + step, ...; a chunk of
// at most 31 lines keeps each store inside the 32-slot admission
task dirty_lines(int count, int tag, int first_set, int step = 1, int chunk = 31);
  for (int first = 0; first < count; first += chunk) begin
    spw_req s = new(SPW_OP_STORE);
    for (int lane = 0; lane < chunk && first + lane < count; lane++)
      s.set_lane(lane, cache_addr(tag, first_set + (first + lane) * step), $urandom);
    send(s);
  end
  drain();
endtask

function void hold_fill(bit [SPW_ADDR_W-1:0] address);
  l2.hold_line[line_of(address)] = 1'b1;
endfunction

function void free_fill(bit [SPW_ADDR_W-1:0] address);
  l2.hold_line.delete(line_of(address));
endfunction

// first L2 request of a kind to the line of `address` accepted at log index
// `from` or later, -1 if none
function int log_first(bit [SPW_L2_TYPE_W-1:0] kind, bit [SPW_ADDR_W-1:0] address, int from);
  for (int i = from; i < l2.log.size(); i++)
    if (l2.log[i].kind == kind && line_of(l2.log[i].addr) == line_of(address)) return i;
  return -1;
endfunction

task device_release();
  spw_req rel;
  release_fence(SPW_SCOPE_DEVICE, rel);
  if (rel.fence_err) fail("device release completed with an error");
endtask

task device_acquire();
  do_req(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
endtask

task expect_word(spw_req r, int lane, bit [31:0] expected, string what);
  if (!r.done) wait_done(r);
  if (r.data[lane] != expected)
    fail($sformatf("%s: lane %0d of %h returned %h, expected %h", what, lane, r.addr[lane],
                   r.data[lane], expected));
endtask

task expect_l2(bit [SPW_ADDR_W-1:0] address, bit [31:0] expected, string what);
  bit [31:0] word = l2.tile_read(address);
  if (word != expected)
    fail($sformatf("%s: L2 holds %h at %h, expected %h", what, word, address, expected));
endtask

// wait for a READ of the line to be accepted; gives up after `limit` cycles
task wait_read(bit [SPW_ADDR_W-1:0] address, int from, int limit, output bit seen);
  longint start = env.cycle;
  seen = 1'b0;
  while (env.cycle < start + limit) begin
    if (log_first(SPW_L2_READ, address, from) >= 0) begin
      seen = 1'b1;
      return;
    end
    cycles(1);
  end
endtask

// DR-1: full FIFO whose oldest line is pending

// The FIFO is brought to 63 (the store to H then waits for admission) or to
// 32 (the store to H is admitted and parks). The release goes in after the
// store to H or after the store to the clean lines. In the last six variants
// a load of another line X, whose fill is held, goes ahead of the acquire, so
// rule 3 keeps H's READ unsent and every claim of H is refused meanwhile.
task dr1_pending_oldest();
  carve(4);
  l2.set_latency(20, 40, 60, 60);
  for (int variant = 0; variant < 12; variant++) begin
    bit full = variant % 2 == 0;
    int release_at = (variant % 6) / 2;
    bit hold_read = variant >= 6;
    bit [SPW_ADDR_W-1:0] h = cache_addr(32'h3100 + variant, 200);
    bit [31:0] fresh = 32'h0d1f_0000 + 32'(variant);
    bit [31:0] first = 32'h5100_0000 + 32'(variant);
    bit [31:0] second = 32'h5200_0000 + 32'(variant);
    int others = full ? SPW_FIFO - 2 : SPW_STORE_ADMIT - 1;
    spw_req ld;
    spw_req st_h;
    spw_req st_c;
    spw_req rel;
    spw_req last;
    spw_req lx;
    bit [SPW_ADDR_W-1:0] x = cache_addr(32'h3180 + variant, 201);

    // H clean at the old epoch, its word 0 the oldest dirty entry
    device_release();
    do_req(load_words(h, 32));
    do_req(store_words(h, 1, first));
    dirty_lines(others, 32'h3200 + variant, 0);
    expect_occupancy(others + 1, "DR-1 setup");
    l2.tile_write(1, h + 36, fresh);
    if (hold_read) begin
      hold_fill(x);
      lx = load_words(x, 1);
      send(lx);
    end
    device_acquire();

    // H pending with its fill held
    hold_fill(h);
    ld = load_words(h + 36, 1);
    send(ld);
    st_h = store_words(h, 1, second);
    send(st_h);
    if (release_at == 1) begin
      rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
      send(rel);
    end
    if (full) st_c = store_words(cache_addr(32'h3300 + variant, 100), 1, 32'hc1ea_0000);
    else begin
      st_c = new(SPW_OP_STORE);
      for (int lane = 0; lane < 32; lane++)
        st_c.set_lane(lane, cache_addr(32'h3300 + variant, 100 + lane), 32'hc1ea_0000 + lane);
    end
    send(st_c);
    if (release_at == 2) begin
      rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
      send(rel);
    end
    cycles(200);
    if (ld.done) fail($sformatf("DR-1 variant %0d: load of H answered while its fill was held", variant));
    if (hold_read) free_fill(x);
    free_fill(h);
    drain();
    $display("DR-1 variant %0d: FIFO %0d, release %0d, store to H accepted at %0d, clean store at %0d",
             variant, others + 1, release_at, st_h.accepted_at, st_c.accepted_at);
    expect_word(ld, 0, fresh, "DR-1 stale clean byte of H");
    if (rel != null && rel.fence_err) fail("DR-1: release completed with an error");
    last = load_words(h, 2);
    do_req(last);
    expect_word(last, 0, second, "DR-1 parked store to H");
    device_release();
    expect_l2(h, second, "DR-1 after the release");
    expect_l2(cache_addr(32'h3300 + variant, 100), 32'hc1ea_0000, "DR-1 clean line store");
  end
endtask

// DR-6: one-bank store with the FIFO full when it is offered

task dr6_one_bank_store_full_fifo();
  carve(4);
  l2.set_latency(30, 30, 60, 60);
  for (int round = 0; round < 2; round++) begin
    spw_req s = new(SPW_OP_STORE);
    int occupancy;
    int epoch;
    int floor_epoch;
    bit sweeping;

    // word 8 of even sets is bank 2
    device_release();
    for (int lane = 0; lane < 32; lane++)
      s.set_lane(lane, cache_addr(32'h3400 + 4 * round + lane % 4, (lane / 4) * 2, 8), $urandom);
    if (round == 1) begin
      spw_req warm = new(SPW_OP_LOAD);
      for (int lane = 0; lane < 32; lane++) warm.set_lane(lane, s.addr[lane]);
      do_req(warm);
    end
    dirty_lines(SPW_FIFO, 32'h3480 + round, 129, 2, 32);
    read_status(occupancy, epoch, floor_epoch, sweeping);
    if (occupancy < SPW_FIFO - 1) fail($sformatf("DR-6: FIFO at %0d, not full", occupancy));
    do_req(s);
    $display("DR-6 round %0d: FIFO at %0d, store offered %0d, accepted %0d, first beat %0d, done %0d",
             round, occupancy, s.offered_at, s.accepted_at, s.first_beat_at, s.done_at);
    measure(round == 0 ? "one_bank_store_full_fifo_absent" : "one_bank_store_full_fifo_clean",
            s.latency(), 36);
  end
  device_release();
endtask

// DR-11: one-bank hits while fills of earlier misses arrive

task dr11_one_bank_fills();
  spw_req warm = new(SPW_OP_LOAD);
  int worst = 0;
  carve(4);
  for (int lane = 0; lane < 32; lane++)
    warm.set_lane(lane, cache_addr(32'h3500 + lane % 4, 16 + (lane / 4) * 2, 8));
  do_req(warm);
  for (int base = 0; base < 12; base++) begin
    spw_req r = new(SPW_OP_LOAD);
    int fills_inside = 0;
    for (int i = 0; i < 6; i++) begin
      bit [SPW_ADDR_W-1:0] miss = cache_addr(32'h3540 + base, 33 + 2 * i);
      l2.line_read_lat[line_of(miss)] = 4 + base + 4 * i;
      send(load_words(miss, 1));
    end
    for (int lane = 0; lane < 32; lane++) r.set_lane(lane, warm.addr[lane]);
    send(r);
    wait_done(r);
    foreach (l2.log[i])
      if (l2.log[i].kind == SPW_L2_READ && l2.log[i].answered_at > r.accepted_at &&
          l2.log[i].answered_at < r.done_at)
        fills_inside++;
    if (r.latency() > worst) worst = r.latency();
    $display("DR-11 base %0d: one-bank load %0d cycles, %0d fills answered inside it", base,
             r.latency(), fills_inside);
    drain();
  end
  measure("one_bank_load_fills_arriving", worst, 36);
endtask

// DR-8: eviction then reload of one line, request channel back-pressured

task dr8_evict_reload();
  int holds[6] = '{0, 4, 10, 20, 40, -1};
  int evicted = 0;
  carve(2);
  l2.set_latency(10, 30, 60, 60);
  foreach (holds[round]) begin
    int set = 60 + round;
    bit [SPW_ADDR_W-1:0] d = cache_addr(32'h3600 + round, set);
    bit [SPW_ADDR_W-1:0] x = cache_addr(32'h3640 + round, set);
    bit [SPW_ADDR_W-1:0] f = cache_addr(32'h3680 + round, set);
    spw_req r;
    int start;
    int write_index;
    int read_index;

    // D dirty and least recently used, so F evicts it
    do_req(store_words(d, 4, 32'hd800_0000 + 32'(round << 8)));
    do_req(load_words(x, 1));
    start = l2.log.size();
    if (holds[round] < 0) l2.ready_pct = 20;
    else l2.hold_requests = 1'b1;
    send(load_words(f, 1));
    r = load_words(d, 4);
    send(r);
    if (holds[round] > 0) cycles(holds[round]);
    l2.hold_requests = 1'b0;
    drain();
    l2.ready_pct = 100;
    for (int lane = 0; lane < 4; lane++)
      expect_word(r, lane, 32'hd800_0000 + 32'(round << 8) + 32'(lane), "DR-8 reload");
    write_index = log_first(SPW_L2_WRITE, d, start);
    read_index = log_first(SPW_L2_READ, d, start);
    if (write_index >= 0) begin
      evicted++;
      if (read_index >= 0 && read_index < write_index)
        fail($sformatf("DR-8 round %0d: READ of D accepted before its WRITE", round));
    end
    $display("DR-8 round %0d: WRITE D at log %0d, READ D at log %0d", round, write_index,
             read_index);
  end
  if (evicted == 0) fail("DR-8: D was never evicted, the reload was not exercised");
  device_release();
endtask

// DR-10 and C-9: a claim of H meets a miss on H

// H is the (position+1)-th oldest FIFO entry with a dirty word 0 and a stale
// clean word 9, and the load of both words meets a claim of H raised by:
// trigger 0, a 32-lane store that fills the FIFO, the load `gap` cycles
// behind it; trigger 1, a store offered `gap` cycles after the load with the
// FIFO at 63, so early claims run while it waits for admission; trigger 2, a
// device release `gap` cycles after the load, draining the FIFO.
task claim_meets_miss(int trigger, int position, int gap, int round);
  bit [SPW_ADDR_W-1:0] h = cache_addr(32'h3700 + round, 210);
  bit [31:0] mine = 32'h7a00_0000 + 32'(round);
  bit [31:0] fresh = 32'h7b00_0000 + 32'(round);
  int tag = 32'h3800 + round;
  spw_req ld;
  spw_req st;
  spw_req rel;
  spw_req check;

  device_release();
  do_req(load_words(h, 32));
  dirty_lines(position, tag + 32'h80, 220);
  do_req(store_words(h, 1, mine));
  case (trigger)
    0: dirty_lines(SPW_STORE_ADMIT - 1 - position, tag, 0);
    1: begin
      dirty_lines(SPW_STORE_ADMIT - 1 - position, tag, 0);
      dirty_lines(SPW_STORE_ADMIT - 1, tag, 40);
    end
    default: dirty_lines(10, tag, 0);
  endcase
  l2.tile_write(1, h + 36, fresh);
  device_acquire();
  ld = new(SPW_OP_LOAD);
  ld.set_lane(0, h + 36);
  ld.set_lane(1, h);
  st = new(SPW_OP_STORE);
  case (trigger)
    0: begin
      for (int lane = 0; lane < 32; lane++)
        st.set_lane(lane, cache_addr(tag + 32'h40, 100 + lane), 32'h7c00_0000 + lane);
      send(st);
      wait_accepted(st);
      cycles(gap);
      send(ld);
    end
    1: begin
      st.set_lane(0, cache_addr(tag + 32'h40, 100), 32'h7c00_0000);
      send(ld);
      wait_accepted(ld);
      cycles(gap);
      send(st);
    end
    default: begin
      rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
      send(ld);
      wait_accepted(ld);
      cycles(gap);
      send(rel);
    end
  endcase
  drain();
  expect_word(ld, 0, fresh, $sformatf("claim/miss round %0d stale clean byte", round));
  expect_word(ld, 1, mine, $sformatf("claim/miss round %0d dirty byte", round));
  check = load_words(h, 1);
  do_req(check);
  expect_word(check, 0, mine, $sformatf("claim/miss round %0d reload of the dirty byte", round));
  device_release();
  expect_l2(h, mine, $sformatf("claim/miss round %0d after the release", round));
endtask

task dr10_claim_meets_miss();
  int round = 0;
  carve(4);
  l2.set_latency(20, 20, 60, 60);
  for (int gap = 0; gap < 8; gap++) begin
    claim_meets_miss(0, 0, gap, round);
    round++;
  end
  for (int position = 0; position < 3; position++)
    for (int gap = 0; gap < 4; gap++) begin
      claim_meets_miss(1, position, gap, round);
      round++;
    end
  for (int position = 0; position < 3; position++)
    for (int gap = 0; gap < 3; gap++) begin
      claim_meets_miss(2, position, gap, round);
      round++;
    end
endtask

task model_c9_claim_pending();
  carve(4);
  l2.set_latency(20, 20, 60, 60);
  claim_meets_miss(0, 0, 0, 0);
  claim_meets_miss(1, 0, 0, 1);
endtask

// C-1: WRITE D held in the write-back buffer while F fills

task model_c1_evict_reload();
  bit [SPW_ADDR_W-1:0] d = cache_addr(32'h3900, 70);
  bit [SPW_ADDR_W-1:0] f = cache_addr(32'h3901, 70);
  spw_req ld_f;
  spw_req ld_d;
  int start;
  int write_index;
  int read_index;
  bit read_sent;
  carve(1);
  l2.set_latency(10, 10, 60, 60);
  do_req(store_words(d, 1, 32'h1));
  start = l2.log.size();
  l2.hold_writes = 1'b1;
  ld_f = load_words(f, 1);
  send(ld_f);
  wait_read(f, start, 100, read_sent);
  if (!read_sent) begin
    // WRITE D is offered ahead of READ F and blocks the channel
    $display("C-1: WRITE D offered before READ F, releasing it");
    l2.hold_writes = 1'b0;
  end
  wait_done(ld_f);
  ld_d = load_words(d, 1);
  send(ld_d);
  wait_accepted(ld_d);
  cycles(60);
  if (l2.hold_writes && log_first(SPW_L2_READ, d, start) >= 0)
    fail("C-1: READ D sent while WRITE D was still unsent");
  l2.hold_writes = 1'b0;
  drain();
  expect_word(ld_d, 0, 32'h1, "C-1 reload of D");
  write_index = log_first(SPW_L2_WRITE, d, start);
  read_index = log_first(SPW_L2_READ, d, start);
  if (write_index < 0 || read_index < write_index)
    fail($sformatf("C-1: WRITE D at log %0d, READ D at log %0d", write_index, read_index));
endtask

// C-2: READ D of the new epoch waits for the parked flag load

task model_c2_acquire_read_order();
  int delays[3] = '{0, 8, 24};
  carve(1);
  l2.set_latency(10, 10, 60, 60);
  foreach (delays[round]) begin
    bit [SPW_ADDR_W-1:0] x = cache_addr(32'h3a00 + round, 80 + 2 * round);
    bit [SPW_ADDR_W-1:0] f = cache_addr(32'h3a40 + round, 80 + 2 * round);
    bit [SPW_ADDR_W-1:0] d = cache_addr(32'h3a80 + round, 81 + 2 * round);
    spw_req r_f;
    spw_req r_d;
    do_req(load_words(d, 1));
    hold_fill(x);
    send(load_words(x, 1));
    r_f = load_words(f, 1);
    send(r_f);
    send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
    r_d = load_words(d, 1);
    send(r_d);
    wait_accepted(r_d);
    cycles(delays[round]);

    // producer: data, release, flag
    l2.tile_write(1, d, 32'h1);
    l2.tile_write(1, f, 32'h1);
    cycles(20);
    free_fill(x);
    drain();
    $display("C-2 round %0d: flag %h data %h", round, r_f.data[0], r_d.data[0]);
    if (r_f.data[0] == 32'h1 && r_d.data[0] != 32'h1)
      fail($sformatf("C-2 round %0d: flag new, data %h old", round, r_d.data[0]));
  end
endtask

// C-3: WRITE D must leave before READ D even across an acquire

task model_c3_evict_reload_acquire();
  bit [SPW_ADDR_W-1:0] d = cache_addr(32'h3b00, 72);
  bit [SPW_ADDR_W-1:0] f = cache_addr(32'h3b01, 72);
  spw_req ld_f;
  spw_req ld_d;
  spw_req rel;
  int start;
  int write_index;
  int read_index;
  bit read_sent;
  carve(1);
  l2.set_latency(10, 10, 60, 60);
  do_req(store_words(d, 1, 32'h1));
  start = l2.log.size();
  l2.hold_writes = 1'b1;
  ld_f = load_words(f, 1);
  send(ld_f);
  wait_read(f, start, 100, read_sent);
  if (!read_sent) begin
    $display("C-3: WRITE D offered before READ F, releasing it");
    l2.hold_writes = 1'b0;
  end
  wait_done(ld_f);
  ld_d = load_words(d, 1);
  send(ld_d);
  send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  send(store_words(d, 1, 32'h2));
  rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  send(rel);
  cycles(60);
  l2.hold_writes = 1'b0;
  drain();
  expect_word(ld_d, 0, 32'h1, "C-3 reload of D");
  if (rel.fence_err) fail("C-3: release completed with an error");
  expect_l2(d, 32'h2, "C-3 after the release");
  write_index = log_first(SPW_L2_WRITE, d, start);
  read_index = log_first(SPW_L2_READ, d, start);
  if (write_index < 0 || read_index < write_index)
    fail($sformatf("C-3: WRITE D at log %0d, READ D at log %0d", write_index, read_index));
endtask

// C-4: a store after an acquire parks behind an older set-parked load

task model_c4_set_park_order();
  int delays[4] = '{-1, 0, 2, 5};
  carve(1);
  l2.set_latency(10, 10, 60, 60);
  foreach (delays[round]) begin
    bit [SPW_ADDR_W-1:0] d = cache_addr(32'h3c00 + round, 90 + round);
    bit [SPW_ADDR_W-1:0] f = cache_addr(32'h3c40 + round, 90 + round);
    spw_req ld_d;
    spw_req later;
    do_req(store_words(d, 1, 32'h1));
    hold_fill(f);
    send(load_words(f, 1));
    ld_d = load_words(d, 1);
    send(ld_d);
    send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
    cycles(20);
    if (delays[round] < 0) begin
      send(store_words(d, 1, 32'h2));
      cycles(10);
      free_fill(f);
    end else begin
      free_fill(f);
      while (log_first(SPW_L2_READ, f, 0) < 0 ||
             l2.log[log_first(SPW_L2_READ, f, 0)].answered_at == 0)
        cycles(1);
      cycles(delays[round]);
      send(store_words(d, 1, 32'h2));
    end
    later = load_words(d, 1);
    send(later);
    drain();
    expect_word(ld_d, 0, 32'h1, $sformatf("C-4 round %0d set-parked load", round));
    expect_word(later, 0, 32'h2, $sformatf("C-4 round %0d later load", round));
  end
endtask

// C-5: a parked store replays without a READ, a later-epoch load re-requests

task model_c5_parked_store_replay();
  bit [SPW_ADDR_W-1:0] h = cache_addr(32'h3d00, 100);
  spw_req first;
  spw_req second;
  carve(1);
  l2.set_latency(10, 10, 60, 60);
  hold_fill(h);
  first = load_words(h, 2);
  send(first);
  send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  send(store_words(h, 1, 32'h1));
  second = load_words(h, 2);
  send(second);
  cycles(60);
  if (first.done || second.done) fail("C-5: a load of H answered while its fill was held");
  if (reads_of(h) != 1) fail($sformatf("C-5: %0d READs of H before the fill", reads_of(h)));
  free_fill(h);
  wait_done(second);
  device_release();
  drain();
  expect_word(second, 0, 32'h1, "C-5 load after the parked store");
  if (reads_of(h) != 2)
    fail($sformatf("C-5: %0d READs of H, expected 2 (one for each epoch)", reads_of(h)));
  expect_l2(h, 32'h1, "C-5 after the release");
endtask

// C-6: the eighth acquire waits for the sweep, a wrapped epoch hits nothing

task model_c6_floor_sweep();
  bit [SPW_ADDR_W-1:0] d = cache_addr(32'h3e00, 105);
  bit [SPW_ADDR_W-1:0] f = cache_addr(32'h3e01, 105);
  spw_req acq;
  spw_req hit;
  spw_req r;
  carve(2);
  l2.set_latency(10, 10, 60, 60);
  do_req(store_words(dirty_probe(), 1, 32'h0be0_0000));
  wait_epoch_quiet();
  do_req(load_words(d, 1));
  do_req(load_words(f, 1));
  l2.tile_write(1, d, 32'hc6c6_0001);
  l2.tile_write(1, f, 32'hc6c6_0002);
  for (int n = 0; n < SPW_EPOCHS - 1; n++) send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE);
  send(acq);
  hit = load_words(dirty_probe(), 1);
  send(hit);
  r = load_words(d, 1);
  send(r);
  wait_done(r);
  wait_done(hit);
  measure("acquire_issue_floor_c6", issue_after(acq, hit), 260);
  expect_word(r, 0, 32'hc6c6_0001, "C-6 load after the wrap");
  if (reads_of(d) != 2) fail($sformatf("C-6: %0d READs of D, the wrapped load did not miss", reads_of(d)));
  r = load_words(f, 1);
  do_req(r);
  expect_word(r, 0, 32'hc6c6_0002, "C-6 second line after the wrap");
endtask

// C-7: a release waits for the WRITE_ACK, not for acceptance of the WRITE

task model_c7_release_waits_ack();
  int latencies[3] = '{60, 61, 150};
  carve(1);
  foreach (latencies[round]) begin
    bit [SPW_ADDR_W-1:0] d = cache_addr(32'h3f00 + round, 110);
    spw_req rel;
    int start = l2.log.size();
    int write_index;
    l2.set_latency(10, 10, latencies[round], latencies[round]);
    do_req(store_words(d, 1, 32'h1 + round));
    rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
    send(rel);
    wait_done(rel);
    expect_l2(d, 32'h1 + round, "C-7 at release completion");
    write_index = log_first(SPW_L2_WRITE, d, start);
    if (write_index < 0) fail("C-7: release sent no WRITE of D");
    if (l2.log[write_index].answered_at == 0 || rel.done_at < l2.log[write_index].answered_at)
      fail($sformatf("C-7: release answered at %0d, WRITE_ACK of D at %0d", rel.done_at,
                     l2.log[write_index].answered_at));
    $display("C-7 latency %0d: WRITE accepted %0d, acknowledged %0d, release answered %0d",
             latencies[round], l2.log[write_index].accepted_at, l2.log[write_index].answered_at,
             rel.done_at);
  end
endtask

// C-8: a parked store keeps its FIFO credit while a clean-line store waits

task model_c8_parked_store_credit();
  bit [SPW_ADDR_W-1:0] h = cache_addr(32'h4000, 115);
  spw_req ld;
  spw_req st_c;
  spw_req last;
  carve(4);
  l2.set_latency(10, 10, 60, 60);
  device_release();
  dirty_lines(SPW_STORE_ADMIT - 1, 32'h4010, 0);
  do_req(store_words(h, 1, 32'h1));
  expect_occupancy(SPW_STORE_ADMIT, "C-8 setup");
  hold_fill(h);
  ld = load_words(h + 4, 1);
  send(ld);
  send(store_words(h, 1, 32'h2));
  st_c = new(SPW_OP_STORE);
  for (int lane = 0; lane < 32; lane++) st_c.set_lane(lane, cache_addr(32'h4020, 120 + lane), lane);
  send(st_c);
  cycles(150);
  free_fill(h);
  drain();
  last = load_words(h, 1);
  do_req(last);
  expect_word(last, 0, 32'h2, "C-8 last load of H");
  device_release();
  expect_l2(h, 32'h2, "C-8 after the release");
endtask

// C-10: a fill merges under the dirty mask

task model_c10_fill_merge();
  bit [SPW_ADDR_W-1:0] h = cache_addr(32'h4100, 125);
  spw_req r;
  carve(1);
  for (int word = 0; word < 32; word++) l2.tile_write(1, h + SPW_ADDR_W'(4 * word), 32'h0);
  do_req(store_words(h, 1, 32'h1, 4, 4'b0001));
  r = load_words(h, 2);
  do_req(r);
  expect_word(r, 0, 32'h1, "C-10 own byte under the fill");
  expect_word(r, 1, 32'h0, "C-10 filled word");
  if (reads_of(h) != 1) fail($sformatf("C-10: %0d READs of H", reads_of(h)));
endtask

// C-11: a second miss on a pending line parks, no second READ

task model_c11_park_on_pending();
  bit [SPW_ADDR_W-1:0] h = cache_addr(32'h4200, 130);
  spw_req first;
  spw_req second;
  carve(1);
  l2.set_latency(10, 10, 60, 60);
  hold_fill(h);
  first = load_words(h, 1);
  second = load_words(h + 64, 4);
  send(first);
  send(second);
  cycles(60);
  if (first.done || second.done) fail("C-11: a load answered while the fill was held");
  if (reads_of(h) != 1) fail($sformatf("C-11: %0d READs of H while pending", reads_of(h)));
  free_fill(h);
  drain();
  if (reads_of(h) != 1) fail($sformatf("C-11: %0d READs of H", reads_of(h)));
endtask

// C-12: the release retries a pending line, the re-request still goes out

task model_c12_claim_retry_read();
  bit [SPW_ADDR_W-1:0] h = cache_addr(32'h4300, 135);
  spw_req second;
  spw_req rel;
  carve(1);
  l2.set_latency(10, 10, 60, 60);
  hold_fill(h);
  send(load_words(h + 4, 1));
  send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  send(store_words(h, 1, 32'h1));
  second = load_words(h, 2);
  send(second);
  rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  send(rel);
  cycles(120);
  if (rel.done) fail("C-12: release completed while H was pending with its store parked");
  free_fill(h);
  drain();
  if (rel.fence_err) fail("C-12: release completed with an error");
  expect_word(second, 0, 32'h1, "C-12 load after the parked store");
  expect_l2(h, 32'h1, "C-12 after the release");
  if (reads_of(h) != 2) fail($sformatf("C-12: %0d READs of H, expected 2", reads_of(h)));
endtask

// C-13: a set-parked load keeps its MSHR while later loads wait for one

task model_c13_set_park_mshr_credit();
  bit [SPW_ADDR_W-1:0] x = cache_addr(32'h4400, 140);
  bit [SPW_ADDR_W-1:0] f = cache_addr(32'h4401, 140);
  bit [SPW_ADDR_W-1:0] busy[$];
  spw_req ld_f;
  spw_req later[$];
  carve(1);
  l2.set_latency(10, 10, 60, 60);
  for (int n = 0; n < SPW_MSHRS - 2; n++) begin
    busy.push_back(cache_addr(32'h4410, 150 + n));
    hold_fill(busy[n]);
    send(load_words(busy[n], 1));
  end
  hold_fill(x);
  send(load_words(x, 1));
  ld_f = load_words(f, 1);
  send(ld_f);
  send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  for (int n = 0; n < 8; n++) begin
    spw_req r = load_words(cache_addr(32'h4420, 200 + n), 1);
    later.push_back(r);
    send(r);
  end
  cycles(60);
  free_fill(x);
  cycles(60);
  foreach (busy[n]) free_fill(busy[n]);
  drain();
  if (reads_of(f) != 1) fail($sformatf("C-13: %0d READs of F", reads_of(f)));
endtask

// epoch wraparound during a sweep with misses in flight and parked groups

// Eight acquires back to back put the eighth on the floor. In later rounds
// further acquires follow the first probe one at a time, each meeting the
// floor again while the next sweep is pending.
task epoch_wrap_sweep_load();
  bit [SPW_ADDR_W-1:0] warm[16];
  int worst = 0;
  carve(2);
  for (int i = 0; i < 16; i++) warm[i] = cache_addr(32'h4500, 10 + i);
  do_req(store_words(dirty_probe(), 1, 32'h0be0_0000));
  for (int round = 0; round < 3; round++) begin
    spw_req miss = new(SPW_OP_LOAD);
    spw_req acq;
    spw_req hit;
    spw_req r;
    spw_req parked[$];
    spw_req probes[$];
    spw_req fences[$];
    bit [31:0] base = 32'he000_0000 + 32'(round << 16);

    wait_epoch_quiet();
    l2.set_latency(150, 200, 60, 60);
    begin
      spw_req w = new(SPW_OP_LOAD);
      for (int i = 0; i < 16; i++) w.set_lane(i, warm[i]);
      do_req(w);
    end

    // misses in flight, loads parked on their MSHRs and on a full set
    for (int lane = 0; lane < 24; lane++) miss.set_lane(lane, cache_addr(32'h4600 + round, 40 + lane));
    send(miss);
    wait_accepted(miss);
    parked.push_back(load_words(cache_addr(32'h4600 + round, 41, 5), 1));
    parked.push_back(load_words(cache_addr(32'h4640 + round, 40), 1));
    parked.push_back(load_words(cache_addr(32'h4680 + round, 40), 1));
    parked.push_back(load_words(cache_addr(32'h4600 + round, 45, 9), 1));
    foreach (parked[i]) send(parked[i]);
    cycles(40);
    for (int i = 0; i < 16; i++) l2.tile_write(2, warm[i], base + 32'(i));

    for (int n = 0; n < SPW_EPOCHS - 1; n++) send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
    for (int n = 0; n <= round; n++) begin
      acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE);
      hit = load_words(dirty_probe(), 1);
      fences.push_back(acq);
      probes.push_back(hit);
      send(acq);
      send(hit);
    end
    r = new(SPW_OP_LOAD);
    for (int i = 0; i < 16; i++) r.set_lane(i, warm[i]);
    send(r);
    wait_done(r);
    foreach (probes[n]) begin
      int issue;
      longint start = fences[n].accepted_at;
      wait_done(probes[n]);

      // an acquire taken into the skid while the probe ahead still waits in
      // D is timed from that probe's issue cycle
      if (n > 0 && probes[n-1].done_at - 2 > start) start = probes[n-1].done_at - 2;
      issue = int'(probes[n].done_at - 2 - start);
      if (issue > worst) worst = issue;
      $display("epoch wrap round %0d: acquire at %0d, next load issued in cycle %0d (misses answered by %0d)",
               round, fences[n].accepted_at, issue, miss.done_at);
      expect_word(probes[n], 0, 32'h0be0_0000, "dirty probe");
    end
    for (int i = 0; i < 16; i++) expect_word(r, i, base + 32'(i), "load after the wrapped acquires");
    drain();
  end
  measure("acquire_issue_wrap_under_load", worst, 260);
endtask

// streaming misses, one whole line per request

task streaming_misses();
  int lines = 2048;
  int first;
  int last;
  longint window;
  carve(6);
  l2.set_latency(60, 60, 60, 60);
  l2.count_beats = 1'b1;
  for (int n = 0; n < lines; n++) send(load_words(cache_addr(32'h5000 + n / 256, n % 256), 32));
  drain();
  l2.count_beats = 1'b0;
  if (l2.beat_at.size() != 2 * lines)
    fail($sformatf("streaming: %0d READ_DATA beats for %0d lines", l2.beat_at.size(), lines));

  // steady state: the middle 80% of the beats
  first = l2.beat_at.size() / 10;
  last = l2.beat_at.size() - first;
  window = l2.beat_at[last] - l2.beat_at[first];
  $display("streaming: %0d beats from cycle %0d to %0d", last - first, l2.beat_at[first],
           l2.beat_at[last]);
  measure_min("streaming_l2_utilisation_pct", (100 * longint'(last - first)) / window, 90);
endtask

// victim choice of the bit-PLRU over four ways

// A to D take the four invalid ways in order, and the marking of D leaves
// only D marked. E then replaces A, the lowest unmarked way, so D still hits.
task plru_victim();
  bit [SPW_ADDR_W-1:0] line[5];
  carve(4);
  for (int i = 0; i < 5; i++) line[i] = cache_addr(32'h3a00 + i, 77);

  for (int i = 0; i < 4; i++) do_req(load_words(line[i], 1));
  do_req(load_words(line[3], 1));
  do_req(load_words(line[4], 1));
  do_req(load_words(line[3], 1));
  for (int i = 0; i < 5; i++)
    if (reads_of(line[i]) != 1)
      fail($sformatf("PLRU: %0d READs of line %0d (%h), expected 1", reads_of(line[i]), i,
                     line[i]));

  // A was the victim
  do_req(load_words(line[0], 1));
  if (reads_of(line[0]) != 2)
    fail($sformatf("PLRU: %0d READs of line 0 after its reload, expected 2", reads_of(line[0])));
endtask

// tile reset with WRITEs unacknowledged, then an L2 reset on an idle port

task rst_tile_then_l2();
  spw_req rel;
  longint rise;
  int writes_before;
  int unacknowledged = 0;
  bit [SPW_ADDR_W-1:0] fresh = cache_addr(32'h3b40, 90);
  carve(2);
  l2.set_latency(20, 40, 100, 100);
  dirty_lines(24, 32'h3b00, 40);
  writes_before = l2.writes;
  rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  send(rel);
  while (l2.writes < writes_before + 8) cycles(1);
  foreach (l2.order[i]) if (l2.order[i].kind == SPW_L2_WRITE) unacknowledged++;
  if (rel.done || unacknowledged == 0) fail("no WRITE left unacknowledged at the tile reset");
  $display("tile reset with %0d WRITEs unacknowledged", unacknowledged);
  reset_pulse(1'b1, 1'b0, 6, null, rise);

  // the stale acknowledgments are absorbed
  l2_drain();
  cycles(50);
  carve(2);

  reset_pulse(1'b0, 1'b1, 6, null, rise);
  cycles(4);
  do_req(store_words(fresh, 32, 32'h7e11_0000));
  release_fence(SPW_SCOPE_DEVICE, rel);
  if (rel.fence_err) fail("release after an idle L2 reset completed with an error");
  check_errors("release after an idle L2 reset");
  expect_l2(fresh + 124, 32'h7e11_001f, "store released after the two resets");
endtask
