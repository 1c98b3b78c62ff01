module spw_xbar (
    clk,
    rst_n,
    b_xb_valid,
    b_xb_id,
    b_xb_lanes,
    b_xb_err,
    b_xb_sel,
    b_xb_word,
    b_xb_fence,
    b_xb_fence_err,
    rsp_valid,
    rsp_id,
    rsp_lane_mask,
    rsp_lane_err,
    rsp_data,
    rsp_fence,
    rsp_fence_err
);

  // the shared includes also hold the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  `include "spw_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  // reduced only for unit layout
  parameter LANES = SPW_LANES;

  input wire clk;
  input wire rst_n;
  input wire b_xb_valid;
  input wire [SPW_ID_W-1:0] b_xb_id;
  input wire [LANES-1:0] b_xb_lanes;
  input wire [LANES-1:0] b_xb_err;
  input wire [LANES*SPW_SEL_W-1:0] b_xb_sel;
  input wire [SPW_BANKS*SPW_BANK_W-1:0] b_xb_word;
  input wire b_xb_fence;
  input wire b_xb_fence_err;
  output reg rsp_valid;
  output reg [SPW_ID_W-1:0] rsp_id;
  output reg [LANES-1:0] rsp_lane_mask;
  output reg [LANES-1:0] rsp_lane_err;
  output reg [LANES*SPW_WORD_W-1:0] rsp_data;
  output reg rsp_fence;
  output reg rsp_fence_err;

  // lane select
  // A select {bank, word} is the index of a 32-bit word in b_xb_word.
  reg [LANES*SPW_WORD_W-1:0] lane_data;
  reg [SPW_SEL_W-1:0] select;
  integer lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      select = b_xb_sel[lane*SPW_SEL_W+:SPW_SEL_W];
      lane_data[lane*SPW_WORD_W+:SPW_WORD_W] = b_xb_word[select*SPW_WORD_W+:SPW_WORD_W]
          & {SPW_WORD_W{b_xb_lanes[lane] && !b_xb_err[lane]}};
    end
  end

  // response register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_lane_mask <= {LANES{1'b0}};
      rsp_lane_err <= {LANES{1'b0}};
      rsp_fence <= 1'b0;
      rsp_fence_err <= 1'b0;
    end else begin
      rsp_valid <= b_xb_valid;
      rsp_lane_mask <= b_xb_valid ? b_xb_lanes : {LANES{1'b0}};
      rsp_lane_err <= b_xb_valid ? (b_xb_err & b_xb_lanes) : {LANES{1'b0}};
      rsp_fence <= b_xb_valid && b_xb_fence;
      rsp_fence_err <= b_xb_valid && b_xb_fence && b_xb_fence_err;
    end
  end

  always @(posedge clk) begin
    rsp_id   <= b_xb_id;
    rsp_data <= lane_data;
  end

endmodule
