module spw_cover_wt (
    clk,
    rst_n,
    ent_valid
);
  `include "spw_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [SPW_WBB-1:0] ent_valid;

  default clocking @(posedge clk);
  endclocking

  write_through_buffer_full: cover property (disable iff (!rst_n) &ent_valid);
endmodule
