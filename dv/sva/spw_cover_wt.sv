module spw_cover_wt (
    clk,
    rst_n,
    ent_valid
);
  `include "spw_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [SPW_WBB-1:0] ent_valid;

  // flops start from random state and only settle at the first reset edge
  bit armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  default clocking @(posedge clk);
  endclocking

  write_through_buffer_full: cover property (disable iff (!rst_n || !armed) &ent_valid);
endmodule
