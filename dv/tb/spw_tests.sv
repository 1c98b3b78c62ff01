class spw_tests;
  spw_env env;
  spw_scoreboard sb;
  spw_l2_model l2;
  virtual spw_l1d_if vif;
  int seed;
  bit traffic_stop;
  int traffic_running;

  function new(spw_env env, int seed);
    this.env = env;
    this.sb = env.sb;
    this.l2 = env.l2;
    this.vif = env.vif;
    this.seed = seed;
  endfunction

  // addresses

  function bit [SPW_ADDR_W-1:0] cache_addr(int tag, int set, int word = 0);
    return {SPW_TAG_W'(tag), SPW_SET_W'(set), 5'(word), 2'b00};
  endfunction

  function bit [SPW_ADDR_W-1:0] spad_addr(int offset);
    return {sb.spad_base, SPW_SPAD_OFF_W'(offset)};
  endfunction

  function longint line_of(bit [SPW_ADDR_W-1:0] address);
    return longint'(address >> 7);
  endfunction

  function int reads_of(bit [SPW_ADDR_W-1:0] address);
    return l2.read_count.exists(line_of(address)) ? l2.read_count[line_of(address)] : 0;
  endfunction

  // a missed target fails the test at its end, after every figure is printed
  string missed[$];

  function void measure(string name, longint value, longint limit);
    $display("MEASURE %s %0d %0d", name, value, limit);
    if (value > limit) missed.push_back($sformatf("%s measured %0d, limit %0d", name, value, limit));
  endfunction

  function void measure_min(string name, longint value, longint limit);
    $display("MEASURE %s %0d %0d", name, value, limit);
    if (value < limit) missed.push_back($sformatf("%s measured %0d, floor %0d", name, value, limit));
  endfunction

  // A missed release bound is counted rather than fatal, so the test still
  // runs every check to its end and writes its coverage.
  int release_rounds;
  int release_misses;

  function void judge_release(longint value, longint limit);
    release_rounds++;
    if (value > limit) release_misses++;
  endfunction

  function void measure_release(string name, longint value, longint limit);
    $display("MEASURE %s %0d %0d", name, value, limit);
    judge_release(value, limit);
  endfunction

  function bit release_bound_met();
    if (release_misses == 0) return 1'b1;
    $display("FAIL release bound missed in %0d of %0d rounds", release_misses, release_rounds);
    return 1'b0;
  endfunction

  // a figure taken outside the condition of its target, printed but never judged
  function void inform(string name, longint value);
    $display("MEASURE %s %0d none", name, value);
  endfunction

  // sequencing

  task cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  task send(spw_req r);
    while (!sb.alloc_id(r)) @(negedge vif.clk);
    env.driver.queue.push_back(r);
  endtask

  task wait_done(spw_req r);
    while (!r.done) @(negedge vif.clk);
  endtask

  task wait_accepted(spw_req r);
    while (!r.accepted) @(negedge vif.clk);
  endtask

  task drain();
    while (env.driver.busy() || !sb.idle()) @(negedge vif.clk);
  endtask

  task l2_drain();
    while (!l2.idle()) @(negedge vif.clk);
  endtask

  task wait_until(longint at);
    while (env.cycle < at) @(negedge vif.clk);
  endtask

  // request builders

  function spw_req load_words(bit [SPW_ADDR_W-1:0] first, int count, int stride = 4);
    spw_req r = new(SPW_OP_LOAD);
    for (int lane = 0; lane < count; lane++) r.set_lane(lane, first + SPW_ADDR_W'(lane * stride));
    return r;
  endfunction

  function spw_req store_words(bit [SPW_ADDR_W-1:0] first, int count, bit [31:0] base_value,
                               int stride = 4, bit [3:0] strobe = 4'hf);
    spw_req r = new(SPW_OP_STORE);
    for (int lane = 0; lane < count; lane++)
      r.set_lane(lane, first + SPW_ADDR_W'(lane * stride), base_value + 32'(lane), strobe);
    return r;
  endfunction

  function spw_req fence(bit [SPW_FENCE_W-1:0] kind, bit [SPW_SCOPE_W-1:0] scope);
    spw_req r = new(SPW_OP_FENCE);
    r.kind = kind;
    r.scope = scope;
    return r;
  endfunction

  task do_req(spw_req r);
    send(r);
    wait_done(r);
  endtask

  task release_fence(bit [SPW_SCOPE_W-1:0] scope, output spw_req r);
    r = fence(SPW_FENCE_RELEASE, scope);
    do_req(r);
  endtask

  // registers

  task reg_write(bit [11:0] address, bit [31:0] value, bit expect_err = 1'b0);
    bit slverr;
    env.apb.write(address, value, slverr);
    if (slverr != expect_err)
      fail($sformatf("APB write %h <- %h: PSLVERR %0d, expected %0d", address, value, slverr,
                     expect_err));
  endtask

  task reg_read(bit [11:0] address, output bit [31:0] value, input bit expect_err = 1'b0);
    bit slverr;
    env.apb.read(address, value, slverr);
    if (slverr != expect_err)
      fail($sformatf("APB read %h: PSLVERR %0d, expected %0d", address, slverr, expect_err));
  endtask

  task reg_expect(bit [11:0] address, bit [31:0] mask, bit [31:0] expected, string what);
    bit [31:0] value;
    reg_read(address, value);
    if ((value & mask) != (expected & mask))
      fail($sformatf("%s: register %h reads %h, expected %h under mask %h", what, address, value,
                     expected, mask));
  endtask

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
    if (!sb.release_err_allowed && spw_model_release_check(sb.next_seq) != 0)
      fail($sformatf("after CARVE %0d: %s", ways, spw_model_message()));
  endtask

  task check_errors(string what);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    reg_read(REG_ERR_STATUS, status);
    if (status[7:0] != sb.err_bits)
      fail($sformatf("%s: ERR_STATUS %h, expected %h", what, status[7:0], sb.err_bits));
    if (sb.err_bits != 0 && sb.err_exact) begin
      reg_read(REG_ERR_ADDR_LO, low);
      reg_read(REG_ERR_ADDR_HI, high);
      if ({high[7:0], low} != sb.err_addr)
        fail($sformatf("%s: ERR_ADDR %h, expected %h", what, {high[7:0], low}, sb.err_addr));
    end
  endtask

  task clear_errors();
    reg_write(REG_ERR_STATUS, 32'hff);
    sb.err_bits = '0;
    sb.err_exact = 1'b1;
  endtask

  // traffic

  // lines are drawn from `sets` sets starting at first_set and `tags` tags,
  // so that hits, misses and evictions all occur
  task random_traffic(int count, int spad_pct, int store_pct, int first_set, int sets, int tags,
                      int tag_base, int tile_write_pct = 0, int fence_pct = 0);
    traffic_running++;
    for (int n = 0; n < count && !traffic_stop; n++) begin
      spw_req r;
      int roll = $urandom_range(99);
      if (roll < fence_pct) begin
        bit [SPW_FENCE_W-1:0] kind = SPW_FENCE_W'($urandom_range(2));
        r = fence(kind, SPW_SCOPE_W'($urandom_range(3)));
        while (!traffic_stop && !sb.alloc_id(r)) @(negedge vif.clk);
        if (traffic_stop) break;
        env.driver.queue.push_back(r);
        continue;
      end
      r = new($urandom_range(99) < store_pct ? SPW_OP_STORE : SPW_OP_LOAD);
      begin
        int lanes = $urandom_range(3) == 0 ? 32 : $urandom_range(32, 1);
        bit [SPW_ADDR_W-1:0] line = cache_addr(tag_base + $urandom_range(tags - 1),
                                               first_set + $urandom_range(sets - 1));
        for (int k = 0; k < lanes; k++) begin
          int lane = $urandom_range(31);
          bit [SPW_ADDR_W-1:0] address;
          bit [3:0] strobe = $urandom_range(9) == 0 ? 4'($urandom) : 4'hf;
          if ($urandom_range(99) < spad_pct)
            address = spad_addr($urandom_range(2047) * 4);
          else if ($urandom_range(3) == 0)
            address = cache_addr(tag_base + $urandom_range(tags - 1),
                                 first_set + $urandom_range(sets - 1), $urandom_range(31));
          else address = line + SPW_ADDR_W'($urandom_range(31) * 4);
          r.set_lane(lane, address, $urandom, strobe);
        end
      end
      while (!traffic_stop && !sb.alloc_id(r)) @(negedge vif.clk);
      if (traffic_stop) break;
      env.driver.queue.push_back(r);
      if (tile_write_pct != 0 && $urandom_range(99) < tile_write_pct)
        l2.tile_write(1 + $urandom_range(3),
                      cache_addr(tag_base + $urandom_range(tags - 1),
                                 first_set + $urandom_range(sets - 1), $urandom_range(31)),
                      $urandom, 4'($urandom));
    end
    traffic_running--;
  endtask

  task busy_l2(int ready_pct = 70, int gap_pct = 10);
    l2.ready_pct = ready_pct;
    l2.rsp_gap_pct = gap_pct;
    env.driver.gap_pct = 30;
  endtask

  task run(string name);
    case (name)
      "spad_basic": spad_basic();
      "carve_apb": carve_apb();
      "cache_miss_hit": cache_miss_hit();
      "store_load_wv": store_load_wv();
      "hit_latency": hit_latency();
      "secondary_miss": secondary_miss();
      "hit_under_miss": hit_under_miss();
      "fill_under_dirty": fill_under_dirty();
      "store_fill_in_flight": store_fill_in_flight();
      "set_all_pending": set_all_pending();
      "lane_errors": lane_errors();
      "one_bank_bound": one_bank_bound();
      "random_mixed": random_mixed();
      "random_l2_err": random_l2_err();
      "release_dirty": release_dirty();
      "random_fences": random_fences();
      "litmus_mp": litmus_mp();
      "litmus_mp_producer": litmus_mp_producer();
      "litmus_sb": litmus_sb();
      "litmus_rar": litmus_rar();
      "release_bound": release_bound();
      "acquire_bound": acquire_bound();
      "dr9_mp_park": dr9_mp_park();
      "rst_tile_mid": rst_tile_mid();
      "rst_l2_mid": rst_l2_mid();
      "reset_first_cycle": reset_first_cycle();
      "dr1_pending_oldest": dr1_pending_oldest();
      "dr6_one_bank_store_full_fifo": dr6_one_bank_store_full_fifo();
      "dr11_one_bank_fills": dr11_one_bank_fills();
      "dr8_evict_reload": dr8_evict_reload();
      "dr10_claim_meets_miss": dr10_claim_meets_miss();
      "model_c1_evict_reload": model_c1_evict_reload();
      "model_c2_acquire_read_order": model_c2_acquire_read_order();
      "model_c3_evict_reload_acquire": model_c3_evict_reload_acquire();
      "model_c4_set_park_order": model_c4_set_park_order();
      "model_c5_parked_store_replay": model_c5_parked_store_replay();
      "model_c6_floor_sweep": model_c6_floor_sweep();
      "model_c7_release_waits_ack": model_c7_release_waits_ack();
      "model_c8_parked_store_credit": model_c8_parked_store_credit();
      "model_c9_claim_pending": model_c9_claim_pending();
      "model_c10_fill_merge": model_c10_fill_merge();
      "model_c11_park_on_pending": model_c11_park_on_pending();
      "model_c12_claim_retry_read": model_c12_claim_retry_read();
      "model_c13_set_park_mshr_credit": model_c13_set_park_mshr_credit();
      "epoch_wrap_sweep_load": epoch_wrap_sweep_load();
      "streaming_misses": streaming_misses();
      "plru_victim": plru_victim();
      "rst_tile_then_l2": rst_tile_then_l2();
      "regs_map": regs_map();
      "carve_steps": carve_steps();
      "carve_handshake": carve_handshake();
      "carve_dirty": carve_dirty();
      "err_local": err_local();
      "err_l2": err_l2();
      "spad_base_move": spad_base_move();
      "apb_rst_setup": apb_rst_transfer(1'b0);
      "apb_rst_access": apb_rst_transfer(1'b1);
      "spad_base_in_d": spad_base_in_d();
      "amo_ops_spad": amo_ops_spad();
      "amo_ops_cache": amo_ops_cache();
      "amo_ops_far": amo_ops_far();
      "amo_same_word": amo_same_word();
      "amo_far_dirty": amo_far_dirty();
      "amo_far_many": amo_far_many();
      "amo_mixed": amo_mixed();
      "amo_errors": amo_errors();
      "dr16_claim_acquire": dr16_claim_acquire();
      "write_hold_same_epoch": write_hold_same_epoch();
      "dr16_evict_acquire": dr16_evict_acquire();
      "old_epoch_wrap_wb": old_epoch_wrap_wb();
      "far_atomic_parked_load": far_atomic_parked_load();
      "far_atomic_acquire_order": far_atomic_acquire_order();
      "release_after_far_atomic": release_after_far_atomic();
      "far_atomic_system_fence": far_atomic_system_fence();
      "epoch_adv_replay_old": epoch_adv_replay_old();
      "store_to_draining_line": store_to_draining_line();
      "err_addr_write": err_addr_write();
      "dr14_try_then_release": dr14_try_then_release();
      "one_bank_bound_tries": one_bank_bound_tries();
      "dr17_acquire_stream": dr17_acquire_stream();
      "acquire_after_passed": acquire_after_passed();
      "dr18_tile_acquire_train": dr18_tile_acquire_train();
      "dr20_one_bank_fills_busy": dr20_one_bank_fills_busy();
      "dr21_acquire_after_try": dr21_acquire_after_try();
      "dr22_old_mark_wrap": dr22_old_mark_wrap();
      "dr23_set_park_wb_full": dr23_set_park_wb_full();
      "parked_store_wrap": parked_store_wrap();
      "cov_park_pool_full": cov_park_pool_full();
      "cov_bank_queues_full": cov_bank_queues_full();
      "cov_atomic_behind_old_load": cov_atomic_behind_old_load();
      "cov_store_during_write_back": cov_store_during_write_back();
      "cov_acquire_no_ways": cov_acquire_no_ways();
      "cov_write_back_across_wrap": cov_write_back_across_wrap();
      "dr24_claim_parked_store": dr24_claim_parked_store();
      "dr25_claim_unsent_read": dr25_claim_unsent_read();
      "dr26_release_after_acquires": dr26_release_after_acquires();
      "dr27_acquire_behind_wait": dr27_acquire_behind_wait();
      "release_pending_read_sent": release_pending_read_sent();
      "release_full_pending_fills": release_full_pending_fills();
      "model_c14_claim_after_fill": model_c14_claim_after_fill();
      "model_c15_claim_unsent_read": model_c15_claim_unsent_read();
      "model_c16_claim_rerequest": model_c16_claim_rerequest();
      "release_held_evictions": release_held_evictions();
      "acquire_full_write_queue": acquire_full_write_queue();
      "acquire_queue_fill_sweep": acquire_queue_fill_sweep();
      "release_held_halves_sweep": release_held_halves_sweep();
      "release_misses_halves_sweep": release_misses_halves_sweep();
      "tile_acquire_claim_staged": tile_acquire_claim_staged();
      "release_replay_stream": release_replay_stream();
      "stress": stress();
      "empty_lane_mask": empty_lane_mask();
      "release_fill_stream": release_fill_stream();
      "release_fill_stream_sweep": release_fill_stream_sweep();
      "tile_release_fill_stream": tile_release_fill_stream();
      "release_parked_store": release_parked_store();
      "release_after_acquires": release_after_acquires();
      "release_evicting_loads": release_evicting_loads();
      "release_spad_traffic": release_spad_traffic();
      "release_atomics": release_atomics();
      "release_bank_replays": release_bank_replays();
      default: fail($sformatf("unknown test %s", name));
    endcase
    drain();
    l2_drain();
    foreach (missed[i]) $display("MISSED %s", missed[i]);
    if (missed.size() != 0) fail(missed[0]);
    $display("STATS requests %0d lanes %0d error_lanes %0d fences %0d release_checks %0d reads %0d writes %0d l2_fences %0d max_l2_outstanding %0d",
             sb.requests_done, sb.lanes_done, sb.error_lanes, sb.fences_done, sb.release_checks,
             l2.reads, l2.writes, l2.fences, l2.max_outstanding);
  endtask

  `include "spw_tests_basic.sv"
  `include "spw_tests_fence.sv"
  `include "spw_tests_reset.sv"
  `include "spw_tests_directed.sv"
  `include "spw_tests_regs.sv"
  `include "spw_tests_atomic.sv"
  `include "spw_tests_atomic_order.sv"
  `include "spw_tests_far_release.sv"
  `include "spw_tests_order.sv"
  `include "spw_tests_try.sv"
  `include "spw_tests_review.sv"
  `include "spw_tests_park.sv"
  `include "spw_tests_cov.sv"
  `include "spw_tests_stress.sv"
  `include "spw_tests_release.sv"
  `include "spw_tests_empty.sv"
  `include "spw_tests_fill_stream.sv"
  `include "spw_tests_release_traffic.sv"
endclass
