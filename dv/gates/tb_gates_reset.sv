`timescale 1ns / 10ps

module tb_gates_reset;

  localparam RESET_CYCLES = 8;
  localparam CHECK_CYCLES = 300;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg l2_rst_n = 1'b0;

  wire req_ready;
  wire rsp_valid;
  wire [5:0] rsp_id;
  wire [31:0] rsp_lane_mask;
  wire [31:0] rsp_lane_err;
  wire [1023:0] rsp_data;
  wire rsp_fence;
  wire rsp_fence_err;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;
  wire l2_req_valid;
  wire [1:0] l2_req_type;
  wire [6:0] l2_req_id;
  wire [39:0] l2_req_addr;
  wire [1:0] l2_req_scope;
  wire [63:0] l2_req_mask;
  wire [511:0] l2_req_data;
  wire [3:0] l2_req_amo_op;
  wire [1:0] l2_req_fence_kind;
  wire l2_rsp_ready;

  always #5 clk = ~clk;

  spw_l1d_train dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .l2_rst_n         (l2_rst_n),
      .req_valid        (1'b0),
      .req_ready        (req_ready),
      .req_id           (6'd0),
      .req_op           (2'd0),
      .req_amo_op       (4'd0),
      .req_scope        (2'd0),
      .req_fence_kind   (2'd0),
      .req_lane_mask    (32'd0),
      .req_addr         (1280'd0),
      .req_wdata        (1024'd0),
      .req_wstrb        (128'd0),
      .req_cmp          (1024'd0),
      .rsp_valid        (rsp_valid),
      .rsp_id           (rsp_id),
      .rsp_lane_mask    (rsp_lane_mask),
      .rsp_lane_err     (rsp_lane_err),
      .rsp_data         (rsp_data),
      .rsp_fence        (rsp_fence),
      .rsp_fence_err    (rsp_fence_err),
      .apb_psel         (1'b0),
      .apb_penable      (1'b0),
      .apb_pwrite       (1'b0),
      .apb_paddr        (12'd0),
      .apb_pwdata       (32'd0),
      .apb_prdata       (apb_prdata),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .irq              (irq),
      .l2_req_valid     (l2_req_valid),
      .l2_req_ready     (1'b1),
      .l2_req_type      (l2_req_type),
      .l2_req_id        (l2_req_id),
      .l2_req_addr      (l2_req_addr),
      .l2_req_scope     (l2_req_scope),
      .l2_req_mask      (l2_req_mask),
      .l2_req_data      (l2_req_data),
      .l2_req_amo_op    (l2_req_amo_op),
      .l2_req_fence_kind(l2_req_fence_kind),
      .l2_rsp_valid     (1'b0),
      .l2_rsp_ready     (l2_rsp_ready),
      .l2_rsp_type      (2'd0),
      .l2_rsp_id        (7'd0),
      .l2_rsp_err       (1'b0),
      .l2_rsp_data      (512'd0)
  );

  wire [76:0] control = {
    req_ready,
    rsp_valid,
    rsp_lane_mask,
    rsp_lane_err,
    rsp_fence,
    rsp_fence_err,
    apb_pready,
    apb_pslverr,
    irq,
    l2_req_valid,
    l2_rsp_ready
  };

  integer cycle;
  integer unknown;

  initial begin
    unknown = 0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    l2_rst_n = 1'b1;

    // every control output, sampled at each falling edge after reset
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 10) begin
          $display("cycle %0d: req_ready %b rsp_valid %b rsp_lane_mask %h rsp_lane_err %h",
                   cycle, req_ready, rsp_valid, rsp_lane_mask, rsp_lane_err);
          $display("  rsp_fence %b rsp_fence_err %b apb_pready %b apb_pslverr %b irq %b",
                   rsp_fence, rsp_fence_err, apb_pready, apb_pslverr, irq);
          $display("  l2_req_valid %b l2_rsp_ready %b", l2_req_valid, l2_rsp_ready);
        end
      end
    end

    if (unknown == 0) begin
      $display("known control outputs for %0d cycles after reset", CHECK_CYCLES);
      $display("PASS");
    end else begin
      $display("FAIL: %0d cycles with an unknown control output", unknown);
    end
    $finish;
  end

endmodule
