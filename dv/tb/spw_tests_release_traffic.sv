// release bound with other traffic around the release

// L2 at the condition of the bound: READ and WRITE at 60, every WRITE_ACK
// exactly 60 cycles after its WRITE and ahead of any read data
task traffic_setup(int ways);
  carve(ways);
  device_release();
  env.driver.gap_pct = 0;
  l2.set_latency(60, 60, 60, 60);
  l2.acks_first = 1'b1;
  l2.acks_on_time = 1'b1;
endtask

// word 0 of `lines` lines of `tag` in sets first_set up, 31 a store
task traffic_dirty(int lines, int tag, int first_set, output int occupancy);
  if (lines != 0) dirty_lines(lines, tag, first_set);
  cycles(10);
  fifo_occupancy(occupancy);
endtask

task traffic_judge(string name, spw_req rel, int occupancy, int first);
  wait_answer(rel, 3000, name);
  if (rel.fence_err) fail({name, ": release completed with rsp_fence_err"});
  $display("%s: FIFO %0d, accepted %0d, answered %0d, %0d cycles against %0d; %s", name,
           occupancy, rel.accepted_at, rel.done_at, rel.latency(), 2 * occupancy + 72,
           traffic_timing(first, rel.accepted_at));
  measure_release(name, rel.latency(), 2 * occupancy + 72);
endtask

// L2 requests since log index `first`, in edges from `origin`
function string traffic_timing(int first, longint origin);
  string text = "";
  int reads = 0;
  int writes = 0;
  int atomics = 0;
  longint last_read_data = 0;
  longint first_write = -1;
  longint last_write = 0;
  longint last_ack = 0;
  for (int i = first; i < l2.log.size(); i++) begin
    spw_l2_op op = l2.log[i];
    if (op.kind == SPW_L2_READ) begin
      reads++;
      if (op.answered_at > last_read_data) last_read_data = op.answered_at;
    end else if (op.kind == SPW_L2_WRITE) begin
      writes++;
      if (first_write < 0) first_write = op.accepted_at;
      last_write = op.accepted_at;
      if (op.answered_at > last_ack) last_ack = op.answered_at;
    end else if (op.kind == SPW_L2_ATOMIC) atomics++;
  end
  text = $sformatf("%0d READs (last data +%0d), %0d ATOMICs, %0d WRITEs", reads,
                   reads != 0 ? last_read_data - origin : 0, atomics, writes);
  if (writes != 0)
    text = {text, $sformatf(" from +%0d to +%0d, last WRITE_ACK +%0d", first_write - origin,
                            last_write - origin, last_ack - origin)};
  return text;
endfunction

// stores parked on fills in flight

