module spw_l2_port #(
    parameter OUTSTANDING_W = 8
) (
    input wire clk,
    input wire l2_rst_n,
    input wire l2_rst_in_n,
    input wire core_open,
    input wire l2_open,

    input  wire         creq_valid,
    output wire         creq_ready,
    input  wire [  1:0] creq_type,
    input  wire [  6:0] creq_id,
    input  wire [ 39:0] creq_addr,
    input  wire [  1:0] creq_scope,
    input  wire [ 63:0] creq_mask,
    input  wire [511:0] creq_data,
    input  wire [  3:0] creq_amo_op,
    input  wire [  1:0] creq_fence_kind,

    output wire         crsp_valid,
    input  wire         crsp_ready,
    output wire [  1:0] crsp_type,
    output wire [  6:0] crsp_id,
    output wire         crsp_err,
    output wire [511:0] crsp_data,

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

  `include "spw_params.vh"

  localparam REQ_W = SPW_L2_TYPE_W + SPW_L2_ID_W + SPW_ADDR_W + SPW_SCOPE_W + SPW_L2_MASK_W +
      SPW_L2_DATA_W + SPW_AMO_W + SPW_FENCE_W;
  localparam RSP_W = SPW_L2_TYPE_W + SPW_L2_ID_W + 1 + SPW_L2_DATA_W;
  localparam RD_CNT_W = SPW_MSHR_W + 1;
  localparam AT_CNT_W = 5;

  // stale traffic of a reset core
  reg stale;
  wire absorb = ~core_open | stale;
  wire chan_open = core_open & l2_open;

  // request slice
  reg req_out_valid;
  reg [REQ_W-1:0] req_out;
  reg req_skid_valid;
  reg [REQ_W-1:0] req_skid;
  wire [REQ_W-1:0] req_in = {
    creq_type, creq_id, creq_addr, creq_scope, creq_mask, creq_data, creq_amo_op, creq_fence_kind
  };

  assign creq_ready = l2_open & ~absorb & ~req_skid_valid;

  wire req_take = creq_valid & creq_ready;
  wire req_sent = req_out_valid & l2_req_ready;
  wire req_out_free = ~req_out_valid | req_sent;

  // a request already on l2_req stays valid through a core reset, while one
  // still in the skid entry is dropped because L2 has not seen it
  wire req_skid_live = req_skid_valid & core_open;

  always @(posedge clk or negedge l2_rst_n) begin
    if (!l2_rst_n) begin
      req_out_valid  <= 1'b0;
      req_skid_valid <= 1'b0;
    end else begin
      if (req_out_free) begin
        req_out_valid  <= req_skid_live | req_take;
        req_skid_valid <= 1'b0;
      end else begin
        req_skid_valid <= req_skid_live | req_take;
      end
    end
  end

  always @(posedge clk) begin
    if (req_out_free) begin
      req_out <= req_skid_valid ? req_skid : req_in;
    end
    if (!req_skid_valid) begin
      req_skid <= req_in;
    end
  end

  // held low from the reset pin because the domain reset lags it by three edges
  assign l2_req_valid = req_out_valid & l2_rst_in_n;
  assign {l2_req_type,
          l2_req_id,
          l2_req_addr,
          l2_req_scope,
          l2_req_mask,
          l2_req_data,
          l2_req_amo_op,
          l2_req_fence_kind} = req_out;

  // response slice
  reg              rsp_out_valid;
  reg  [RSP_W-1:0] rsp_out;
  reg              rsp_skid_valid;
  reg  [RSP_W-1:0] rsp_skid;
  wire [RSP_W-1:0] rsp_in = {l2_rsp_type, l2_rsp_id, l2_rsp_err, l2_rsp_data};
  wire             rsp_ready = absorb | ~rsp_skid_valid;
  wire             rsp_take = l2_rsp_valid & rsp_ready;
  wire             rsp_keep = rsp_take & ~absorb;
  wire             rsp_sent = crsp_valid & crsp_ready;
  wire             rsp_out_free = ~rsp_out_valid | rsp_sent;

  assign l2_rsp_ready = rsp_ready & l2_rst_in_n;

  always @(posedge clk or negedge l2_rst_n) begin
    if (!l2_rst_n) begin
      rsp_out_valid  <= 1'b0;
      rsp_skid_valid <= 1'b0;
    end else if (absorb) begin
      rsp_out_valid  <= 1'b0;
      rsp_skid_valid <= 1'b0;
    end else if (rsp_out_free) begin
      rsp_out_valid  <= rsp_skid_valid | rsp_keep;
      rsp_skid_valid <= 1'b0;
    end else begin
      rsp_skid_valid <= rsp_skid_valid | rsp_keep;
    end
  end

  always @(posedge clk) begin
    if (rsp_out_free) begin
      rsp_out <= rsp_skid_valid ? rsp_skid : rsp_in;
    end
    if (!rsp_skid_valid) begin
      rsp_skid <= rsp_in;
    end
  end

  assign crsp_valid = rsp_out_valid & chan_open;
  assign {crsp_type, crsp_id, crsp_err, crsp_data} = rsp_out;

  // outstanding requests per class on the L2 side
  reg [RD_CNT_W-1:0] rd_count;
  reg rd_second;
  reg [OUTSTANDING_W-1:0] wr_count;
  reg [AT_CNT_W-1:0] at_count;
  reg [OUTSTANDING_W-1:0] fl_count;

  wire sent_rd = req_sent & (l2_req_type == SPW_L2_READ);
  wire sent_wr = req_sent & (l2_req_type == SPW_L2_WRITE);
  wire sent_at = req_sent & (l2_req_type == SPW_L2_ATOMIC);
  wire sent_fl = req_sent & (l2_req_type == SPW_L2_FENCE);
  wire beat_rd = rsp_take & (l2_rsp_type == SPW_L2_READ_DATA);
  wire done_rd = beat_rd & rd_second;
  wire done_wr = rsp_take & (l2_rsp_type == SPW_L2_WRITE_ACK);
  wire done_at = rsp_take & (l2_rsp_type == SPW_L2_ATOMIC_DATA);
  wire done_fl = rsp_take & (l2_rsp_type == SPW_L2_FENCE_ACK);

  wire                     busy = req_out_valid | (rd_count != {RD_CNT_W{1'b0}}) |
                                  (wr_count != {OUTSTANDING_W{1'b0}}) |
                                  (at_count != {AT_CNT_W{1'b0}}) |
                                  (fl_count != {OUTSTANDING_W{1'b0}});

  always @(posedge clk or negedge l2_rst_n) begin
    if (!l2_rst_n) begin
      rd_count  <= {RD_CNT_W{1'b0}};
      rd_second <= 1'b0;
      wr_count  <= {OUTSTANDING_W{1'b0}};
      at_count  <= {AT_CNT_W{1'b0}};
      fl_count  <= {OUTSTANDING_W{1'b0}};
      stale     <= 1'b0;
    end else begin
      rd_count <= rd_count + {{(RD_CNT_W - 1) {1'b0}}, sent_rd} -
          {{(RD_CNT_W - 1) {1'b0}}, done_rd};
      wr_count <= wr_count + {{(OUTSTANDING_W - 1) {1'b0}}, sent_wr} -
          {{(OUTSTANDING_W - 1) {1'b0}}, done_wr};
      at_count <= at_count + {{(AT_CNT_W - 1) {1'b0}}, sent_at} -
          {{(AT_CNT_W - 1) {1'b0}}, done_at};
      fl_count <= fl_count + {{(OUTSTANDING_W - 1) {1'b0}}, sent_fl} -
          {{(OUTSTANDING_W - 1) {1'b0}}, done_fl};
      if (beat_rd) begin
        rd_second <= ~rd_second;
      end
      stale <= absorb & busy;
    end
  end

endmodule
