// stores to two blocks while their writes wait behind held AW and W

task wt_merge_held();
  bit [SPW_ADDR_W-1:0] line = cache_addr(32'h7b00, 23);
  bit [3:0] strobes[4] = '{4'b1111, 4'b0011, 4'b1100, 4'b0110};
  spw_req all = new(SPW_OP_STORE);
  spw_req last;
  spw_req rel;
  int first;
  int writes;

  carve(2);
  axi.set_latency(20, 20, 20, 20);
  first = axi.log.size();
  axi.hold_aw = 1'b1;
  axi.hold_w = 1'b1;

  // 24 words spread over both halves, then four of them again with new values
  for (int k = 0; k < 28; k++) begin
    spw_req st = new(SPW_OP_STORE);
    int word = k < 24 ? (5 * k) % 32 : (5 * (k - 20)) % 32;
    bit [31:0] value = {8'(k), 8'(k + 8'h40), 8'(k + 8'h80), 8'(k + 8'hc0)};
    st.set_lane(0, line + SPW_ADDR_W'(4 * word), value, strobes[k%4]);
    all.set_lane(k, line + SPW_ADDR_W'(4 * word), value, strobes[k%4]);
    send(st);
    last = st;
  end
  wait_answer(last, 2000, "last store behind the held AW");
  cycles(50);
  axi.hold_aw = 1'b0;
  axi.hold_w = 1'b0;

  release_fence(SPW_SCOPE_DEVICE, rel);
  if (rel.fence_err) fail("release after the merged stores completed with an error");
  axi_settle();
  writes = axi.log.size() - first;
  $display("wt_merge_held: %0d writes for 28 stores", writes);
  if (writes >= 28) fail($sformatf("%0d writes for 28 stores to two blocks, none merged", writes));
  expect_write_through(all, first, "stores merged behind a held AW");

  do_req(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
  do_req(load_words(line, 32));
endtask
