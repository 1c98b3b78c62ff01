// misses whose READs are held in L2, so their MSHRs stay busy

bit [SPW_ADDR_W-1:0] held_lines[$];
int held_tag = 32'h6000;

// port hooks, replaced by the inference testbench

virtual function bit has_dirty_bytes();
  return 1'b1;
endfunction

virtual function void set_fill_latency(int cycles);
  l2.set_latency(cycles, cycles, 60, 60);
endfunction

virtual function void hold_line_fill(bit [SPW_ADDR_W-1:0] address);
  hold_fill(address);
endfunction

virtual function void release_line_fill(bit [SPW_ADDR_W-1:0] address);
  free_fill(address);
endfunction

// edges at which the newest READ of the line was accepted and answered, 0 if none
virtual function longint line_read_at(bit [SPW_ADDR_W-1:0] address);
  for (int i = l2.log.size() - 1; i >= 0; i--)
    if (l2.log[i].kind == SPW_L2_READ && line_of(l2.log[i].addr) == line_of(address))
      return l2.log[i].accepted_at;
  return 0;
endfunction

virtual function longint line_fill_at(bit [SPW_ADDR_W-1:0] address);
  for (int i = l2.log.size() - 1; i >= 0; i--)
    if (l2.log[i].kind == SPW_L2_READ && line_of(l2.log[i].addr) == line_of(address))
      return l2.log[i].answered_at;
  return 0;
endfunction

// miss slot of the newest READ of the line, -1 where the port does not show it
virtual function int line_read_slot(bit [SPW_ADDR_W-1:0] address);
  for (int i = l2.log.size() - 1; i >= 0; i--)
    if (l2.log[i].kind == SPW_L2_READ && line_of(l2.log[i].addr) == line_of(address))
      return int'(l2.log[i].id[SPW_MSHR_W-1:0]);
  return -1;
endfunction

// the held line whose fill comes first once freed
virtual function bit [SPW_ADDR_W-1:0] first_held();
  return held_lines[0];
endfunction

