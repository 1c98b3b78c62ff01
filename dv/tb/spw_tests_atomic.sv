// operand edge values: integer extremes, fp32 zeros, subnormals, infinities,
// NaNs, the largest finite value and round-to-nearest-even ties
bit [31:0] amo_edges[] = '{
    32'h0000_0000,
    32'h0000_0001,
    32'h7fff_ffff,
    32'h8000_0000,
    32'hffff_ffff,
    32'h8000_0001,
    32'h3f80_0000,
    32'hbf80_0000,
    32'h3380_0000,
    32'h3380_0001,
    32'h4b80_0000,
    32'h7f7f_ffff,
    32'hff7f_ffff,
    32'h7380_0000,
    32'h0080_0000,
    32'h8080_0000,
    32'h007f_ffff,
    32'h7f80_0000,
    32'hff80_0000,
    32'h7fc0_0001,
    32'hffc0_0000,
    32'h3f80_0001
};

function spw_req amo_new(bit [SPW_AMO_W-1:0] op, bit [SPW_SCOPE_W-1:0] scope);
  spw_req r = new(SPW_OP_ATOMIC);
  r.amo_op = op;
  r.scope = scope;
  return r;
endfunction

function void amo_lane(spw_req r, int lane, bit [SPW_ADDR_W-1:0] address, bit [31:0] operand,
                       bit [31:0] compare = 0);
  r.set_lane(lane, address, operand, 4'($urandom));
  r.cmp[lane] = compare;
endfunction

function bit [SPW_ADDR_W-1:0] amo_word(bit cache, int index);
  if (cache) return cache_addr(32'h51 + index / 1024, (index / 32) % 256, index % 32);
  return spad_addr(32'h2000 + index * 4);
endfunction

// Every op over every pair of edge values, one word per lane. The words are
// stored first, so the old values are known to the model.
task amo_edge_sweep(bit cache, bit [SPW_SCOPE_W-1:0] scope);
  int pairs = amo_edges.size() * amo_edges.size();
  for (int op = 0; op <= int'(SPW_AMO_FADD); op++) begin
    for (int first = 0; first < pairs; first += SPW_LANES) begin
      spw_req init = new(SPW_OP_STORE);
      spw_req r = amo_new(SPW_AMO_W'(op), scope);
      spw_req check;
      int count = pairs - first < SPW_LANES ? pairs - first : SPW_LANES;
      for (int lane = 0; lane < count; lane++) begin
        int pair = first + lane;
        bit [31:0] old = amo_edges[pair/amo_edges.size()];
        bit [31:0] operand = amo_edges[pair%amo_edges.size()];
        init.set_lane(lane, amo_word(cache, lane), old);
        amo_lane(r, lane, amo_word(cache, lane), operand, lane % 2 == 0 ? old : ~old);
      end
      do_req(init);
      do_req(r);
      check = load_words(amo_word(cache, 0), count, 0);
      for (int lane = 0; lane < count; lane++) check.set_lane(lane, amo_word(cache, lane));
      do_req(check);
      for (int lane = 0; lane < count; lane++) begin
        int pair = first + lane;
        bit [31:0] old = amo_edges[pair/amo_edges.size()];
        bit [31:0] expect_new = 32'(spw_model_amo(op, int'(old), int'(r.wdata[lane]),
                                                  int'(r.cmp[lane])));
        if (r.data[lane] != old)
          fail($sformatf("op %0d lane %0d: returned %h, word held %h", op, lane, r.data[lane], old));
        if (check.data[lane] != expect_new)
          fail($sformatf("op %0d lane %0d: %h with operand %h left %h, expected %h", op, lane,
                         old, r.wdata[lane], check.data[lane], expect_new));
      end
    end
  end
endtask

task amo_ops_spad();
  amo_edge_sweep(1'b0, SPW_SCOPE_TILE);
  amo_edge_sweep(1'b0, SPW_SCOPE_DEVICE);
endtask

task amo_ops_cache();
  carve(2);
  amo_edge_sweep(1'b1, SPW_SCOPE_TILE);
endtask

task amo_ops_far();
  carve(2);
  busy_l2(60, 10);
  amo_edge_sweep(1'b1, SPW_SCOPE_DEVICE);
endtask

// lanes to one word in one request, then fp32 adds back to back
task amo_same_word();
  bit [SPW_ADDR_W-1:0] words[3];
  carve(2);
  words[0] = spad_addr(32'h3000);
  words[1] = cache_addr(32'h77, 9, 5);
  words[2] = cache_addr(32'h78, 9, 6);
  foreach (words[w]) begin
    for (int op = 0; op <= int'(SPW_AMO_FADD); op++) begin
      spw_req init = store_words(words[w], 1, 32'h3f80_0000);
      spw_req r = amo_new(SPW_AMO_W'(op), w == 2 ? SPW_SCOPE_DEVICE : SPW_SCOPE_TILE);
      spw_req check = load_words(words[w], 1);
      bit [31:0] value = 32'h3f80_0000;
      do_req(init);
      for (int lane = 0; lane < SPW_LANES; lane++)
        amo_lane(r, lane, words[w], lane % 3 == 0 ? 32'h3380_0000 : 32'h4000_0000 + 32'(lane),
                 lane % 4 == 1 ? value : 32'h1234_5678);
      do_req(r);
      for (int lane = 0; lane < SPW_LANES; lane++) begin
        if (r.data[lane] != value)
          fail($sformatf("word %0d op %0d lane %0d returned %h, expected %h in lane order", w, op,
                         lane, r.data[lane], value));
        value = 32'(spw_model_amo(op, int'(value), int'(r.wdata[lane]), int'(r.cmp[lane])));
      end
      do_req(check);
      if (check.data[0] != value)
        fail($sformatf("word %0d op %0d: final %h, expected %h", w, op, check.data[0], value));
    end
  end

  // fp32 adds to one word, one request after another without waiting
  begin
    spw_req reqs[$];
    spw_req check;
    bit [31:0] value = 32'h0000_0000;
    do_req(store_words(words[1], 1, value));
    for (int i = 0; i < 40; i++) begin
      spw_req r = amo_new(SPW_AMO_FADD, SPW_SCOPE_TILE);
      amo_lane(r, 0, words[1], 32'h3dcc_cccd + 32'(i));
      send(r);
      reqs.push_back(r);
    end
    foreach (reqs[i]) wait_done(reqs[i]);
    foreach (reqs[i]) begin
      if (reqs[i].data[0] != value)
        fail($sformatf("fadd %0d returned %h, expected %h", i, reqs[i].data[0], value));
      value = 32'(spw_model_amo(int'(SPW_AMO_FADD), int'(value), int'(reqs[i].wdata[0]), 0));
    end
    check = load_words(words[1], 1);
    do_req(check);
    if (check.data[0] != value) fail($sformatf("fadd chain left %h, expected %h", check.data[0], value));
  end
endtask

// a far atomic to a line with dirty bytes: the bytes reach L2 first
task amo_far_dirty();
  bit [SPW_ADDR_W-1:0] line = cache_addr(32'h99, 17, 0);
  spw_req st = new(SPW_OP_STORE);
  spw_req r = amo_new(SPW_AMO_ADD, SPW_SCOPE_DEVICE);
  spw_req rel;
  bit [31:0] dirty_word;
  carve(1);
  busy_l2(40, 10);
  do_req(load_words(line, 32));
  for (int lane = 0; lane < 32; lane += 3)
    st.set_lane(lane, line + SPW_ADDR_W'(lane * 4), 32'hd1d1_0000 + 32'(lane), 4'b0110);
  st.set_lane(7, line + 28, 32'h0000_0100, 4'hf);
  do_req(st);
  dirty_word = 32'h0000_0100;
  amo_lane(r, 0, line + 28, 32'h0000_0023);
  amo_lane(r, 1, line + 64 + 8, 32'h0000_0001);
  do_req(r);
  if (r.data[0] != dirty_word) fail($sformatf("far add returned %h, expected the dirty %h", r.data[0], dirty_word));
  release_fence(SPW_SCOPE_DEVICE, rel);
  if (l2.tile_read(line + 28) != 32'h0000_0123)
    fail($sformatf("L2 word %h, expected the atomic result 00000123", l2.tile_read(line + 28)));
  for (int lane = 0; lane < 32; lane += 3) begin
    bit [31:0] word = l2.tile_read(line + SPW_ADDR_W'(lane * 4));
    if (word[23:8] != 16'hd100)
      fail($sformatf("L2 lane %0d word %h lost the dirty bytes", lane, word));
  end
  // the line comes back from L2 with the result
  do_req(load_words(line, 32));
endtask

// 32 far atomics with a slow, back-pressured L2: 16 are outstanding at once
task amo_far_many();
  spw_req r = amo_new(SPW_AMO_XOR, SPW_SCOPE_SYSTEM);
  spw_req s = amo_new(SPW_AMO_MAXU, SPW_SCOPE_CLUSTER);
  carve(3);
  l2.set_latency(100, 140, 60, 60);
  busy_l2(50, 20);
  for (int lane = 0; lane < SPW_LANES; lane++) begin
    amo_lane(r, lane, cache_addr(32'h123 + lane, lane % 4, lane), 32'h0101_0101 * 32'(lane));
    amo_lane(s, lane, cache_addr(32'h123 + lane, lane % 4, lane), 32'h8000_0000 + 32'(lane));
  end
  send(r);
  send(s);
  wait_done(r);
  wait_done(s);
  measure_min("far_atomics_outstanding", l2.max_atomics, SPW_FAR_AMOS);
endtask

// atomics mixed with loads and stores to other words of the same lines
task amo_mixed();
  carve(2);
  busy_l2(70, 10);
  do_req(store_words(spad_addr(32'h800), 16, 32'h5eed_0000));
  for (int round = 0; round < 60; round++) begin
    spw_req a = amo_new(SPW_AMO_W'($urandom_range(int'(SPW_AMO_FADD))),
                        $urandom_range(3) == 0 ? SPW_SCOPE_DEVICE : SPW_SCOPE_TILE);
    spw_req st = new(SPW_OP_STORE);
    spw_req ld = new(SPW_OP_LOAD);
    for (int lane = 0; lane < SPW_LANES; lane++) begin
      int set = $urandom_range(3);
      int tag = 32'h400 + $urandom_range(5);
      if ($urandom_range(1)) amo_lane(a, lane, cache_addr(tag, set, $urandom_range(3)), $urandom, $urandom);
      if ($urandom_range(1)) st.set_lane(lane, cache_addr(tag, set, 4 + $urandom_range(27)), $urandom, 4'($urandom));
      if ($urandom_range(1)) ld.set_lane(lane, cache_addr(tag, set, $urandom_range(31)));
      if ($urandom_range(3) == 0) amo_lane(a, lane, spad_addr(32'h800 + 4 * $urandom_range(15)), $urandom);
    end
    send(ld);
    send(st);
    send(a);
    wait_done(a);
    if (round % 10 == 9) begin
      spw_req rel;
      release_fence(SPW_SCOPE_DEVICE, rel);
    end
  end
  drain();
endtask

// unsupported codes and lanes in error
task amo_errors();
  spw_req r;
  carve(1);
  clear_errors();
  for (int op = 11; op < 16; op++) begin
    r = amo_new(SPW_AMO_W'(op), SPW_SCOPE_TILE);
    amo_lane(r, 0, spad_addr(32'h40), 1);
    amo_lane(r, 5, cache_addr(3, 3, 3), 1);
    do_req(r);
    if (r.got_err != 32'h21) fail($sformatf("op %0d: error lanes %h", op, r.got_err));
  end
  check_errors("bad atomic op");
  clear_errors();
  r = amo_new(SPW_AMO_ADD, SPW_SCOPE_TILE);
  amo_lane(r, 0, spad_addr(32'h41), 1);
  amo_lane(r, 1, spad_addr(32'h44), 1);
  amo_lane(r, 2, cache_addr(3, 3, 4), 1);
  do_req(r);
  if (r.got_err != 32'h1) fail($sformatf("misaligned atomic: error lanes %h", r.got_err));
  check_errors("misaligned atomic");
endtask
