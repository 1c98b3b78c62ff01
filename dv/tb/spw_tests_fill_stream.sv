// releases behind a stream of fills

// `lines` dirty lines of word 0 in sets 0 up, one store per 32 lines, so
// that 64 lines fill the FIFO and settle at 63 after the early write-back
task stream_dirty(int lines, bit [31:0] value, output int occupancy);
  for (int first = 0; first < lines; first += SPW_LANES) begin
    spw_req s = new(SPW_OP_STORE);
    for (int lane = 0; lane < SPW_LANES && first + lane < lines; lane++)
      s.set_lane(lane, cache_addr(32'h5a00, first + lane), value + 32'(first + lane));
    send(s);
  end
  drain();
  cycles(20);
  l2_drain();
  fifo_occupancy(occupancy);
endtask

// one-lane loads of `count` lines of a fresh tag, sets 128 up
function void stream_misses(int count, int tag, ref spw_req loads[$]);
  for (int n = 0; n < count; n++) loads.push_back(load_words(cache_addr(tag, 128 + n), 1));
endfunction

// L2 timing of the round, in edges from the release's acceptance
function string stream_timing(int first, longint origin, int reads_expected);
  longint read_first = 0;
  longint read_last = 0;
  longint fill_first = 0;
  longint fill_last = 0;
  longint write_first = 0;
  longint ack_last = 0;
  int reads = 0;
  int writes = 0;
  for (int i = first; i < l2.log.size(); i++) begin
    spw_l2_op op = l2.log[i];
    if (op.kind == SPW_L2_READ) begin
      if (reads == 0 || op.accepted_at < read_first) read_first = op.accepted_at;
      if (reads == 0 || op.accepted_at > read_last) read_last = op.accepted_at;
      if (reads == 0 || op.answered_at - 1 < fill_first) fill_first = op.answered_at - 1;
      if (reads == 0 || op.answered_at > fill_last) fill_last = op.answered_at;
      reads++;
    end else if (op.kind == SPW_L2_WRITE) begin
      if (op.answered_at - op.accepted_at != l2.write_lat_min)
        fail($sformatf("WRITE to %h accepted at %0d acknowledged at %0d, not %0d cycles later",
                       op.addr, op.accepted_at, op.answered_at, l2.write_lat_min));
      if (writes == 0 || op.accepted_at < write_first) write_first = op.accepted_at;
      if (op.answered_at > ack_last) ack_last = op.answered_at;
      writes++;
    end
  end
  if (reads != reads_expected)
    fail($sformatf("%0d READs sent for %0d one-lane misses", reads, reads_expected));
  if (writes == 0)
    return $sformatf("READs %0d to %0d, fills %0d to %0d, no WRITE", read_first - origin,
                     read_last - origin, fill_first - origin, fill_last - origin);
  return $sformatf("READs %0d to %0d, fills %0d to %0d, WRITEs %0d from %0d, last WRITE_ACK %0d",
                   read_first - origin, read_last - origin, fill_first - origin,
                   fill_last - origin, writes, write_first - origin, ack_last - origin);
endfunction

// The loads are offered back to back with the release right behind them, so
// their fills arrive while the drain waits for its WRITE_ACKs. The round is
// judged from the release's acceptance.
task stream_round(int lines, int read_latency, int misses, int round, bit moment = 1'b0);
  bit [31:0] value = 32'h5a00_0000 + 32'(round << 8);
  spw_req loads[$];
  spw_req rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  string what;
  string name;
  longint start;
  int occupancy;
  int first;

  l2.set_latency(read_latency, read_latency, 60, 60);
  stream_dirty(lines, value, occupancy);
  what = $sformatf("device release, FIFO %0d, %0d misses, READ latency %0d", occupancy, misses,
                   read_latency);
  name = $sformatf("release_fill_stream_occ%0d_read%0d_miss%0d", occupancy, read_latency, misses);
  first = l2.log.size();

  stream_misses(misses, 32'h5b00 + round, loads);
  foreach (loads[n]) send(loads[n]);
  send(rel);
  if (moment) release_moment(rel, start);
  wait_answer(rel, 2000, what);
  if (rel.fence_err) fail({what, ": completed with rsp_fence_err"});
  foreach (loads[n]) wait_answer(loads[n], 2000, what);
  drain();
  l2_drain();

  $display("%s: accepted at edge %0d, answered at edge %0d; %s", what, rel.accepted_at,
           rel.accepted_at + rel.latency(), stream_timing(first, rel.accepted_at, misses));
  if (moment) inform({name, "_from_moment"}, release_from(rel, start));
  measure_release(name, rel.latency(), 2 * occupancy + 72);
  expect_l2(cache_addr(32'h5a00, 0), value, what);
  expect_l2(cache_addr(32'h5a00, lines - 1), value + 32'(lines - 1), what);
endtask

// The first wide release after reset is not checked against the model,
// because the reset counts as an L2 failure, so it is spent here.
task stream_setup();
  carve(2);
  device_release();
  env.driver.gap_pct = 0;
  l2.acks_first = 1'b1;
  l2.acks_on_time = 1'b1;
endtask

task release_fill_stream();
  stream_setup();
  stream_round(1, 70, 16, 0, 1'b1);
  stream_round(1, 60, 32, 1, 1'b1);
endtask

task release_fill_stream_sweep();
  int lines[7] = '{1, 2, 4, 8, 16, 32, 64};
  int latencies[4] = '{40, 60, 70, 100};
  int misses[2] = '{16, 32};
  int round = 0;
  stream_setup();
  foreach (latencies[k])
    foreach (lines[n])
      foreach (misses[m]) stream_round(lines[n], latencies[k], misses[m], round++);
endtask

// A tile release only drains the bank write queues. No bound is stated for
// it, so its time is reported.
task tile_release_fill_stream();
  int latencies[2] = '{60, 70};
  int misses[2] = '{16, 32};
  int round = 0;
  stream_setup();
  foreach (latencies[k])
    foreach (misses[m]) begin
      bit [31:0] value = 32'h5c00_0000 + 32'(round << 8);
      bit [SPW_ADDR_W-1:0] word = cache_addr(32'h5a00, 0, 1);
      spw_req loads[$];
      spw_req rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_TILE);
      spw_req probe = load_words(word, 1);
      string what = $sformatf("tile release, %0d misses, READ latency %0d", misses[m],
                              latencies[k]);
      int occupancy;
      int first;

      l2.set_latency(latencies[k], latencies[k], 60, 60);
      stream_dirty(1, value, occupancy);
      first = l2.log.size();
      stream_misses(misses[m], 32'h5d00 + round, loads);
      foreach (loads[n]) send(loads[n]);
      send(store_words(word, 1, value + 32'h80));
      send(rel);
      send(probe);
      wait_answer(rel, 2000, what);
      if (rel.fence_err) fail({what, ": completed with rsp_fence_err"});
      expect_word(probe, 0, value + 32'h80, what);
      drain();
      l2_drain();
      $display("%s: accepted at edge %0d, answered at edge %0d; %s", what, rel.accepted_at,
               rel.accepted_at + rel.latency(), stream_timing(first, rel.accepted_at, misses[m]));
      inform($sformatf("tile_release_fill_stream_read%0d_miss%0d", latencies[k], misses[m]),
             rel.latency());
      device_release();
      expect_l2(word, value + 32'h80, what);
      round++;
    end
endtask
