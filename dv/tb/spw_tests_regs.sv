// build hooks, overridden by the inference tests

virtual function bit training_top();
  return 1'b1;
endfunction

virtual function void slow_reads(int latency);
  l2.set_latency(latency, latency, l2.write_lat_min, l2.write_lat_max);
endfunction

virtual function int line_reads(bit [SPW_ADDR_W-1:0] address);
  return reads_of(address);
endfunction

virtual task map_carve(int ways);
  carve(ways);
endtask

// empty when every byte stored so far is performed in L2 and acknowledged
virtual function string flush_fault();
  int open = 0;
  foreach (l2.order[i]) if (l2.order[i].kind == SPW_L2_WRITE) open++;
  foreach (l2.answers[i]) if (l2.answers[i].kind == SPW_L2_WRITE) open++;
  if (l2.sending != null && l2.sending.kind == SPW_L2_WRITE) open++;
  if (open != 0) return $sformatf("%0d WRITEs not yet acknowledged", open);
  if (!sb.release_err_allowed && spw_model_release_check(sb.next_seq) != 0)
    return spw_model_message();
  return "";
endfunction

// registers

task expect_irq(bit level, string what);
  cycles(2);
  if (vif.irq !== level) fail($sformatf("%s: irq %0d, expected %0d", what, vif.irq, level));
endtask

