module spw_fence_chk #(
    parameter TRAINING = 1
) (
    clk,
    rst_n,
    fence_e,
    fence_f,
    epoch_adv,
    fence_acq_ok,
    d_acquire,
    d_acquire_scope,
    d_acquire_wait,
    fe_rel_valid,
    fe_rel_kind,
    fe_rel_scope,
    fe_rel_id,
    fence_rel_accept,
    fence_busy,
    fence_drain,
    fence_scope,
    fence_read_hold,
    fence_err_clear,
    fence_op_valid,
    fence_op_id,
    fence_op_err,
    fence_op_acq,
    fence_op_grant,
    swp_valid,
    swp_urgent,
    swp_set,
    swp_epoch,
    swp_grant,
    swp_running,
    walk_valid,
    walk_set,
    walk_ways,
    walk_grant,
    carve_req,
    carve_ways,
    cfg_ways,
    carve_hold,
    carve_done,
    pipe_idle,
    pipe_rel_idle,
    bk_wq_empty,
    mshr_parked_store,
    mshr_unsent_ep,
    mshr_unsent_old,
    mshr_unans_ep,
    mshr_unans_old,
    amo_unans_ep,
    amo_old_unans,
    mshr_idle,
    fe_idle,
    wb_empty,
    wb_write_err,
    fl_valid,
    fl_ready,
    fl_kind,
    fl_scope,
    l2f_ack,
    l2f_err,
    err_fence,
    fence_out,
    rel_state,
    rel_scope
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

  localparam FENCE_OUT_W = 4;
  localparam STATE_W = 3;

  // the checker takes every port of the unit, whether it checks it or not.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire clk;
  input wire rst_n;
  input wire [SPW_EPOCH_W-1:0] fence_e;
  input wire [SPW_EPOCH_W-1:0] fence_f;
  input wire epoch_adv;
  input wire fence_acq_ok;
  input wire d_acquire;
  input wire [SPW_SCOPE_W-1:0] d_acquire_scope;
  input wire d_acquire_wait;
  input wire fe_rel_valid;
  input wire [SPW_FENCE_W-1:0] fe_rel_kind;
  input wire [SPW_SCOPE_W-1:0] fe_rel_scope;
  input wire [SPW_ID_W-1:0] fe_rel_id;
  input wire fence_rel_accept;
  input wire fence_busy;
  input wire fence_drain;
  input wire [SPW_SCOPE_W-1:0] fence_scope;
  input wire fence_read_hold;
  input wire fence_err_clear;
  input wire fence_op_valid;
  input wire [SPW_ID_W-1:0] fence_op_id;
  input wire fence_op_err;
  input wire fence_op_acq;
  input wire fence_op_grant;
  input wire swp_valid;
  input wire swp_urgent;
  input wire [SPW_SET_W-1:0] swp_set;
  input wire [SPW_EPOCH_W-1:0] swp_epoch;
  input wire swp_grant;
  input wire swp_running;
  input wire walk_valid;
  input wire [SPW_SET_W-1:0] walk_set;
  input wire [SPW_WAYS-1:0] walk_ways;
  input wire walk_grant;
  input wire carve_req;
  input wire [SPW_WAY_W-1:0] carve_ways;
  input wire [SPW_WAY_W-1:0] cfg_ways;
  input wire carve_hold;
  input wire carve_done;
  input wire pipe_idle;
  input wire pipe_rel_idle;
  input wire bk_wq_empty;
  input wire mshr_parked_store;
  input wire [SPW_EPOCHS-1:0] mshr_unsent_ep;
  input wire mshr_unsent_old;
  input wire [SPW_EPOCHS-1:0] mshr_unans_ep;
  input wire mshr_unans_old;
  input wire [SPW_EPOCHS-1:0] amo_unans_ep;
  input wire [SPW_EPOCHS-1:0] amo_old_unans;
  input wire mshr_idle;
  input wire fe_idle;
  input wire wb_empty;
  input wire wb_write_err;
  input wire fl_valid;
  input wire fl_ready;
  input wire [SPW_FENCE_W-1:0] fl_kind;
  input wire [SPW_SCOPE_W-1:0] fl_scope;
  input wire l2f_ack;
  input wire l2f_err;
  input wire err_fence;
  input wire [FENCE_OUT_W-1:0] fence_out;
  input wire [STATE_W-1:0] rel_state;
  input wire [SPW_SCOPE_W-1:0] rel_scope;
  /* verilator lint_on UNUSEDSIGNAL */

  wire acquire_wide = d_acquire && d_acquire_scope != SPW_SCOPE_TILE;
  wire rsp_grant = fence_op_valid && fence_op_grant;
  wire acq_fence_sent = fl_valid && fl_ready && fl_kind == SPW_FENCE_ACQUIRE;

  default clocking cb @(posedge clk);
  endclocking
  // the unit comes up with random state, so nothing is checked before its
  // reset has been seen at a clock edge
  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  default disable iff (!rst_n || !armed);

  // epochs
  a_acq_ok :
  assert property (acquire_wide |-> fence_acq_ok);
  a_acq_rel_ok :
  assert property (rsp_grant && fence_op_acq |-> fence_acq_ok);
  a_one_step :
  assert property (!(d_acquire && rsp_grant));
  a_no_wrap :
  assert property (epoch_adv |-> fence_e != $past(fence_f));
  a_epoch_step :
  assert property (fence_e != $past(fence_e) |-> epoch_adv && fence_e == $past(fence_e) + 1'b1);

  // release
  a_busy_start :
  assert property (fence_rel_accept |-> !fence_busy ##1 fence_busy);
  a_busy_hold :
  assert property (fence_busy && !rsp_grant |=> fence_busy);
  a_busy_end :
  assert property (fence_busy && rsp_grant |=> !fence_busy);
  a_rsp_in_busy :
  assert property (fence_op_valid |-> fence_busy);
  a_drain_in_busy :
  assert property (fence_drain |-> fence_busy || fence_rel_accept || carve_hold);
  a_rsp_stable :
  assert property (fence_op_valid && !fence_op_grant |=> fence_op_valid && $stable(
      fence_op_id
  ) && $stable(
      fence_op_err
  ) && $stable(
      fence_op_acq
  ));

  // a wide response waits for the drain and for older loads
  wire rel_wide = rel_scope != SPW_SCOPE_TILE;
  wire loads_out = TRAINING != 0 ? (|mshr_unsent_ep) || mshr_unsent_old
                                 : (|mshr_unans_ep) || mshr_unans_old;

  a_wide_rsp_empty :
  assert property (rsp_grant && rel_wide |-> wb_empty && !loads_out && !mshr_parked_store);
  // every far atomic accepted before a wide release is answered before it ends
  wire amo_out = amo_unans_ep != '0 || amo_old_unans != '0;

  a_wide_wait_amo :
  assert property (rel_state == 3'd1 && rel_wide ##1 rel_state != 3'd1 |-> $past(!amo_out, 2));
  a_err_clear_wide :
  assert property (fence_err_clear |-> fence_busy && rel_wide && wb_empty);

  // the write-through build sends no FENCE
  a_no_l2_fence :
  assert property (TRAINING == 0 |-> !fl_valid && !fence_read_hold);

  // l2 fences
  a_fl_stable :
  assert property (fl_valid && !fl_ready |=> fl_valid && $stable(fl_kind) && $stable(fl_scope));
  a_fl_ack :
  assert property (l2f_ack |-> fence_out != 0);
  a_hold_set :
  assert property (TRAINING != 0 && d_acquire && d_acquire_scope == SPW_SCOPE_SYSTEM
                   && !acq_fence_sent |=> fence_read_hold);
  a_hold_keep :
  assert property (fence_read_hold && !acq_fence_sent |=> fence_read_hold);

  // sweep and walk
  a_urgent :
  assert property (swp_urgent |-> swp_valid);
  a_swp_running :
  assert property (swp_valid |-> swp_running);
  a_swp_stable :
  assert property (swp_running && !(swp_valid && swp_grant) |=> $stable(swp_set));
  a_walk_stable :
  assert property (walk_valid && !walk_grant |=> walk_valid && $stable(
      walk_set
  ) && $stable(
      walk_ways
  ));
  a_walk_hold :
  assert property (walk_valid |-> carve_hold && wb_empty);
  a_carve_pulse :
  assert property (carve_done |=> !carve_done);
  a_carve_done_hold :
  assert property (carve_done |-> carve_hold);

  c_urgent :
  cover property (swp_urgent && swp_grant);
  c_system_release :
  cover property (fl_valid && fl_ready && fl_kind == SPW_FENCE_RELEASE);
  c_walk :
  cover property (walk_valid && walk_grant);


  // properties proved by make formal
  a_formal_epoch_floor :
  assert property (epoch_adv |-> fence_e != fence_f);

  // A wide release below system scope offers its response by the third
  // consecutive cycle with its writes acknowledged and nothing else pending.
  wire release_quiet = wb_empty && pipe_rel_idle && !mshr_parked_store && !mshr_unsent_old &&
      mshr_unsent_ep == '0 && !amo_out && (fence_acq_ok || !fence_op_acq);
  logic [3:0] quiet_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet_cycles <= '0;
    else if (!release_quiet || !fence_busy) quiet_cycles <= '0;
    else if (quiet_cycles != '1) quiet_cycles <= quiet_cycles + 1'b1;
  end

  a_formal_release_bound :
  assert property (TRAINING != 0 && fence_busy && rel_scope inside {SPW_SCOPE_CLUSTER, SPW_SCOPE_DEVICE}
      && quiet_cycles >= 2 |-> fence_op_valid);

endmodule
