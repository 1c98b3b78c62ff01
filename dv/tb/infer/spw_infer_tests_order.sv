// a write-through entry of epoch e held while E wraps onto e

// AW is held, so the port's write queue fills with the filler stores and
// the store to X stays in the write-through buffer. R0 misses on X in the
// same epoch and waits for the write response of X. Eight acquires bring
// E back to e, which marks the entry and R0 old. R1 then needs a new read
// of X, and R2 misses on another line.
task old_epoch_wrap_wt();
  int fillers[3] = '{0, 4, 6};
  int round = 0;
  carve(1);
  axi.set_latency(20, 20, 30, 30);
  foreach (fillers[f])
    for (int delay = 0; delay <= 40; delay += 40) begin
      int set = 180 + round;
      bit [SPW_ADDR_W-1:0] x = cache_addr(32'h6a00 + round, set);
      bit [SPW_ADDR_W-1:0] z = cache_addr(32'h6a40 + round, set - 60);
      bit [31:0] mine = 32'h0c00_0000 + 32'(round << 8);
      bit [31:0] fresh = 32'h0cf0_0000 + 32'(round);
      string what = $sformatf("write-through wrap round %0d (%0d fillers, %0d cycles)", round,
                              fillers[f], delay);
      spw_req r0 = new(SPW_OP_LOAD);
      spw_req r1 = new(SPW_OP_LOAD);
      spw_req r2;
      spw_req acq;
      longint x_done = 0;
      longint start;

      wait_epoch_quiet();
      axi.hold_aw = 1'b1;
      for (int n = 0; n < fillers[f]; n++)
        send(store_words(cache_addr(32'h6a80 + round, 100 + n, n), 1, 32'h6a80_0000 + 32'(n)));
      cycles(2 * fillers[f] + 8);
      do_req(store_halves(x, mine));
      r0.set_lane(0, x);
      r0.set_lane(1, x + 64);
      send(r0);
      wait_accepted(r0);
      cycles(10);

      // E wraps onto the epoch of the entry and of R0
      axi.tile_write(1, x + 20, fresh);
      for (int n = 0; n < SPW_EPOCHS; n++) begin
        acq = fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE);
        send(acq);
      end
      r1.set_lane(0, x + 4);
      r1.set_lane(1, x + 20);
      r2 = load_words(z, 1);
      send(r1);
      send(r2);
      wait_answer(acq, 2000, {what, ", eighth acquire"});
      cycles(delay);
      if (r0.done) fail({what, ": R0 answered while AW was held"});

      // the first read of X to end is R0's
      axi.hold_aw = 1'b0;
      start = env.cycle;
      while (!(r0.done && r1.done && r2.done)) begin
        if (x_done == 0 && axi.line_r_done_at.exists(line_of(x))) x_done = axi.line_r_done_at[line_of(x)];
        if (env.cycle > start + 5000) begin
          $display("open requests:%s", sb.open_summary());
          fail($sformatf("%s: R0 %0d, R1 %0d, R2 %0d answered at cycle %0d (%0d reads, %0d writes open on AXI)",
                         what, r0.done, r1.done, r2.done, env.cycle, axi.reads.size(),
                         axi.writes.size()));
        end
        @(negedge vif.clk);
      end
      drain();
      axi_settle();
      expect_word(r0, 0, mine, what);
      expect_word(r0, 1, mine + 2, what);
      expect_word(r1, 0, mine + 1, what);
      expect_word(r1, 1, fresh, {what, ", R1 after the acquires"});

      // rule 2 is checked by the model at each AR, rule 3 here
      if (!axi.line_ar_at.exists(line_of(z))) fail($sformatf("%s: no read of %h", what, z));
      if (x_done == 0 || axi.line_ar_at[line_of(z)] <= x_done)
        fail($sformatf("%s: AR of R2 accepted at %0d, R0's read of X ended at %0d", what,
                       axi.line_ar_at[line_of(z)], x_done));
      if (reads_of(x) < 2) fail($sformatf("%s: %0d reads of X, R1 needs its own", what, reads_of(x)));
      round++;
    end
endtask

// R2-4: a release behind a load whose read data is delayed

// The subordinate accepts AR X but performs and returns it only when let
// go. Behind the load come a release and a store of flag. If the release
// completed without X's data, the flag would be written, another tile
// would then write X, and the delayed read would return that write.
task release_delayed_read();
  bit [SPW_FENCE_W-1:0] kinds[3] = '{SPW_FENCE_RELEASE, SPW_FENCE_RELEASE, SPW_FENCE_ACQ_REL};
  bit [SPW_SCOPE_W-1:0] scopes[3] = '{SPW_SCOPE_DEVICE, SPW_SCOPE_SYSTEM, SPW_SCOPE_DEVICE};
  carve(2);
  axi.set_latency(20, 20, 40, 40);
  foreach (kinds[round]) begin
    bit [SPW_ADDR_W-1:0] x = cache_addr(32'h6800 + round, 60 + round);
    bit [SPW_ADDR_W-1:0] flag = cache_addr(32'h6840 + round, 64 + round, 4);
    bit [31:0] old_value = axi.tile_read(x);
    bit [31:0] fresh = 32'h6a6a_0000 + 32'(round);
    string what = $sformatf("delayed read round %0d", round);
    spw_req ld;
    spw_req rel;
    spw_req st;
    spw_req check;
    longint start;
    bit flag_seen;

    axi.hold_line[line_of(x)] = 1'b1;
    ld = load_words(x, 1);
    send(ld);
    start = env.cycle;
    while (!axi.line_ar_at.exists(line_of(x))) begin
      if (env.cycle > start + 200) fail({what, ": no AR of X"});
      cycles(1);
    end
    rel = fence(kinds[round], scopes[round]);
    send(rel);
    st = store_words(flag, 1, 32'h1);
    send(st);

    // the flag's write response, if it comes, precedes the other tile's write
    for (int n = 0; n < 300 && !axi.block_b_at.exists(block_of(flag)); n++) cycles(1);
    flag_seen = axi.block_b_at.exists(block_of(flag));
    if (flag_seen) axi.tile_write(2, x, fresh);
    if (rel.done) $display("%s: release answered at %0d with the read of X held", what, rel.done_at);
    axi.hold_line.delete(line_of(x));
    wait_answer(ld, 2000, {what, ", load of X"});
    wait_answer(rel, 2000, {what, ", release"});
    wait_answer(st, 2000, {what, ", store of flag"});
    axi_settle();
    if (!flag_seen) axi.tile_write(2, x, fresh);

    if (rel.done_at <= axi.line_r_done_at[line_of(x)])
      fail($sformatf("%s: release answered at %0d, the read of X ended at %0d", what, rel.done_at,
                     axi.line_r_done_at[line_of(x)]));
    if (ld.data[0] != old_value)
      fail($sformatf("%s: load of X returned %h, written after the flag; L2 held %h before", what,
                     ld.data[0], old_value));
    if (rel.fence_err) fail({what, ": release completed with an error"});

    // the other tile's write is seen after an acquire
    do_req(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
    check = load_words(x, 1);
    do_req(check);
    expect_word(check, 0, fresh, {what, ", load after the acquire"});
  end
endtask

// a failed write among several outstanding names its own block in ERR_ADDR

// The B responses return in AW order on the one AWID, and the middle one
// carries SLVERR or DECERR.
task axi_err_addr_write();
  int counts[3] = '{3, 5, 8};
  carve(2);
  axi.set_latency(10, 10, 100, 100);
  foreach (counts[round]) begin
    int middle = counts[round] / 2;
    spw_req st = new(SPW_OP_STORE);
    spw_req rel;
    int first = axi.log.size();
    int open = 0;
    bit [SPW_ADDR_W-1:0] failed;
    bit [31:0] low;
    bit [31:0] high;
    string what = $sformatf("write error %0d of %0d", middle + 1, counts[round]);

    clear_errors();
    for (int n = 0; n < counts[round]; n++)
      st.set_lane(n, cache_addr(32'h6c00 + round, 20 + n, (n % 2) * 16), 32'h6c00_0000 + 32'(n));
    axi.fail_write_at = axi.aw_count + middle;
    send(st);
    rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
    send(rel);
    wait_answer(rel, 2000, what);
    axi.fail_write_at = -1;

    if (axi.log.size() - first != counts[round])
      fail($sformatf("%s: %0d writes for %0d stored blocks", what, axi.log.size() - first,
                     counts[round]));
    failed = axi.log[first+middle].addr;
    for (int i = first; i < axi.log.size(); i++)
      if (axi.log[i].aw_at <= axi.block_b_at[block_of(failed)] &&
          axi.block_b_at[axi.log[i].block()] >= axi.block_b_at[block_of(failed)])
        open++;
    if (open < 2) fail($sformatf("%s: only %0d writes outstanding at the failed response", what, open));
    if (!rel.fence_err) fail({what, ": release completed without rsp_fence_err"});
    reg_expect(REG_ERR_STATUS, 32'hff, 32'h20, what);
    reg_read(REG_ERR_ADDR_LO, low);
    reg_read(REG_ERR_ADDR_HI, high);
    if (({high[7:0], low} >> 6) != (failed >> 6))
      fail($sformatf("%s: ERR_ADDR %h, the failed write was to block %h (%0d outstanding)", what,
                     {high[7:0], low}, failed, open));
    $display("%s: ERR_ADDR %h, failed block %h, %0d writes outstanding at its response", what,
             {high[7:0], low}, failed, open);
    clear_errors();
  end
endtask
