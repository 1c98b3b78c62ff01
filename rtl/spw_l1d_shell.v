module spw_l1d_shell #(
    parameter TRAINING = 1
) (
    input wire clk,
    input wire rst_n,
    input wire l2_rst_n,

    // access port
    input  wire          req_valid,
    output wire          req_ready,
    input  wire [   5:0] req_id,
    input  wire [   1:0] req_op,
    input  wire [   3:0] req_amo_op,
    input  wire [   1:0] req_scope,
    input  wire [   1:0] req_fence_kind,
    input  wire [  31:0] req_lane_mask,
    input  wire [1279:0] req_addr,
    input  wire [1023:0] req_wdata,
    input  wire [ 127:0] req_wstrb,
    input  wire [1023:0] req_cmp,
    output wire          rsp_valid,
    output wire [   5:0] rsp_id,
    output wire [  31:0] rsp_lane_mask,
    output wire [  31:0] rsp_lane_err,
    output wire [1023:0] rsp_data,
    output wire          rsp_fence,
    output wire          rsp_fence_err,

    // apb
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,
    output wire        irq,

    // adapter side
    output wire         l2_dom_rst_n,
    output wire         core_open,
    output wire         l2_open,
    output wire         creq_valid,
    input  wire         creq_ready,
    output wire [  1:0] creq_type,
    output wire [  6:0] creq_id,
    output wire [ 39:0] creq_addr,
    output wire [  1:0] creq_scope,
    output wire [ 63:0] creq_mask,
    output wire [511:0] creq_data,
    output wire [  3:0] creq_amo_op,
    output wire [  1:0] creq_fence_kind,
    input  wire         crsp_valid,
    output wire         crsp_ready,
    input  wire [  1:0] crsp_type,
    input  wire [  6:0] crsp_id,
    input  wire         crsp_err,
    input  wire [511:0] crsp_data
);

  // reset domains
  wire core_rst_n;

  spw_rst_sync u_core_reset (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n),
      .chan_open(core_open)
  );

  spw_rst_sync u_l2_reset (
      .clk      (clk),
      .rst_in_n (l2_rst_n),
      .rst_out_n(l2_dom_rst_n),
      .chan_open(l2_open)
  );

  // the core is cleared three edges after rst_n falls, so its ports are
  // closed from the reset pin itself in the meantime
  wire core_rsp_valid;
  wire core_apb_pready;
  assign rsp_valid  = core_rsp_valid & rst_n;
  assign apb_pready = core_apb_pready & rst_n;

  spw_core #(
      .TRAINING(TRAINING)
  ) u_core (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .pin_rst_n      (rst_n),
      .l2_open        (l2_open),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_id         (req_id),
      .req_op         (req_op),
      .req_amo_op     (req_amo_op),
      .req_scope      (req_scope),
      .req_fence_kind (req_fence_kind),
      .req_lane_mask  (req_lane_mask),
      .req_addr       (req_addr),
      .req_wdata      (req_wdata),
      .req_wstrb      (req_wstrb),
      .req_cmp        (req_cmp),
      .rsp_valid      (core_rsp_valid),
      .rsp_id         (rsp_id),
      .rsp_lane_mask  (rsp_lane_mask),
      .rsp_lane_err   (rsp_lane_err),
      .rsp_data       (rsp_data),
      .rsp_fence      (rsp_fence),
      .rsp_fence_err  (rsp_fence_err),
      .apb_psel       (apb_psel & rst_n),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_prdata     (apb_prdata),
      .apb_pready     (core_apb_pready),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq),
      .creq_valid     (creq_valid),
      .creq_ready     (creq_ready),
      .creq_type      (creq_type),
      .creq_id        (creq_id),
      .creq_addr      (creq_addr),
      .creq_scope     (creq_scope),
      .creq_mask      (creq_mask),
      .creq_data      (creq_data),
      .creq_amo_op    (creq_amo_op),
      .creq_fence_kind(creq_fence_kind),
      .crsp_valid     (crsp_valid),
      .crsp_ready     (crsp_ready),
      .crsp_type      (crsp_type),
      .crsp_id        (crsp_id),
      .crsp_err       (crsp_err),
      .crsp_data      (crsp_data)
  );

endmodule
