// drop what the driver still holds, as the tile does at reset
function void flush_driver();
  foreach (env.driver.queue[i]) sb.by_id[env.driver.queue[i].id] = null;
  if (env.driver.current != null) sb.by_id[env.driver.current.id] = null;
  env.driver.flush();
endfunction

// assert the chosen resets for `length` cycles with r queued to be offered
// as they rise; returns the edge at which r can first be accepted
task reset_pulse(bit tile, bit l2_side, int length, spw_req r, output longint rise);
  @(negedge vif.clk);
  if (tile) begin
    vif.rst_n = 1'b0;
    flush_driver();
  end
  if (l2_side) vif.l2_rst_n = 1'b0;
  cycles(length - 1);
  if (r != null) send(r);
  @(negedge vif.clk);

  // Raise only the resets this pulse lowered, because a pulse of the other
  // domain may overlap it and must keep its own length.
  if (tile) vif.rst_n = 1'b1;
  if (l2_side) vif.l2_rst_n = 1'b1;
  rise = env.cycle + 1;
endtask

task rst_tile_mid();
  spw_req first = load_words(spad_addr(32'h40), 1);
  longint rise;
  carve(2);
  busy_l2();
  l2.set_latency(40, 100, 40, 100);
  fork
    random_traffic(1000000, 20, 50, 10, 6, 4, 32'h2600, 2);
  join_none
  cycles(300);
  stop_traffic();
  $display("tile reset with %0d requests open and %0d L2 requests outstanding",
           64 - sb.free_ids(), l2.outstanding());
  l2.quiet_from = env.cycle;
  reset_pulse(1'b1, 1'b0, 6, first, rise);
  wait_accepted(first);
  measure("first_access_after_rst_n", first.accepted_at - rise, 0);
  wait_done(first);

  // stale L2 responses are absorbed, and nothing new goes out
  l2_drain();
  cycles(50);
  do_req(store_words(spad_addr(32'h100), 32, 32'h3e5e_0000));
  do_req(load_words(spad_addr(32'h100), 32));
  carve(2);
  l2.quiet_from = -1;
  random_traffic(150, 20, 50, 10, 6, 4, 32'h2600, 2);
  drain();
  do_req(fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE));
endtask

task rst_l2_mid();
  spw_req first = load_words(cache_addr(32'h2780, 200), 1);
  spw_req rel;
  longint rise;
  int errors_before;
  carve(2);
  busy_l2();
  l2.set_latency(80, 150, 80, 150);
  fork
    random_traffic(1000000, 10, 40, 10, 6, 4, 32'h2700);
  join_none
  cycles(250);
  $display("L2 reset with %0d requests open and %0d L2 requests outstanding",
           64 - sb.free_ids(), l2.outstanding());
  errors_before = sb.error_lanes;
  reset_pulse(1'b0, 1'b1, 6, first, rise);
  wait_done(first);
  if (reads_of(first.addr[0]) == 0) fail("load sent as l2_rst_n rose never reached L2");
  stop_traffic();
  drain();
  $display("lanes answered with errors after the L2 reset: %0d", sb.error_lanes - errors_before);

  // the first release may report the lost writes, the next one is clean
  release_fence(SPW_SCOPE_DEVICE, rel);
  random_traffic(100, 10, 40, 10, 6, 4, 32'h2700);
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

  // L2 reset alone, then a miss at once
  carve(1);
  r = load_words(cache_addr(32'h2800, 7), 2);
  reset_pulse(1'b0, 1'b1, 5, r, rise);
  wait_done(r);
  if (r.got_err != 0) fail("miss issued as l2_rst_n rose was answered with an error");
  if (reads_of(r.addr[0]) == 0) fail("miss issued as l2_rst_n rose sent no READ");
endtask
