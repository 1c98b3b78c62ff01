// stress knobs, each settable as +name=value
int stress_ops = 600;
int stress_phases = 1;
int stress_ways = -1;
int stress_recarve = 0;
int stress_spad_pct = 20;
int stress_store_pct = 40;
int stress_fence_pct = 5;
int stress_amo_pct = 0;
int stress_vt_pct = 3;
int stress_err_pct = 0;
int stress_lanes = 32;
int stress_one_bank_pct = 10;
int stress_strobe_pct = 10;
int stress_sets = 6;
int stress_tags = 6;
int stress_first_set = 40;
int stress_rd_min = 5;
int stress_rd_max = 80;
int stress_wr_min = 10;
int stress_wr_max = 80;
int stress_ready_pct = 70;
int stress_gap_pct = 10;
int stress_req_gap_pct = 30;
int stress_rd_err_pct = 0;
int stress_wr_err_pct = 0;
int stress_amo_err_pct = 0;
int stress_fence_err_pct = 0;
int stress_stall_pct = 0;
int stress_stall_max = 1000;
int stress_bound = 0;
int stress_tile_rst = 0;
int stress_l2_rst = 0;
int stress_age = 40000;

// statistics of the run
bit stress_running;
int stress_carves;
int stress_resets;
int stress_stalls;
int stress_judged_releases;
int stress_judged_acquires;
longint stress_max_age;
longint stress_max_acquire;
longint stress_max_release[4];
int stress_occupancy = -1;

function void stress_knob(string name, ref int value);
  void'($value$plusargs({name, "=%d"}, value));
endfunction

function void stress_knobs();
  stress_knob("ops", stress_ops);
  stress_knob("phases", stress_phases);
  stress_knob("ways", stress_ways);
  stress_knob("recarve", stress_recarve);
  stress_knob("spad_pct", stress_spad_pct);
  stress_knob("store_pct", stress_store_pct);
  stress_knob("fence_pct", stress_fence_pct);
  stress_knob("amo_pct", stress_amo_pct);
  stress_knob("vt_pct", stress_vt_pct);
  stress_knob("err_pct", stress_err_pct);
  stress_knob("lanes", stress_lanes);
  stress_knob("one_bank_pct", stress_one_bank_pct);
  stress_knob("strobe_pct", stress_strobe_pct);
  stress_knob("sets", stress_sets);
  stress_knob("tags", stress_tags);
  stress_knob("first_set", stress_first_set);
  stress_knob("rd_min", stress_rd_min);
  stress_knob("rd_max", stress_rd_max);
  stress_knob("wr_min", stress_wr_min);
  stress_knob("wr_max", stress_wr_max);
  stress_knob("ready_pct", stress_ready_pct);
  stress_knob("gap_pct", stress_gap_pct);
  stress_knob("req_gap_pct", stress_req_gap_pct);
  stress_knob("rd_err_pct", stress_rd_err_pct);
  stress_knob("wr_err_pct", stress_wr_err_pct);
  stress_knob("amo_err_pct", stress_amo_err_pct);
  stress_knob("fence_err_pct", stress_fence_err_pct);
  stress_knob("stall_pct", stress_stall_pct);
  stress_knob("stall_max", stress_stall_max);
  stress_knob("bound", stress_bound);
  stress_knob("tile_rst", stress_tile_rst);
  stress_knob("l2_rst", stress_l2_rst);
  stress_knob("age", stress_age);
  if (stress_ways < 0) stress_ways = 1 + seed % 6;

  // the fence bounds are judged with 60-cycle L2 answers and no stall
  if (stress_bound != 0) begin
    if (stress_rd_max > 60) stress_rd_max = 60;
    if (stress_rd_min > stress_rd_max) stress_rd_min = stress_rd_max;
    stress_wr_min = 60;
    stress_wr_max = 60;
    stress_ready_pct = 100;
    stress_gap_pct = 0;
    stress_stall_pct = 0;
    stress_rd_err_pct = 0;
    stress_wr_err_pct = 0;
    stress_amo_err_pct = 0;
    stress_fence_err_pct = 0;
    stress_tile_rst = 0;
    stress_l2_rst = 0;
  end
  if (stress_lanes < 1 || stress_lanes > SPW_LANES) fail($sformatf("+lanes=%0d", stress_lanes));
  if (stress_sets < 1 || stress_tags < 1) fail("+sets and +tags must be at least 1");
endfunction

