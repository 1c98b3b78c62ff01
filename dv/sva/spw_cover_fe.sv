module spw_cover_fe (
    clk,
    rst_n,
    d_valid,
    d_release,
    req_valid,
    req_ready,
    req_op,
    req_fence_kind
);
  `include "spw_params.vh"

  input wire clk;
  input wire rst_n;
  input wire d_valid;
  input wire d_release;
  input wire req_valid;
  input wire req_ready;
  input wire [SPW_OP_W-1:0] req_op;
  input wire [SPW_FENCE_W-1:0] req_fence_kind;

  // flops start from random state and only settle at the first reset edge
  bit armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  default clocking @(posedge clk);
  endclocking

  release_behind_request_in_d: cover property (disable iff (!rst_n || !armed)
    d_valid && !d_release && req_valid && !req_ready && req_op == SPW_OP_FENCE
    && req_fence_kind != SPW_FENCE_ACQUIRE);
endmodule
