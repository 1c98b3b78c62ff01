package spw_infer_pkg;
  import spw_tb_pkg::*;
  import spw_axi_pkg::*;

  class spw_infer_env extends spw_env;
    virtual spw_axi_if axi_vif;
    spw_axi_model axi;
    int release_b_checks;

    function new(virtual spw_l1d_if vif, virtual spw_axi_if axi_vif);
      super.new(vif);
      this.axi_vif = axi_vif;
      axi = new(vif, axi_vif, sb);
      sb.cache_atomics = 1'b0;
    endfunction

    // A cluster, device or system release must not answer while a write
    // is still open on AXI, and that includes a B taken in the same cycle.
    function void check_release_beat();
      spw_req r;
      if (!vif.rsp_valid || !vif.rsp_fence || !vif.rst_n) return;
      r = sb.by_id[vif.rsp_id];
      if (r == null || r.op != SPW_OP_FENCE) return;
      if (r.scope == SPW_SCOPE_TILE || r.kind == SPW_FENCE_ACQUIRE) return;
      if (axi.writes_open() != 0 || axi_vif.awvalid)
        fail($sformatf("release id %0d completed with %0d writes open on AXI (AW offered %0d)",
                       r.id, axi.writes_open(), axi_vif.awvalid));
      release_b_checks++;
    endfunction

    task run();
      apb.idle();
      vif.req_valid = 1'b0;
      axi_vif.awready = 1'b0;
      axi_vif.wready = 1'b0;
      axi_vif.arready = 1'b0;
      axi_vif.bvalid = 1'b0;
      axi_vif.rvalid = 1'b0;
      fork
        forever begin
          @(posedge vif.clk);
          cycle++;
        end
        forever begin
          @(negedge vif.clk);
          driver.cycle = cycle;
          monitor.cycle = cycle;
          axi.cycle = cycle;
          driver.drive();
          axi.drive();
          #1;
          check_release_beat();
          monitor.sample();
          driver.sample();
          axi.sample();
        end
      join_none
    endtask
  endclass

  class spw_infer_tests extends spw_tests;
    spw_infer_env ienv;
    spw_axi_model axi;

    function new(spw_infer_env env, int seed);
      super.new(env, seed);
      ienv = env;
      axi = env.axi;
    endfunction

    function longint block_of(bit [SPW_ADDR_W-1:0] address);
      return longint'(address >> 6);
    endfunction

    function int reads_of(bit [SPW_ADDR_W-1:0] address);
      return axi.reads_of_line(line_of(address));
    endfunction

    function int writes_of(bit [SPW_ADDR_W-1:0] address);
      return axi.writes_of_block(block_of(address));
    endfunction

    task axi_drain(int limit = 20000);
      longint start = env.cycle;
      while (!axi.idle()) begin
        if (env.cycle > start + limit)
          fail($sformatf("AXI still has %0d reads and %0d writes open after %0d cycles (%0d W owed)",
                         axi.reads.size(), axi.writes.size(), limit, axi.w_waiting.size()));
        @(negedge vif.clk);
      end
    endtask

    // Stores reach AXI some cycles after they are answered, so wait for the
    // port to stay quiet as well as for the model to empty.
    task axi_settle(int quiet = 100);
      int still = 0;
      while (still < quiet) begin
        @(negedge vif.clk);
        if (!axi.idle() || ienv.axi_vif.awvalid || ienv.axi_vif.arvalid || ienv.axi_vif.wvalid)
          still = 0;
        else still++;
      end
      axi_drain();
    endtask

    task busy_axi(int ready_pct = 70, int gap_pct = 10);
      axi.backpressure(ready_pct, gap_pct);
      env.driver.gap_pct = 30;
    endtask

    // No dirty data exists in this build, so CARVE is not taken as a point
    // where write-through stores must have reached L2.
    task carve(int ways);
      bit [31:0] status;
      int polls = 0;
      reg_write(REG_CARVE, 32'(ways));
      do begin
        reg_read(REG_STATUS, status);
        if (++polls > 5000) fail($sformatf("CARVE %0d: CARVE_DONE never set", ways));
      end while (!status[1]);
      if (status[0]) fail("STATUS busy still set with CARVE_DONE");
      if (status[6:4] != 3'(ways)) fail($sformatf("STATUS ways %0d after CARVE %0d", status[6:4], ways));
      reg_write(REG_STATUS, 32'h2);
      sb.set_map(ways, sb.spad_base);
    endtask

    task expect_err_bit(int index, string what, int polls = 200);
      bit [31:0] status;
      int count = 0;
      do begin
        reg_read(REG_ERR_STATUS, status);
        if (++count > polls) fail($sformatf("%s: ERR_STATUS %h, bit %0d never set", what, status, index));
      end while (!status[index]);
    endtask

    // strobes of every write logged from `first` on, by block
    function void written_bytes(int first, ref bit [SPW_L2_MASK_W-1:0] strobes[longint],
                                ref bit [SPW_L2_DATA_W-1:0] data[longint]);
      for (int i = first; i < axi.log.size(); i++) begin
        spw_axi_write wr = axi.log[i];
        if (!strobes.exists(wr.block())) begin
          strobes[wr.block()] = '0;
          data[wr.block()] = '0;
        end
        for (int b = 0; b < 64; b++)
          if (wr.strb[b]) data[wr.block()][8*b+:8] = wr.data[8*b+:8];
        strobes[wr.block()] |= wr.strb;
      end
    endfunction

    // the writes since `first` carry exactly the bytes of store s, with its values
    function void expect_write_through(spw_req s, int first, string what);
      bit [SPW_L2_MASK_W-1:0] strobes[longint];
      bit [SPW_L2_DATA_W-1:0] data[longint];
      bit [SPW_L2_MASK_W-1:0] want[longint];
      bit [SPW_L2_DATA_W-1:0] value[longint];
      written_bytes(first, strobes, data);
      for (int lane = 0; lane < SPW_LANES; lane++) begin
        longint block = block_of(s.addr[lane]);
        int offset = int'(s.addr[lane][5:0]);
        if (!s.mask[lane] || s.wstrb[lane] == 0) continue;
        if (!want.exists(block)) begin
          want[block] = '0;
          value[block] = '0;
        end
        for (int b = 0; b < 4; b++)
          if (s.wstrb[lane][b]) begin
            want[block][offset+b] = 1'b1;
            value[block][8*(offset+b)+:8] = s.wdata[lane][8*b+:8];
          end
      end
      foreach (want[block]) begin
        if (!strobes.exists(block))
          fail($sformatf("%s: no write to block %h (strobe %h expected)", what, block << 6, want[block]));
        if (strobes[block] != want[block])
          fail($sformatf("%s: block %h written with strobes %h, stored bytes %h", what, block << 6,
                         strobes[block], want[block]));
        for (int b = 0; b < 64; b++)
          if (want[block][b] && data[block][8*b+:8] != value[block][8*b+:8])
            fail($sformatf("%s: block %h byte %0d written %h, stored %h", what, block << 6, b,
                           data[block][8*b+:8], value[block][8*b+:8]));
      end
      foreach (strobes[block])
        if (!want.exists(block))
          fail($sformatf("%s: unexpected write to block %h", what, block << 6));
    endfunction

    task run(string name);
      case (name)
        "spad_basic": spad_basic();
        "carve_infer": carve_infer();
        "lane_errors": lane_errors();
        "hit_latency": hit_latency();
        "cache_miss_hit": cache_miss_hit();
        "store_present": store_present();
        "store_absent": store_absent();
        "store_pending": store_pending();
        "read_waits_write": read_waits_write();
        "release_waits_b": release_waits_b();
        "litmus_mp": axi_litmus(0);
        "litmus_mp_producer": axi_litmus(1);
        "litmus_sb": axi_litmus(2);
        "litmus_rar": axi_litmus(3);
        "streaming_misses": streaming_misses();
        "axi_read_err": axi_read_err();
        "axi_write_err": axi_write_err();
        "random_mixed": axi_random_mixed();
        "random_fences": axi_random_fences();
        "random_axi_err": random_axi_err();
        "one_bank_bound": one_bank_bound();
        "rst_tile_mid": rst_tile_mid(50);
        "rst_l2_mid": rst_l2_mid(40);
        "rst_tile_mid_loads": rst_tile_mid(0);
        "rst_l2_mid_loads": rst_l2_mid(0);
        "random_loads": random_loads();
        "reset_first_cycle": reset_first_cycle();
        "atomic_cache_err": atomic_cache_err();
        "regs_map": regs_map();
        "carve_steps": carve_steps();
        "carve_handshake": carve_handshake();
        "err_local": err_local();
        "err_axi": err_axi();
        "spad_base_move": spad_base_move();
        "apb_rst_setup": apb_rst_transfer(1'b0);
        "apb_rst_access": apb_rst_transfer(1'b1);
        "spad_base_in_d": spad_base_in_d();
        "old_epoch_wrap_wt": old_epoch_wrap_wt();
        "release_delayed_read": release_delayed_read();
        "err_addr_write": axi_err_addr_write();
        "acquire_bound": acquire_bound();
        "dr14_try_then_release": dr14_try_then_release();
        "acquire_after_passed": acquire_after_passed();
        "dr20_one_bank_fills_busy": dr20_one_bank_fills_busy();
        "one_bank_bound_tries": one_bank_bound_tries();
        "dr19_axi_write_cap": axi_write_cap();
        "parked_store_wrap": axi_parked_store_wrap();
        "stress": stress();
        "wt_merge_held": wt_merge_held();
        "dr27_acquire_behind_wait": axi_acquire_behind_wait();
        "empty_lane_mask": empty_lane_mask();
        default: fail($sformatf("unknown test %s", name));
      endcase
      drain();
      axi_drain();
      foreach (missed[i]) $display("MISSED %s", missed[i]);
      if (missed.size() != 0) fail(missed[0]);
      $display("STATS requests %0d lanes %0d error_lanes %0d fences %0d release_checks %0d release_b_checks %0d ar %0d aw %0d read_errors %0d write_errors %0d max_reads_open %0d max_writes_open %0d",
               sb.requests_done, sb.lanes_done, sb.error_lanes, sb.fences_done, sb.release_checks,
               ienv.release_b_checks, axi.ar_count, axi.aw_count, axi.read_errors,
               axi.write_errors, axi.max_reads_open, axi.max_writes_open);
    endtask

    // hooks of the register and carve-out tests

    function bit training_top();
      return 1'b0;
    endfunction

    function void slow_reads(int latency);
      axi.set_latency(latency, latency, axi.write_lat_min, axi.write_lat_max);
    endfunction

    function int line_reads(bit [SPW_ADDR_W-1:0] address);
      return reads_of(address);
    endfunction

    task map_carve(int ways);
      carve(ways);
    endtask

    function string flush_fault();
      return "";
    endfunction

    // registers and carve-out

    task carve_infer();
      bit [31:0] value;
      spw_req rel;
      reg_expect(REG_ID, 32'hffff_ffff, 32'h5357_0100, "ID");
      reg_expect(REG_CARVE, 32'h7, 0, "CARVE at reset");
      reg_write(REG_CARVE, 32'h7, 1'b1);
      reg_expect(REG_CARVE, 32'h7, 0, "CARVE after refused write");
      reg_read(12'h040, value, 1'b1);

      // rows above 192 KiB change owner at CARVE 2
      do_req(store_words(spad_addr(32'h0_0200), 32, 32'h0101_0000));
      do_req(store_words(spad_addr(32'h3_8000), 32, 32'h0202_0000));
      carve(2);
      do_req(load_words(spad_addr(32'h0_0200), 32));
      begin
        spw_req r = load_words(spad_addr(32'h3_8000), 4);
        do_req(r);
        if (r.got_err != 4'hf) fail("offset 0x38000 with two ways not in error");
      end
      clear_errors();

      // carve-out with cached lines and write-through stores in flight
      axi.set_latency(10, 40, 60, 120);
      busy_axi();
      random_traffic(200, 20, 50, 0, 8, 4, 32'h180);
      carve(4);
      random_traffic(200, 20, 50, 0, 8, 6, 32'h180);
      carve(1);
      random_traffic(100, 20, 50, 0, 8, 3, 32'h180);
      drain();
      release_fence(SPW_SCOPE_DEVICE, rel);
      if (rel.fence_err) fail("release after carve-outs completed with an error");
      carve(0);
      do_req(store_words(spad_addr(32'h3_8000), 32, 32'h0303_0000));
      do_req(load_words(spad_addr(32'h3_8000), 32));
    endtask

    // cacheable loads

    task cache_miss_hit();
      spw_req r;
      bit [SPW_ADDR_W-1:0] address = cache_addr(32'h200, 5, 3);
      carve(1);
      axi.set_latency(30, 30, 40, 40);
      r = load_words(address, 1);
      do_req(r);
      if (reads_of(address) != 1) fail($sformatf("miss sent %0d ARs", reads_of(address)));
      inform("miss_latency", r.latency());
      r = load_words(address, 1);
      do_req(r);
      if (reads_of(address) != 1) fail("hit sent an AR");
      measure("hit_latency_single", r.latency(), 4);
      r = load_words(cache_addr(32'h200, 5), 32);
      do_req(r);
      if (reads_of(address) != 1) fail("32-lane hit sent an AR");

      // misses, evictions and hits under backpressure
      busy_axi();
      axi.set_latency(5, 80, 10, 40);
      random_traffic(400, 10, 0, 16, 4, 4, 32'h240, 3);
    endtask

    // write-through stores

    task store_present();
      spw_req s;
      spw_req r;
      spw_req rel;
      bit [SPW_ADDR_W-1:0] line = cache_addr(32'h310, 9);
      bit [31:0] old[2];
      int first;
      int reads_before;
      int aw_before;
      carve(2);
      axi.set_latency(20, 20, 20, 20);
      do_req(load_words(line, 32));
      old[0] = axi.tile_read(line + 20);
      old[1] = axi.tile_read(line + 80);

      first = axi.log.size();
      s = new(SPW_OP_STORE);
      s.set_lane(0, line + 20, 32'ha1b2_c3d4, 4'b0110);
      s.set_lane(1, line + 80, 32'h1122_3344, 4'b1001);
      do_req(s);
      axi_settle();
      expect_write_through(s, first, "store to a present line");
      if (reads_of(line) != 1) fail("store to a present line sent an AR");

      // the line holds the store and is still clean
      r = load_words(line + 20, 1);
      r.set_lane(1, line + 80);
      do_req(r);
      if (reads_of(line) != 1) fail("load after a store to a present line missed");
      if (r.data[0] != ((old[0] & 32'hff00_00ff) | 32'h00b2_c300))
        fail($sformatf("present line word 5: %h, L2 held %h", r.data[0], old[0]));
      if (r.data[1] != ((old[1] & 32'h00ff_ff00) | 32'h1100_0044))
        fail($sformatf("present line word 20: %h, L2 held %h", r.data[1], old[1]));
      aw_before = axi.aw_count;
      release_fence(SPW_SCOPE_DEVICE, rel);
      if (axi.aw_count != aw_before) fail("release wrote back a line that must be clean");

      // clean bytes go stale at an acquire, dirty bytes would not
      reads_before = reads_of(line);
      do_req(fence(SPW_FENCE_ACQUIRE, SPW_SCOPE_DEVICE));
      do_req(load_words(line + 20, 1));
      if (reads_of(line) != reads_before + 1) fail("load after an acquire hit a stored line");

      // every lane of a full line, random strobes, higher lane wins
      first = axi.log.size();
      s = new(SPW_OP_STORE);
      for (int lane = 0; lane < SPW_LANES; lane++)
        s.set_lane(lane, line + SPW_ADDR_W'(4 * $urandom_range(31)), $urandom, 4'($urandom));
      do_req(s);
      axi_settle();
      begin
        spw_req merged = new(SPW_OP_STORE);
        for (int lane = 0; lane < SPW_LANES; lane++)
          if (s.wstrb[lane] != 0) merged.set_lane(lane, s.addr[lane], s.wdata[lane], s.wstrb[lane]);
        for (int lane = 0; lane < SPW_LANES; lane++)
          for (int later = lane + 1; later < SPW_LANES; later++)
            if (merged.mask[lane] && merged.mask[later] && merged.addr[lane] == merged.addr[later])
              merged.wstrb[lane] &= ~merged.wstrb[later];
        expect_write_through(merged, first, "32-lane store to a present line");
      end
      do_req(load_words(line, 32));
    endtask

    task store_absent();
      spw_req s;
      spw_req r;
      bit [SPW_ADDR_W-1:0] line = cache_addr(32'h320, 11);
      int first;
      carve(2);
      axi.set_latency(20, 20, 30, 30);
      first = axi.log.size();
      s = new(SPW_OP_STORE);
      s.set_lane(0, line, 32'h0102_0304);
      s.set_lane(1, line + 4, 32'h0506_0708, 4'b0001);
      s.set_lane(2, line + 64, 32'h090a_0b0c, 4'b1100);
      s.set_lane(3, line + 124, 32'h0d0e_0f10, 4'b0000);
      do_req(s);
      axi_settle();
      expect_write_through(s, first, "store to an absent line");
      if (reads_of(line) != 0) fail("store to an absent line sent an AR");

      // nothing was allocated, so the load misses and sees L2
      r = load_words(line, 2);
      r.set_lane(2, line + 64);
      do_req(r);
      if (reads_of(line) != 1)
        fail($sformatf("load after a store to an absent line sent %0d ARs", reads_of(line)));
      if (r.data[0] != 32'h0102_0304) fail($sformatf("absent line word 0: %h", r.data[0]));
      if (r.data[1][7:0] != 8'h08) fail($sformatf("absent line word 1: %h", r.data[1]));
      if (r.data[2][31:16] != 16'h090a) fail($sformatf("absent line word 16: %h", r.data[2]));
    endtask

    task store_pending();
      spw_req early;
      spw_req s;
      spw_req late;
      bit [SPW_ADDR_W-1:0] line = cache_addr(32'h330, 13);
      bit [31:0] old[8];
      int first;
      carve(2);
      axi.set_latency(20, 20, 20, 40);
      axi.line_read_lat[line_of(line)] = 150;
      for (int lane = 0; lane < 8; lane++) old[lane] = axi.tile_read(line + SPW_ADDR_W'(lane * 4));
      early = load_words(line, 8);
      send(early);
      cycles(10);
      first = axi.log.size();
      s = store_words(line, 4, 32'h1234_0000);
      s.wstrb[3] = 4'b1010;
      send(s);
      late = load_words(line, 8);
      send(late);
      drain();
      axi_settle();
      expect_write_through(s, first, "store to a pending line");
      if (axi.log[first].aw_at < axi.line_r_done_at[line_of(line)])
        fail($sformatf("store to a pending line wrote through at %0d, before its fill ended at %0d",
                       axi.log[first].aw_at, axi.line_r_done_at[line_of(line)]));
      for (int lane = 0; lane < 8; lane++) begin
        bit [31:0] want = old[lane];
        if (early.data[lane] != old[lane])
          fail($sformatf("load ahead of the store lane %0d: %h, L2 %h", lane, early.data[lane],
                         old[lane]));
        if (lane < 3) want = 32'h1234_0000 + 32'(lane);
        if (lane == 3) want = (old[lane] & 32'h00ff_00ff) | 32'h1200_0000;
        if (late.data[lane] != want)
          fail($sformatf("load after the parked store lane %0d: %h, expected %h", lane,
                         late.data[lane], want));
        if (axi.tile_read(line + SPW_ADDR_W'(lane * 4)) != want)
          fail($sformatf("L2 word %0d after the parked store: %h, expected %h", lane,
                         axi.tile_read(line + SPW_ADDR_W'(lane * 4)), want));
      end
      if (reads_of(line) != 1) fail($sformatf("%0d ARs for one line", reads_of(line)));
    endtask

    // a read of a block waits for the response of a write to it
    task read_waits_write();
      bit [SPW_ADDR_W-1:0] line = cache_addr(32'h340, 15);
      bit [SPW_ADDR_W-1:0] other = cache_addr(32'h341, 16);
      spw_req r;
      carve(2);
      axi.set_latency(20, 20, 20, 20);

      // write accepted, response late
      axi.block_write_lat[block_of(line + 72)] = 200;
      do_req(store_words(line + 72, 1, 32'hcafe_0001));
      r = load_words(line + 8, 1);
      r.set_lane(1, line + 72);
      do_req(r);
      if (r.data[1] != 32'hcafe_0001) fail($sformatf("load behind the write returned %h", r.data[1]));
      if (axi.line_ar_at[line_of(line)] < axi.block_b_at[block_of(line + 72)])
        fail("AR issued before the write response of its block");

      // AW held, so the write waits before the address channel
      axi.hold_aw = 1'b1;
      send(store_words(other, 2, 32'hcafe_0100));
      cycles(30);
      r = load_words(other, 2);
      send(r);
      cycles(60);
      if (reads_of(other) != 0) fail("AR issued while the AW of its block was held");
      axi.hold_aw = 1'b0;
      wait_done(r);
      if (r.data[0] != 32'hcafe_0100 || r.data[1] != 32'hcafe_0101)
        fail($sformatf("load behind a held AW returned %h %h", r.data[0], r.data[1]));

      // the same under random traffic to few lines
      busy_axi();
      axi.set_latency(5, 40, 20, 120);
      random_traffic(600, 0, 50, 30, 2, 2, 32'h342);
    endtask

    task release_waits_b();
      spw_req rel;
      spw_req r;
      carve(2);
      axi.set_latency(20, 20, 150, 150);
      for (int n = 0; n < 8; n++) send(store_words(cache_addr(32'h350 + n, 20 + n, n), 1, 32'h5150_0000 + n));
      rel = fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE);
      send(rel);
      wait_done(rel);
      if (rel.done_at < axi.last_b_at) fail("release completed before the last write response");
      inform("release_after_writes", rel.latency());

      // loads in flight and writes on both sides of a cluster and a system release
      r = load_words(cache_addr(32'h360, 40), 32, 128);
      send(r);
      send(store_words(cache_addr(32'h361, 41), 4, 32'h5151_0000));
      release_fence(SPW_SCOPE_CLUSTER, rel);
      send(store_words(cache_addr(32'h362, 42), 4, 32'h5152_0000));
      release_fence(SPW_SCOPE_SYSTEM, rel);
      do_req(fence(SPW_FENCE_ACQ_REL, SPW_SCOPE_DEVICE));

      // random stores and releases with every channel back-pressured
      busy_axi(60, 20);
      axi.set_latency(5, 60, 10, 100);
      random_traffic(500, 10, 60, 50, 8, 4, 32'h370, 2, 8);
    endtask

    // litmus patterns of the training top, on the AXI model
    task axi_litmus(int which);
      busy_axi();
      axi.set_latency(5, 60, 10, 60);
      case (which)
        0: litmus_mp();
        1: litmus_mp_producer();
        2: litmus_sb();
        default: litmus_rar();
      endcase
    endtask

    task streaming_misses();
      int lines = 2048;
      int first;
      int last;
      longint window;
      carve(6);
      axi.set_latency(60, 60, 60, 60);
      axi.count_beats = 1'b1;
      for (int n = 0; n < lines; n++) send(load_words(cache_addr(32'h5000 + n / 256, n % 256), 32));
      drain();
      axi.count_beats = 1'b0;
      if (axi.beat_at.size() != 2 * lines)
        fail($sformatf("streaming: %0d R beats for %0d lines", axi.beat_at.size(), lines));
      first = axi.beat_at.size() / 10;
      last = axi.beat_at.size() - first;
      window = axi.beat_at[last] - axi.beat_at[first];
      $display("streaming: %0d beats from cycle %0d to %0d", last - first, axi.beat_at[first],
               axi.beat_at[last]);
      inform("streaming_max_reads_open", axi.max_reads_open);
      measure_min("streaming_l2_utilisation_pct", (100 * longint'(last - first)) / window, 90);
    endtask

    // errors

    task axi_read_err();
      bit [31:0] status;
      carve(2);
      clear_errors();
      axi.set_latency(20, 40, 20, 40);
      for (int n = 0; n < 6; n++) begin
        bit [SPW_ADDR_W-1:0] line = cache_addr(32'h380 + n, 60 + n);
        spw_req r = load_words(line, 8, 12);
        spw_req again;
        axi.fail_line[line_of(line)] = 1'b1;
        do_req(r);
        if (r.got_err != 32'hff)
          fail($sformatf("read error on line %h: error lanes %h", line, r.got_err));
        expect_err_bit(4, "read error");
        clear_errors();

        // the line kept no clean data
        axi.fail_line.delete(line_of(line));
        again = load_words(line, 8, 12);
        do_req(again);
        if (again.got_err != 0) fail($sformatf("line %h still failing after a good read", line));
        if (reads_of(line) != 2) fail($sformatf("line %h: %0d ARs, a failed fill must not stay", line,
                                               reads_of(line)));
      end

      // random read errors under load
      busy_axi();
      axi.set_latency(5, 60, 10, 60);
      axi.read_err_pct = 4;
      random_traffic(400, 20, 0, 60, 4, 6, 32'h390, 2);
      drain();
      axi.read_err_pct = 0;
      random_traffic(100, 20, 0, 60, 4, 6, 32'h390);
      drain();
      reg_read(REG_ERR_STATUS, status);
      if (axi.read_errors != 0 && !status[4]) fail("AXI read errors seen but ERR_STATUS bit 4 clear");
      clear_errors();
    endtask

    task axi_write_err();
      spw_req rel;
      bit [SPW_ADDR_W-1:0] line = cache_addr(32'h3a0, 70);
      bit [31:0] status;
      carve(2);
      clear_errors();
      axi.set_latency(20, 20, 30, 30);

      // release sent while the failing write awaits its response
      axi.fail_block[block_of(line)] = 1'b1;
      axi.block_write_lat[block_of(line)] = 100;
      send(store_words(line, 2, 32'h3a00_0000));
      release_fence(SPW_SCOPE_DEVICE, rel);
      if (!rel.fence_err) fail("release waiting on a failed write completed without rsp_fence_err");
      expect_err_bit(5, "write error");
      release_fence(SPW_SCOPE_DEVICE, rel);
      if (rel.fence_err) fail("second release after a write error completed with rsp_fence_err");
      clear_errors();

      // failed write answered before the release is sent
      axi.block_write_lat.delete(block_of(line));
      do_req(store_words(line + 8, 1, 32'h3a00_0100));
      axi_settle();
      expect_err_bit(5, "write error before the release");
      release_fence(SPW_SCOPE_SYSTEM, rel);
      if (!rel.fence_err) fail("release after a failed write completed without rsp_fence_err");
      release_fence(SPW_SCOPE_DEVICE, rel);
      if (rel.fence_err) fail("second release after a write error completed with rsp_fence_err");
      axi.fail_block.delete(block_of(line));
      clear_errors();

      // a good write to the block afterwards lands
      do_req(store_words(line, 2, 32'h3a00_0200));
      release_fence(SPW_SCOPE_DEVICE, rel);
      if (rel.fence_err) fail("release of good writes completed with rsp_fence_err");
      if (axi.tile_read(line) != 32'h3a00_0200) fail("write after the failed one did not land");
      reg_read(REG_ERR_STATUS, status);
      if (status[7:0] != 0) fail($sformatf("ERR_STATUS %h after good writes", status));
    endtask

    task random_axi_err();
      spw_req rel;
      bit [31:0] status;
      carve(3);
      clear_errors();
      busy_axi(60, 20);
      axi.set_latency(5, 60, 10, 80);
      axi.read_err_pct = 3;
      axi.write_err_pct = 3;
      random_traffic(600, 20, 45, 80, 6, 6, 32'h3b0, 3, 6);
      drain();
      axi.read_err_pct = 0;
      axi.write_err_pct = 0;
      axi_drain();
      release_fence(SPW_SCOPE_DEVICE, rel);
      reg_read(REG_ERR_STATUS, status);
      if (axi.read_errors != 0 && !status[4]) fail("read errors seen but ERR_STATUS bit 4 clear");
      if (axi.write_errors != 0 && !status[5]) fail("write errors seen but ERR_STATUS bit 5 clear");
      clear_errors();
      random_traffic(150, 20, 45, 80, 6, 6, 32'h3b0);
      drain();
      release_fence(SPW_SCOPE_DEVICE, rel);
      if (rel.fence_err) fail("release after the errors stopped completed with rsp_fence_err");
    endtask

    task atomic_cache_err();
      spw_req a;
      spw_req r;
      int ar_before;
      int aw_before;
      carve(2);
      clear_errors();
      do_req(load_words(cache_addr(32'h3c0, 80), 4));
      ar_before = axi.ar_count;
      aw_before = axi.aw_count;
      for (int scope = 0; scope < 4; scope++) begin
        a = new(SPW_OP_ATOMIC);
        a.amo_op = SPW_AMO_W'(scope == 3 ? SPW_AMO_CAS : SPW_AMO_ADD);
        a.scope = SPW_SCOPE_W'(scope);
        for (int lane = 0; lane < 4; lane++) a.set_lane(lane, cache_addr(32'h3c0 + lane % 2, 80, lane), 32'h1);
        do_req(a);
        if (a.got_err != 32'hf) fail($sformatf("atomic scope %0d: error lanes %h", scope, a.got_err));
        expect_err_bit(3, "atomic on the cacheable region");
        clear_errors();
      end
      if (axi.ar_count != ar_before + 1 && axi.ar_count != ar_before)
        fail("atomics sent reads beyond the fetch of the absent line");
      if (axi.aw_count != aw_before) fail("atomics on the cacheable region sent a write");
      r = load_words(cache_addr(32'h3c0, 80), 4);
      do_req(r);
    endtask

    // failed R and B with both error codes
    task err_axi();
      bit [3:0] read_codes;
      bit [3:0] write_codes;
      bit watching = 1'b1;
      spw_req rel;
      spw_req r;
      read_codes = '0;
      write_codes = '0;
      carve(2);
      clear_errors();
      axi.set_latency(20, 40, 30, 30);
      fork
        while (watching) begin
          @(negedge vif.clk);
          #1;
          if (ienv.axi_vif.rvalid && ienv.axi_vif.rready && ienv.axi_vif.rresp != RESP_OKAY)
            read_codes |= 4'b1 << ienv.axi_vif.rresp;
          if (ienv.axi_vif.bvalid && ienv.axi_vif.bready && ienv.axi_vif.bresp != RESP_OKAY)
            write_codes |= 4'b1 << ienv.axi_vif.bresp;
        end
      join_none

      // reads until SLVERR and DECERR have each failed one
      for (int n = 0; n < 24 && read_codes[3:2] != 2'b11; n++) begin
        bit [SPW_ADDR_W-1:0] line = cache_addr(32'h3800 + n, 90 + n);
        axi.fail_line[line_of(line)] = 1'b1;
        r = load_words(line, 8, 12);
        do_req(r);
        axi.fail_line.delete(line_of(line));
        if (r.got_err != 32'hff) fail($sformatf("failed read of %h: error lanes %h", line, r.got_err));
        reg_expect(REG_ERR_STATUS, 32'hff, 32'h10, "failed read");
        check_err_line(line, "failed read");
        if (n == 0) begin
          sb.err_bits = 8'h10;
          irq_follows_bit(4, "failed read");
        end else begin
          clear_errors();
        end
        r = load_words(line, 8, 12);
        do_req(r);
        if (r.got_err != 0 || reads_of(line) != 2)
          fail($sformatf("after a failed read of %h: error lanes %h, %0d ARs", line, r.got_err,
                         reads_of(line)));
      end
      if (!read_codes[RESP_SLVERR] || !read_codes[RESP_DECERR])
        fail("failed reads did not cover both SLVERR and DECERR");

      // a release waits on each failed write
      for (int n = 0; n < 24 && write_codes[3:2] != 2'b11; n++) begin
        bit [SPW_ADDR_W-1:0] block = cache_addr(32'h3820 + n, 130 + n, 16);
        axi.fail_block[block_of(block)] = 1'b1;
        axi.block_write_lat[block_of(block)] = 100;
        send(store_words(block, 2, 32'h3820_0000 + 32'(n)));
        release_fence(n % 2 == 0 ? SPW_SCOPE_DEVICE : SPW_SCOPE_SYSTEM, rel);
        axi.fail_block.delete(block_of(block));
        axi.block_write_lat.delete(block_of(block));
        if (!rel.fence_err)
          fail($sformatf("release waiting on the failed write to %h completed without rsp_fence_err",
                         block));
        reg_expect(REG_ERR_STATUS, 32'hff, 32'h20, "failed write");
        check_err_line(block, "failed write");
        if (n == 0) begin
          sb.err_bits = 8'h20;
          irq_follows_bit(5, "failed write");
        end else begin
          clear_errors();
        end
        release_fence(SPW_SCOPE_DEVICE, rel);
        if (rel.fence_err) fail("release after a failed write completed with rsp_fence_err");
      end
      if (!write_codes[RESP_SLVERR] || !write_codes[RESP_DECERR])
        fail("failed writes did not cover both SLVERR and DECERR");
      watching = 1'b0;
    endtask

    task axi_random_mixed();
      busy_axi();
      axi.set_latency(5, 80, 10, 80);
      random_mixed();
      drain();
      do_req(fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE));
    endtask

    // read path alone: loads, other tiles' writes and fences
    task random_loads();
      carve(1 + seed % 6);
      busy_axi(60, 20);
      axi.set_latency(5, 80, 10, 80);
      random_traffic(800, 20, 0, 16, 6, 6, 32'h3d0, 4, 6);
    endtask

    task axi_random_fences();
      busy_axi();
      axi.set_latency(5, 80, 10, 80);
      random_fences();
    endtask

    // resets

    task rst_tile_mid(int store_pct);
      spw_req first = load_words(spad_addr(32'h40), 1);
      longint rise;
      int owed;
      carve(2);
      busy_axi();
      axi.set_latency(40, 100, 40, 100);
      fork
        random_traffic(1000000, 20, store_pct, 10, 6, 4, 32'h2600, 2);
      join_none
      cycles(300);

      // hold W so that an accepted AW is owed its beat across the reset
      if (store_pct != 0) begin
        axi.hold_w = 1'b1;
        for (int n = 0; n < 400 && axi.w_waiting.size() == 0; n++) cycles(1);
        if (axi.w_waiting.size() == 0) fail("no AW accepted ahead of its W before the tile reset");
      end
      stop_traffic();
      owed = axi.w_waiting.size();
      $display("tile reset with %0d requests open, %0d reads and %0d writes on AXI, %0d W owed",
               64 - sb.free_ids(), axi.reads.size(), axi.writes.size(), owed);
      axi.quiet_from = env.cycle;
      reset_pulse(1'b1, 1'b0, 6, first, rise);
      wait_accepted(first);
      measure("first_access_after_rst_n", first.accepted_at - rise, 0);
      cycles(20);
      axi.hold_w = 1'b0;
      wait_done(first);

      // the owed W beats come, stale responses are absorbed, nothing new goes out
      axi_drain();
      cycles(50);
      do_req(store_words(spad_addr(32'h100), 32, 32'h3e5e_0000));
      do_req(load_words(spad_addr(32'h100), 32));
      carve(2);
      axi.quiet_from = -1;
      random_traffic(150, 20, store_pct, 10, 6, 4, 32'h2600, 2);
      drain();
      do_req(fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE));
    endtask

    task rst_l2_mid(int store_pct);
      spw_req first = load_words(cache_addr(32'h2780, 200), 1);
      spw_req rel;
      longint rise;
      int errors_before;
      int reads_open;
      carve(2);
      busy_axi();
      axi.set_latency(80, 150, 80, 150);
      fork
        random_traffic(1000000, 10, store_pct, 10, 6, 4, 32'h2700);
      join_none
      cycles(250);
      reads_open = axi.reads.size();
      $display("L2 reset with %0d requests open, %0d reads and %0d writes on AXI",
               64 - sb.free_ids(), reads_open, axi.writes.size());
      errors_before = sb.error_lanes;
      reset_pulse(1'b0, 1'b1, 6, first, rise);
      wait_done(first);
      if (reads_of(first.addr[0]) == 0) fail("load sent as l2_rst_n rose never reached AXI");
      stop_traffic();
      drain();
      $display("lanes answered with errors after the L2 reset: %0d", sb.error_lanes - errors_before);
      if (reads_open != 0 && sb.error_lanes == errors_before)
        fail("reads were open at the L2 reset but no lane was answered with an error");

      release_fence(SPW_SCOPE_DEVICE, rel);
      random_traffic(100, 10, store_pct, 10, 6, 4, 32'h2700);
      drain();
      release_fence(SPW_SCOPE_DEVICE, rel);
      if (rel.fence_err) fail("second release after the L2 reset completed with an error");
    endtask

    task reset_first_cycle();
      spw_req r;
      longint rise;

      // both resets together
      r = store_words(spad_addr(32'h80), 4, 32'h0f0f_0000);
      reset_pulse(1'b1, 1'b1, 5, r, rise);
      wait_accepted(r);
      measure("first_access_after_both_resets", r.accepted_at - rise, 0);
      do_req(load_words(spad_addr(32'h80), 4));

      // tile reset alone on an idle block
      r = load_words(spad_addr(32'h80), 4);
      reset_pulse(1'b1, 1'b0, 5, r, rise);
      wait_accepted(r);
      measure("first_access_after_rst_n_idle", r.accepted_at - rise, 0);
      wait_done(r);

      // L2 reset alone, then a miss and a store at once
      carve(1);
      r = load_words(cache_addr(32'h2800, 7), 2);
      reset_pulse(1'b0, 1'b1, 5, r, rise);
      wait_accepted(r);
      inform("first_access_after_l2_rst_n", r.accepted_at - rise);
      wait_done(r);
      if (r.got_err != 0) fail("miss issued as l2_rst_n rose was answered with an error");
      if (reads_of(r.addr[0]) == 0) fail("miss issued as l2_rst_n rose sent no AR");
      r = store_words(cache_addr(32'h2801, 8), 2, 32'h2801_0000);
      reset_pulse(1'b0, 1'b1, 5, r, rise);
      wait_done(r);
      begin
        spw_req rel;
        release_fence(SPW_SCOPE_DEVICE, rel);
        if (axi.tile_read(r.addr[0]) != 32'h2801_0000)
          fail("store issued as l2_rst_n rose never reached L2");
      end
    endtask

    `include "infer/spw_infer_tests_order.sv"
    `include "infer/spw_infer_tests_try.sv"
    `include "infer/spw_infer_tests_review.sv"
    `include "infer/spw_infer_tests_park.sv"
    `include "infer/spw_infer_tests_stress.sv"
    `include "infer/spw_infer_tests_merge.sv"
    `include "infer/spw_infer_tests_release.sv"
  endclass
endpackage
