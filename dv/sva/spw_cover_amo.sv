module spw_cover_amo #(
    parameter TRAINING = 1
) (
    clk,
    rst_n,
    act_q,
    snd_q,
    flushes_done,
    older_unans,
    sl_busy
);
  `include "spw_params.vh"

  input wire clk;
  input wire rst_n;
  input wire act_q;
  input wire [SPW_LANES-1:0] snd_q;
  input wire flushes_done;
  input wire older_unans;
  input wire [SPW_FAR_AMOS-1:0] sl_busy;

  // flops start from random state and only settle at the first reset edge
  bit armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  default clocking @(posedge clk);
  endclocking

  r2_5_atomic_held_for_older_load: cover property (disable iff (!rst_n || !armed)
    TRAINING != 0 && act_q && snd_q != '0 && flushes_done && older_unans);
  far_atomics_all_outstanding: cover property (disable iff (!rst_n || !armed) &sl_busy);
endmodule
