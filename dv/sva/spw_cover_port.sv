module spw_cover_port (
    clk,
    rst_n,
    l2_rst_n,
    req_valid,
    req_ready,
    req_id,
    req_lane_mask,
    rsp_valid,
    rsp_id,
    rsp_lane_mask
);
  `include "spw_params.vh"

  input wire clk;
  input wire rst_n;
  input wire l2_rst_n;
  input wire req_valid;
  input wire req_ready;
  input wire [SPW_ID_W-1:0] req_id;
  input wire [SPW_LANES-1:0] req_lane_mask;
  input wire rsp_valid;
  input wire [SPW_ID_W-1:0] rsp_id;
  input wire [SPW_LANES-1:0] rsp_lane_mask;

  // flops start from random state and only settle at the first reset edge
  bit armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  localparam IDS = 1 << SPW_ID_W;

  // lanes already answered per id
  logic [SPW_LANES-1:0] answered[IDS];
  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      foreach (answered[id]) answered[id] <= '0;
    end else begin
      if (rsp_valid) answered[rsp_id] <= answered[rsp_id] | rsp_lane_mask;
      if (req_valid && req_ready) answered[req_id] <= '0;
    end

  logic rst_q;
  logic l2_rst_q;
  always @(posedge clk) begin
    rst_q <= rst_n;
    l2_rst_q <= l2_rst_n;
  end

  default clocking @(posedge clk);
  endclocking

  response_after_partial: cover property (disable iff (!rst_n || !armed)
    rsp_valid && rsp_lane_mask != '0 && answered[rsp_id] != '0);
  access_first_cycle_after_tile_reset: cover property (armed && rst_n && !rst_q
    && req_valid && req_ready);
  access_first_cycle_after_l2_reset: cover property (armed && rst_n && l2_rst_n && !l2_rst_q
    && req_valid && req_ready);
endmodule
