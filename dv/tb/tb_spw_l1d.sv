module tb_spw_l1d;
  import spw_tb_pkg::*;

  logic clk = 1'b0;
  bit running = 1'b1;

  // the clock stops after the verdict so the run ends with no event left
  // and the verdict stays the last line printed
  initial
    while (running) begin
      #5;
      clk = ~clk;
    end

  spw_l1d_if bus (.clk(clk));

  spw_l1d_train dut (
      .clk              (clk),
      .rst_n            (bus.rst_n),
      .l2_rst_n         (bus.l2_rst_n),
      .req_valid        (bus.req_valid),
      .req_ready        (bus.req_ready),
      .req_id           (bus.req_id),
      .req_op           (bus.req_op),
      .req_amo_op       (bus.req_amo_op),
      .req_scope        (bus.req_scope),
      .req_fence_kind   (bus.req_fence_kind),
      .req_lane_mask    (bus.req_lane_mask),
      .req_addr         (bus.req_addr),
      .req_wdata        (bus.req_wdata),
      .req_wstrb        (bus.req_wstrb),
      .req_cmp          (bus.req_cmp),
      .rsp_valid        (bus.rsp_valid),
      .rsp_id           (bus.rsp_id),
      .rsp_lane_mask    (bus.rsp_lane_mask),
      .rsp_lane_err     (bus.rsp_lane_err),
      .rsp_data         (bus.rsp_data),
      .rsp_fence        (bus.rsp_fence),
      .rsp_fence_err    (bus.rsp_fence_err),
      .apb_psel         (bus.apb_psel),
      .apb_penable      (bus.apb_penable),
      .apb_pwrite       (bus.apb_pwrite),
      .apb_paddr        (bus.apb_paddr),
      .apb_pwdata       (bus.apb_pwdata),
      .apb_prdata       (bus.apb_prdata),
      .apb_pready       (bus.apb_pready),
      .apb_pslverr      (bus.apb_pslverr),
      .irq              (bus.irq),
      .l2_req_valid     (bus.l2_req_valid),
      .l2_req_ready     (bus.l2_req_ready),
      .l2_req_type      (bus.l2_req_type),
      .l2_req_id        (bus.l2_req_id),
      .l2_req_addr      (bus.l2_req_addr),
      .l2_req_scope     (bus.l2_req_scope),
      .l2_req_mask      (bus.l2_req_mask),
      .l2_req_data      (bus.l2_req_data),
      .l2_req_amo_op    (bus.l2_req_amo_op),
      .l2_req_fence_kind(bus.l2_req_fence_kind),
      .l2_rsp_valid     (bus.l2_rsp_valid),
      .l2_rsp_ready     (bus.l2_rsp_ready),
      .l2_rsp_type      (bus.l2_rsp_type),
      .l2_rsp_id        (bus.l2_rsp_id),
      .l2_rsp_err       (bus.l2_rsp_err),
      .l2_rsp_data      (bus.l2_rsp_data)
  );

  spw_env env;
  spw_tests tests;
  longint max_cycles = 400000;

  final if (env != null) $display("cycles %0d", env.cycle);

  always @(posedge clk)
    if (env != null && env.cycle > max_cycles) begin
      $display("open requests:%s", env.sb.open_summary());
      fail($sformatf("watchdog: no end after %0d cycles (%0d ids open, %0d queued, %0d L2 requests open, req_valid %0d req_ready %0d)",
                     max_cycles, NUM_IDS - env.sb.free_ids(), env.driver.queue.size(),
                     env.l2.outstanding(), bus.req_valid, bus.req_ready));
    end

  initial begin
    string name;
    int seed = 1;
    bus.rst_n = 1'b0;
    bus.l2_rst_n = 1'b0;
    if (!$value$plusargs("test=%s", name)) fail("no +test=<name> given");
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    spw_model_init(seed);
    env = new(bus);
    env.sb.trace = $test$plusargs("trace");
    tests = new(env, seed);
    env.run();
    repeat (5) @(negedge clk);
    bus.rst_n = 1'b1;
    bus.l2_rst_n = 1'b1;
    @(negedge clk);
    tests.run(name);
    if (tests.release_bound_met()) $display("TEST PASSED %s", name);
    else $display("TEST FAILED %s", name);
    running = 1'b0;
  end
endmodule
