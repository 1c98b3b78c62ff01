// loads and stores with an empty lane mask

function spw_req empty_request(bit store);
  spw_req r = new(store ? SPW_OP_STORE : SPW_OP_LOAD);
  return r;
endfunction

// idle long enough that a second beat for an answered id finds it free and fails
task empty_quiet();
  drain();
  cycles(20);
endtask

task empty_alone(int ways);
  string kinds[2] = '{"load", "store"};
  foreach (kinds[store]) begin
    string what = $sformatf("empty %s alone at W = %0d", kinds[store], ways);
    spw_req r = empty_request(store[0]);
    send(r);
    wait_answer(r, 100, what);
    if (r.latency() < 4) fail($sformatf("%s: answered in cycle %0d, before cycle 4", what, r.latency()));
    measure($sformatf("empty_%s_latency_w%0d", kinds[store], ways), r.latency(), 4);
    empty_quiet();
  end
endtask

task empty_back_to_back(int ways);
  spw_req group[$];
  env.driver.gap_pct = 0;
  for (int n = 0; n < 6; n++) group.push_back(empty_request(n % 2));
  foreach (group[n]) send(group[n]);
  foreach (group[n])
    wait_answer(group[n], 200, $sformatf("empty request %0d of 6 back to back at W = %0d", n, ways));
  for (int n = 1; n < group.size(); n++)
    if (group[n].accepted_at != group[n-1].accepted_at + 1)
      $display("empty request %0d accepted at edge %0d, the one before at %0d", n,
               group[n].accepted_at, group[n-1].accepted_at);
  empty_quiet();
endtask

// ordinary requests on either side of each empty one; the cache lanes go in
// only with ways carved out
task empty_mixed(int ways, int round);
  string what = $sformatf("mixed at W = %0d, round %0d", ways, round);
  bit [31:0] base = 32'he390_0000 + 32'(round << 12);
  spw_req group[$];
  spw_req probe;
  group.push_back(store_words(spad_addr(4096 + 256 * round), 8, base));
  group.push_back(empty_request(0));
  group.push_back(load_words(spad_addr(4096 + 256 * round), 8));
  group.push_back(empty_request(1));
  if (ways != 0) begin
    group.push_back(load_words(cache_addr(32'h3e00 + round, 40 + round), 4));
    group.push_back(empty_request(0));
    group.push_back(store_words(cache_addr(32'h3e80 + round, 41 + round), 4, base + 32'h100));
    group.push_back(empty_request(1));
    group.push_back(load_words(cache_addr(32'h3e80 + round, 41 + round), 4));
  end
  group.push_back(empty_request(round % 2));
  group.push_back(load_words(spad_addr(4096 + 256 * round + 4), 32, 0));
  foreach (group[n]) send(group[n]);
  foreach (group[n]) wait_answer(group[n], 2000, $sformatf("%s, request %0d", what, n));
  empty_quiet();

  // later requests still answered
  probe = load_words(spad_addr(4096 + 256 * round), 8);
  send(probe);
  wait_answer(probe, 100, {what, ", scratchpad load after the group"});
  for (int lane = 0; lane < 8; lane++) expect_word(probe, lane, base + 32'(lane), what);
  empty_quiet();
endtask

task empty_lane_mask();
  int sizes[2] = '{0, 2};

  // spent so that the closing release is checked against the model
  device_release();

  foreach (sizes[n]) begin
    if (sizes[n] != 0) map_carve(sizes[n]);
    empty_alone(sizes[n]);
    empty_back_to_back(sizes[n]);
    for (int round = 0; round < 3; round++) begin
      env.driver.gap_pct = round == 2 ? 30 : 0;
      empty_mixed(sizes[n], round + 4 * n);
    end
    env.driver.gap_pct = 0;
  end
  device_release();
endtask
