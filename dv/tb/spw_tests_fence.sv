task stop_traffic();
  traffic_stop = 1'b1;
  while (traffic_running != 0) @(negedge vif.clk);
  traffic_stop = 1'b0;
endtask

task release_dirty();
  spw_req rel;
  int writes_before;
  int fences_before;
  carve(3);
  busy_l2();
  l2.set_latency(10, 50, 20, 60);
  for (int n = 0; n < 40; n++) begin
    spw_req s = new(SPW_OP_STORE);
    int lanes = $urandom_range(32, 1);
    for (int k = 0; k < lanes; k++)
      s.set_lane($urandom_range(31), cache_addr(32'he00 + n % 3, n * 3, $urandom_range(31)),
                 $urandom, 4'($urandom));
    send(s);
  end
  drain();
  release_fence(SPW_SCOPE_DEVICE, rel);
  if (rel.fence_err) fail("device release completed with an error");

  // nothing dirty, nothing written
  writes_before = l2.writes;
  release_fence(SPW_SCOPE_DEVICE, rel);
  if (l2.writes != writes_before) fail("a release with no dirty line sent WRITEs");

  // re-dirty the same lines, then release at cluster and at system scope
  do_req(store_words(cache_addr(32'he00, 0), 32, 32'h600d_0000, 4, 4'b1001));
  release_fence(SPW_SCOPE_CLUSTER, rel);
  do_req(store_words(cache_addr(32'he01, 3), 32, 32'h700d_0000, 4, 4'b0110));
  fences_before = l2.fences;
  release_fence(SPW_SCOPE_SYSTEM, rel);
  if (l2.fences != fences_before + 1)
    fail($sformatf("system release sent %0d FENCEs", l2.fences - fences_before));

  // a tile release sends nothing to L2
  do_req(store_words(cache_addr(32'he02, 6), 8, 32'h800d_0000));
  writes_before = l2.writes;
  release_fence(SPW_SCOPE_TILE, rel);
  do_req(load_words(cache_addr(32'he02, 6), 8));
  release_fence(SPW_SCOPE_DEVICE, rel);
endtask

task random_fences();
  carve(4);
  busy_l2();
  l2.set_latency(5, 80, 10, 80);
  random_traffic(600, 20, 40, 60, 6, 7, 32'hf00, 3, 6);
  drain();
  do_req(fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE));
endtask

// consumer: flag load, acquire, data load, with stale copies cached
task litmus_mp();
  carve(2);
  busy_l2();
  l2.set_latency(5, 60, 10, 60);
  fork
    random_traffic(1000000, 20, 40, 100, 8, 4, 32'h1100);
  join_none
  for (int i = 1; i <= 24; i++) begin
    bit [SPW_ADDR_W-1:0] data = cache_addr(32'h1000 + i, 2 * i);
    bit [SPW_ADDR_W-1:0] flag = cache_addr(32'h1080 + i, 2 * i + 1);
    bit [31:0] fresh = 32'ha5a5_0000 + 32'(i);
    spw_req r1;
    spw_req r2;
    int tries = 0;
    do_req(load_words(data, 1));
    do_req(load_words(flag, 1));
    fork
      begin
        cycles($urandom_range(60));
        l2.tile_write(1, data, fresh);
        l2.tile_write(1, flag, 32'(i));
      end
    join_none
    do begin
      r1 = load_words(flag, 1);
      r2 = load_words(data, 1);
      send(r1);
      send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_W'($urandom_range(3, 1))));
      send(r2);
      wait_done(r1);
      wait_done(r2);
      if (r1.data[0] == 32'(i) && r2.data[0] != fresh)
        fail($sformatf("MP round %0d: flag %h new but data %h old (expected %h)", i, r1.data[0],
                       r2.data[0], fresh));
      if (++tries > 300) fail($sformatf("MP round %0d: flag never observed", i));
    end while (r1.data[0] != 32'(i));
  end
  stop_traffic();
endtask

// producer: data store, release, flag store, watched by another tile in L2
task litmus_mp_producer();
  bit watching = 1'b1;
  bit [SPW_ADDR_W-1:0] data;
  bit [SPW_ADDR_W-1:0] flag;
  bit [31:0] fresh;
  int round = 0;
  carve(2);
  busy_l2();
  l2.set_latency(5, 60, 10, 60);
  fork
    random_traffic(1000000, 20, 40, 100, 8, 4, 32'h1100);
    while (watching) begin
      @(negedge vif.clk);
      if (round != 0 && l2.tile_read(flag) == 32'(round) && l2.tile_read(data) != fresh)
        fail($sformatf("MP producer round %0d: flag in L2 before data (data %h)", round,
                       l2.tile_read(data)));
    end
  join_none
  for (int i = 1; i <= 16; i++) begin
    spw_req rel;
    data = cache_addr(32'h1200 + i, 3 * i);
    flag = cache_addr(32'h1280 + i, 3 * i + 1);
    fresh = 32'h5000_0000 + 32'(i);
    round = i;
    send(store_words(data, 1, fresh));
    send(fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE));
    send(store_words(flag, 1, 32'(i)));
    release_fence(SPW_SCOPE_DEVICE, rel);
    if (l2.tile_read(flag) != 32'(i) || l2.tile_read(data) != fresh)
      fail($sformatf("MP producer round %0d: L2 holds flag %h data %h after release", i,
                     l2.tile_read(flag), l2.tile_read(data)));
  end
  watching = 1'b0;
  stop_traffic();
endtask

// store buffering with an acquire-release between the store and the load
task litmus_sb();
  carve(2);
  busy_l2();
  l2.set_latency(5, 60, 10, 60);
  fork
    random_traffic(1000000, 20, 40, 100, 8, 4, 32'h1100);
  join_none
  for (int i = 1; i <= 20; i++) begin
    bit [SPW_ADDR_W-1:0] x = cache_addr(32'h1300 + i, 4 * i);
    bit [SPW_ADDR_W-1:0] y = cache_addr(32'h1380 + i, 4 * i + 1);
    bit [31:0] seen_x;
    spw_req r;
    do_req(load_words(y, 1));
    r = load_words(y, 1);
    fork
      begin
        cycles($urandom_range(40));
        l2.tile_write(2, y, 32'(i));
        cycles($urandom_range(40));
        seen_x = l2.tile_read(x);
      end
      begin
        send(store_words(x, 1, 32'(i)));
        send(fence(SPW_FENCE_ACQ_REL, SPW_SCOPE_DEVICE));
        send(r);
        wait_done(r);
      end
    join
    if (seen_x != 32'(i) && r.data[0] != 32'(i))
      fail($sformatf("SB round %0d: both loads old (tile read y=%h, other tile read x=%h)", i,
                     r.data[0], seen_x));
  end
  stop_traffic();
endtask

// read after release, by another tile and by this tile after an acquire
task litmus_rar();
  carve(2);
  busy_l2();
  l2.set_latency(5, 60, 10, 60);
  fork
    random_traffic(1000000, 20, 40, 100, 8, 4, 32'h1100);
  join_none
  for (int i = 1; i <= 20; i++) begin
    bit [SPW_ADDR_W-1:0] x = cache_addr(32'h1400 + i, 5 * i);
    spw_req s = new(SPW_OP_STORE);
    spw_req rel;
    spw_req r;
    for (int lane = 0; lane < 4; lane++) s.set_lane(lane, x + SPW_ADDR_W'(4 * lane), $urandom, 4'($urandom));
    send(s);
    release_fence(SPW_SCOPE_W'($urandom_range(3, 2)), rel);
    for (int lane = 0; lane < 4; lane++) begin
      bit [31:0] word = l2.tile_read(s.addr[lane]);
      for (int b = 0; b < 4; b++)
        if (s.wstrb[lane][b] && word[8*b+:8] != s.wdata[lane][8*b+:8])
          fail($sformatf("RAR round %0d: L2 %h at %h misses the released store %h/%b", i, word,
                         s.addr[lane], s.wdata[lane], s.wstrb[lane]));
    end
    l2.tile_write(3, x, 32'hbeef_0000 + 32'(i));
    do_req(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
    r = load_words(x, 1);
    do_req(r);
    if (r.data[0] != 32'hbeef_0000 + 32'(i))
      fail($sformatf("RAR round %0d: load after acquire returned %h, another tile wrote %h", i,
                     r.data[0], 32'hbeef_0000 + i));
  end
  stop_traffic();
endtask

task fill_dirty(int lines, int tag);
  for (int first = 0; first < lines; first += 32) begin
    spw_req s = new(SPW_OP_STORE);
    for (int lane = 0; lane < 32 && first + lane < lines; lane++)
      s.set_lane(lane, cache_addr(tag, first + lane), $urandom);
    send(s);
  end
  drain();
endtask

task release_bound();
  int occupancies[5] = '{8, 16, 32, 48, 64};
  int misses[3] = '{1, 8, 32};
  bit [31:0] status;
  spw_req rel;
  carve(4);
  l2.set_latency(60, 60, 60, 60);
  foreach (occupancies[n]) begin
    fill_dirty(occupancies[n], 32'h2000);
    reg_read(REG_STATUS, status);

    // a full FIFO writes its oldest line back early, so 64 lines settle at 63
    if (status[22:16] != 7'(occupancies[n]) &&
        !(occupancies[n] == SPW_FIFO && status[22:16] == 7'(SPW_FIFO - 1)))
      fail($sformatf("STATUS occupancy %0d with %0d dirty lines", status[22:16], occupancies[n]));
    rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
    do_req(rel);
    measure_release($sformatf("release_lines%0d_occ%0d", occupancies[n], status[22:16]),
                    rel.latency(), 2 * status[22:16] + 72);
  end
  foreach (misses[n]) begin
    for (int queued = 0; queued < 2; queued++) begin
      spw_req r = new(SPW_OP_LOAD);
      string name;
      fill_dirty(64, 32'h2000);
      for (int lane = 0; lane < misses[n]; lane++)
        r.set_lane(lane, cache_addr(32'h3000 + 2 * n + queued, 128 + lane));
      rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
      reg_read(REG_STATUS, status);
      send(r);

      // A release queued behind a load still issuing its groups waits at the
      // port until they have left D, and its count starts at acceptance too.
      if (!queued) begin
        wait_accepted(r);
        cycles(misses[n] + 4);
      end
      send(rel);
      wait_done(rel);
      if (!queued && r.first_beat_at != 0 && r.first_beat_at <= rel.accepted_at)
        fail($sformatf("release with %0d misses: a miss was answered before the release", misses[n]));
      name = $sformatf("release_occ%0d_miss%0d", status[22:16], misses[n]);
      if (queued) name = {name, "_behind_issuing_request"};
      measure_release(name, rel.latency(), 2 * status[22:16] + 72);
      drain();
    end
  end
endtask

// The load behind the acquire hits a dirty word, which is valid in every
// epoch, so its response 3 cycles after D shows when it issued even while it
// waits in D behind an acquire that meets the floor.
virtual function bit [SPW_ADDR_W-1:0] dirty_probe();
  return cache_addr(32'h2180, 230, 3);
endfunction

function int issue_after(spw_req acq, spw_req hit);
  return int'(hit.done_at - acq.accepted_at) + 1 - 3;
endfunction

// A hit that passes T in cycle c is on the response port in cycle c + 2.
// Cycles count from the acquire's acceptance, which is cycle 0.
function int t_pass_after(spw_req acq, spw_req load);
  return int'(load.done_at - acq.accepted_at) + 1 - 2;
endfunction

// E one step short of the floor makes the next acquire wait for the sweep
task wait_no_sweep();
  bit [31:0] status;
  int polls = 0;
  do begin
    reg_read(REG_STATUS, status);
    if (++polls > 2000) fail("sweep never finished");
  end while (status[15] || status[10:8] + 3'd1 == status[14:12]);
endtask

// `queued` acquires go first, so with E on F the last one waits for the sweep
task acquire_then(spw_req load, output spw_req acq, input int queued = 0);
  acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE);
  for (int n = 0; n < queued; n++) send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  send(acq);
  send(load);
endtask

task acquire_hit(string what, int queued, inout int worst_issue, inout int worst_latency,
                 inout int worst_response);
  spw_req acq;
  spw_req hit = load_words(dirty_probe(), 1);
  longint start = env.cycle;
  acquire_then(hit, acq, queued);

  // a load that waits for a held fill would hang, so the fills go after 600 cycles
  while (!hit.done && env.cycle < start + 600) cycles(1);
  if (!hit.done) foreach (held_lines[i]) release_line_fill(held_lines[i]);
  wait_done(hit);
  wait_done(acq);
  if (hit.data[0] != 32'h0be0_0000) fail($sformatf("%s: dirty word returned %h", what, hit.data[0]));
  $display("%s: hit passed T in cycle %0d, answered %0d cycles after its acceptance, acquire answered in cycle %0d",
           what, t_pass_after(acq, hit), hit.latency(), acq.latency());
  if (t_pass_after(acq, hit) > worst_issue) worst_issue = t_pass_after(acq, hit);
  if (hit.latency() > worst_latency) worst_latency = hit.latency();
  if (acq.latency() > worst_response) worst_response = acq.latency();
endtask

// The line was read in an earlier epoch and another tile has written it
// since, so the load after the acquire misses. With every MSHR busy it is
// returned and takes the first MSHR that frees. Its READ then still waits
// under ordering rule 3 until every older load is answered, so the held
// misses are freed in two steps and the slot of the first shows which MSHR
// the miss took.
task acquire_miss(bit [SPW_ADDR_W-1:0] line, int in_flight, int value);
  spw_req acq;
  spw_req miss = load_words(line, 1);
  bit [SPW_ADDR_W-1:0] first;
  bit [SPW_ADDR_W-1:0] older[$];
  int first_slot = -1;
  longint read_at;
  longint last_fill = 0;
  l2.tile_write(3, line, 32'(value));
  acquire_then(miss, acq);
  wait_accepted(miss);
  older = held_lines;
  if (in_flight != 0) begin
    cycles(40);
    if (line_read_at(line) > acq.accepted_at)
      fail($sformatf("with %0d older misses unanswered the load after the acquire sent its READ",
                     in_flight));
  end
  if (in_flight == SPW_MSHRS) begin
    free_one(first);
    first_slot = line_read_slot(first);
    cycles(40);
    if (line_fill_at(first) == 0) fail("the freed fill never came back");
    if (line_read_at(line) > acq.accepted_at)
      fail("the returned miss sent its READ while 31 older misses were unanswered");
  end
  free_held();
  wait_done(miss);
  read_at = line_read_at(line);
  foreach (older[i]) if (line_fill_at(older[i]) > last_fill) last_fill = line_fill_at(older[i]);
  if (read_at <= acq.accepted_at) fail("the miss after the acquire sent no READ");
  if (read_at < last_fill)
    fail($sformatf("the miss after the acquire sent its READ in cycle %0d, an older miss was answered in %0d",
                   read_at, last_fill));
  if (first_slot >= 0 && line_read_slot(line) != first_slot)
    fail($sformatf("the returned miss took miss slot %0d, the first MSHR to free had %0d",
                   line_read_slot(line), first_slot));
  if (miss.data[0] != 32'(value))
    fail($sformatf("load after acquire returned %h, another tile wrote %h before it",
                   miss.data[0], value));
  inform($sformatf("acquire_miss_read_after_older_fills_misses%0d", in_flight),
         in_flight == 0 ? read_at - acq.accepted_at : read_at - last_fill);
endtask

// DR-12: one of 32 held misses gets its fill `offset` cycles after the
// acquire is offered. Returns the acquire-relative edge of its last beat.
task acquire_fill_staged(int offset, inout int worst_issue, inout int worst_response,
                         output int staged);
  spw_req acq;
  spw_req hit = load_words(dirty_probe(), 1);
  bit [SPW_ADDR_W-1:0] freed;
  if (offset < 0) begin
    free_one(freed);
    cycles(-offset);
    acquire_then(hit, acq);
  end else begin
    acquire_then(hit, acq);
    cycles(offset);
    free_one(freed);
  end
  wait_done(hit);
  wait_done(acq);
  while (line_fill_at(freed) == 0) cycles(1);
  staged = int'(line_fill_at(freed) - acq.accepted_at);
  $display("DR-12 offset %0d: last fill beat at edge %0d, hit passed T in cycle %0d, acquire answered in cycle %0d",
           offset, staged, t_pass_after(acq, hit), acq.latency());
  if (t_pass_after(acq, hit) > worst_issue) worst_issue = t_pass_after(acq, hit);
  if (acq.latency() > worst_response) worst_response = acq.latency();
endtask

// DR-13: a fill with 20 groups parked on it (1 primary and 19 secondaries)
// gets its data `offset` cycles before the acquire is offered
task acquire_replay_train(int offset, int round, inout int worst_issue, inout int worst_response);
  spw_req acq;
  spw_req hit = load_words(dirty_probe(), 1);
  bit [SPW_ADDR_W-1:0] train = cache_addr(32'h6400 + round, 180);
  spw_req parked[$];
  hold_line_fill(train);
  for (int n = 0; n < 20; n++) begin
    parked.push_back(load_words(train + SPW_ADDR_W'(4 * n), 1));
    send(parked[n]);
  end
  while (env.driver.busy() || line_read_at(train) == 0) cycles(1);
  cycles(8);
  wait_no_sweep();
  release_line_fill(train);
  cycles(offset);
  acquire_then(hit, acq);
  wait_done(hit);
  wait_done(acq);
  foreach (parked[n]) wait_done(parked[n]);
  $display("DR-13 train offset %0d: fill answered at edge %0d, hit passed T in cycle %0d, acquire answered in cycle %0d",
           offset, int'(line_fill_at(train) - acq.accepted_at), t_pass_after(acq, hit), acq.latency());
  if (t_pass_after(acq, hit) > worst_issue) worst_issue = t_pass_after(acq, hit);
  if (acq.latency() > worst_response) worst_response = acq.latency();
  drain();
endtask

// Issue is the load's first pass into T, read at the ports from the
// response of a load that hits a dirty word.
task acquire_bound();
  bit [SPW_ADDR_W-1:0] line = cache_addr(32'h2100, 50);
  int in_flight[3] = '{0, 16, 32};
  int worst_latency = 0;
  int worst_response = 0;
  int worst_staged = 0;
  int worst_pool = 0;
  int worst_train = 0;
  int worst_sweep = 0;
  int worst_sweep_full = 0;
  int unused = 0;
  bit staged_next = 1'b0;
  carve(2);
  set_fill_latency(60);
  do_req(load_words(line, 4));
  do_req(store_words(dirty_probe(), 1, 32'h0be0_0000));

  // 0, 16 and 32 misses in flight, no sweep pending
  foreach (in_flight[n]) begin
    int worst_issue = 0;
    hold_misses(in_flight[n], 64);
    wait_no_sweep();
    acquire_hit($sformatf("acquire with %0d misses", in_flight[n]), 0, worst_issue, worst_latency,
                worst_response);
    wait_no_sweep();
    acquire_miss(line, in_flight[n], 32'h100 + n);
    measure($sformatf("acquire_issue_misses%0d", in_flight[n]), worst_issue, 3);
  end

  // DR-12: a fill staged around the acquire with every MSHR busy
  hold_misses(SPW_MSHRS, 64);
  for (int offset = -6; offset <= 4; offset++) begin
    int staged;
    wait_no_sweep();
    acquire_fill_staged(offset, worst_staged, worst_response, staged);
    if (staged == 1) staged_next = 1'b1;
    hold_misses(1, 110 + offset, 0, 1'b0);
  end
  free_held();
  if (!staged_next) fail("DR-12: no round staged a fill in the cycle after the acquire");
  measure("acquire_issue_fill_staged", worst_staged, 3);

  // DR-13: park pool full, 32 primaries and 32 secondaries
  hold_misses(SPW_MSHRS, 64, 1);
  wait_no_sweep();
  acquire_hit("acquire with the park pool full", 0, worst_pool, worst_latency, worst_response);
  free_held();
  measure("acquire_issue_pool_full", worst_pool, 3);

  // DR-13: a 20-group replay train ready as the load arrives
  for (int offset = 0; offset <= 8; offset++)
    acquire_replay_train(offset, offset, worst_train, worst_response);
  measure("acquire_issue_replay_train", worst_train, 3);

  measure("acquire_hit_latency", worst_latency, 4);
  measure("acquire_response", worst_response, 4);

  // eight acquires back to back wrap the epoch onto the floor; each burst
  // starts with E on F so that exactly its eighth acquire waits
  for (int n = 0; n < 3; n++) begin
    int issue = 0;
    wait_epoch_quiet();
    if (n == 2) hold_misses(SPW_MSHRS, 64);
    acquire_hit($sformatf("acquire %0d behind 7", n), SPW_EPOCHS - 1, issue, unused, unused);
    free_held();
    if (n == 2) worst_sweep_full = issue;
    else if (issue > worst_sweep) worst_sweep = issue;
  end
  measure("acquire_issue_sweep", worst_sweep, 260);
  measure("acquire_issue_sweep_misses32", worst_sweep_full, 260);
endtask

// DR-9: the flag load parks on a set whose only way is pending, so an
// acquire must keep the later data load behind it
task dr9_mp_park();
  int forbidden = 0;
  carve(1);
  for (int i = 1; i <= 8; i++) begin
    bit [SPW_ADDR_W-1:0] pend = cache_addr(32'h2400 + i, 30 + i);
    bit [SPW_ADDR_W-1:0] flag = cache_addr(32'h2480 + i, 30 + i);
    bit [SPW_ADDR_W-1:0] data = cache_addr(32'h2500 + i, 150 + i);
    bit [31:0] fresh = 32'h0d0d_0000 + 32'(i);
    spw_req r1;
    spw_req r2;
    longint start;
    l2.line_read_lat[line_of(pend)] = 200;
    l2.line_read_lat[line_of(flag)] = 20;
    l2.line_read_lat[line_of(data)] = 5;
    send(load_words(pend, 1));
    cycles(3);
    r1 = load_words(flag, 1);
    r2 = load_words(data, 1);
    send(r1);
    send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
    send(r2);
    start = env.cycle;
    while (reads_of(data) == 0 && env.cycle < start + 40) cycles(1);
    cycles(2);
    l2.tile_write(1, data, fresh);
    l2.tile_write(1, flag, 32'(i));
    wait_done(r1);
    wait_done(r2);
    $display("DR-9 round %0d: flag %h data %h", i, r1.data[0], r2.data[0]);
    if (r1.data[0] == 32'(i) && r2.data[0] != fresh)
      fail($sformatf("DR-9 round %0d: flag new, data %h old", i, r2.data[0]));
    drain();
  end
endtask
