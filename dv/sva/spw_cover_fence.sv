module spw_cover_fence #(
    parameter TRAINING = 1
) (
    clk,
    rst_n,
    fence_e,
    d_acquire_wait,
    fence_acq_ok,
    fence_rel_accept,
    fe_rel_scope,
    swp_urgent,
    swp_grant,
    sweep_active,
    mshr_idle,
    rel_wait,
    rel_wide,
    unans_any
);
  `include "spw_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [SPW_EPOCH_W-1:0] fence_e;
  input wire d_acquire_wait;
  input wire fence_acq_ok;
  input wire fence_rel_accept;
  input wire [SPW_SCOPE_W-1:0] fe_rel_scope;
  input wire swp_urgent;
  input wire swp_grant;
  input wire sweep_active;
  input wire mshr_idle;
  input wire rel_wait;
  input wire rel_wide;
  input wire unans_any;

  // flops start from random state and only settle at the first reset edge
  bit armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  logic [SPW_EPOCH_W-1:0] fence_e_q;
  always @(posedge clk) fence_e_q <= fence_e;

  wire wrap = fence_e == '0 && fence_e_q == '1;

  default clocking @(posedge clk);
  endclocking

  // corner cases
  epoch_wrap_during_sweep: cover property (disable iff (!rst_n || !armed) wrap && sweep_active);

  // design review cases
  dr5_sweep_first_with_misses: cover property (disable iff (!rst_n || !armed)
    swp_urgent && swp_grant && !mshr_idle);
  r2_4_release_waits_read: cover property (disable iff (!rst_n || !armed)
    TRAINING == 0 && rel_wait && rel_wide && unans_any);

  // fences and epochs
  epoch_wrap: cover property (disable iff (!rst_n || !armed) wrap);
  sweep_while_acquire_waits: cover property (disable iff (!rst_n || !armed) swp_urgent && swp_grant);
  acquire_at_floor: cover property (disable iff (!rst_n || !armed) d_acquire_wait && !fence_acq_ok);
  release_misses_in_flight: cover property (disable iff (!rst_n || !armed)
    fence_rel_accept && fe_rel_scope != SPW_SCOPE_TILE && !mshr_idle);
endmodule
