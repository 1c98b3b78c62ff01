task spad_basic();
  spw_req r;
  spw_req s;

  // every lane, random strobes
  s = new(SPW_OP_STORE);
  for (int lane = 0; lane < SPW_LANES; lane++)
    s.set_lane(lane, spad_addr(32'h100 + lane * 4), $urandom, 4'($urandom));
  do_req(s);
  do_req(load_words(spad_addr(32'h100), 32));

  // full words, then a load of every lane
  do_req(store_words(spad_addr(32'h100), 32, 32'hc0de_0000));
  r = load_words(spad_addr(32'h100), 32);
  do_req(r);
  for (int lane = 0; lane < SPW_LANES; lane++)
    if (r.data[lane] != 32'hc0de_0000 + 32'(lane))
      fail($sformatf("spad lane %0d: expected %h, seen %h", lane, 32'hc0de_0000 + lane,
                     r.data[lane]));

  // higher lane wins on one word, also with partial strobes
  s = new(SPW_OP_STORE);
  for (int lane = 0; lane < SPW_LANES; lane++)
    s.set_lane(lane, spad_addr(32'h400), 32'h1111_1111 * (lane % 15 + 1),
               lane >= 28 ? 4'(1 << (lane - 28)) : 4'hf);
  do_req(s);
  r = load_words(spad_addr(32'h400), 2, 0);
  do_req(r);
  if (r.data[0] != {8'(8'h11 * (31 % 15 + 1)), 8'(8'h11 * (30 % 15 + 1)), 8'(8'h11 * (29 % 15 + 1)),
                    8'(8'h11 * (28 % 15 + 1))})
    fail($sformatf("higher lane wins: seen %h", r.data[0]));

  // empty strobe writes nothing
  s = new(SPW_OP_STORE);
  s.set_lane(3, spad_addr(32'h400), 32'hffff_ffff, 4'h0);
  do_req(s);
  do_req(load_words(spad_addr(32'h400), 1));

  // bank conflicts: every lane in bank 5 on its own row
  s = new(SPW_OP_STORE);
  for (int lane = 0; lane < SPW_LANES; lane++)
    s.set_lane(lane, spad_addr(lane * 256 + 5 * 16 + (lane % 4) * 4), $urandom);
  do_req(s);
  measure("spad_one_bank_store", s.latency(), 36);
  r = new(SPW_OP_LOAD);
  for (int lane = 0; lane < SPW_LANES; lane++)
    r.set_lane(lane, spad_addr(lane * 256 + 5 * 16 + (lane % 4) * 4));
  do_req(r);
  measure("spad_one_bank_load", r.latency(), 36);

  // random traffic with gaps
  env.driver.gap_pct = 30;
  random_traffic(400, 100, 40, 0, 1, 1, 0);
endtask

task carve_apb();
  bit [31:0] value;
  reg_expect(REG_ID, 32'hffff_ffff, 32'h5357_0101, "ID");
  reg_expect(REG_CARVE, 32'h7, 0, "CARVE at reset");
  reg_expect(REG_STATUS, 32'h77, 0, "STATUS at reset");
  reg_write(REG_CARVE, 32'h7, 1'b1);
  reg_expect(REG_CARVE, 32'h7, 0, "CARVE after refused write");
  reg_read(12'h040, value, 1'b1);
  if (value != 0) fail($sformatf("unmapped read returned %h", value));
  reg_write(12'h040, 32'h1, 1'b1);
  reg_write(REG_ID, 32'h0);
  reg_expect(REG_ID, 32'hffff_ffff, 32'h5357_0101, "ID after write");

  // rows above 192 KiB change owner at CARVE 2
  do_req(store_words(spad_addr(32'h0_0200), 32, 32'h0101_0000));
  do_req(store_words(spad_addr(32'h3_8000), 32, 32'h0202_0000));
  reg_write(REG_IRQ_ENABLE, 32'h100);
  carve(2);
  reg_expect(REG_CARVE, 32'h7, 2, "CARVE");
  do_req(load_words(spad_addr(32'h0_0200), 32));
  begin
    spw_req r = load_words(spad_addr(32'h3_8000), 4);
    do_req(r);
    if (r.got_err != 4'hf) fail("offset 0x38000 with two ways not in error");
  end
  clear_errors();

  // CARVE_DONE raises irq while enabled
  reg_write(REG_CARVE, 32'h3);
  reg_write(REG_CARVE, 32'h4, 1'b1);
  begin
    int polls = 0;
    do begin
      reg_read(REG_STATUS, value);
      if (++polls > 5000) fail("CARVE 3: no CARVE_DONE");
    end while (!value[1]);
  end
  cycles(2);
  if (!vif.irq) fail("irq low with CARVE_DONE set and enabled");
  reg_write(REG_STATUS, 32'h2);
  cycles(2);
  if (vif.irq) fail("irq high after CARVE_DONE was cleared");
  sb.set_map(3, sb.spad_base);
  reg_expect(REG_STATUS, 32'h73, 32'h30, "STATUS after CARVE 3");

  // the current value completes at once
  reg_write(REG_CARVE, 32'h3);
  reg_expect(REG_STATUS, 32'h3, 32'h2, "CARVE of the current value");
  reg_write(REG_STATUS, 32'h2);

  // back to scratchpad only, then the returned rows take data again
  carve(0);
  do_req(store_words(spad_addr(32'h3_8000), 32, 32'h0303_0000));
  do_req(load_words(spad_addr(32'h3_8000), 32));
  do_req(load_words(spad_addr(32'h0_0200), 32));
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

task cache_miss_hit();
  spw_req r;
  bit [SPW_ADDR_W-1:0] address = cache_addr(32'h200, 5, 3);
  carve(1);
  l2.set_latency(30, 30, 60, 60);
  r = load_words(address, 1);
  do_req(r);
  if (reads_of(address) != 1) fail($sformatf("miss sent %0d READs", reads_of(address)));
  $display("FIGURE miss_latency %0d", r.latency());
  r = load_words(address, 1);
  do_req(r);
  if (reads_of(address) != 1) fail("hit sent a READ");
  measure("hit_latency_single", r.latency(), 4);
  r = load_words(cache_addr(32'h200, 5), 32);
  do_req(r);
  if (reads_of(address) != 1) fail("32-lane hit sent a READ");
endtask

task store_load_wv();
  spw_req r;
  bit [SPW_ADDR_W-1:0] first = cache_addr(32'h300, 9, 7);
  bit [SPW_ADDR_W-1:0] whole = cache_addr(32'h301, 10);
  carve(2);
  do_req(store_words(first, 1, 32'hfeed_0001));
  r = load_words(first, 1);
  do_req(r);
  if (r.data[0] != 32'hfeed_0001) fail($sformatf("store then load: %h", r.data[0]));
  if (reads_of(first) != 0) fail("a load of a fully written word sent a READ");

  // a partial word needs the line
  do_req(store_words(first + 4, 1, 32'h0000_beef, 4, 4'b0011));
  r = load_words(first + 4, 1);
  do_req(r);
  if (r.data[0][15:0] != 16'hbeef) fail($sformatf("partial store then load: %h", r.data[0]));

  // a fully written line never reads
  do_req(store_words(whole, 32, 32'h7000_0000));
  r = load_words(whole, 32);
  do_req(r);
  if (reads_of(whole) != 0) fail("a load of a fully written line sent a READ");
  for (int lane = 0; lane < 32; lane++)
    if (r.data[lane] != 32'h7000_0000 + 32'(lane)) fail("fully written line read back wrong");
endtask

task hit_latency();
  spw_req r;
  int worst = 0;
  bit [SPW_ADDR_W-1:0] line = cache_addr(32'h400, 33);
  carve(2);
  do_req(load_words(line, 32));
  for (int n = 0; n < 20; n++) begin
    r = load_words(line + SPW_ADDR_W'($urandom_range(31) * 4), $urandom_range(32, 1), 0);
    do_req(r);
    if (r.latency() > worst) worst = r.latency();
  end
  measure("hit_latency", worst, 4);
  worst = 0;
  for (int n = 0; n < 10; n++) begin
    r = load_words(spad_addr(n * 64), 4);
    do_req(r);
    if (r.latency() > worst) worst = r.latency();
  end
  measure("spad_hit_latency", worst, 4);
endtask

task secondary_miss();
  spw_req group[$];
  bit [SPW_ADDR_W-1:0] line = cache_addr(32'h500, 77);
  carve(2);
  l2.set_latency(120, 120, 60, 60);
  for (int n = 0; n < 6; n++) begin
    spw_req r = load_words(line + SPW_ADDR_W'(n * 16), 4);
    group.push_back(r);
    send(r);
  end
  begin
    spw_req r = load_words(line, 32);
    group.push_back(r);
    send(r);
  end
  drain();
  if (reads_of(line) != 1) fail($sformatf("secondary misses sent %0d READs", reads_of(line)));
endtask

task hit_under_miss();
  spw_req slow;
  spw_req fast;
  bit [SPW_ADDR_W-1:0] warm = cache_addr(32'h600, 12);
  bit [SPW_ADDR_W-1:0] cold = cache_addr(32'h601, 13);
  carve(2);
  do_req(load_words(warm, 8));
  l2.line_read_lat[line_of(cold)] = 200;
  slow = load_words(cold, 8);
  fast = load_words(warm, 8);
  send(slow);
  send(fast);
  wait_done(fast);
  if (slow.done) fail("hit answered only after the older miss");
  measure("hit_under_miss_latency", fast.latency(), 4);
  wait_done(slow);
endtask

task fill_under_dirty();
  spw_req s;
  spw_req r;
  bit [SPW_ADDR_W-1:0] line = cache_addr(32'h700, 40);
  carve(2);
  l2.set_latency(50, 50, 60, 60);
  s = store_words(line, 32, 32'h5a5a_0000, 4, 4'b0101);
  for (int lane = 0; lane < 32; lane++) s.wdata[lane] = 32'hd000_00d0 + {8'(lane), 16'h0, 8'(lane)};
  do_req(s);

  // another tile writes the whole line before this tile first reads it
  for (int word = 0; word < 32; word++)
    l2.tile_write(1, line + SPW_ADDR_W'(word * 4), 32'h8800_8800 + 32'(word) * 32'h0001_0001);
  r = load_words(line, 32);
  do_req(r);
  // the stored bytes are still dirty unless something wrote them back
  if (l2.writes == 0) for (int lane = 0; lane < 32; lane++) begin
    bit [31:0] vt = 32'h8800_8800 + 32'(lane) * 32'h0001_0001;
    bit [31:0] expected = (s.wdata[lane] & 32'h00ff_00ff) | (vt & 32'hff00_ff00);
    if (r.data[lane] != expected)
      fail($sformatf("fill under dirty lane %0d: expected %h, seen %h", lane, expected, r.data[lane]));
  end
endtask

task store_fill_in_flight();
  spw_req early;
  spw_req s;
  spw_req late;
  bit [SPW_ADDR_W-1:0] line = cache_addr(32'h800, 90);
  bit [31:0] old[8];
  carve(2);
  l2.line_read_lat[line_of(line)] = 150;
  for (int lane = 0; lane < 8; lane++) old[lane] = l2.tile_read(line + SPW_ADDR_W'(lane * 4));
  early = load_words(line, 8);
  send(early);
  cycles(10);
  s = store_words(line, 4, 32'h1234_0000);
  send(s);
  late = load_words(line, 8);
  send(late);
  drain();
  for (int lane = 0; lane < 8; lane++) begin
    if (early.data[lane] != old[lane])
      fail($sformatf("load ahead of the store lane %0d: %h, L2 %h", lane, early.data[lane],
                     old[lane]));
    if (lane < 4 && late.data[lane] != 32'h1234_0000 + 32'(lane))
      fail($sformatf("load after the store lane %0d: %h", lane, late.data[lane]));
    if (lane >= 4 && late.data[lane] != old[lane])
      fail($sformatf("load after the store lane %0d: %h, L2 %h", lane, late.data[lane],
                     old[lane]));
  end
  if (reads_of(line) != 1) fail($sformatf("%0d READs for one line", reads_of(line)));
endtask

task set_all_pending();
  spw_req first;
  spw_req parked;
  spw_req s;
  spw_req late;
  carve(1);
  l2.line_read_lat[line_of(cache_addr(32'h900, 20))] = 150;
  first = load_words(cache_addr(32'h900, 20), 4);
  send(first);
  cycles(5);
  parked = load_words(cache_addr(32'h901, 20), 4);
  send(parked);
  s = store_words(cache_addr(32'h902, 20), 4, 32'habcd_0000);
  send(s);
  late = load_words(cache_addr(32'h902, 20), 4);
  send(late);
  begin
    spw_req other = load_words(cache_addr(32'h903, 21), 4);
    send(other);
    wait_done(other);
    if (parked.done) fail("load parked on a full set answered before the fill");
  end
  drain();
  for (int lane = 0; lane < 4; lane++)
    if (late.data[lane] != 32'habcd_0000 + 32'(lane)) fail("store parked on a full set lost");
endtask

task lane_errors();
  spw_req r;
  bit [31:0] value;
  r = new(SPW_OP_LOAD);
  r.set_lane(4, cache_addr(32'ha00, 3));
  r.set_lane(9, spad_addr(32'h10) + 1);
  r.set_lane(11, spad_addr(32'h20));
  do_req(r);
  if (r.got_err != 32'h0000_0210) fail($sformatf("error lanes %h", r.got_err));
  check_errors("no ways and misaligned");
  reg_write(REG_IRQ_ENABLE, 32'h0ff);
  cycles(2);
  if (!vif.irq) fail("irq low with errors enabled");
  clear_errors();
  check_errors("after clearing");
  cycles(2);
  if (vif.irq) fail("irq high after clearing ERR_STATUS");

  // a store with errors writes only its good lanes
  r = new(SPW_OP_STORE);
  r.set_lane(0, spad_addr(32'h30) + 2, 32'h1);
  r.set_lane(1, spad_addr(32'h30), 32'h2);
  do_req(r);
  if (r.got_err != 32'h1) fail("misaligned store lane not in error");
  do_req(load_words(spad_addr(32'h30), 1));
  check_errors("misaligned store");
  clear_errors();

  carve(2);
  r = new(SPW_OP_LOAD);
  r.set_lane(0, spad_addr(32'h3_0000));
  r.set_lane(1, spad_addr(32'h3_fffc));
  r.set_lane(2, cache_addr(32'ha01, 3));
  r.set_lane(3, spad_addr(32'h2_fffc));
  do_req(r);
  if (r.got_err != 32'h3) fail($sformatf("beyond scratchpad: error lanes %h", r.got_err));
  check_errors("beyond the scratchpad");
  reg_read(REG_ERR_STATUS, value);
  reg_write(REG_ERR_STATUS, 32'h0);
  check_errors("write of zero keeps bits");
  clear_errors();
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

task one_bank_bound();
  spw_req r;
  carve(4);
  l2.set_latency(30, 30, 60, 60);

  // 32 lines of even sets, word 2 of each, so every lane is in bank 2
  r = new(SPW_OP_LOAD);
  for (int lane = 0; lane < 32; lane++) r.set_lane(lane, cache_addr(32'hb00 + lane % 4, (lane / 4) * 2, 8));
  do_req(r);
  r = new(SPW_OP_LOAD);
  for (int lane = 0; lane < 32; lane++) r.set_lane(lane, cache_addr(32'hb00 + lane % 4, (lane / 4) * 2, 8));
  do_req(r);
  measure("cache_one_bank_load", r.latency(), 36);
  r = new(SPW_OP_STORE);
  for (int lane = 0; lane < 32; lane++)
    r.set_lane(lane, cache_addr(32'hb00 + lane % 4, (lane / 4) * 2, 8), $urandom);
  do_req(r);
  measure("cache_one_bank_store", r.latency(), 36);
  r = new(SPW_OP_LOAD);
  for (int lane = 0; lane < 32; lane++) r.set_lane(lane, spad_addr(lane * 256 + 32));
  do_req(r);
  measure("spad_one_bank_load", r.latency(), 36);
endtask

task random_mixed();
  carve(1 + seed % 6);
  busy_l2();
  l2.set_latency(5, 80, 10, 80);
  fork
    random_traffic(700, 25, 40, 16, 6, 2 + seed % 6 + 2, 32'hc00, 3);
    random_traffic(100, 100, 50, 0, 1, 1, 0);
  join
endtask

task random_l2_err();
  carve(3);
  busy_l2();
  l2.set_latency(5, 60, 10, 60);
  l2.read_err_pct = 3;
  random_traffic(500, 20, 40, 40, 4, 6, 32'hd00);
  drain();
  l2.read_err_pct = 0;
  random_traffic(100, 20, 40, 40, 4, 6, 32'hd00);
  drain();
  check_errors_l2_read();
endtask

task check_errors_l2_read();
  bit [31:0] status;
  reg_read(REG_ERR_STATUS, status);
  if (sb.l2_events != 0 && !status[4]) fail("L2 READ errors seen but ERR_STATUS bit 4 clear");
  clear_errors();
endtask