// `count` lines of a fresh tag miss with one-lane loads of word 8, and a
// store of word 0 to each parks on its fill. With `hold` set the fills are
// held until `offset` cycles after the release is accepted, otherwise they
// come at the READ latency of 60. With `dirty_line` set each line already
// has a dirty word 4 in the FIFO, so it is a dirty line with its fill in
// flight. `others` further lines are dirty. With `set_full` set the store
// goes instead to a third tag of the set whose two ways both wait for
// fills, so it waits for a frame. The bound is stated for a device
// release, so a tile or cluster release is reported, not judged.
task store_park_round(int count, int others, bit hold, int offset, bit dirty_line, bit set_full,
                      bit [SPW_SCOPE_W-1:0] scope, int round);
  int tag = 32'ha000 + 4 * round;
  string scope_name = scope == SPW_SCOPE_CLUSTER ? string'("cluster") :
      scope == SPW_SCOPE_TILE ? string'("tile") : string'("device");
  string name = $sformatf("release_parked_store_%s_n%0d_others%0d_%s%s%s", scope_name, count, others,
                          hold ? $sformatf("held%0d", offset) : string'("read60"),
                          dirty_line ? string'("_dirty") : string'(""),
                          set_full ? string'("_set_full") : string'(""));
  spw_req loads = new(SPW_OP_LOAD);
  spw_req stores = new(SPW_OP_STORE);
  spw_req rel = fence(SPW_FENCE_RELEASE, scope);
  int occupancy;
  int first;

  wait_epoch_quiet();
  l2_drain();
  if (dirty_line) begin
    spw_req early = new(SPW_OP_STORE);
    for (int n = 0; n < count; n++) early.set_lane(n, cache_addr(tag, 100 + n, 4), 32'hd000_0000 + 32'(n));
    do_req(early);
  end
  traffic_dirty(others, tag + 1, 0, occupancy);
  for (int n = 0; n < count; n++) begin
    loads.set_lane(n, cache_addr(tag, 100 + n, 8));
    if (set_full) loads.set_lane(n + count, cache_addr(tag + 2, 100 + n, 8));
    stores.set_lane(n, cache_addr(set_full ? tag + 3 : tag, 100 + n, 0),
                    32'hc000_0000 + 32'(round << 8) + 32'(n));
    if (hold) hold_fill(cache_addr(tag, 100 + n));
    if (hold && set_full) hold_fill(cache_addr(tag + 2, 100 + n));
  end
  first = l2.log.size();
  send(loads);
  if (hold) begin
    for (int n = 0; n < count; n++) while (line_read_at(cache_addr(tag, 100 + n)) == 0) cycles(1);
    send(stores);
    wait_accepted(stores);
    cycles(4);
    fifo_occupancy(occupancy);
  end else begin
    wait_accepted(loads);
    send(stores);
    wait_accepted(stores);

    // STATUS cannot be read at the edge of acceptance here, so every line
    // of the store counts
    if (!dirty_line) occupancy += count;
  end
  send(rel);
  if (hold)
    fork
      begin
        wait_accepted(rel);
        cycles(offset);
        for (int n = 0; n < count; n++) begin
          free_fill(cache_addr(tag, 100 + n));
          free_fill(cache_addr(tag + 2, 100 + n));
        end
      end
    join_none
  if (scope != SPW_SCOPE_DEVICE) begin
    wait_answer(rel, 3000, name);
    $display("%s: accepted %0d, answered %0d, %0d cycles; %s", name, rel.accepted_at, rel.done_at,
             rel.latency(), traffic_timing(first, rel.accepted_at));
    inform(name, rel.latency());
  end else traffic_judge(name, rel, occupancy, first);
  wait_answer(stores, 3000, name);
  wait_answer(loads, 3000, name);
  if (scope == SPW_SCOPE_TILE) device_release();
  for (int n = 0; n < count; n++)
    expect_l2(cache_addr(set_full ? tag + 3 : tag, 100 + n, 0),
              32'hc000_0000 + 32'(round << 8) + 32'(n), name);
  drain();
endtask

// The held rounds read STATUS with the stores parked, which shows whether a
// parked store is counted in the occupancy. A store request waits in issue
// while more than four of its lanes would park on fills, so at most four do.
task release_parked_store();
  int round = 0;
  int counts[2] = '{1, 4};
  int offsets[4] = '{0, 40, 100, 200};
  traffic_setup(2);
  foreach (counts[k]) begin
    store_park_round(counts[k], 0, 1'b0, 0, 1'b0, 1'b0, SPW_SCOPE_DEVICE, round++);
    store_park_round(counts[k], 0, 1'b0, 0, 1'b1, 1'b0, SPW_SCOPE_DEVICE, round++);
  end
  store_park_round(1, 31, 1'b0, 0, 1'b0, 1'b0, SPW_SCOPE_DEVICE, round++);
  foreach (offsets[k]) begin
    store_park_round(1, 0, 1'b1, offsets[k], 1'b0, 1'b0, SPW_SCOPE_DEVICE, round++);
    store_park_round(1, 0, 1'b1, offsets[k], 1'b1, 1'b0, SPW_SCOPE_DEVICE, round++);
  end
  store_park_round(4, 0, 1'b1, 0, 1'b0, 1'b0, SPW_SCOPE_DEVICE, round++);
  store_park_round(4, 31, 1'b1, 0, 1'b0, 1'b0, SPW_SCOPE_DEVICE, round++);
  store_park_round(1, 0, 1'b0, 0, 1'b0, 1'b1, SPW_SCOPE_DEVICE, round++);
  store_park_round(1, 0, 1'b1, 100, 1'b0, 1'b1, SPW_SCOPE_DEVICE, round++);
  store_park_round(4, 0, 1'b0, 0, 1'b0, 1'b0, SPW_SCOPE_CLUSTER, round++);
  store_park_round(1, 0, 1'b0, 0, 1'b0, 1'b0, SPW_SCOPE_CLUSTER, round++);
  store_park_round(1, 0, 1'b1, 100, 1'b0, 1'b0, SPW_SCOPE_CLUSTER, round++);
  store_park_round(1, 0, 1'b1, 100, 1'b0, 1'b0, SPW_SCOPE_TILE, round++);
endtask

// a release right behind acquires, up to the one that waits for the sweep

task sweep_round(int acquires, int lines, int round);
  int tag = 32'ha400 + 4 * round;
  string name = $sformatf("release_after_%0d_acquires_lines%0d", acquires, lines);
  spw_req rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  bit [31:0] status;
  int occupancy;
  int first;

  wait_epoch_quiet();
  l2_drain();
  traffic_dirty(lines, tag, 0, occupancy);
  first = l2.log.size();
  for (int n = 0; n < acquires; n++) send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  send(rel);
  wait_accepted(rel);
  reg_read(REG_STATUS, status);
  $display("%s: STATUS after acceptance E %0d F %0d sweep %0d", name, status[10:8],
           status[14:12], status[15]);
  traffic_judge(name, rel, occupancy, first);
  drain();
endtask

task release_after_acquires();
  int round = 0;
  traffic_setup(4);
  for (int acquires = 1; acquires <= SPW_EPOCHS; acquires++) begin
    sweep_round(acquires, 0, round++);
    sweep_round(acquires, 32, round++);
  end
  sweep_round(SPW_EPOCHS - 1, 64, round++);
  sweep_round(SPW_EPOCHS, 64, round++);
endtask

// loads whose misses evict dirty lines, sent right ahead of the release

// One way. `victims` lines are dirty in word 0 of sets 0 up and `others`
// in sets 100 up. A load of `victims` lanes misses on another tag in each
// victim's set, so each of its fills replaces a dirty line.
task evict_round(int victims, int others, int gap, int round);
  int tag = 32'ha800 + 4 * round;
  string name = $sformatf("release_evicting_loads_v%0d_others%0d_gap%0d", victims, others, gap);
  spw_req load = new(SPW_OP_LOAD);
  spw_req rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  int occupancy;
  int extra;
  int first;

  wait_epoch_quiet();
  l2_drain();
  traffic_dirty(victims, tag, 0, occupancy);
  traffic_dirty(others, tag + 1, 100, occupancy);
  for (int n = 0; n < victims; n++) load.set_lane(n, cache_addr(tag + 2, n, 3));
  first = l2.log.size();
  send(load);
  if (gap > 0) begin
    wait_accepted(load);
    cycles(gap);
    fifo_occupancy(extra);
    occupancy = extra;
  end
  send(rel);
  traffic_judge(name, rel, occupancy, first);
  wait_answer(load, 3000, name);
  drain();
endtask

task release_evicting_loads();
  int round = 0;
  int counts[3] = '{1, 8, 32};
  traffic_setup(1);
  foreach (counts[k]) begin
    evict_round(counts[k], 0, 0, round++);
    evict_round(counts[k], 31, 0, round++);
    evict_round(counts[k], 0, 30, round++);
  end
endtask

// scratchpad and cache traffic of other ids offered behind the release

// `lines` lines are dirty. Ahead of the release go a 32-lane scratchpad
// store with a 256-byte stride and a 32-lane load of the same words, and
// behind it a train of `behind` scratchpad loads and stores. The requests
// behind must not be accepted before two cycles ahead of the release's beat.
task spad_round(int lines, int behind, bit ahead, int round);
  int tag = 32'hac00 + 4 * round;
  string name = $sformatf("release_spad_lines%0d_behind%0d%s", lines, behind,
                          ahead ? string'("_ahead") : string'(""));
  spw_req rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  spw_req train[$];
  int occupancy;
  int first;

  wait_epoch_quiet();
  l2_drain();
  traffic_dirty(lines, tag, 0, occupancy);
  first = l2.log.size();
  if (ahead) begin
    send(store_words(spad_addr(8192 * round), 32, 32'h5ad0_0000, 256));
    send(load_words(spad_addr(8192 * round), 32, 256));
  end
  send(rel);
  for (int n = 0; n < behind; n++) begin
    spw_req r = n % 2 == 0 ? store_words(spad_addr(64 * n), 32, 32'h5ae0_0000 + 32'(n << 8))
        : load_words(spad_addr(64 * (n - 1)), 32);
    train.push_back(r);
    send(r);
  end
  traffic_judge(name, rel, occupancy, first);
  foreach (train[n]) begin
    wait_answer(train[n], 3000, name);
    if (train[n].accepted_at + 2 < rel.done_at)
      fail($sformatf("%s: request %0d behind the release accepted at %0d, release answered at %0d",
                     name, n, train[n].accepted_at, rel.done_at));
  end
  drain();
endtask

task release_spad_traffic();
  int round = 0;
  traffic_setup(2);
  spad_round(32, 0, 1'b1, round++);
  spad_round(32, 16, 1'b0, round++);
  spad_round(32, 16, 1'b1, round++);
  spad_round(1, 16, 1'b1, round++);
  spad_round(63, 16, 1'b1, round++);
endtask

// atomics right ahead of the release

// `kind` 0: a device-scope atomic on a line with a dirty word, ATOMIC
// latency `latency`. 1: a tile-scope atomic on a line whose fill is in
// flight (one-lane load miss first).
task atomic_round(int kind, int latency, int lines, int round);
  int tag = 32'hb000 + 4 * round;
  bit [SPW_ADDR_W-1:0] x = cache_addr(tag, 200, 5);
  string name = $sformatf("release_atomic_k%0d_lat%0d_lines%0d", kind, latency, lines);
  spw_req atomic;
  spw_req rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  spw_req miss = load_words(x + 8, 1);
  int occupancy;
  int first;

  wait_epoch_quiet();
  l2_drain();
  traffic_dirty(lines, tag + 1, 0, occupancy);
  if (kind == 0) begin
    do_req(store_words(x - 4, 1, 32'h0a70_0000));
    fifo_occupancy(occupancy);
    l2.line_atomic_lat[longint'(x >> 7)] = latency;
    atomic = amo_new(SPW_AMO_ADD, SPW_SCOPE_DEVICE);
  end else begin
    atomic = amo_new(SPW_AMO_ADD, SPW_SCOPE_TILE);
  end
  amo_lane(atomic, 0, x, 32'h11);
  first = l2.log.size();
  if (kind != 0) begin
    send(miss);
    wait_accepted(miss);
  end
  send(atomic);
  send(rel);
  traffic_judge(name, rel, occupancy, first);
  wait_answer(atomic, 3000, name);
  if (kind != 0) wait_answer(miss, 3000, name);
  l2.line_atomic_lat.delete(longint'(x >> 7));
  drain();
endtask

task release_atomics();
  int round = 0;
  int latencies[2] = '{10, 60};
  traffic_setup(2);
  foreach (latencies[k]) begin
    atomic_round(0, latencies[k], 0, round++);
    atomic_round(0, latencies[k], 32, round++);
  end
  atomic_round(1, 0, 0, round++);
  atomic_round(1, 0, 32, round++);
endtask

// fills and replays on the banks the drain reads

// `lines` lines are dirty in every word, so the drain reads every bank.
// 16 lines have fills held, each with `groups` 32-lane loads parked on it,
// and the fills go `offset` cycles after the release is accepted.
task replay_bank_round(int lines, int groups, int offset, int round);
  int tag = 32'hb400 + 4 * round;
  string name = $sformatf("release_full_line_replays_lines%0d_groups%0d_offset%0d", lines,
                          groups, offset);
  spw_req rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  spw_req loads[$];
  int occupancy;
  int first;

  wait_epoch_quiet();
  l2_drain();
  for (int n = 0; n < lines; n++) do_req(store_words(cache_addr(tag, n), 32, 32'hba00_0000 + 32'(n << 8)));
  cycles(10);
  fifo_occupancy(occupancy);
  for (int n = 0; n < 16; n++) hold_fill(cache_addr(tag + 1, 100 + n));
  for (int n = 0; n < 16; n++)
    for (int k = 0; k < groups; k++) begin
      spw_req r = load_words(cache_addr(tag + 1, 100 + n), 32);
      loads.push_back(r);
      send(r);
    end
  foreach (loads[k]) wait_accepted(loads[k]);
  for (int n = 0; n < 16; n++) while (line_read_at(cache_addr(tag + 1, 100 + n)) == 0) cycles(1);
  cycles(10);
  first = l2.log.size();
  send(rel);
  fork
    begin
      wait_accepted(rel);
      cycles(offset);
      for (int n = 0; n < 16; n++) free_fill(cache_addr(tag + 1, 100 + n));
    end
  join_none
  traffic_judge(name, rel, occupancy, first);
  foreach (loads[k]) wait_answer(loads[k], 3000, name);
  drain();
endtask

task release_bank_replays();
  int round = 0;
  traffic_setup(2);
  for (int offset = 20; offset <= 70; offset += 10) replay_bank_round(1, 2, offset, round++);
  for (int offset = 40; offset <= 100; offset += 20) replay_bank_round(16, 2, offset, round++);
endtask
