module tb_spw_l1d_infer;
  import spw_tb_pkg::*;
  import spw_infer_pkg::*;

  logic clk = 1'b0;
  bit running = 1'b1;

  // the clock stops after the verdict so that it stays the last line
  initial
    while (running) begin
      #5;
      clk = ~clk;
    end

  spw_l1d_if bus (.clk(clk));
  spw_axi_if axi (
      .clk     (clk),
      .l2_rst_n(bus.l2_rst_n)
  );

  spw_l1d_infer dut (
      .clk           (clk),
      .rst_n         (bus.rst_n),
      .l2_rst_n      (bus.l2_rst_n),
      .req_valid     (bus.req_valid),
      .req_ready     (bus.req_ready),
      .req_id        (bus.req_id),
      .req_op        (bus.req_op),
      .req_amo_op    (bus.req_amo_op),
      .req_scope     (bus.req_scope),
      .req_fence_kind(bus.req_fence_kind),
      .req_lane_mask (bus.req_lane_mask),
      .req_addr      (bus.req_addr),
      .req_wdata     (bus.req_wdata),
      .req_wstrb     (bus.req_wstrb),
      .req_cmp       (bus.req_cmp),
      .rsp_valid     (bus.rsp_valid),
      .rsp_id        (bus.rsp_id),
      .rsp_lane_mask (bus.rsp_lane_mask),
      .rsp_lane_err  (bus.rsp_lane_err),
      .rsp_data      (bus.rsp_data),
      .rsp_fence     (bus.rsp_fence),
      .rsp_fence_err (bus.rsp_fence_err),
      .apb_psel      (bus.apb_psel),
      .apb_penable   (bus.apb_penable),
      .apb_pwrite    (bus.apb_pwrite),
      .apb_paddr     (bus.apb_paddr),
      .apb_pwdata    (bus.apb_pwdata),
      .apb_prdata    (bus.apb_prdata),
      .apb_pready    (bus.apb_pready),
      .apb_pslverr   (bus.apb_pslverr),
      .irq           (bus.irq),
      .m_axi_awid    (axi.awid),
      .m_axi_awaddr  (axi.awaddr),
      .m_axi_awlen   (axi.awlen),
      .m_axi_awsize  (axi.awsize),
      .m_axi_awburst (axi.awburst),
      .m_axi_awvalid (axi.awvalid),
      .m_axi_awready (axi.awready),
      .m_axi_wdata   (axi.wdata),
      .m_axi_wstrb   (axi.wstrb),
      .m_axi_wlast   (axi.wlast),
      .m_axi_wvalid  (axi.wvalid),
      .m_axi_wready  (axi.wready),
      .m_axi_bid     (axi.bid),
      .m_axi_bresp   (axi.bresp),
      .m_axi_bvalid  (axi.bvalid),
      .m_axi_bready  (axi.bready),
      .m_axi_arid    (axi.arid),
      .m_axi_araddr  (axi.araddr),
      .m_axi_arlen   (axi.arlen),
      .m_axi_arsize  (axi.arsize),
      .m_axi_arburst (axi.arburst),
      .m_axi_arvalid (axi.arvalid),
      .m_axi_arready (axi.arready),
      .m_axi_rid     (axi.rid),
      .m_axi_rdata   (axi.rdata),
      .m_axi_rresp   (axi.rresp),
      .m_axi_rlast   (axi.rlast),
      .m_axi_rvalid  (axi.rvalid),
      .m_axi_rready  (axi.rready)
  );

  spw_infer_env env;
  spw_infer_tests tests;
  longint max_cycles = 400000;

  final if (env != null) $display("cycles %0d", env.cycle);

  always @(posedge clk)
    if (env != null && env.cycle > max_cycles) begin
      $display("open requests:%s", env.sb.open_summary());
      fail($sformatf("watchdog: no end after %0d cycles (%0d ids open, %0d queued, %0d reads and %0d writes open on AXI, %0d W owed, req_valid %0d req_ready %0d)",
                     max_cycles, NUM_IDS - env.sb.free_ids(), env.driver.queue.size(),
                     env.axi.reads.size(), env.axi.writes.size(), env.axi.w_waiting.size(),
                     bus.req_valid, bus.req_ready));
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
    env = new(bus, axi);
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