function bit stress_l2_faults();
  return stress_rd_err_pct + stress_wr_err_pct + stress_amo_err_pct + stress_fence_err_pct +
      stress_l2_rst != 0;
endfunction

// addresses

function bit [SPW_ADDR_W-1:0] stress_line();
  return cache_addr(32'h5000 + $urandom_range(stress_tags - 1),
                    stress_first_set + $urandom_range(stress_sets - 1));
endfunction

function bit [SPW_ADDR_W-1:0] stress_spad_word();
  int size = 256 * 1024 - 32 * 1024 * sb.ways;
  int words = size / 4;
  if ($urandom_range(3) != 0) words = words < 2048 ? words : 2048;
  return spad_addr($urandom_range(words - 1) * 4);
endfunction

// a misaligned lane or one beyond the scratchpad
function bit [SPW_ADDR_W-1:0] stress_bad_word();
  if ($urandom_range(1)) return stress_line() + SPW_ADDR_W'($urandom_range(127) | 1);
  return spad_addr(SPW_SPAD_OFF_W'(256 * 1024 - 4 - $urandom_range(32 * 1024 - 1) * 4));
endfunction

function bit [SPW_ADDR_W-1:0] stress_word(bit [SPW_ADDR_W-1:0] home, int bank);
  if ($urandom_range(99) < stress_err_pct) return stress_bad_word();
  if ($urandom_range(99) < stress_spad_pct) begin
    bit [SPW_ADDR_W-1:0] word = stress_spad_word();
    if (bank >= 0) word[7:2] = {4'(bank), word[3:2]};
    return word;
  end
  if (bank >= 0) return stress_line() | SPW_ADDR_W'(bank[2:0] << 4) | SPW_ADDR_W'($urandom_range(3) * 4);
  if ($urandom_range(3) == 0) return stress_line() + SPW_ADDR_W'($urandom_range(31) * 4);
  return home + SPW_ADDR_W'($urandom_range(31) * 4);
endfunction

// requests

function spw_req stress_access();
  spw_req r = new($urandom_range(99) < stress_store_pct ? SPW_OP_STORE : SPW_OP_LOAD);
  int lanes = $urandom_range(3) == 0 ? stress_lanes : $urandom_range(stress_lanes, 1);
  int bank = $urandom_range(99) < stress_one_bank_pct ? $urandom_range(15) : -1;
  bit [SPW_ADDR_W-1:0] home = stress_line();
  for (int k = 0; k < lanes; k++) begin
    bit [3:0] strobe = $urandom_range(99) < stress_strobe_pct ? 4'($urandom) : 4'hf;
    r.set_lane(lanes == SPW_LANES ? k : $urandom_range(SPW_LANES - 1), stress_word(home, bank),
               $urandom, strobe);
  end
  return r;
endfunction

function spw_req stress_atomic();
  spw_req r;
  bit [SPW_ADDR_W-1:0] home = stress_line();
  int lanes = $urandom_range(stress_lanes < 8 ? stress_lanes : 8, 1);
  int op = $urandom_range(39) == 0 ? 11 + $urandom_range(4) : $urandom_range(int'(SPW_AMO_FADD));
  r = amo_new(SPW_AMO_W'(op), $urandom_range(1) ? SPW_SCOPE_TILE : SPW_SCOPE_W'($urandom_range(3, 1)));
  for (int k = 0; k < lanes; k++) begin
    bit [SPW_ADDR_W-1:0] address;
    bit [31:0] operand = $urandom_range(1) ? amo_edges[$urandom_range(amo_edges.size() - 1)] : $urandom;
    if ($urandom_range(99) < stress_err_pct) address = stress_bad_word();
    else if ($urandom_range(99) < stress_spad_pct) address = spad_addr(32'h600 + 4 * $urandom_range(15));
    else address = home + SPW_ADDR_W'(4 * $urandom_range(7));
    amo_lane(r, $urandom_range(SPW_LANES - 1), address, operand, $urandom_range(1) ? 0 : $urandom);
  end
  return r;
endfunction

function spw_req stress_fence();
  return fence(SPW_FENCE_W'($urandom_range(2)), SPW_SCOPE_W'($urandom_range(3)));
endfunction

task stress_queue(spw_req r);
  while (!traffic_stop && !sb.alloc_id(r)) @(negedge vif.clk);
  if (!traffic_stop) env.driver.queue.push_back(r);
endtask

// Fences judged against their bounds are offered alone. With +bound=1 every
// older request has been answered. With +bound=2 the port has been idle for
// 40 cycles, and older loads and stores may still wait on L2.
task stress_quiet_fence(spw_req r);
  if (stress_bound == 1) drain();
  while (env.driver.busy()) @(negedge vif.clk);
  cycles(40);
  stress_occupancy = -1;
  if (stress_release_limit() != 0) begin
    bit [31:0] status;
    reg_read(REG_STATUS, status);
    stress_occupancy = int'(status[22:16]);
  end
  stress_queue(r);
  wait_accepted(r);
  if (stress_occupancy >= 0) begin
    bit [31:0] status;
    reg_read(REG_STATUS, status);
    if (int'(status[22:16]) + 2 > stress_occupancy) stress_occupancy = int'(status[22:16]) + 2;
  end
  wait_done(r);
  stress_judge_fence(r);
endtask

task stress_traffic(int count);
  traffic_running++;
  for (int n = 0; n < count && !traffic_stop; n++) begin
    int roll = $urandom_range(99);
    if (roll < stress_fence_pct) begin
      if (stress_bound != 0) stress_quiet_fence(stress_fence());
      else stress_queue(stress_fence());
    end else if (roll < stress_fence_pct + stress_amo_pct) begin
      stress_queue(stress_atomic());
    end else begin
      stress_queue(stress_access());
    end
    if (stress_vt_pct != 0 && $urandom_range(99) < stress_vt_pct)
      l2.tile_write(1 + $urandom_range(3), stress_line() + SPW_ADDR_W'($urandom_range(31) * 4),
                    $urandom, 4'($urandom));
  end
  traffic_running--;
endtask

// watchers

// An open request older than +age is taken as a hang, well before the
// cycle watchdog, so the report names the request and its first bad cycle.
task stress_watch_age();
  while (stress_running) begin
    cycles(64);
    for (int id = 0; id < NUM_IDS; id++) begin
      spw_req r = sb.by_id[id];
      longint age;
      if (r == null || !r.accepted) continue;
      age = env.cycle - r.accepted_at;
      if (age > stress_max_age) stress_max_age = age;
      if (age > stress_age) begin
        $display("open requests:%s", sb.open_summary());
        fail($sformatf("hang: %s accepted at %0d still has lanes %h open at cycle %0d",
                       r.image(), r.accepted_at, r.open, env.cycle));
      end
    end
    if (env.driver.current != null && env.cycle - env.driver.current.offered_at > stress_age) begin
      $display("open requests:%s", sb.open_summary());
      fail($sformatf("hang: %s offered at %0d not accepted by cycle %0d", env.driver.current.image(),
                     env.driver.current.offered_at, env.cycle));
    end
  end
endtask

// The FIFO occupancy is read before the release is offered and again just
// after its acceptance, when the engine may already have claimed two lines,
// and the larger figure sets the limit.
virtual function int stress_release_limit();
  return stress_occupancy < 0 ? 200 : 2 * stress_occupancy + 72;
endfunction

function void stress_judge_fence(spw_req r);
  longint cycles_taken = r.latency();
  if (r.scope == SPW_SCOPE_TILE) return;
  if (r.kind == SPW_FENCE_ACQUIRE) begin
    if (cycles_taken > stress_max_acquire) stress_max_acquire = cycles_taken;
    if (stress_bound != 0) begin
      stress_judged_acquires++;
      if (cycles_taken > 264)
        missed.push_back($sformatf("acquire id %0d accepted at %0d answered after %0d cycles, limit 264",
                                   r.id, r.accepted_at, cycles_taken));
    end
  end else begin
    if (cycles_taken > stress_max_release[r.scope]) stress_max_release[r.scope] = cycles_taken;
    if (stress_bound != 0 && stress_release_limit() != 0 && r.kind == SPW_FENCE_RELEASE &&
        r.scope != SPW_SCOPE_SYSTEM && !r.fence_err) begin
      stress_judged_releases++;
      measure_release($sformatf("stress_release_id%0d_scope%0d_at%0d", r.id, r.scope, r.accepted_at),
                      cycles_taken, stress_release_limit());
    end
  end
endfunction

// fences that were not offered alone are only recorded
task stress_watch_fences();
  spw_req open_fences[longint];
  while (stress_running) begin
    @(negedge vif.clk);
    if (stress_bound != 0) continue;
    for (int id = 0; id < NUM_IDS; id++) begin
      spw_req r = sb.by_id[id];
      if (r != null && r.accepted && r.op == SPW_OP_FENCE) open_fences[r.seq] = r;
    end
    foreach (open_fences[seq])
      if (open_fences[seq].done) begin
        stress_judge_fence(open_fences[seq]);
        open_fences.delete(seq);
      end
  end
endtask

// the training L2 stalls one kind of traffic for a stretch
virtual function void stress_stall(int kind, bit on);
  case (kind)
    0: l2.hold_requests = on;
    1: l2.hold_writes = on;
    2: l2.hold_reads = on;
    3: l2.hold_acks = on;
    4: l2.hold_answers = on;
    default: begin
      l2.hold_acks = on;
      l2.hold_reads = on;
    end
  endcase
endfunction

virtual function int stress_stall_kinds();
  return 6;
endfunction

task stress_stalls_run();
  int kinds = stress_stall_kinds();
  while (stress_running) begin
    cycles(100);
    if ($urandom_range(99) < stress_stall_pct) begin
      int kind = $urandom_range(kinds - 1);
      stress_stalls++;
      stress_stall(kind, 1'b1);
      cycles($urandom_range(stress_stall_max, 1));
      stress_stall(kind, 1'b0);
    end
  end
  for (int kind = 0; kind < kinds; kind++) stress_stall(kind, 1'b0);
endtask

// carve-out under traffic

// Offers are held around the CARVE write, so every request accepted after it
// belongs to the new map. Requests offered while the carve-out runs must wait
// at the port until it is done.
task stress_live_carve(int ways);
  bit [31:0] status;
  longint written_at;
  longint busy_until;
  longint stored_before;
  int old_ways = sb.ways;
  int polls = 0;
  env.driver.pause = 1'b1;
  while (env.driver.current != null) @(negedge vif.clk);
  stored_before = sb.next_seq;
  reg_write(REG_CARVE, 32'(ways));
  written_at = env.cycle;
  busy_until = written_at;
  sb.set_map(ways, sb.spad_base);
  env.driver.pause = 1'b0;
  forever begin
    reg_read(REG_STATUS, status);
    if (status[1]) break;
    busy_until = env.cycle;
    if (++polls > 20000) fail($sformatf("CARVE %0d under traffic: CARVE_DONE never set", ways));
  end
  if (status[6:4] != 3'(ways)) fail($sformatf("STATUS ways %0d after CARVE %0d", status[6:4], ways));
  reg_write(REG_STATUS, 32'h2);
  for (int id = 0; id < NUM_IDS; id++) begin
    spw_req r = sb.by_id[id];
    if (r != null && r.accepted && r.seq >= stored_before && r.accepted_at < busy_until - 2)
      fail($sformatf("%s accepted at %0d while CARVE %0d written at %0d was still busy at %0d",
                     r.image(), r.accepted_at, ways, written_at, busy_until));
  end
  stress_carves++;

  // a write of the current value completes at once and writes nothing back
  if (ways != old_ways) carve_release_check(stored_before, ways);
endtask

virtual function void carve_release_check(longint stored_before, int ways);
  if (!sb.release_err_allowed && spw_model_release_check(stored_before) != 0)
    fail($sformatf("after CARVE %0d under traffic: %s", ways, spw_model_message()));
endfunction

// resets under traffic

virtual function void stress_quiet(bit on);
  l2.quiet_from = on ? env.cycle : -1;
endfunction

// a request offered before the reset stays offered until it is taken
virtual task stress_l2_settle();
  int quiet = 0;
  while (quiet < 100) begin
    @(negedge vif.clk);
    quiet = l2.idle() && !vif.l2_req_valid ? quiet + 1 : 0;
  end
endtask

// The adapter sends nothing new while requests from before a tile reset
// are open, so offers wait until the L2 side is empty, and the cache comes
// back with a new carve-out.
task stress_tile_reset();
  longint rise;
  env.driver.pause = 1'b1;
  stress_quiet(1'b1);
  reset_pulse(1'b1, 1'b0, $urandom_range(8, 4), null, rise);
  stress_resets++;
  stress_l2_settle();
  cycles(50);
  stress_quiet(1'b0);
  env.driver.pause = 1'b0;
  stress_live_carve($urandom_range(6, 1));
endtask

task stress_l2_reset();
  longint rise;
  reset_pulse(1'b0, 1'b1, $urandom_range(8, 4), null, rise);
  stress_resets++;
endtask

virtual task stress_first_carve(int ways);
  carve(ways);
endtask

task stress_phase(int phase);
  fork
    stress_traffic(stress_ops);
    begin
      if (stress_tile_rst != 0) begin
        cycles($urandom_range(stress_ops * 2, 100));
        stress_tile_reset();
      end
      if (stress_recarve != 0 && phase + 1 < stress_phases) begin
        cycles($urandom_range(stress_ops * 2, stress_ops / 2));
        stress_live_carve($urandom_range(7) == 0 ? 0 : $urandom_range(6, 1));
      end
    end
    for (int n = 0; n < stress_l2_rst; n++) begin
      cycles($urandom_range(stress_ops * 2, 100));
      stress_l2_reset();
    end
  join
endtask

virtual function void stress_setup();
  l2.set_latency(stress_rd_min, stress_rd_max, stress_wr_min, stress_wr_max);
  l2.ready_pct = stress_ready_pct;
  l2.rsp_gap_pct = stress_gap_pct;
  l2.read_err_pct = stress_rd_err_pct;
  l2.write_err_pct = stress_wr_err_pct;
  l2.atomic_err_pct = stress_amo_err_pct;
  l2.fence_err_pct = stress_fence_err_pct;
  l2.keep_log = 1'b0;
endfunction

virtual function void stress_faults_off();
  l2.read_err_pct = 0;
  l2.write_err_pct = 0;
  l2.atomic_err_pct = 0;
  l2.fence_err_pct = 0;
endfunction

task stress();
  spw_req rel;
  stress_knobs();
  $display("stress seed %0d ops %0d phases %0d ways %0d recarve %0d spad %0d store %0d fence %0d amo %0d vt %0d err %0d lanes %0d one_bank %0d strobe %0d sets %0d tags %0d rd %0d-%0d wr %0d-%0d ready %0d gap %0d req_gap %0d faults %0d/%0d/%0d/%0d stall %0d/%0d bound %0d",
           seed, stress_ops, stress_phases, stress_ways, stress_recarve, stress_spad_pct,
           stress_store_pct, stress_fence_pct, stress_amo_pct, stress_vt_pct, stress_err_pct,
           stress_lanes, stress_one_bank_pct, stress_strobe_pct, stress_sets, stress_tags,
           stress_rd_min, stress_rd_max, stress_wr_min, stress_wr_max, stress_ready_pct,
           stress_gap_pct, stress_req_gap_pct, stress_rd_err_pct, stress_wr_err_pct,
           stress_amo_err_pct, stress_fence_err_pct, stress_stall_pct, stress_stall_max,
           stress_bound);
  $display("stress resets tile %0d l2 %0d", stress_tile_rst, stress_l2_rst);
  stress_first_carve(stress_ways);
  stress_setup();
  env.driver.gap_pct = stress_req_gap_pct;
  stress_running = 1'b1;
  fork
    stress_watch_age();
    stress_watch_fences();
    stress_stalls_run();
  join_none
  for (int phase = 0; phase < stress_phases; phase++) stress_phase(phase);
  drain();

  // a clean release at the end compares L2 with the model
  stress_faults_off();
  stress_running = 1'b0;
  cycles(200);
  release_fence(SPW_SCOPE_DEVICE, rel);
  drain();
  release_fence(SPW_SCOPE_DEVICE, rel);
  if (rel.fence_err) fail("second release after the traffic completed with rsp_fence_err");
  if (!stress_l2_faults()) begin
    bit [31:0] status;
    reg_read(REG_ERR_STATUS, status);
    if (status[7:0] != sb.err_bits)
      fail($sformatf("ERR_STATUS %h after the traffic, expected %h", status[7:0], sb.err_bits));
  end
  inform("stress_max_request_age", stress_max_age);
  inform("stress_max_acquire", stress_max_acquire);
  inform("stress_max_release_cluster", stress_max_release[SPW_SCOPE_CLUSTER]);
  inform("stress_max_release_device", stress_max_release[SPW_SCOPE_DEVICE]);
  inform("stress_max_release_system", stress_max_release[SPW_SCOPE_SYSTEM]);
  $display("STRESS carves %0d resets %0d stalls %0d judged_releases %0d judged_acquires %0d",
           stress_carves, stress_resets, stress_stalls, stress_judged_releases, stress_judged_acquires);
endtask
