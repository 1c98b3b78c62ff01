module spw_fence_formal (
    clk,
    rst_n,
    d_acquire,
    d_acquire_scope,
    d_acquire_wait,
    fe_rel_valid,
    fe_rel_kind,
    fe_rel_scope,
    fe_rel_id,
    fence_op_grant,
    swp_grant,
    walk_grant,
    carve_req,
    carve_ways,
    cfg_ways,
    pipe_idle,
    pipe_rel_idle,
    bk_wq_empty,
    mshr_parked_store,
    mshr_unsent_ep,
    mshr_unsent_old,
    mshr_unans_ep,
    mshr_unans_old,
    mshr_old_unans,
    mshr_old_store,
    wb_old_ep,
    mshr_idle,
    fe_idle,
    wb_empty,
    wb_write_err,
    fl_ready,
    l2f_ack,
    l2f_err
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

  input wire clk;
  input wire rst_n;
  input wire d_acquire;
  input wire [SPW_SCOPE_W-1:0] d_acquire_scope;
  input wire d_acquire_wait;
  input wire fe_rel_valid;
  input wire [SPW_FENCE_W-1:0] fe_rel_kind;
  input wire [SPW_SCOPE_W-1:0] fe_rel_scope;
  input wire [SPW_ID_W-1:0] fe_rel_id;
  input wire fence_op_grant;
  input wire swp_grant;
  input wire walk_grant;
  input wire carve_req;
  input wire [SPW_WAY_W-1:0] carve_ways;
  input wire [SPW_WAY_W-1:0] cfg_ways;
  input wire pipe_idle;
  input wire pipe_rel_idle;
  input wire bk_wq_empty;
  input wire mshr_parked_store;
  input wire [SPW_EPOCHS-1:0] mshr_unsent_ep;
  input wire mshr_unsent_old;
  input wire [SPW_EPOCHS-1:0] mshr_unans_ep;
  input wire mshr_unans_old;
  input wire [SPW_EPOCHS-1:0] mshr_old_unans;
  input wire [SPW_EPOCHS-1:0] mshr_old_store;
  input wire [SPW_EPOCHS-1:0] wb_old_ep;
  input wire mshr_idle;
  input wire fe_idle;
  input wire wb_empty;
  input wire wb_write_err;
  input wire fl_ready;
  input wire l2f_ack;
  input wire l2f_err;

  wire [SPW_EPOCH_W-1:0] fence_e;
  wire [SPW_EPOCH_W-1:0] fence_f;
  wire epoch_adv;
  wire fence_acq_ok;
  wire fence_rel_accept;
  wire fence_busy;
  wire fence_drain;
  wire [SPW_SCOPE_W-1:0] fence_scope;
  wire fence_read_hold;
  wire fence_err_clear;
  wire fence_op_valid;
  wire [SPW_ID_W-1:0] fence_op_id;
  wire fence_op_err;
  wire fence_op_acq;
  wire swp_valid;
  wire swp_urgent;
  wire [SPW_SET_W-1:0] swp_set;
  wire [SPW_EPOCH_W-1:0] swp_epoch;
  wire swp_running;
  wire walk_valid;
  wire [SPW_SET_W-1:0] walk_set;
  wire [SPW_WAYS-1:0] walk_ways;
  wire carve_hold;
  wire carve_done;
  wire fl_valid;
  wire [SPW_FENCE_W-1:0] fl_kind;
  wire [SPW_SCOPE_W-1:0] fl_scope;
  wire err_fence;

  spw_fence #(
      .TRAINING(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fence_e(fence_e),
      .fence_f(fence_f),
      .epoch_adv(epoch_adv),
      .fence_acq_ok(fence_acq_ok),
      .d_acquire(d_acquire),
      .d_acquire_scope(d_acquire_scope),
      .d_acquire_wait(d_acquire_wait),
      .fe_rel_valid(fe_rel_valid),
      .fe_rel_kind(fe_rel_kind),
      .fe_rel_scope(fe_rel_scope),
      .fe_rel_id(fe_rel_id),
      .fence_rel_accept(fence_rel_accept),
      .fence_busy(fence_busy),
      .fence_drain(fence_drain),
      .fence_scope(fence_scope),
      .fence_read_hold(fence_read_hold),
      .fence_err_clear(fence_err_clear),
      .fence_op_valid(fence_op_valid),
      .fence_op_id(fence_op_id),
      .fence_op_err(fence_op_err),
      .fence_op_acq(fence_op_acq),
      .fence_op_grant(fence_op_grant),
      .swp_valid(swp_valid),
      .swp_urgent(swp_urgent),
      .swp_set(swp_set),
      .swp_epoch(swp_epoch),
      .swp_grant(swp_grant),
      .swp_running(swp_running),
      .walk_valid(walk_valid),
      .walk_set(walk_set),
      .walk_ways(walk_ways),
      .walk_grant(walk_grant),
      .carve_req(carve_req),
      .carve_ways(carve_ways),
      .cfg_ways(cfg_ways),
      .carve_hold(carve_hold),
      .carve_done(carve_done),
      .pipe_idle(pipe_idle),
      .pipe_rel_idle(pipe_rel_idle),
      .bk_wq_empty(bk_wq_empty),
      .mshr_parked_store(mshr_parked_store),
      .mshr_unsent_ep(mshr_unsent_ep),
      .mshr_unsent_old(mshr_unsent_old),
      .mshr_unans_ep(mshr_unans_ep),
      .mshr_unans_old(mshr_unans_old),
      .mshr_old_unans(mshr_old_unans),
      .mshr_old_store(mshr_old_store),
      .wb_old_ep(wb_old_ep),
      .amo_unans_ep(8'd0),
      .amo_old_unans(8'd0),
      .err_atomic(1'b0),
      .mshr_idle(mshr_idle),
      .fe_idle(fe_idle),
      .wb_empty(wb_empty),
      .wb_write_err(wb_write_err),
      .fl_valid(fl_valid),
      .fl_ready(fl_ready),
      .fl_kind(fl_kind),
      .fl_scope(fl_scope),
      .l2f_ack(l2f_ack),
      .l2f_err(l2f_err),
      .err_fence(err_fence)
  );

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // front end: a wide acquire issues only while E may advance, and no
  // request passes a release in progress
  always @(*) begin
    if (d_acquire && d_acquire_scope != SPW_SCOPE_TILE) assume (fence_acq_ok);
    if (fence_busy) assume (!d_acquire && !d_acquire_wait);
    if (d_acquire_wait) assume (!fence_acq_ok);
    if (pipe_idle) assume (pipe_rel_idle);
  end

  // every L2 fence acknowledgment answers a FENCE sent earlier
  reg [4:0] fences_out;
  always @(posedge clk) begin
    if (!rst_n) fences_out <= 5'd0;
    else fences_out <= fences_out + (fl_valid && fl_ready) - l2f_ack;
  end

  always @(*) begin
    if (l2f_ack) assume (fences_out != 5'd0);
  end

`ifdef CHECK_EPOCH
  // E, F and the sweep start stay in order around the ring
  wire [SPW_EPOCH_W-1:0] span = fence_e - fence_f;
  wire [SPW_EPOCH_W-1:0] sweep_span = dut.sweep_start - fence_f;

  always @(*) begin
    if (rst_n) begin
      if (epoch_adv) assert (fence_e != fence_f);
      if (dut.epoch_step) assert (dut.epoch_next != fence_f);
      if (dut.epoch_step) assert (!dut.old_held[dut.epoch_next]);
      if (dut.sweep_active) assert (sweep_span <= span);
      assert (dut.fence_out == fences_out[3:0]);
      assert (!fences_out[4]);
    end
  end
`endif

`ifdef CHECK_RELEASE
  // L2 takes a FENCE at once and acknowledges it in the next cycle
  reg fence_sent;
  always @(posedge clk) begin
    if (!rst_n) fence_sent <= 1'b0;
    else fence_sent <= fl_valid && fl_ready;
  end

  always @(*) begin
    assume (fl_ready);
    assume (l2f_ack == fence_sent);
  end

  // cycles since the writes were acknowledged with nothing else to wait for;
  // the bound is checked in a cycle where the condition still holds, since an
  // acquire-release waits for its epoch step like an acquire (an old-marked
  // entry holding E+1 holds it back)
  localparam RELEASE_BOUND = 6;
  localparam DEVICE_BOUND = 2;
  wire release_quiet = wb_empty && pipe_rel_idle && !mshr_parked_store && !mshr_unsent_old &&
      mshr_unsent_ep == {SPW_EPOCHS{1'b0}} && (fence_acq_ok || !dut.rel_acq);
  reg [3:0] quiet_cycles;
  always @(posedge clk) begin
    if (!rst_n || !release_quiet || !fence_busy) quiet_cycles <= 4'd0;
    else if (quiet_cycles != 4'hf) quiet_cycles <= quiet_cycles + 1'b1;
  end

  always @(*) begin
    if (rst_n && fence_busy && dut.rel_wide && release_quiet && quiet_cycles >= RELEASE_BOUND) begin
      assert (fence_op_valid);
    end
    if (rst_n && fence_busy && dut.rel_wide && dut.rel_scope != SPW_SCOPE_SYSTEM
        && release_quiet && quiet_cycles >= DEVICE_BOUND) begin
      assert (fence_op_valid);
    end
  end
`endif

endmodule
