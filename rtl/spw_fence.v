module spw_fence #(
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
    mshr_old_unans,
    mshr_old_store,
    wb_old_ep,
    amo_unans_ep,
    amo_old_unans,
    err_atomic,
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
    err_fence
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] REL_IDLE = 3'd0;
  localparam [STATE_W-1:0] REL_WAIT = 3'd1;
  localparam [STATE_W-1:0] REL_FENCE = 3'd2;
  localparam [STATE_W-1:0] REL_ACK = 3'd3;
  localparam [STATE_W-1:0] REL_RESP = 3'd4;
  localparam [STATE_W-1:0] CARVE_IDLE = 3'd0;
  localparam [STATE_W-1:0] CARVE_QUIESCE = 3'd1;
  localparam [STATE_W-1:0] CARVE_DRAIN = 3'd2;
  localparam [STATE_W-1:0] CARVE_WALK = 3'd3;
  localparam [STATE_W-1:0] CARVE_DONE = 3'd4;
  localparam FENCE_OUT_W = 4;
  localparam [FENCE_OUT_W-1:0] FENCE_OUT_MAX = {FENCE_OUT_W{1'b1}};
  localparam [SPW_SET_W-1:0] LAST_SET = {SPW_SET_W{1'b1}};
  localparam [0:0] WRITE_BACK = (TRAINING != 0);

  input wire clk;
  input wire rst_n;

  output reg [SPW_EPOCH_W-1:0] fence_e;
  output reg [SPW_EPOCH_W-1:0] fence_f;
  output reg epoch_adv;
  output wire fence_acq_ok;
  input wire d_acquire;
  input wire [SPW_SCOPE_W-1:0] d_acquire_scope;
  input wire d_acquire_wait;

  input wire fe_rel_valid;
  input wire [SPW_FENCE_W-1:0] fe_rel_kind;
  input wire [SPW_SCOPE_W-1:0] fe_rel_scope;
  input wire [SPW_ID_W-1:0] fe_rel_id;
  output wire fence_rel_accept;
  output wire fence_busy;
  output wire fence_drain;
  output wire [SPW_SCOPE_W-1:0] fence_scope;
  output wire fence_read_hold;
  output wire fence_err_clear;

  output wire fence_op_valid;
  output wire [SPW_ID_W-1:0] fence_op_id;
  output wire fence_op_err;
  output wire fence_op_acq;
  input wire fence_op_grant;

  output wire swp_valid;
  output wire swp_urgent;
  output wire [SPW_SET_W-1:0] swp_set;
  output wire [SPW_EPOCH_W-1:0] swp_epoch;
  input wire swp_grant;
  output wire swp_running;

  output wire walk_valid;
  output wire [SPW_SET_W-1:0] walk_set;
  output reg [SPW_WAYS-1:0] walk_ways;
  input wire walk_grant;
  input wire carve_req;
  input wire [SPW_WAY_W-1:0] carve_ways;
  input wire [SPW_WAY_W-1:0] cfg_ways;
  output wire carve_hold;
  output wire carve_done;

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
  input wire [SPW_EPOCHS-1:0] amo_unans_ep;
  input wire [SPW_EPOCHS-1:0] amo_old_unans;
  input wire err_atomic;
  input wire mshr_idle;
  input wire fe_idle;
  input wire wb_empty;
  input wire wb_write_err;

  output wire fl_valid;
  input wire fl_ready;
  output wire [SPW_FENCE_W-1:0] fl_kind;
  output wire [SPW_SCOPE_W-1:0] fl_scope;
  input wire l2f_ack;
  input wire l2f_err;
  output wire err_fence;

  integer k;

  reg [STATE_W-1:0] rel_state;
  reg [SPW_FENCE_W-1:0] rel_kind;
  reg [SPW_SCOPE_W-1:0] rel_scope;
  reg [SPW_ID_W-1:0] rel_id;
  reg rel_err;

  reg [STATE_W-1:0] carve_state;
  reg [SPW_WAY_W-1:0] carve_target;
  reg [SPW_SET_W-1:0] walk_index;

  reg sweep_active;
  reg [SPW_EPOCH_W-1:0] sweep_start;
  reg [SPW_SET_W-1:0] sweep_index;

  reg acq_pending;
  reg fl_busy;
  reg [SPW_FENCE_W-1:0] fl_kind_q;
  reg [SPW_SCOPE_W-1:0] fl_scope_q;
  reg [FENCE_OUT_W-1:0] fence_out;
  reg fence_ack_err;

  // epoch and acquire
  wire [SPW_EPOCH_W-1:0] epoch_next = fence_e + 1'b1;
  wire rel_wide = rel_scope != SPW_SCOPE_TILE;
  wire rel_acq = (rel_kind == SPW_FENCE_ACQ_REL) & rel_wide;
  wire acquire_wide = d_acquire & (d_acquire_scope != SPW_SCOPE_TILE);
  wire rsp_grant = fence_op_valid & fence_op_grant;
  wire epoch_step = acquire_wide | (rsp_grant & fence_op_acq);

  // An acquire also waits while an old-marked load group, parked store, write
  // or far atomic still holds E+1, because one old bit cannot rank an entry
  // two passes behind.
  // The summaries are registered for timing. An old entry only appears
  // through an op that was already counted, so the lag never lets E through.
  reg [SPW_EPOCHS-1:0] old_held;
  wire floor_ok = epoch_next != fence_f;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_held <= {SPW_EPOCHS{1'b0}};
    end else begin
      old_held <= mshr_old_unans | mshr_old_store | wb_old_ep | amo_old_unans;
    end
  end

  assign fence_acq_ok = floor_ok & ~old_held[epoch_next];

  // release sequence
  wire accept_wide = fence_rel_accept & (fe_rel_scope != SPW_SCOPE_TILE);
  // AXI does not order a read against a write, so the write-through build
  // waits for older loads to be answered rather than sent.
  wire unsent_any = (|mshr_unsent_ep) | mshr_unsent_old;
  wire unans_any = (|mshr_unans_ep) | mshr_unans_old;
  wire loads_out = WRITE_BACK ? unsent_any : unans_any;
  wire amo_out = (|amo_unans_ep) | (|amo_old_unans);
  wire tile_done = pipe_rel_idle & ~mshr_parked_store & bk_wq_empty;
  wire rel_wait = rel_state == REL_WAIT;

  // A wide release takes the pipeline, park, load and far atomic flags of the cycle
  // before, so its response op can be offered with the final acknowledgment
  // without depending on the arbiter. With nothing but fills, load replays,
  // sweeps and walks in D, T and B then, nothing can park or miss in between,
  // and an op that wins the slot from the response can only be one of those.
  reg  wide_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_ready_q <= 1'b0;
    end else begin
      wide_ready_q <= pipe_rel_idle & ~mshr_parked_store & ~loads_out & ~amo_out;
    end
  end

  // a far atomic error is held for the next wide release, as a write error is
  reg  atomic_err_q;
  wire atomic_err = atomic_err_q | err_atomic;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atomic_err_q <= 1'b0;
    end else if (fence_err_clear) begin
      atomic_err_q <= 1'b0;
    end else if (err_atomic) begin
      atomic_err_q <= 1'b1;
    end
  end

  wire wide_done = wide_ready_q & wb_empty;
  wire wait_done = rel_wait & (rel_wide ? wide_done : tile_done);
  wire rel_l2_fence = WRITE_BACK & (rel_scope == SPW_SCOPE_SYSTEM);
  wire rsp_early = rel_wait & rel_wide & wide_done & ~rel_l2_fence & (~rel_acq | fence_acq_ok);
  wire rel_fence_take = fl_busy & fl_ready & (fl_kind_q == SPW_FENCE_RELEASE);
  wire acq_fence_take = fl_busy & fl_ready & (fl_kind_q == SPW_FENCE_ACQUIRE);

  assign fence_rel_accept = fe_rel_valid & (rel_state == REL_IDLE);
  assign fence_busy = rel_state != REL_IDLE;
  assign fence_drain = (rel_wait & rel_wide) | accept_wide | (carve_state == CARVE_DRAIN);
  assign fence_scope = fence_rel_accept ? fe_rel_scope : (fence_busy ? rel_scope : SPW_SCOPE_TILE);
  assign fence_err_clear = wait_done & rel_wide;
  assign fence_op_valid = ((rel_state == REL_RESP) & (~rel_acq | fence_acq_ok)) | rsp_early;
  assign fence_op_id = rel_id;
  assign fence_op_err = rel_wait ? (wb_write_err | atomic_err) : rel_err;
  assign fence_op_acq = rel_acq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_state <= REL_IDLE;
      rel_err   <= 1'b0;
    end else begin
      case (rel_state)
        REL_IDLE: begin
          if (fence_rel_accept) begin
            rel_state <= REL_WAIT;
            rel_err   <= 1'b0;
          end
        end
        REL_WAIT: begin
          if (rsp_grant) begin
            rel_state <= REL_IDLE;
          end else if (wait_done) begin
            rel_err   <= rel_wide & (wb_write_err | atomic_err);
            rel_state <= rel_l2_fence ? REL_FENCE : REL_RESP;
          end
        end
        REL_FENCE: begin
          if (rel_fence_take) begin
            rel_state <= REL_ACK;
          end
        end
        REL_ACK: begin
          if (fence_out == {FENCE_OUT_W{1'b0}}) begin
            rel_err   <= rel_err | fence_ack_err;
            rel_state <= REL_RESP;
          end
        end
        REL_RESP: begin
          if (rsp_grant) begin
            rel_state <= REL_IDLE;
          end
        end
        default: rel_state <= REL_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (fence_rel_accept) begin
      rel_kind <= fe_rel_kind;
      rel_scope <= fe_rel_scope;
      rel_id <= fe_rel_id;
    end
  end

  // fence requests to l2, acquire first
  wire system_acquire = WRITE_BACK & ((d_acquire & (d_acquire_scope == SPW_SCOPE_SYSTEM)) |
      (rsp_grant & rel_acq & (rel_scope == SPW_SCOPE_SYSTEM)));
  wire fl_free = ~fl_busy & (fence_out != FENCE_OUT_MAX);
  wire rel_fence_due = rel_state == REL_FENCE;

  assign fl_valid = fl_busy;
  assign fl_kind = fl_kind_q;
  assign fl_scope = fl_scope_q;
  assign fence_read_hold = acq_pending;
  assign err_fence = l2f_ack & l2f_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_pending <= 1'b0;
      fl_busy <= 1'b0;
      fl_kind_q <= SPW_FENCE_ACQUIRE;
      fl_scope_q <= SPW_SCOPE_SYSTEM;
      fence_out <= {FENCE_OUT_W{1'b0}};
      fence_ack_err <= 1'b0;
    end else begin
      if (acq_fence_take) begin
        acq_pending <= 1'b0;
      end else if (system_acquire) begin
        acq_pending <= 1'b1;
      end

      if (fl_busy && fl_ready) begin
        fl_busy <= 1'b0;
      end else if (fl_free && acq_pending) begin
        fl_busy <= 1'b1;
        fl_kind_q <= SPW_FENCE_ACQUIRE;
        fl_scope_q <= SPW_SCOPE_SYSTEM;
      end else if (fl_free && rel_fence_due) begin
        fl_busy <= 1'b1;
        fl_kind_q <= SPW_FENCE_RELEASE;
        fl_scope_q <= SPW_SCOPE_SYSTEM;
      end

      fence_out <= fence_out + {{(FENCE_OUT_W - 1) {1'b0}}, fl_busy & fl_ready} -
          {{(FENCE_OUT_W - 1) {1'b0}}, l2f_ack & (fence_out != {FENCE_OUT_W{1'b0}})};

      if (err_fence) begin
        fence_ack_err <= 1'b1;
      end else if (rel_state == REL_ACK && fence_out == {FENCE_OUT_W{1'b0}}) begin
        fence_ack_err <= 1'b0;
      end
    end
  end

  // epoch, floor and sweep
  wire acq_waiting = d_acquire_wait | ((rel_state == REL_RESP) & rel_acq);
  wire sweep_step = swp_valid & swp_grant;
  wire sweep_last = sweep_step & (sweep_index == LAST_SET);
  wire no_ways = cfg_ways == {SPW_WAY_W{1'b0}};

  assign swp_running = sweep_active;
  assign swp_urgent = sweep_active & acq_waiting & ~floor_ok;
  assign swp_valid = sweep_active;
  assign swp_set = sweep_index;
  assign swp_epoch = fence_e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_e <= {SPW_EPOCH_W{1'b0}};
      fence_f <= {SPW_EPOCH_W{1'b0}};
      epoch_adv <= 1'b0;
      sweep_active <= 1'b0;
      sweep_start <= {SPW_EPOCH_W{1'b0}};
      sweep_index <= {SPW_SET_W{1'b0}};
    end else begin
      epoch_adv <= epoch_step;
      if (epoch_step) begin
        fence_e <= epoch_next;
      end

      // with no cache ways there is no clean data to sweep, and the tag RAM
      // may not be read before the first carve-out.
      if (sweep_active) begin
        if (sweep_step) begin
          sweep_index <= sweep_index + 1'b1;
        end
        if (sweep_last) begin
          sweep_active <= 1'b0;
          fence_f <= sweep_start;
        end
      end else if (fence_e != fence_f) begin
        if (no_ways) begin
          fence_f <= fence_e;
        end else begin
          sweep_active <= 1'b1;
          sweep_start  <= fence_e;
          sweep_index  <= {SPW_SET_W{1'b0}};
        end
      end
    end
  end

  // carve-out
  wire carve_same = carve_ways == cfg_ways;
  wire quiet = (rel_state == REL_IDLE) & ~fe_rel_valid & fe_idle & pipe_idle & mshr_idle;
  wire walk_step = walk_valid & walk_grant;
  wire [SPW_WAY_W-1:0] ways_low = (carve_target < cfg_ways) ? carve_target : cfg_ways;
  wire [SPW_WAY_W-1:0] ways_high = (carve_target < cfg_ways) ? cfg_ways : carve_target;

  assign carve_hold = carve_state != CARVE_IDLE;
  assign carve_done = carve_state == CARVE_DONE;
  assign walk_valid = carve_state == CARVE_WALK;
  assign walk_set   = walk_index;

  always @(*) begin
    for (k = 0; k < SPW_WAYS; k = k + 1) begin
      walk_ways[k] = (k[SPW_WAY_W-1:0] >= ways_low) & (k[SPW_WAY_W-1:0] < ways_high);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carve_state  <= CARVE_IDLE;
      carve_target <= {SPW_WAY_W{1'b0}};
      walk_index   <= {SPW_SET_W{1'b0}};
    end else begin
      case (carve_state)
        CARVE_IDLE: begin
          if (carve_req) begin
            carve_target <= carve_ways;
            carve_state  <= carve_same ? CARVE_DONE : CARVE_QUIESCE;
          end
        end
        CARVE_QUIESCE: begin
          if (quiet) begin
            carve_state <= CARVE_DRAIN;
          end
        end
        CARVE_DRAIN: begin
          if (wb_empty && pipe_idle) begin
            carve_state <= CARVE_WALK;
            walk_index  <= {SPW_SET_W{1'b0}};
          end
        end
        CARVE_WALK: begin
          if (walk_step) begin
            walk_index <= walk_index + 1'b1;
            if (walk_index == LAST_SET) begin
              carve_state <= CARVE_DONE;
            end
          end
        end
        CARVE_DONE: carve_state <= CARVE_IDLE;
        default: carve_state <= CARVE_IDLE;
      endcase
    end
  end

endmodule