function bit [31:0] id_value();
  return {16'h5357, 8'h01, 7'h0, training_top()};
endfunction

task move_window(bit [SPW_SPAD_BASE_W-1:0] base);
  drain();
  reg_write(REG_SPAD_BASE, 32'hffc0_0000 | 32'(base));
  reg_expect(REG_SPAD_BASE, 32'h003f_ffff, 32'(base), "SPAD_BASE");
  sb.set_map(sb.ways, base);
endtask

task check_err_addr(bit [SPW_ADDR_W-1:0] expected, string what);
  bit [31:0] low;
  bit [31:0] high;
  reg_read(REG_ERR_ADDR_LO, low);
  reg_read(REG_ERR_ADDR_HI, high);
  if ({high[7:0], low} != expected)
    fail($sformatf("%s: ERR_ADDR %h, expected %h", what, {high[7:0], low}, expected));
endtask

// ERR_ADDR of an L2 error names some byte of the failed line
task check_err_line(bit [SPW_ADDR_W-1:0] address, string what);
  bit [31:0] low;
  bit [31:0] high;
  reg_read(REG_ERR_ADDR_LO, low);
  reg_read(REG_ERR_ADDR_HI, high);
  if (line_of({high[7:0], low}) != line_of(address))
    fail($sformatf("%s: ERR_ADDR %h outside the failed line %h", what, {high[7:0], low},
                   address));
endtask

// only bit `index` of ERR_STATUS is set: irq follows its enable bit alone
// and falls once the bit is written with 1
task irq_follows_bit(int index, string what);
  bit [31:0] others = 32'hff & ~(32'h1 << index);
  reg_expect(REG_ERR_STATUS, 32'hff, 32'h1 << index, what);
  reg_write(REG_IRQ_ENABLE, 32'h100 | others);
  expect_irq(1'b0, {what, ", other bits enabled"});
  reg_write(REG_IRQ_ENABLE, 32'h1 << index);
  expect_irq(1'b1, {what, ", own bit enabled"});
  reg_write(REG_ERR_STATUS, others);
  reg_expect(REG_ERR_STATUS, 32'hff, 32'h1 << index, {what, ", other bits cleared"});
  expect_irq(1'b1, {what, ", other bits cleared"});
  reg_write(REG_ERR_STATUS, 32'h1 << index);
  expect_irq(1'b0, {what, ", bit cleared"});
  reg_expect(REG_ERR_STATUS, 32'hff, 0, {what, ", bit cleared"});
  reg_write(REG_IRQ_ENABLE, 32'h0);
  sb.err_bits = '0;
  sb.err_exact = 1'b1;
endtask

task regs_map();
  bit [31:0] value;
  bit [11:0] unmapped[6] = '{12'h020, 12'h024, 12'h03c, 12'h100, 12'h800, 12'hffc};

  // reset values
  reg_expect(REG_ID, 32'hffff_ffff, id_value(), "ID");
  reg_expect(REG_CARVE, 32'h7, 0, "CARVE at reset");
  reg_expect(REG_STATUS, 32'h73, 0, "STATUS at reset");
  reg_expect(REG_SPAD_BASE, 32'h003f_ffff, 0, "SPAD_BASE at reset");
  reg_expect(REG_ERR_STATUS, 32'hff, 0, "ERR_STATUS at reset");
  reg_expect(REG_IRQ_ENABLE, 32'h1ff, 0, "IRQ_ENABLE at reset");
  if (vif.irq !== 1'b0) fail("irq high after reset");

  // unmapped offsets
  foreach (unmapped[i]) begin
    reg_read(unmapped[i], value, 1'b1);
    if (value != 0) fail($sformatf("unmapped offset %h read %h", unmapped[i], value));
    reg_write(unmapped[i], 32'hffff_ffff, 1'b1);
  end
  reg_expect(REG_CARVE, 32'h7, 0, "CARVE after unmapped writes");
  reg_expect(REG_IRQ_ENABLE, 32'h1ff, 0, "IRQ_ENABLE after unmapped writes");
  reg_expect(REG_SPAD_BASE, 32'h003f_ffff, 0, "SPAD_BASE after unmapped writes");
  reg_expect(REG_STATUS, 32'h3, 0, "STATUS after unmapped writes");

  // address bits [1:0] are ignored
  for (int low = 1; low < 4; low++)
    reg_expect(REG_ID | 12'(low), 32'hffff_ffff, id_value(), $sformatf("ID at offset %0d", low));
  reg_write(REG_IRQ_ENABLE | 12'h3, 32'h0000_0081);
  reg_expect(REG_IRQ_ENABLE, 32'h1ff, 32'h81, "IRQ_ENABLE written at offset 0x1f");

  // field widths
  reg_write(REG_IRQ_ENABLE, 32'hffff_ffff);
  reg_expect(REG_IRQ_ENABLE, 32'h1ff, 32'h1ff, "IRQ_ENABLE all ones");
  expect_irq(1'b0, "every source enabled, none set");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  move_window(22'h3f_ffff);
  move_window(22'h0);

  // read-only registers ignore writes without error
  reg_write(REG_ID, 32'h0);
  reg_expect(REG_ID, 32'hffff_ffff, id_value(), "ID after a write");
  reg_write(REG_ERR_ADDR_LO, 32'hffff_ffff);
  reg_write(REG_ERR_ADDR_HI, 32'hffff_ffff);
  reg_write(REG_STATUS, 32'hffff_fffd);
  reg_expect(REG_STATUS, 32'h73, 0, "STATUS after a write of read-only bits");
  reg_write(REG_ERR_STATUS, 32'hffff_ffff);
  reg_expect(REG_ERR_STATUS, 32'hff, 0, "ERR_STATUS after W1C with nothing set");

  // CARVE range
  reg_write(REG_CARVE, 32'h7, 1'b1);
  reg_write(REG_CARVE, 32'hf, 1'b1);
  reg_expect(REG_CARVE, 32'h7, 0, "CARVE after refused writes");
  reg_expect(REG_STATUS, 32'h73, 0, "STATUS after refused writes");

  // the current value completes at once, CARVE_DONE is W1C and gated by bit 8
  reg_write(REG_CARVE, 32'h0);
  reg_expect(REG_STATUS, 32'h73, 32'h2, "CARVE of the current value");
  expect_irq(1'b0, "CARVE_DONE set, irq disabled");
  reg_write(REG_IRQ_ENABLE, 32'hff);
  expect_irq(1'b0, "CARVE_DONE set, only error bits enabled");
  reg_write(REG_IRQ_ENABLE, 32'h100);
  expect_irq(1'b1, "CARVE_DONE set and enabled");
  reg_write(REG_STATUS, 32'h0);
  reg_expect(REG_STATUS, 32'h3, 32'h2, "STATUS after writing 0");
  expect_irq(1'b1, "CARVE_DONE after writing 0");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  expect_irq(1'b0, "CARVE_DONE set, enable dropped");
  reg_write(REG_IRQ_ENABLE, 32'h100);
  expect_irq(1'b1, "CARVE_DONE set, enable raised again");
  reg_write(REG_STATUS, 32'h2);
  reg_expect(REG_STATUS, 32'h3, 32'h0, "STATUS after W1C");
  expect_irq(1'b0, "CARVE_DONE cleared");
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// carve-out

// Writes CARVE and follows the handshake each cycle until irq (IRQ_ENABLE
// bit 8) shows CARVE_DONE. A scratchpad load offered from the cycle after
// the write, and a probe offered a few cycles later, must wait for
// CARVE_DONE and be taken at once after it. With `refuse` the carve-out
// must still be busy after the write, and further CARVE writes are refused.
// A request taken early is reported at the end of the test so that the
// rest of the handshake is still checked.
task carve_watched(int ways, output longint done_at, input spw_req probe = null,
                   input bit refuse = 1'b0);
  bit [31:0] status;
  longint written;
  longint early = -1;
  bit [2:0] before_ways = 3'(sb.ways);
  string fault;
  spw_req next = load_words(spad_addr(32'h20), 1);
  reg_write(REG_IRQ_ENABLE, 32'h100);
  expect_irq(1'b0, "before CARVE");
  reg_write(REG_CARVE, 32'(ways));
  written = env.cycle;
  if (probe != null) send(next);
  fork
    if (probe != null) begin
      cycles(4);
      send(probe);
    end
    begin
      forever begin
        if (vif.irq) break;
        if (env.cycle > written + 50000) fail($sformatf("CARVE %0d: no CARVE_DONE", ways));
        #1;
        if (vif.req_valid && vif.req_ready && early < 0) early = env.cycle;
        @(negedge vif.clk);
      end
      done_at = env.cycle;
      sb.set_map(ways, sb.spad_base);
      fault = flush_fault();
      if (fault != "") fail($sformatf("CARVE %0d at CARVE_DONE: %s", ways, fault));
    end
    begin
      reg_read(REG_STATUS, status);
      if (status[0] == status[1])
        fail($sformatf("CARVE %0d: STATUS %h, busy and CARVE_DONE both %0d", ways, status,
                       status[0]));
      if (refuse) begin
        if (!status[0]) fail($sformatf("CARVE %0d finished before the busy checks", ways));
        reg_write(REG_CARVE, 32'(before_ways), 1'b1);
        reg_write(REG_CARVE, 32'(ways), 1'b1);
        reg_write(REG_CARVE, 32'h7, 1'b1);
        reg_expect(REG_CARVE, 32'h7, 32'(ways), "CARVE after writes refused while busy");
        reg_read(REG_STATUS, status);
        if (!status[0]) fail("carve-out no longer busy after the refused writes");
      end
    end
  join

  // nothing taken from the write up to CARVE_DONE (irq may trail it by a cycle)
  if (early >= 0 && early + 1 < done_at)
    missed.push_back($sformatf("CARVE %0d written at %0d: request taken at %0d, CARVE_DONE seen at %0d",
                               ways, written, early + 1, done_at));
  if (probe != null) begin
    wait_accepted(probe);
    wait_accepted(next);
    if (probe.accepted_at > done_at + 1 && next.accepted_at > done_at + 1)
      fail($sformatf("CARVE %0d: nothing taken until %0d, CARVE_DONE seen at %0d", ways,
                     probe.accepted_at < next.accepted_at ? probe.accepted_at : next.accepted_at,
                     done_at));
    wait_done(probe);
    wait_done(next);
  end

  reg_expect(REG_STATUS, 32'h73, {25'h0, 3'(ways), 4'h2}, "STATUS at CARVE_DONE");
  reg_expect(REG_CARVE, 32'h7, 32'(ways), "CARVE at CARVE_DONE");
  reg_write(REG_STATUS, 32'h1);
  expect_irq(1'b1, "CARVE_DONE after writing bit 0");
  reg_write(REG_STATUS, 32'h2);
  expect_irq(1'b0, "CARVE_DONE cleared");
  reg_expect(REG_STATUS, 32'h3, 0, "STATUS after W1C");
endtask

// scratchpad words checked across carve-outs, a few per 32 KiB chunk
int spad_probe[8][$];

task spad_fill(int chunk);
  spw_req s = new(SPW_OP_STORE);
  spad_probe[chunk].delete();
  for (int lane = 0; lane < SPW_LANES; lane++) begin
    int offset = chunk * 32'h8000 + 4 * $urandom_range(32'h1fff);
    if (lane == 0) offset = chunk * 32'h8000;
    if (lane == 1) offset = chunk * 32'h8000 + 32'h7ffc;
    spad_probe[chunk].push_back(offset);
    s.set_lane(lane, spad_addr(offset), $urandom, lane < 28 ? 4'hf : 4'($urandom));
  end
  do_req(s);
endtask

function int spad_chunks();
  return 8 - sb.ways;
endfunction

// every probe of the scratchpad as mapped now, refilling rows that changed
// owner because the model holds them undefined
task spad_verify(string what);
  for (int chunk = 0; chunk < spad_chunks(); chunk++) begin
    spw_req r = new(SPW_OP_LOAD);
    foreach (spad_probe[chunk][i]) r.set_lane(i, spad_addr(spad_probe[chunk][i]));
    if (spad_probe[chunk].size() == 0) begin
      spad_fill(chunk);
      continue;
    end
    do_req(r);
    if (r.got_err != 0) fail($sformatf("%s: scratchpad chunk %0d lanes %h in error", what, chunk,
                                       r.got_err));
    if (spw_model_spad_defined(spad_probe[chunk][0]) != 32'hf) spad_fill(chunk);
  end
endtask

// `count` lines of one set, loaded and half of them stored to
task fill_set(int set, int tag, int count);
  for (int way = 0; way < count; way++) begin
    bit [SPW_ADDR_W-1:0] line = cache_addr(tag + way, set);
    do_req(load_words(line, 4));
    if (way % 2 == 1) do_req(store_words(line + 8, 2, 32'h5e70_0000 + 32'(way)));
  end
endtask

function int set_reads(int set, int tag, int count);
  int total = 0;
  for (int way = 0; way < count; way++) total += line_reads(cache_addr(tag + way, set));
  return total;
endfunction

task reload_set(int set, int tag, int count);
  for (int way = 0; way < count; way++) do_req(load_words(cache_addr(tag + way, set), 4));
endtask

// one carve step with a set full of lines, some dirty, whose lines in the
// ways that leave the cache must be read again afterwards
task carve_step(int ways, int step, string what);
  int set = 160 + step;
  int tag = 32'h3000 + 16 * step;
  int previous = sb.ways;
  int reads_before;
  longint done_at;
  spw_req probe = load_words(spad_addr(32'h40), 4);
  if (previous != 0) fill_set(set, tag, previous);
  reads_before = set_reads(set, tag, previous);
  carve_watched(ways, done_at, probe);
  if (ways != 0 && ways < previous) begin
    reload_set(set, tag, previous);
    if (set_reads(set, tag, previous) - reads_before < previous - ways)
      fail($sformatf("%s: CARVE %0d to %0d, %0d READs for %0d lines of a full set", what, previous,
                     ways, set_reads(set, tag, previous) - reads_before, previous));
  end
  spad_verify(what);
endtask

// 0 to 6 and back in steps, then in one jump each way, and one way alone
task carve_steps();
  int plan[$] = '{1, 2, 3, 4, 5, 6, 5, 4, 3, 2, 1, 0, 6, 0, 1, 0};
  longint done_at;
  for (int chunk = 0; chunk < 8; chunk++) spad_fill(chunk);
  busy_l2();
  slow_reads(30);
  foreach (plan[step]) begin
    if (sb.ways != 0) begin
      random_traffic(80, 20, 40, 16, 8, sb.ways + 2, 32'h2e00);
      drain();
    end
    carve_step(plan[step], step, $sformatf("step %0d", step));
  end

  // every line of a full set is gone after 6 -> 0 -> 6
  carve_step(6, 20, "round trip up");
  fill_set(190, 32'h3f00, 6);
  begin
    int reads_before = set_reads(190, 32'h3f00, 6);
    carve_watched(0, done_at);
    for (int chunk = 0; chunk < 8; chunk++) spad_fill(chunk);
    carve_watched(6, done_at);
    reload_set(190, 32'h3f00, 6);
    if (set_reads(190, 32'h3f00, 6) - reads_before != 6)
      fail($sformatf("6 ways -> 0 -> 6: %0d READs for 6 lines that left the cache",
                     set_reads(190, 32'h3f00, 6) - reads_before));
  end
  spad_verify("round trip");
  carve_watched(0, done_at);
  spad_verify("after the round trip");
endtask

// misses in flight and, in the training build, dirty lines when CARVE is written
task carve_handshake();
  spw_req loads[$];
  spw_req probe;
  longint done_at;
  map_carve(2);
  slow_reads(400);
  for (int round = 0; round < 2; round++) begin
    int target = round == 0 ? 1 : 3;
    loads.delete();
    if (training_top())
      do_req(store_words(cache_addr(32'h3400 + round, 30), 16, 32'h3400_0000, 8, 4'b0110));
    for (int n = 0; n < 4; n++) begin
      spw_req r = load_words(cache_addr(32'h3410 + 4 * round + n, 31 + n), 8, 12);
      loads.push_back(r);
      send(r);
    end
    foreach (loads[i]) wait_accepted(loads[i]);
    for (int wait_cycles = 0; wait_cycles < 200; wait_cycles++) begin
      int issued = 0;
      foreach (loads[i]) if (line_reads(loads[i].addr[0]) != 0) issued++;
      if (issued == loads.size()) break;
      cycles(1);
    end
    foreach (loads[i])
      if (loads[i].done) fail($sformatf("round %0d: miss answered before CARVE was written", round));
    probe = load_words(spad_addr(32'h80), 8);
    carve_watched(target, done_at, probe, 1'b1);
    foreach (loads[i])
      if (!loads[i].done || loads[i].done_at > done_at)
        fail($sformatf("round %0d: load %0d open at CARVE_DONE (cycle %0d)", round, i, done_at));
    wait_done(probe);
  end

  // the current value, with lines cached
  probe = load_words(spad_addr(32'hc0), 4);
  carve_watched(3, done_at, probe);
  slow_reads(30);
  do_req(load_words(cache_addr(32'h3410, 31), 8, 12));
endtask

// dirty lines in every way, WRITE_ACK slow enough to watch the busy window
task carve_dirty();
  longint done_at;
  int reads_before;
  int writes_before;
  map_carve(4);
  l2.set_latency(20, 40, 150, 200);
  for (int set = 0; set < 12; set++)
    for (int way = 0; way < 4; way++) begin
      spw_req s = store_words(cache_addr(32'h3500 + way, 64 + set, way), 8, $urandom, 12,
                              4'($urandom_range(15, 1)));
      send(s);
    end
  fill_set(100, 32'h3580, 4);
  drain();
  reads_before = set_reads(100, 32'h3580, 4);
  writes_before = l2.writes;
  carve_watched(2, done_at, load_words(spad_addr(32'h40), 2), 1'b1);
  if (l2.writes == writes_before) fail("CARVE 4 -> 2 with dirty lines sent no WRITE");
  reload_set(100, 32'h3580, 4);
  if (set_reads(100, 32'h3580, 4) - reads_before < 2)
    fail("CARVE 4 -> 2: lines of the two ways handed back still hit");
  for (int set = 0; set < 12; set++) do_req(load_words(cache_addr(32'h3500, 64 + set), 32));

  // growth drains as well
  for (int set = 0; set < 12; set++)
    send(store_words(cache_addr(32'h3501, 64 + set, 3), 4, $urandom, 16));
  drain();
  carve_watched(5, done_at, load_words(spad_addr(32'h40), 2), 1'b1);

  // a write of the current value with dirty lines completes at once
  do_req(store_words(cache_addr(32'h3502, 70), 4, 32'h3502_0000));
  reg_write(REG_CARVE, 32'h5);
  reg_expect(REG_STATUS, 32'h73, 32'h52, "CARVE of the current value with dirty lines");
  reg_write(REG_STATUS, 32'h2);
  reg_write(REG_IRQ_ENABLE, 32'h0);
  device_release();
endtask

// errors

// lane errors of an atomic are not tracked by the scoreboard
task atomic_error(bit [SPW_ADDR_W-1:0] address, int code, int scope);
  spw_req a = new(SPW_OP_ATOMIC);
  bit exact = sb.err_exact;
  a.amo_op = SPW_AMO_W'(code);
  a.scope = SPW_SCOPE_W'(scope);
  a.set_lane(5, address, 32'h1);
  do_req(a);
  if (a.got_err != a.mask)
    fail($sformatf("atomic code %0d scope %0d at %h: error lanes %h", code, scope, address,
                   a.got_err));
  sb.err_exact = exact;
  sb.note_error(3, address);
endtask

task err_local();
  spw_req r;
  bit [SPW_ADDR_W-1:0] far_word = 40'hab_1234_5678;
  clear_errors();

  // each cause alone, with its own irq enable
  r = load_words(spad_addr(32'h44) + 2, 1);
  do_req(r);
  check_errors("misaligned");
  irq_follows_bit(0, "misaligned");
  r = load_words(far_word, 1);
  do_req(r);
  check_errors("no ways");
  irq_follows_bit(2, "no ways");
  atomic_error(spad_addr(32'h48), 11, 0);
  check_errors("atomic code 11");
  irq_follows_bit(3, "atomic code 11");
  map_carve(2);
  r = store_words(spad_addr(32'h3_0000), 1, 32'h1);
  do_req(r);
  check_errors("beyond the scratchpad");
  irq_follows_bit(1, "beyond the scratchpad");

  // misalignment decides ahead of the region
  r = load_words(spad_addr(32'h3_0001), 1);
  r.set_lane(1, far_word + 1);
  do_req(r);
  if (r.got_err != 32'h3) fail($sformatf("misaligned lanes: error lanes %h", r.got_err));
  check_errors("misaligned beyond the scratchpad and cacheable");
  clear_errors();

  // ERR_ADDR keeps the first error while any bit stays set
  r = load_words(far_word + 3, 1);
  do_req(r);
  check_err_addr(far_word + 3, "first error");
  r = load_words(spad_addr(32'h3_fffc), 1);
  do_req(r);
  check_errors("second error");
  check_err_addr(far_word + 3, "after a second error");
  reg_write(REG_ERR_STATUS, 32'h1);
  sb.err_bits[0] = 1'b0;
  atomic_error(cache_addr(32'h3600, 3, 1), 12, 2);
  check_errors("third error with bit 1 still set");
  check_err_addr(far_word + 3, "after a third error");
  clear_errors();
  r = store_words(spad_addr(32'h3_8000), 1, 32'h2);
  do_req(r);
  check_errors("first error after clearing");
  check_err_addr(spad_addr(32'h3_8000), "first error after clearing");
  clear_errors();

  // every unsupported code, every scope, both regions
  for (int code = 11; code < 16; code++)
    for (int scope = 0; scope < 4; scope++) begin
      atomic_error(spad_addr(32'h100 + 4 * code), code, scope);
      atomic_error(cache_addr(32'h3601, 5, code), code, scope);
      check_errors($sformatf("atomic code %0d scope %0d", code, scope));
      clear_errors();
    end

  // the inference build takes no atomic on the cacheable region
  if (!training_top())
    for (int code = 0; code < 11; code++) begin
      atomic_error(cache_addr(32'h3603, 6, code), code, code % 4);
      check_errors($sformatf("atomic code %0d on the cacheable region", code));
      clear_errors();
    end

  // no ways again, store and load
  map_carve(0);
  r = store_words(cache_addr(32'h3602, 9), 3, 32'h9);
  do_req(r);
  if (r.got_err != 32'h7) fail($sformatf("no ways store: error lanes %h", r.got_err));
  check_errors("no ways store");
  clear_errors();
  do_req(load_words(spad_addr(32'h44), 1));
endtask

task spad_base_move();
  spw_req r;
  bit [SPW_SPAD_BASE_W-1:0] moved = 22'h2a_5a5a;
  bit [SPW_ADDR_W-1:0] old_word = spad_addr(32'h100);
  bit [SPW_ADDR_W-1:0] window;
  int reads_before;
  clear_errors();
  do_req(store_words(spad_addr(32'h100), 8, 32'h5ba5_0000));
  do_req(store_words(spad_addr(32'h3_ff00), 8, 32'h5bb5_0000));

  // the rows follow the window
  move_window(moved);
  window = spad_addr(0);
  r = load_words(spad_addr(32'h100), 8);
  r.set_lane(8, spad_addr(32'h3_ff00));
  do_req(r);
  for (int lane = 0; lane < 8; lane++)
    if (r.data[lane] != 32'h5ba5_0000 + 32'(lane))
      fail($sformatf("moved window lane %0d: %h", lane, r.data[lane]));
  if (r.data[8] != 32'h5bb5_0000) fail($sformatf("moved window top word: %h", r.data[8]));

  // the old window is cacheable, with no ways an error
  r = load_words(old_word, 1);
  do_req(r);
  check_errors("old window with no ways");
  clear_errors();
  map_carve(2);
  reads_before = line_reads(old_word);
  r = load_words(old_word, 4);
  do_req(r);
  if (r.got_err != 0 || line_reads(old_word) != reads_before + 1)
    fail($sformatf("old window with two ways: error lanes %h, %0d READs", r.got_err,
                   line_reads(old_word) - reads_before));
  do_req(store_words(old_word, 4, 32'h01d0_0000));
  r = load_words(old_word, 4);
  do_req(r);
  if (r.data[0] != 32'h01d0_0000) fail($sformatf("old window store then load: %h", r.data[0]));

  // decode at the edges of the new window
  r = load_words(window - 4, 1);
  r.set_lane(1, window + 40'h4_0000);
  r.set_lane(2, window + 40'h2_fffc);
  do_req(r);
  if (r.got_err != 0) fail($sformatf("edges of the moved window: error lanes %h", r.got_err));
  r = load_words(window + 40'h3_0000, 1);
  do_req(r);
  check_errors("beyond the moved scratchpad");
  clear_errors();

  // top of the address space
  move_window(22'h3f_ffff);
  do_req(store_words(spad_addr(32'h2_fff0), 4, 32'hf0f0_0000));
  r = load_words(spad_addr(32'h2_fff0), 4);
  do_req(r);
  if (r.data[3] != 32'hf0f0_0003) fail($sformatf("top window: %h", r.data[3]));
  r = load_words(spad_addr(32'h3_fffc), 1);
  do_req(r);
  check_errors("beyond the scratchpad at the top window");
  clear_errors();

  // back to 0
  move_window(22'h0);
  r = load_words(spad_addr(32'h100), 8);
  do_req(r);
  if (r.data[7] != 32'h5ba5_0007) fail($sformatf("window back at 0: %h", r.data[7]));
  r = load_words(cache_addr(32'h0a8, 4), 2);
  r.set_lane(2, old_word + 40'h1_0000);
  do_req(r);
  if (r.got_err != 0) fail($sformatf("after moving back: error lanes %h", r.got_err));
  do_req(store_words({moved, 18'h100}, 2, 32'h2a5a_0000));
  do_req(load_words({moved, 18'h100}, 2));
endtask

// training L2 errors

// the next FENCE L2 accepts is answered with an error
task fail_next_fence();
  fork
    begin
      bit marked = 1'b0;
      while (!marked) begin
        @(negedge vif.clk);
        foreach (l2.order[i])
          if (!marked && l2.order[i].kind == SPW_L2_FENCE) begin
            l2.order[i].err = 1'b1;
            marked = 1'b1;
            sb.l2_failure();
          end
      end
    end
  join_none
endtask

task wait_write_accepted(int writes_before, string what);
  for (int n = 0; n < 2000 && l2.writes == writes_before; n++) cycles(1);
  if (l2.writes == writes_before) fail($sformatf("%s: no WRITE reached L2", what));
endtask

task err_l2();
  spw_req r;
  spw_req rel;
  bit [SPW_ADDR_W-1:0] line = cache_addr(32'h3700, 40);
  bit [31:0] status;
  int writes_before;
  map_carve(2);
  clear_errors();
  l2.set_latency(20, 40, 60, 60);

  // READ error, with a secondary miss on the line
  l2.fail_line[line_of(line)] = 1'b1;
  r = load_words(line, 8, 12);
  send(r);
  send(load_words(line + 4, 4, 16));
  drain();
  if (r.got_err != 32'hff) fail($sformatf("failed READ: error lanes %h", r.got_err));
  reg_expect(REG_ERR_STATUS, 32'hff, 32'h10, "failed READ");
  check_err_line(line, "failed READ");
  l2.fail_line.delete(line_of(line));
  r = load_words(line, 8, 12);
  do_req(r);
  if (r.got_err != 0 || line_reads(line) != 2)
    fail($sformatf("after a failed READ: error lanes %h, %0d READs", r.got_err, line_reads(line)));
  sb.err_bits = 8'h10;
  irq_follows_bit(4, "failed READ");

  // a READ error leaves ERR_ADDR on an earlier local error
  r = load_words(spad_addr(32'h2_fffe), 1);
  do_req(r);
  l2.fail_line[line_of(line + 128)] = 1'b1;
  r = load_words(line + 128, 2);
  do_req(r);
  l2.fail_line.delete(line_of(line + 128));
  reg_expect(REG_ERR_STATUS, 32'hff, 32'h11, "local error then failed READ");
  check_err_addr(spad_addr(32'h2_fffe), "local error then failed READ");
  clear_errors();

  // a release waits on a WRITE that fails
  l2.set_latency(20, 40, 150, 150);
  do_req(store_words(line + 256, 4, 32'h3702_0000));
  writes_before = l2.writes;
  l2.write_err_pct = 100;
  rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
  send(rel);
  wait_write_accepted(writes_before, "device release");
  l2.write_err_pct = 0;
  wait_done(rel);
  if (!rel.fence_err) fail("device release waiting on a failed WRITE completed without rsp_fence_err");
  reg_expect(REG_ERR_STATUS, 32'hff, 32'h20, "failed WRITE");
  check_err_line(line + 256, "failed WRITE");
  sb.err_bits = 8'h20;
  irq_follows_bit(5, "failed WRITE");
  device_release();

  // same at system scope, the FENCE behind the failed WRITE
  do_req(store_words(line + 384, 2, 32'h3703_0000));
  writes_before = l2.writes;
  l2.write_err_pct = 100;
  rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_SYSTEM);
  send(rel);
  wait_write_accepted(writes_before, "system release");
  l2.write_err_pct = 0;
  wait_done(rel);
  if (!rel.fence_err) fail("system release waiting on a failed WRITE completed without rsp_fence_err");
  reg_expect(REG_ERR_STATUS, 32'hff, 32'h20, "failed WRITE, system release");
  clear_errors();
  l2.set_latency(20, 40, 60, 60);
  device_release();

  // a failed FENCE of a system release
  do_req(store_words(line + 512, 2, 32'h3704_0000));
  fail_next_fence();
  release_fence(SPW_SCOPE_SYSTEM, rel);
  if (!rel.fence_err) fail("system release with a failed FENCE completed without rsp_fence_err");
  reg_expect(REG_ERR_STATUS, 32'hff, 32'h80, "failed FENCE");
  begin
    bit [31:0] low;
    bit [31:0] high;
    reg_read(REG_ERR_ADDR_LO, low);
    reg_read(REG_ERR_ADDR_HI, high);
    $display("ERR_ADDR after a failed FENCE: %h", {high[7:0], low});
  end
  sb.err_bits = 8'h80;
  irq_follows_bit(7, "failed FENCE");
  release_fence(SPW_SCOPE_SYSTEM, rel);
  if (rel.fence_err) fail("system release after a failed FENCE completed with rsp_fence_err");

  // a failed FENCE of a system acquire is recorded
  fail_next_fence();
  do_req(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_SYSTEM));
  for (int polls = 0; polls < 50; polls++) begin
    reg_read(REG_ERR_STATUS, status);
    if (status[7]) break;
  end
  if (status[7:0] != 8'h80) fail($sformatf("failed acquire FENCE: ERR_STATUS %h", status[7:0]));
  clear_errors();
  release_fence(SPW_SCOPE_SYSTEM, rel);
  $display("system release after a failed acquire FENCE: rsp_fence_err %0d", rel.fence_err);
  device_release();

  // failed WRITE of the carve-out drain
  do_req(store_words(line + 640, 4, 32'h3705_0000));
  writes_before = l2.writes;
  l2.write_err_pct = 100;
  fork
    begin
      wait_write_accepted(writes_before, "carve-out drain");
      l2.write_err_pct = 0;
    end
  join_none
  map_carve(1);
  l2.write_err_pct = 0;
  reg_expect(REG_ERR_STATUS, 32'hff, 32'h20, "failed WRITE of the carve-out drain");
  clear_errors();
  release_fence(SPW_SCOPE_DEVICE, rel);
  $display("device release after a failed carve-out WRITE: rsp_fence_err %0d", rel.fence_err);
  device_release();

  // READ and WRITE errors together, irq on both
  reg_write(REG_IRQ_ENABLE, 32'h30);
  l2.read_err_pct = 5;
  l2.write_err_pct = 5;
  busy_l2();
  random_traffic(300, 10, 50, 120, 4, 3, 32'h3710);
  drain();
  l2.read_err_pct = 0;
  l2.write_err_pct = 0;
  release_fence(SPW_SCOPE_DEVICE, rel);
  reg_read(REG_ERR_STATUS, status);
  cycles(2);
  if ((status[5:4] != 0) != vif.irq)
    fail($sformatf("ERR_STATUS %h with bits 4 and 5 enabled, irq %0d", status, vif.irq));
  clear_errors();
  expect_irq(1'b0, "after clearing READ and WRITE errors");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  release_fence(SPW_SCOPE_DEVICE, rel);
  if (rel.fence_err) fail("release after the errors stopped completed with rsp_fence_err");
endtask

// reset during an APB transfer

// The master holds the access phase while apb_pready is low, so a transfer
// caught by rst_n completes in the first cycle after the rise.
task apb_transfer_over_reset(bit write, bit [11:0] address, bit [31:0] wdata, bit in_access,
                             output bit [31:0] rdata, output bit slverr);
  while (env.apb.busy) @(negedge vif.clk);
  env.apb.busy = 1'b1;

  // setup phase
  @(negedge vif.clk);
  vif.apb_psel = 1'b1;
  vif.apb_penable = 1'b0;
  vif.apb_pwrite = write;
  vif.apb_paddr = address;
  vif.apb_pwdata = wdata;
  if (!in_access) begin
    vif.rst_n = 1'b0;
    flush_driver();
  end

  // access phase, held through 5 cycles of reset
  @(negedge vif.clk);
  vif.apb_penable = 1'b1;
  if (in_access) begin
    vif.rst_n = 1'b0;
    flush_driver();
  end
  repeat (in_access ? 5 : 4) begin
    #1;
    if (vif.apb_pready) fail($sformatf("APB access to %h: apb_pready high while rst_n is low", address));
    @(negedge vif.clk);
  end
  vif.rst_n = 1'b1;
  #1;
  if (!vif.apb_pready)
    fail($sformatf("APB access to %h held over rst_n not done in the first cycle after the rise",
                   address));
  rdata = vif.apb_prdata;
  slverr = vif.apb_pslverr;

  @(negedge vif.clk);
  env.apb.idle();
  env.apb.busy = 1'b0;
endtask

task apb_rst_transfer(bit in_access);
  string phase = in_access ? "access" : "setup";
  bit [31:0] value;
  bit slverr;
  spw_req r;

  // read of STATUS, answered from the reset registers
  map_carve(1);
  reg_write(REG_IRQ_ENABLE, 32'h0ff);
  apb_transfer_over_reset(1'b0, REG_STATUS, 32'h0, in_access, value, slverr);
  if (slverr) fail($sformatf("STATUS read over rst_n in the %s phase: PSLVERR", phase));
  if ((value & 32'h73) != 0)
    fail($sformatf("STATUS read over rst_n in the %s phase: %h, expected W 0 and no carve-out",
                   phase, value));
  reg_expect(REG_IRQ_ENABLE, 32'h1ff, 0, {"IRQ_ENABLE after rst_n in the ", phase, " phase"});

  // write of IRQ_ENABLE, performed after the rise and never before the reset
  map_carve(1);
  reg_write(REG_IRQ_ENABLE, 32'h0ff);
  apb_transfer_over_reset(1'b1, REG_IRQ_ENABLE, 32'h1a5, in_access, value, slverr);
  if (slverr) fail($sformatf("IRQ_ENABLE write over rst_n in the %s phase: PSLVERR", phase));
  reg_expect(REG_IRQ_ENABLE, 32'h1ff, 32'h1a5,
             {"IRQ_ENABLE written over rst_n in the ", phase, " phase"});
  reg_expect(REG_STATUS, 32'h73, 0, {"STATUS after rst_n in the ", phase, " phase"});
  expect_irq(1'b0, {"no error after rst_n in the ", phase, " phase"});
  reg_write(REG_IRQ_ENABLE, 32'h0);

  // the access port works behind it
  do_req(store_words(spad_addr(32'h240), 4, 32'hab5e_0000));
  r = load_words(spad_addr(32'h240), 4);
  do_req(r);
  if (r.data[3] != 32'hab5e_0003)
    fail($sformatf("scratchpad after rst_n in the %s phase: %h", phase, r.data[3]));
endtask

// SPAD_BASE written while a one-bank request is in D

task spad_base_in_d();
  bit [SPW_ADDR_W-1:0] window_lane[16];
  bit [SPW_ADDR_W-1:0] next_lane[16];
  spw_req r;
  env.driver.gap_pct = 0;
  map_carve(2);
  move_window(22'h0);

  // Every lane sits in bank 3, and the lanes of the next 256 KiB take even
  // sets, so each lane is a group of its own and the load spends about 32
  // cycles in D. Distinct values in both windows tell the decodes apart.
  for (int k = 0; k < 16; k++) begin
    window_lane[k] = {22'h0, 10'(k), 4'h3, 4'h0};
    next_lane[k] = {22'h1, 10'(k), 4'h3, 4'h0};
  end
  r = new(SPW_OP_STORE);
  for (int k = 0; k < 16; k++) r.set_lane(k, window_lane[k], 32'h5d00_0000 + 32'(k), 4'hf);
  do_req(r);
  r = new(SPW_OP_STORE);
  for (int k = 0; k < 16; k++) r.set_lane(k, next_lane[k], 32'hc0de_0000 + 32'(k), 4'hf);
  do_req(r);

  for (int offset = 0; offset < 36; offset++) begin
    longint written_at;
    spw_req probe;
    r = new(SPW_OP_LOAD);
    for (int k = 0; k < 16; k++) begin
      r.set_lane(2 * k, window_lane[k]);
      r.set_lane(2 * k + 1, next_lane[k]);
    end

    // Release the load only after this cycle's drive step has run, so that
    // it is offered at the next falling edge and accepted at the edge after.
    env.driver.pause = 1'b1;
    send(r);
    while (env.apb.busy) @(negedge vif.clk);
    env.apb.busy = 1'b1;
    @(negedge vif.clk);
    #2;
    env.driver.pause = 1'b0;

    // SPAD_BASE = 1, done `offset` edges after the acceptance
    repeat (offset) @(negedge vif.clk);
    vif.apb_psel = 1'b1;
    vif.apb_penable = 1'b0;
    vif.apb_pwrite = 1'b1;
    vif.apb_paddr = REG_SPAD_BASE;
    vif.apb_pwdata = 32'h1;
    @(negedge vif.clk);
    vif.apb_penable = 1'b1;
    written_at = env.cycle + 1;
    #1;
    if (!vif.apb_pready || vif.apb_pslverr)
      fail($sformatf("SPAD_BASE write at offset %0d: pready %0d pslverr %0d", offset,
                     vif.apb_pready, vif.apb_pslverr));
    @(negedge vif.clk);
    env.apb.idle();
    env.apb.busy = 1'b0;

    // every lane of the load follows the old window
    wait_done(r);
    if (written_at - r.accepted_at != offset)
      fail($sformatf("SPAD_BASE written %0d edges after the load, expected %0d",
                     written_at - r.accepted_at, offset));
    if (r.got_err != 0)
      fail($sformatf("SPAD_BASE written at offset %0d: error lanes %h", offset, r.got_err));
    for (int k = 0; k < 16; k++) begin
      if (r.data[2*k] != 32'h5d00_0000 + 32'(k))
        fail($sformatf("SPAD_BASE written at offset %0d: window lane %0d read %h", offset, 2 * k,
                       r.data[2*k]));
      if (r.data[2*k+1] != 32'hc0de_0000 + 32'(k))
        fail($sformatf("SPAD_BASE written at offset %0d: cacheable lane %0d read %h", offset,
                       2 * k + 1, r.data[2*k+1]));
    end

    // the next request decodes with the new window
    sb.set_map(sb.ways, 22'h1);
    probe = load_words(next_lane[5], 1);
    do_req(probe);
    if (probe.got_err != 0 || probe.data[0] != 32'h5d00_0005)
      fail($sformatf("load after SPAD_BASE = 1 at offset %0d: %h, error lanes %h", offset,
                     probe.data[0], probe.got_err));
    move_window(22'h0);
  end
endtask
