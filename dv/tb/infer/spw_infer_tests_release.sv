// DR-27: an acquire behind a store that waits for a write-through entry

// AW is held, and one-word stores to fresh lines are sent one at a time
// until one is still unanswered 10 cycles later, which is the store that
// waits in issue for an entry.
task axi_buffer_wait_round(int round, inout int worst);
  string what = $sformatf("acquire behind a store waiting for a write-through entry, round %0d",
                          round);
  bit [31:0] base = 32'h27b0_0000 + 32'(round << 8);
  spw_req stores[$];
  spw_req blocker;
  spw_req acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_CLUSTER);
  spw_req hit = load_words(dirty_probe(), 1);

  wait_epoch_quiet();
  axi.hold_aw = 1'b1;
  for (int n = 0; n < 40 && blocker == null; n++) begin
    spw_req store = store_words(cache_addr(32'h7c00 + round, 110 + n), 1, base + 32'(n));
    send(store);
    stores.push_back(store);
    cycles(10);
    if (!store.done) blocker = store;
  end
  if (blocker == null) fail({what, ": 40 stores answered with AW held"});
  blocked_round(what, blocker, acq, hit, 100 + 7 * round);
  axi.hold_aw = 1'b0;
  blocked_round_end(what, acq, hit, worst);
  $display("%s: store %0d waited", what, stores.size());
  foreach (stores[n]) wait_answer(stores[n], 2000, what);
  drain();
  axi_settle();
endtask

task axi_acquire_behind_wait();
  int worst_payload = 0;
  int worst_buffer = 0;
  carve(1);
  set_fill_latency(20);
  do_req(store_words(dirty_probe(), 1, 32'h0be0_0000));
  for (int round = 0; round < 3; round++) payload_wait_round(round, worst_payload);
  for (int round = 0; round < 3; round++) axi_buffer_wait_round(round, worst_buffer);
  measure("acquire_issue_behind_payload_wait", worst_payload, 3);
  measure("acquire_issue_behind_buffer_wait", worst_buffer, 3);
  device_release();
endtask