// Word `n` of each line gives the n-th group parked on it, so `secondaries`
// requests after the first fill the park pool behind the primaries. A miss
// behind older-epoch loads that are still unanswered allocates its MSHR but
// keeps its READ under ordering rule 3, so `reads` is then 0.
task hold_misses(int count, int first_set, int secondaries = 0, bit reads = 1'b1);
  spw_req miss = new(SPW_OP_LOAD);
  int polls = 0;
  bit sent;
  if (count == 0) return;
  for (int lane = 0; lane < count; lane++) begin
    bit [SPW_ADDR_W-1:0] address = cache_addr(held_tag, first_set + lane);
    hold_line_fill(address);
    held_lines.push_back(address);
    miss.set_lane(lane, address);
  end
  held_tag++;
  send(miss);
  for (int n = 1; n <= secondaries; n++) begin
    spw_req again = new(SPW_OP_LOAD);
    for (int lane = 0; lane < count; lane++) again.set_lane(lane, miss.addr[lane] + SPW_ADDR_W'(4 * n));
    send(again);
  end

  // every READ accepted by L2 and every group past T
  do begin
    sent = 1'b1;
    if (reads) foreach (held_lines[i]) if (line_read_at(held_lines[i]) == 0) sent = 1'b0;
    cycles(1);
    if (++polls > 400) fail($sformatf("%0d held misses never all sent their READs", count));
  end while (!sent || env.driver.busy());
  cycles(count + 8);
endtask

// the oldest held line gets its fill; returns its address
task free_one(output bit [SPW_ADDR_W-1:0] address);
  address = first_held();
  foreach (held_lines[i])
    if (held_lines[i] == address) begin
      held_lines.delete(i);
      break;
    end
  release_line_fill(address);
endtask

task free_held();
  foreach (held_lines[i]) release_line_fill(held_lines[i]);
  held_lines.delete();
  drain();
endtask

// DR-14: the cache group of a request is returned as a try while a
// scratchpad group of the same request issues after it, and a fence follows
// at once. Lane 0 is in an even set, so its group holds banks 0 to 7 and the
// scratchpad lane in bank 3 needs a bundle of its own.

// Returns whether the scratchpad lane was answered while the cache lane waited
task try_then_fence(bit cache_hits, bit [SPW_FENCE_W-1:0] kind, bit [SPW_SCOPE_W-1:0] scope,
                    int round, output bit passed);
  spw_req r = new(SPW_OP_LOAD);
  spw_req fence_req = fence(kind, scope);
  longint read_at;
  bit [SPW_ADDR_W-1:0] cache_word = cache_addr(32'h6800 + round, 2 * round, 5);
  bit [SPW_ADDR_W-1:0] spad_word = spad_addr(round * 256 + 3 * 16 + 4);

  // a stored word hits, a line never loaded misses and is returned
  if (cache_hits) begin
    if (!has_dirty_bytes()) do_req(load_words(cache_word, 1));
    do_req(store_words(cache_word, 1, 32'h1400_0000 + 32'(round)));
  end else begin
    l2.tile_write(2, cache_word, 32'h0700_0000 + 32'(round));
  end
  do_req(store_words(spad_word, 1, 32'h5ad0_0000 + 32'(round)));
  hold_misses(SPW_MSHRS, 64);

  r.set_lane(0, cache_word);
  r.set_lane(1, spad_word);
  send(r);
  send(fence_req);

  // a fence waits at the port while the load holds returned lanes, so it
  // may be accepted only once the fills go
  wait_accepted(r);
  cycles(30);
  if (!cache_hits && fence_req.accepted)
    fail($sformatf("DR-14 round %0d: fence accepted while the load held a returned group", round));
  if (!cache_hits && r.open[0] == 1'b0)
    fail($sformatf("DR-14 round %0d: missed lane answered with every MSHR busy", round));
  passed = !cache_hits && !r.open[1];

  // every held fill goes now: L2 performs nothing past a FENCE, and AXI
  // returns the new READ only after the held ones
  foreach (held_lines[i]) release_line_fill(held_lines[i]);
  wait_done(r);
  wait_done(fence_req);
  read_at = line_read_at(cache_word);
  $display("DR-14 round %0d (hit %0d, kind %0d scope %0d): load done %0d, fence done %0d, READ %0d",
           round, cache_hits, kind, scope, r.done_at, fence_req.done_at, read_at);
  if (cache_hits) begin
    if (read_at > r.accepted_at) fail($sformatf("DR-14 round %0d: a word that hits sent a READ", round));
    if (r.data[0] != 32'h1400_0000 + 32'(round))
      fail($sformatf("DR-14 round %0d: dirty word returned %h", round, r.data[0]));
  end else begin
    if (read_at <= r.accepted_at)
      fail($sformatf("DR-14 round %0d: the returned group never sent its READ", round));
    if (r.data[0] != 32'h0700_0000 + 32'(round))
      fail($sformatf("DR-14 round %0d: missed word returned %h", round, r.data[0]));

    // a release completes only after every older load has sent its READ
    if (kind != SPW_FENCE_ACQUIRE && scope != SPW_SCOPE_TILE && read_at > fence_req.done_at)
      fail($sformatf("DR-14 round %0d: release completed in cycle %0d, the older load sent its READ in %0d",
                     round, fence_req.done_at, read_at));
  end
  if (r.data[1] != 32'h5ad0_0000 + 32'(round))
    fail($sformatf("DR-14 round %0d: scratchpad word returned %h", round, r.data[1]));
  free_held();
endtask

task dr14_try_then_release();
  bit [SPW_FENCE_W-1:0] kinds[3] = '{SPW_FENCE_RELEASE, SPW_FENCE_ACQ_REL, SPW_FENCE_ACQUIRE};
  int round = 0;
  int passed = 0;
  carve(2);
  set_fill_latency(60);
  for (int hit = 0; hit < 2; hit++)
    foreach (kinds[k])
      for (int scope = 0; scope < 4; scope += (kinds[k] == SPW_FENCE_RELEASE ? 1 : 2)) begin
        bit ahead;
        try_then_fence(hit[0], kinds[k], SPW_SCOPE_W'(scope), round, ahead);
        passed += int'(ahead);
        round++;
      end

  // without a try the scratchpad lane waits behind the cache group, and the case never arises
  $display("DR-14: %0d of 8 returned cache groups let the scratchpad group pass", passed);
  if (passed == 0) fail("DR-14: no scratchpad group issued while its cache group waited for an MSHR");
endtask

// One-bank bound while tries are returned: every MSHR is busy, so the groups
// of lines never loaded are returned at T, and the groups of stored words
// must still be answered within the bound. The stored words come first, or
// alternate lane by lane with the returned groups. Each round takes sets of
// its own, because replacing all four ways of a set in one store can evict
// a line that store has just written.

task one_bank_tries(bit interleave, bit after_acquire, int round, output int worst_hit,
                    output int worst_miss);
  spw_req r = new(SPW_OP_LOAD);
  spw_req dirty = new(SPW_OP_STORE);
  longint answered[SPW_LANES];
  bit hits[SPW_LANES];
  bit [SPW_LANES-1:0] open_before;
  int hit_count = 0;
  worst_hit = 0;
  worst_miss = 0;
  for (int lane = 0; lane < SPW_LANES; lane++) begin
    hits[lane] = interleave ? lane % 2 == 1 : lane < 16;
    r.set_lane(lane, cache_addr(32'h6a00 + 8 * round + lane % 4, 16 * round + (lane / 4) * 2, 8));
    if (hits[lane]) begin
      dirty.set_lane(hit_count, r.addr[lane], 32'hd1d0_0000 + 32'(lane));
      hit_count++;
    end
  end
  if (!has_dirty_bytes()) begin
    spw_req warm = new(SPW_OP_LOAD);
    warm.mask = dirty.mask;
    warm.addr = dirty.addr;
    do_req(warm);
  end
  do_req(dirty);
  hold_misses(SPW_MSHRS, 129);
  if (after_acquire) send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  send(r);
  wait_accepted(r);
  open_before = r.mask;

  // lane answer cycles counted as the interface does, the misses freed after 60
  while (!r.done) begin
    @(negedge vif.clk);
    #2;
    for (int lane = 0; lane < SPW_LANES; lane++)
      if (open_before[lane] && !r.open[lane]) answered[lane] = env.cycle;
    open_before = r.open;
    if (env.cycle == r.accepted_at + 60) begin
      foreach (held_lines[i]) release_line_fill(held_lines[i]);
      held_lines.delete();
    end
  end
  for (int lane = 0; lane < SPW_LANES; lane++) begin
    int cycle = int'(answered[lane] - r.accepted_at) + 1;
    if (hits[lane] && cycle > worst_hit) worst_hit = cycle;
    if (!hits[lane] && cycle > worst_miss) worst_miss = cycle;
    if (hits[lane] && r.data[lane] != 32'hd1d0_0000 + 32'(lane))
      fail($sformatf("one bank with tries: lane %0d returned %h", lane, r.data[lane]));
  end
  free_held();
  do_req(fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE));
endtask

task one_bank_bound_tries();
  int hit;
  int miss;
  int round = 0;
  carve(4);
  set_fill_latency(60);
  for (int interleave = 0; interleave < 2; interleave++)
    for (int after_acquire = 0; after_acquire < 1 + int'(has_dirty_bytes()); after_acquire++) begin
      string name = "one_bank_tries_hits_first";
      if (interleave) name = "one_bank_tries_interleaved";
      if (after_acquire) name = {name, "_after_acquire"};
      one_bank_tries(interleave[0], after_acquire[0], round++, hit, miss);
      measure({name, "_hit_lanes"}, hit, 36);
      inform({name, "_returned_lanes"}, miss);
    end
endtask
