module spw_l1d_train (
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

    // l2 port
    output wire         l2_req_valid,
    input  wire         l2_req_ready,
    output wire [  1:0] l2_req_type,
    output wire [  6:0] l2_req_id,
    output wire [ 39:0] l2_req_addr,
    output wire [  1:0] l2_req_scope,
    output wire [ 63:0] l2_req_mask,
    output wire [511:0] l2_req_data,
    output wire [  3:0] l2_req_amo_op,
    output wire [  1:0] l2_req_fence_kind,
    input  wire         l2_rsp_valid,
    output wire         l2_rsp_ready,
    input  wire [  1:0] l2_rsp_type,
    input  wire [  6:0] l2_rsp_id,
    input  wire         l2_rsp_err,
    input  wire [511:0] l2_rsp_data
);

  // adapter channel
  wire         l2_dom_rst_n;
  wire         core_open;
  wire         l2_open;
  wire         creq_valid;
  wire         creq_ready;
  wire [  1:0] creq_type;
  wire [  6:0] creq_id;
  wire [ 39:0] creq_addr;
  wire [  1:0] creq_scope;
  wire [ 63:0] creq_mask;
  wire [511:0] creq_data;
  wire [  3:0] creq_amo_op;
  wire [  1:0] creq_fence_kind;
  wire         crsp_valid;
  wire         crsp_ready;
  wire [  1:0] crsp_type;
  wire [  6:0] crsp_id;
  wire         crsp_err;
  wire [511:0] crsp_data;

  spw_l1d_shell #(
      .TRAINING(1)
  ) u_shell (
      .clk            (clk),
      .rst_n          (rst_n),
      .l2_rst_n       (l2_rst_n),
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
      .rsp_valid      (rsp_valid),
      .rsp_id         (rsp_id),
      .rsp_lane_mask  (rsp_lane_mask),
      .rsp_lane_err   (rsp_lane_err),
      .rsp_data       (rsp_data),
      .rsp_fence      (rsp_fence),
      .rsp_fence_err  (rsp_fence_err),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq),
      .l2_dom_rst_n   (l2_dom_rst_n),
      .core_open      (core_open),
      .l2_open        (l2_open),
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

  spw_l2_port u_l2_port (
      .clk              (clk),
      .l2_rst_n         (l2_dom_rst_n),
      .l2_rst_in_n      (l2_rst_n),
      .core_open        (core_open),
      .l2_open          (l2_open),
      .creq_valid       (creq_valid),
      .creq_ready       (creq_ready),
      .creq_type        (creq_type),
      .creq_id          (creq_id),
      .creq_addr        (creq_addr),
      .creq_scope       (creq_scope),
      .creq_mask        (creq_mask),
      .creq_data        (creq_data),
      .creq_amo_op      (creq_amo_op),
      .creq_fence_kind  (creq_fence_kind),
      .crsp_valid       (crsp_valid),
      .crsp_ready       (crsp_ready),
      .crsp_type        (crsp_type),
      .crsp_id          (crsp_id),
      .crsp_err         (crsp_err),
      .crsp_data        (crsp_data),
      .l2_req_valid     (l2_req_valid),
      .l2_req_ready     (l2_req_ready),
      .l2_req_type      (l2_req_type),
      .l2_req_id        (l2_req_id),
      .l2_req_addr      (l2_req_addr),
      .l2_req_scope     (l2_req_scope),
      .l2_req_mask      (l2_req_mask),
      .l2_req_data      (l2_req_data),
      .l2_req_amo_op    (l2_req_amo_op),
      .l2_req_fence_kind(l2_req_fence_kind),
      .l2_rsp_valid     (l2_rsp_valid),
      .l2_rsp_ready     (l2_rsp_ready),
      .l2_rsp_type      (l2_rsp_type),
      .l2_rsp_id        (l2_rsp_id),
      .l2_rsp_err       (l2_rsp_err),
      .l2_rsp_data      (l2_rsp_data)
  );

endmodule
