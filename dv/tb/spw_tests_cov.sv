// four load groups on each of 16 lines whose fills are held fill the park
// pool, and the fifth request waits at D for park entries; 16 lines leave
// MSHR credits free, which every load group reserves at D
task cov_park_pool_full();
  spw_req requests[5];
  carve(6);
  foreach (requests[round]) begin
    requests[round] = new(SPW_OP_LOAD);
    for (int lane = 0; lane < 16; lane++)
      requests[round].set_lane(lane, cache_addr(32'h5100, 40 + lane, 3 + 5 * round));
  end
  for (int lane = 0; lane < 16; lane++) hold_fill(cache_addr(32'h5100, 40 + lane));

  foreach (requests[round]) send(requests[round]);
  wait_accepted(requests[3]);
  cycles(80);
  foreach (requests[round])
    if (requests[round].done) fail("a load answered while every fill of its lines was held");

  for (int lane = 0; lane < 16; lane++) free_fill(cache_addr(32'h5100, 40 + lane));
  foreach (requests[round]) wait_done(requests[round]);
endtask

// back-to-back stores that each evict a dirty line of the same set read the
// victim's banks while pushing their own words, so the write queues of
// those eight banks fill; one even and one odd set cover all sixteen banks
task cov_bank_queues_full();
  spw_req rel;
  carve(6);
  for (int parity = 0; parity < 2; parity++) begin
    int set = 60 + parity;
    for (int way = 0; way < SPW_WAYS; way++)
      do_req(store_words(cache_addr(32'h5200 + way, set), SPW_LANES, 32'h5200_0000 + 32'(way << 8)));
    for (int round = 0; round < 8; round++)
      send(store_words(cache_addr(32'h5210 + round, set), SPW_LANES,
                       32'h5210_0000 + 32'(round << 8)));
    drain();
    for (int round = 0; round < 8; round++)
      do_req(load_words(cache_addr(32'h5210 + round, set), SPW_LANES));
  end
  release_fence(SPW_SCOPE_DEVICE, rel);
endtask

// a far atomic sent after an acquire waits for the older epoch's loads,
// one primary and one parked on its line, to be answered
task cov_atomic_behind_old_load();
  bit [SPW_ADDR_W-1:0] x = cache_addr(32'h5300, 90);
  bit [SPW_ADDR_W-1:0] a = cache_addr(32'h5301, 91);
  spw_req first;
  spw_req parked;
  spw_req amo;
  carve(2);
  do_req(store_words(a, 4, 32'h0000_0040));
  hold_fill(x);
  first = load_words(x, 1);
  parked = load_words(x + 64, 1);
  send(first);
  send(parked);
  send(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  amo = amo_new(SPW_AMO_ADD, SPW_SCOPE_DEVICE);
  amo_lane(amo, 0, a + 4, 32'h0000_0005);
  send(amo);
  wait_accepted(amo);
  cycles(80);
  if (amo.done) fail("far atomic answered while a load of an older epoch was unanswered");

  free_fill(x);
  wait_done(amo);
  if (!first.done || !parked.done)
    fail("far atomic answered before the older loads");
  if (amo.data[0] != 32'h0000_0041)
    fail($sformatf("far add returned %h, expected the stored 00000041", amo.data[0]));
endtask

// a store admitted after an early write-back re-dirties the line whose
// WRITE is still held at the port
task cov_store_during_write_back();
  spw_req rel;
  carve(2);
  for (int line = 0; line <= SPW_STORE_ADMIT; line++)
    do_req(store_words(cache_addr(32'h5400 + line / 64, line % 64), 4, 32'h5400_0000 + 32'(line << 8)));
  l2.hold_writes = 1'b1;
  for (int round = 0; round < 3; round++) begin
    int young = SPW_STORE_ADMIT + 1 + round;
    send(store_words(cache_addr(32'h5400 + young / 64, young % 64), 4, 32'h5500_0000 + 32'(young << 8)));
    send(store_words(cache_addr(32'h5400, round), 2, 32'h5600_0000 + 32'(round << 8)));
  end
  cycles(200);
  l2.hold_writes = 1'b0;
  drain();
  release_fence(SPW_SCOPE_DEVICE, rel);
endtask

// acquires with no cache ways move the floor along with the epoch, and the
// first sweep after the carve-out starts from there
task cov_acquire_no_ways();
  spw_req rel;
  for (int round = 0; round < 10; round++) begin
    do_req(store_words(spad_addr(32'h3000 + round * 128), 8, 32'h7700_0000 + 32'(round << 8)));
    do_req(fence(SPW_FENCE_ACQUIRE, round % 2 ? SPW_SCOPE_DEVICE : SPW_SCOPE_CLUSTER));
    do_req(load_words(spad_addr(32'h3000 + round * 128), 8));
  end
  carve(2);
  do_req(store_words(cache_addr(32'h5500, 5), 8, 32'h5500_0000));
  do_req(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  do_req(load_words(cache_addr(32'h5500, 5), 16));
  release_fence(SPW_SCOPE_DEVICE, rel);
endtask

// three evicted dirty lines wait with their WRITEs held, more than the
// adapter can take, so at least one stays in the write-back buffer while
// nine acquires take the epoch all the way round to its capture epoch
task cov_write_back_across_wrap();
  bit [SPW_ADDR_W-1:0] first = cache_addr(32'h5600, 30);
  spw_req rel;
  carve(1);
  do_req(store_words(first, SPW_LANES, 32'h5600_0000));
  l2.hold_writes = 1'b1;
  for (int tag = 1; tag < 4; tag++)
    do_req(store_words(cache_addr(32'h5600 + tag, 30), SPW_LANES, 32'h5600_0000 + 32'(tag << 12)));
  for (int round = 0; round < 9; round++) do_req(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  l2.hold_writes = 1'b0;
  release_fence(SPW_SCOPE_DEVICE, rel);
  do_req(load_words(first, SPW_LANES));
endtask
