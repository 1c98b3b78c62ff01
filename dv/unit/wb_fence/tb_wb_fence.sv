module tb_wb_fence;

  `include "spw_params.vh"
  `include "spw_ops.vh"

  localparam int ACK_DELAY = 60;
  localparam int FENCE_DELAY = 20;
  longint max_cycles = 200000;
  initial void'($value$plusargs("max_cycles=%d", max_cycles));
  localparam int REL_TIMEOUT = 4000;
  localparam int SEED = 17;

  typedef enum int {
    K_NONE,
    K_STORE,
    K_CLAIM,
    K_SWEEP,
    K_WALK,
    K_FRSP,
    K_ACQ
  } kind_t;

  typedef struct packed {
    logic [SPW_SET_W-1:0] set;
    logic [SPW_TAG_W-1:0] tag;
    logic [SPW_LINE_BYTES-1:0] be;
    logic [SPW_LINE_W-1:0] data;
  } store_t;

  typedef struct packed {
    logic [SPW_FENCE_W-1:0] kind;
    logic [SPW_SCOPE_W-1:0] scope;
    logic [SPW_ID_W-1:0] id;
  } rel_t;

  typedef struct packed {
    logic [SPW_BLOCK_W-1:0]   block;
    logic [SPW_L2_MASK_W-1:0] mask;
    logic [SPW_L2_DATA_W-1:0] data;
    logic [SPW_EPOCH_W-1:0]   epoch;
    logic [SPW_SCOPE_W-1:0]   scope;
  } write_t;

  typedef struct packed {
    logic [SPW_CAP_W-1:0] kind;
    logic [SPW_SET_W-1:0] set;
    logic [SPW_WAY_W-1:0] way;
    logic [SPW_TAG_W-1:0] tag;
  } cap_t;

  logic   clk = 1'b0;
  logic   rst_n;
  longint cyc;

  always #1 clk = ~clk;

  // unit ports
  logic fifo_cr_avail;
  logic wbb_cr_avail;
  logic d_fifo_take;
  logic d_wbb_take;
  logic t_fifo_give;
  logic t_wbb_give;
  logic wb_admit_ok;
  logic fe_store_wait;
  logic wb_op_valid;
  logic [SPW_SET_W-1:0] wb_op_set;
  logic [SPW_WAY_W-1:0] wb_op_way;
  logic [SPW_TAG_W-1:0] wb_op_tag;
  logic [SPW_FIFO_W-1:0] wb_op_slot;
  logic wb_op_grant;
  logic t_wb_enq_valid;
  logic [SPW_SET_W-1:0] t_wb_enq_set;
  logic [SPW_WAY_W-1:0] t_wb_enq_way;
  logic [SPW_TAG_W-1:0] t_wb_enq_tag;
  logic t_wb_cap_valid;
  logic [SPW_CAP_W-1:0] t_wb_cap_kind;
  logic [SPW_FIFO_W-1:0] t_wb_cap_slot;
  logic [SPW_SET_W-1:0] t_wb_cap_set;
  logic [SPW_WAY_W-1:0] t_wb_cap_way;
  logic [SPW_TAG_W-1:0] t_wb_cap_tag;
  logic [SPW_LINE_BYTES-1:0] t_wb_cap_mask;
  logic t_wb_nack_valid;
  logic t_wb_nack_pending;
  logic [SPW_FIFO_W-1:0] t_wb_nack_slot;
  logic [SPW_LINE_W-1:0] b_wb_cap_data;
  logic [SPW_EPOCH_W-1:0] fence_e;
  logic [SPW_EPOCH_W-1:0] fence_f;
  logic epoch_adv;
  logic fence_acq_ok;
  logic [SPW_EPOCHS-1:0] mshr_unsent_ep;
  logic [SPW_EPOCHS-1:0] mshr_old_unsent;
  logic [SPW_EPOCHS-1:0] wb_old_ep;
  logic fence_drain;
  logic [SPW_SCOPE_W-1:0] fence_scope;
  logic fence_err_clear;
  logic wr_valid;
  logic wr_ready;
  logic [SPW_BLOCK_W-1:0] wr_block;
  logic [SPW_L2_MASK_W-1:0] wr_mask;
  logic [SPW_L2_DATA_W-1:0] wr_data;
  logic [SPW_SCOPE_W-1:0] wr_scope;
  logic l2w_ack;
  logic l2w_err;
  logic [2*SPW_WBB-1:0] wb_pend_valid;
  logic [2*SPW_WBB*SPW_BLOCK_W-1:0] wb_pend_block;
  logic wb_empty;
  logic [SPW_FIFO_W:0] wb_count;
  logic wb_write_err;
  logic err_write;
  logic [SPW_ADDR_W-1:0] err_write_addr;
  logic d_acquire;
  logic [SPW_SCOPE_W-1:0] d_acquire_scope;
  logic d_acquire_wait;
  logic fe_rel_valid;
  logic [SPW_FENCE_W-1:0] fe_rel_kind;
  logic [SPW_SCOPE_W-1:0] fe_rel_scope;
  logic [SPW_ID_W-1:0] fe_rel_id;
  logic fence_rel_accept;
  logic fence_busy;
  logic fence_read_hold;
  logic fence_op_valid;
  logic [SPW_ID_W-1:0] fence_op_id;
  logic fence_op_err;
  logic fence_op_acq;
  logic fence_op_grant;
  logic swp_valid;
  logic swp_urgent;
  logic [SPW_SET_W-1:0] swp_set;
  logic [SPW_EPOCH_W-1:0] swp_epoch;
  logic swp_grant;
  logic swp_running;
  logic walk_valid;
  logic [SPW_SET_W-1:0] walk_set;
  logic [SPW_WAYS-1:0] walk_ways;
  logic walk_grant;
  logic carve_req;
  logic [SPW_WAY_W-1:0] carve_ways;
  logic [SPW_WAY_W-1:0] cfg_ways;
  logic carve_hold;
  logic carve_done;
  logic pipe_idle;
  logic bk_wq_empty;
  logic mshr_parked_store;
  logic mshr_idle;
  logic fe_idle;
  logic fl_valid;
  logic fl_ready;
  logic [SPW_FENCE_W-1:0] fl_kind;
  logic [SPW_SCOPE_W-1:0] fl_scope;
  logic l2f_ack;
  logic l2f_err;
  logic err_fence;

  spw_wb u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_cr_avail(fifo_cr_avail),
      .wbb_cr_avail(wbb_cr_avail),
      .d_fifo_take(d_fifo_take),
      .d_wbb_take(d_wbb_take),
      .t_fifo_give(t_fifo_give),
      .t_wbb_give(t_wbb_give),
      .wb_admit_ok(wb_admit_ok),
      .fe_store_wait(fe_store_wait),
      .wb_op_valid(wb_op_valid),
      .wb_op_set(wb_op_set),
      .wb_op_way(wb_op_way),
      .wb_op_tag(wb_op_tag),
      .wb_op_slot(wb_op_slot),
      .wb_op_grant(wb_op_grant),
      .t_wb_enq_valid(t_wb_enq_valid),
      .t_wb_enq_set(t_wb_enq_set),
      .t_wb_enq_way(t_wb_enq_way),
      .t_wb_enq_tag(t_wb_enq_tag),
      .t_wb_cap_valid(t_wb_cap_valid),
      .t_wb_cap_kind(t_wb_cap_kind),
      .t_wb_cap_slot(t_wb_cap_slot),
      .t_wb_cap_set(t_wb_cap_set),
      .t_wb_cap_way(t_wb_cap_way),
      .t_wb_cap_tag(t_wb_cap_tag),
      .t_wb_cap_mask(t_wb_cap_mask),
      .t_wb_cap_epoch(fence_e),
      .t_wb_cap_old(1'b0),
      .t_wb_nack_valid(t_wb_nack_valid),
      .t_wb_nack_pending(t_wb_nack_pending),
      .t_wb_nack_slot(t_wb_nack_slot),
      .b_wb_cap_data(b_wb_cap_data),
      .fence_e(fence_e),
      .epoch_adv(epoch_adv),
      .mshr_unsent_ep(mshr_unsent_ep),
      .mshr_old_unsent(mshr_old_unsent),
      .fence_drain(fence_drain),
      .fence_scope(fence_scope),
      .fence_err_clear(fence_err_clear),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_block(wr_block),
      .wr_mask(wr_mask),
      .wr_data(wr_data),
      .wr_scope(wr_scope),
      .l2w_ack(l2w_ack),
      .l2w_err(l2w_err),
      .wb_pend_valid(wb_pend_valid),
      .wb_pend_block(wb_pend_block),
      .wb_old_ep(wb_old_ep),
      .wb_empty(wb_empty),
      .wb_count(wb_count),
      .wb_write_err(wb_write_err),
      .err_write(err_write),
      .err_write_addr(err_write_addr)
  );

  spw_fence u_fence (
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
      // the bench issues no fills or load replays
      .pipe_rel_idle(pipe_idle),
      .bk_wq_empty(bk_wq_empty),
      .mshr_parked_store(mshr_parked_store),
      .mshr_unsent_ep(mshr_unsent_ep),
      .mshr_unsent_old(|mshr_old_unsent),
      .mshr_unans_ep(8'd0),
      .mshr_unans_old(1'b0),
      .mshr_old_unans(mshr_old_unsent),
      .mshr_old_store(8'd0),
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

  // bench knobs
  int claim_stall_pct;
  int wr_ready_pct;
  int fl_ready_pct;
  int store_wait_pct;
  bit err_next_write;
  int err_write_skip;
  bit err_next_fence;

  // frame state of the modelled tag pipeline
  logic fr_valid[SPW_SETS][SPW_WAYS];
  logic [SPW_TAG_W-1:0] fr_tag[SPW_SETS][SPW_WAYS];
  logic [SPW_LINE_BYTES-1:0] fr_mask[SPW_SETS][SPW_WAYS];
  logic [SPW_LINE_W-1:0] fr_data[SPW_SETS][SPW_WAYS];
  logic fr_pend[SPW_SETS][SPW_WAYS];

  // reference memories by byte address
  logic [7:0] stored[longint];
  logic [7:0] l2_mem[longint];

  // request queues of the modelled front end
  store_t store_q[$];
  rel_t rel_q[$];
  logic [SPW_SCOPE_W-1:0] acq_q[$];
  logic st_valid;
  store_t st_head;
  logic acq_valid;
  logic [SPW_SCOPE_W-1:0] acq_scope;

  // logs
  write_t write_q[$];
  cap_t cap_log[$];
  cap_t claim_log[$];
  cap_t enq_log[$];
  longint ack_due[$];
  logic [SPW_BLOCK_W-1:0] ack_block[$];
  logic [SPW_BLOCK_W-1:0] ack_expect;
  int errors_checked;
  longint fence_due[$];
  int writes_seen;
  int releases_done;
  int rel_wait_cycles;
  rel_t rel_cur;
  longint rel_accept_cyc;
  int rel_accept_occ;
  bit rel_expect_err;
  int carve_walks;
  int carve_pulses;
  longint acq_wait_max;
  longint acq_wait;

  // tag-slot arbiter
  logic claim_stall;
  logic g_urgent;
  logic g_claim;
  logic g_frsp;
  logic g_store;
  logic g_acq;
  logic g_swp;
  logic g_walk;
  logic acq_allowed;

  always_comb begin
    acq_allowed = acq_valid && (acq_scope == SPW_SCOPE_TILE || fence_acq_ok);
    g_urgent = swp_valid && swp_urgent;
    g_claim = !g_urgent && wb_op_valid && !claim_stall;
    g_frsp = !g_urgent && !g_claim && fence_op_valid;
    g_store = !g_urgent && !g_claim && !g_frsp && st_valid && fifo_cr_avail && wbb_cr_avail;
    g_acq = !g_urgent && !g_claim && !g_frsp && !st_valid && acq_allowed;
    g_swp = !g_urgent && !g_claim && !g_frsp && !g_store && !g_acq && swp_valid;
    g_walk = !g_urgent && !g_claim && !g_frsp && !g_store && !g_acq && !g_swp && walk_valid;
  end

  assign wb_op_grant = g_claim;
  assign fence_op_grant = g_frsp;
  assign swp_grant = g_urgent || g_swp;
  assign walk_grant = g_walk;
  assign d_fifo_take = g_store;
  assign d_wbb_take = g_store;
  assign d_acquire = g_acq;
  assign d_acquire_scope = acq_scope;
  assign d_acquire_wait = acq_valid && !acq_allowed;

  // t stage
  kind_t t_kind;
  store_t t_store;
  logic [SPW_SET_W-1:0] t_set;
  logic [SPW_WAY_W-1:0] t_way;
  logic [SPW_TAG_W-1:0] t_tag;
  logic [SPW_FIFO_W-1:0] t_slot;
  logic [SPW_WAYS-1:0] t_walk_ways;
  logic [SPW_SCOPE_W-1:0] t_claim_scope;
  logic [SPW_WAY_W-1:0] t_rand;
  logic t_busy;
  logic b_busy;

  // sweeps and walks do not hold up pipe_idle
  assign t_busy = t_kind != K_NONE && t_kind != K_SWEEP && t_kind != K_WALK;

  logic t_hit;
  logic [SPW_WAY_W-1:0] t_hit_way;
  logic [SPW_WAY_W-1:0] t_victim;
  logic t_victim_found;
  logic [SPW_WAY_W-1:0] t_store_way;

  always_comb begin
    t_hit = 1'b0;
    t_hit_way = '0;
    t_victim = '0;
    t_victim_found = 1'b0;
    for (int w = 0; w < SPW_WAYS; w++) begin
      if (w < cfg_ways && fr_valid[t_store.set][w] && fr_tag[t_store.set][w] == t_store.tag) begin
        t_hit = 1'b1;
        t_hit_way = SPW_WAY_W'(w);
      end
    end
    for (int w = 0; w < SPW_WAYS; w++) begin
      if (!t_victim_found && w < cfg_ways && !fr_valid[t_store.set][w]) begin
        t_victim_found = 1'b1;
        t_victim = SPW_WAY_W'(w);
      end
    end
    for (int n = 0; n < SPW_WAYS; n++) begin
      int w;
      w = (int'(t_rand) + n) % int'(cfg_ways);
      if (!t_victim_found && !fr_pend[t_store.set][w]) begin
        t_victim_found = 1'b1;
        t_victim = SPW_WAY_W'(w);
      end
    end
    t_store_way = t_hit ? t_hit_way : t_victim;

    t_fifo_give = 1'b0;
    t_wbb_give = 1'b0;
    t_wb_enq_valid = 1'b0;
    t_wb_enq_set = t_store.set;
    t_wb_enq_way = t_store_way;
    t_wb_enq_tag = t_store.tag;
    t_wb_cap_valid = 1'b0;
    t_wb_cap_kind = SPW_CAP_CLAIM;
    t_wb_cap_slot = t_slot;
    t_wb_cap_set = t_set;
    t_wb_cap_way = t_way;
    t_wb_cap_tag = t_tag;
    t_wb_cap_mask = fr_mask[t_set][t_way];
    t_wb_nack_valid = 1'b0;
    t_wb_nack_pending = 1'b0;
    t_wb_nack_slot = t_slot;

    if (t_kind == K_STORE) begin
      if (t_hit) begin
        t_wbb_give = 1'b1;
        if (fr_mask[t_store.set][t_hit_way] == '0) t_wb_enq_valid = 1'b1;
        else t_fifo_give = 1'b1;
      end else begin
        if (fr_valid[t_store.set][t_victim] && fr_mask[t_store.set][t_victim] != '0) begin
          t_wb_cap_valid = 1'b1;
          t_wb_cap_kind  = SPW_CAP_EVICT;
          t_wb_cap_set   = t_store.set;
          t_wb_cap_way   = t_victim;
          t_wb_cap_tag   = fr_tag[t_store.set][t_victim];
          t_wb_cap_mask  = fr_mask[t_store.set][t_victim];
        end else begin
          t_wbb_give = 1'b1;
        end
        t_wb_enq_valid = 1'b1;
      end
    end

    if (t_kind == K_CLAIM) begin
      if (fr_pend[t_set][t_way]) begin
        t_wb_nack_valid   = 1'b1;
        t_wb_nack_pending = 1'b1;
      end else if (!fr_valid[t_set][t_way] || fr_tag[t_set][t_way] != t_tag ||
                   fr_mask[t_set][t_way] == '0) begin
        t_wb_nack_valid = 1'b1;
      end else begin
        t_wb_cap_valid = 1'b1;
      end
    end
  end

  assign pipe_idle = !t_busy && !b_busy;

  function automatic longint byte_addr(input logic [SPW_TAG_W-1:0] tag,
                                       input logic [SPW_SET_W-1:0] set, input int index);
    return longint'({tag, set, 7'(index)});
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_kind <= K_NONE;
      b_busy <= 1'b0;
    end else begin
      t_kind <= g_claim ? K_CLAIM : g_frsp ? K_FRSP : g_store ? K_STORE : g_acq ? K_ACQ :
          swp_grant ? K_SWEEP : g_walk ? K_WALK : K_NONE;
      b_busy <= t_busy;
      if (g_claim) begin
        t_set <= wb_op_set;
        t_way <= wb_op_way;
        t_tag <= wb_op_tag;
        t_slot <= wb_op_slot;
        t_claim_scope <= fence_drain ? fence_scope : SPW_SCOPE_TILE;
      end
      if (g_walk) begin
        t_set <= walk_set;
        t_walk_ways <= walk_ways;
      end
      t_store <= st_head;
      t_rand  <= SPW_WAY_W'($urandom_range(0, SPW_WAYS - 1));
    end
  end

  // t-stage effects on the frames, data in b
  int dirty_frames;

  always @(posedge clk) begin
    if (!rst_n) begin
      dirty_frames <= 0;
      for (int s = 0; s < SPW_SETS; s++) begin
        for (int w = 0; w < SPW_WAYS; w++) begin
          fr_valid[s][w] <= 1'b0;
          fr_mask[s][w]  <= '0;
        end
      end
    end else begin
      // every dirty frame is in the FIFO exactly once
      begin
        int resv;
        resv = (t_kind == K_STORE) ? 1 : 0;
        if (int'(wb_count) != dirty_frames)
          $fatal(1, "FIFO holds %0d lines, %0d frames are dirty", wb_count, dirty_frames);
        if (wb_admit_ok != (dirty_frames + resv <= SPW_FIFO - SPW_STORE_ADMIT))
          $fatal(
              1,
              "store admission %0b with %0d dirty and %0d reserved",
              wb_admit_ok,
              dirty_frames,
              resv
          );
        if (fifo_cr_avail != (dirty_frames + resv < SPW_FIFO))
          $fatal(
              1,
              "FIFO credit %0b with %0d dirty and %0d reserved",
              fifo_cr_avail,
              dirty_frames,
              resv
          );
        dirty_frames <= dirty_frames + (t_wb_enq_valid ? 1 : 0) -
            ((t_wb_cap_valid && t_wb_cap_kind == SPW_CAP_CLAIM) ? 1 : 0) -
            ((t_wb_cap_valid && t_wb_cap_kind != SPW_CAP_CLAIM) ? 1 : 0);
      end

      if (t_wb_cap_valid) begin
        logic [SPW_LINE_W-1:0] line;
        line = fr_data[t_wb_cap_set][t_wb_cap_way];
        b_wb_cap_data <= line;
        cap_log.push_back({t_wb_cap_kind, t_wb_cap_set, t_wb_cap_way, t_wb_cap_tag});
        for (int h = 0; h < 2; h++) begin
          if (t_wb_cap_mask[h*SPW_L2_MASK_W+:SPW_L2_MASK_W] != '0) begin
            write_q.push_back({
                              {t_wb_cap_tag, t_wb_cap_set, 1'(h)},
                              t_wb_cap_mask[h*SPW_L2_MASK_W+:SPW_L2_MASK_W],
                              line[h*SPW_L2_DATA_W+:SPW_L2_DATA_W],
                              fence_e,
                              t_wb_cap_kind == SPW_CAP_CLAIM ? t_claim_scope : SPW_SCOPE_TILE
                              });
          end
        end
        if (t_wb_cap_kind == SPW_CAP_CLAIM) fr_mask[t_wb_cap_set][t_wb_cap_way] <= '0;
      end else begin
        b_wb_cap_data <= 'x;
      end

      if (t_kind == K_CLAIM) claim_log.push_back({t_wb_cap_kind, t_set, t_way, t_tag});
      if (t_wb_enq_valid)
        enq_log.push_back({SPW_CAP_CLAIM, t_wb_enq_set, t_wb_enq_way, t_wb_enq_tag});

      if (t_kind == K_STORE) begin
        logic [SPW_LINE_W-1:0] line;
        logic [SPW_LINE_BYTES-1:0] mask;
        line = fr_data[t_store.set][t_store_way];
        mask = t_hit ? fr_mask[t_store.set][t_store_way] : '0;
        for (int i = 0; i < SPW_LINE_BYTES; i++) begin
          if (t_store.be[i]) begin
            line[i*8+:8] = t_store.data[i*8+:8];
            stored[byte_addr(t_store.tag, t_store.set, i)] = t_store.data[i*8+:8];
          end
        end
        fr_data[t_store.set][t_store_way]  <= line;
        fr_mask[t_store.set][t_store_way]  <= mask | t_store.be;
        fr_valid[t_store.set][t_store_way] <= 1'b1;
        fr_tag[t_store.set][t_store_way]   <= t_store.tag;
      end

      if (t_kind == K_WALK) begin
        carve_walks++;
        for (int w = 0; w < SPW_WAYS; w++) begin
          if (t_walk_ways[w]) begin
            if (fr_mask[t_set][w] != '0) $fatal(1, "walk over dirty frame %0d/%0d", t_set, w);
            fr_valid[t_set][w] <= 1'b0;
          end
        end
      end
    end
  end

  // front-end queues
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid <= 1'b0;
      acq_valid <= 1'b0;
      acq_wait <= 0;
      fe_rel_valid <= 1'b0;
    end else begin
      if (g_store) void'(store_q.pop_front());
      st_valid <= store_q.size() != 0;
      if (store_q.size() != 0) st_head <= store_q[0];

      if (g_acq) void'(acq_q.pop_front());
      acq_wait <= d_acquire_wait ? acq_wait + 1 : 0;
      if (acq_wait >= acq_wait_max) acq_wait_max = acq_wait + 1;
      acq_valid <= acq_q.size() != 0;
      if (acq_q.size() != 0) acq_scope <= acq_q[0];

      if (fence_rel_accept) begin
        rel_cur = rel_q.pop_front();
        rel_accept_cyc = cyc;
        rel_accept_occ = int'(wb_count);
      end
      fe_rel_valid <= rel_q.size() != 0;
      if (rel_q.size() != 0) begin
        fe_rel_kind <= rel_q[0].kind;
        fe_rel_scope <= rel_q[0].scope;
        fe_rel_id <= rel_q[0].id;
      end
    end
  end

  // release completion
  always @(posedge clk) begin
    if (rst_n && g_frsp) begin
      if (fence_op_id != rel_cur.id)
        $fatal(1, "release id %0d answered as %0d", rel_cur.id, fence_op_id);
      if (fence_op_acq != (rel_cur.kind == SPW_FENCE_ACQ_REL && rel_cur.scope != SPW_SCOPE_TILE))
        $fatal(1, "release %0d acquire flag wrong", rel_cur.id);
      if (fence_op_err != (rel_expect_err && rel_cur.scope != SPW_SCOPE_TILE))
        $fatal(
            1, "release %0d error flag %0b, expected %0b", rel_cur.id, fence_op_err, rel_expect_err
        );
      if (rel_cur.scope != SPW_SCOPE_TILE) begin
        rel_expect_err = 1'b0;
        foreach (stored[a]) begin
          if (!l2_mem.exists(a) || l2_mem[a] !== stored[a])
            $fatal(
                1,
                "release %0d: L2 byte %010h is %02h, stored %02h",
                rel_cur.id,
                a,
                l2_mem.exists(
                    a
                ) ? l2_mem[a] : 8'hxx,
                stored[a]
            );
        end
        if (wb_count != 0)
          $fatal(1, "release %0d completed with %0d dirty lines", rel_cur.id, wb_count);
      end
      rel_wait_cycles = int'(cyc - rel_accept_cyc);
      releases_done++;
    end
  end

  // l2 write and fence model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2w_ack <= 1'b0;
      l2w_err <= 1'b0;
      l2f_ack <= 1'b0;
      l2f_err <= 1'b0;
      wr_ready <= 1'b0;
      fl_ready <= 1'b0;
      claim_stall <= 1'b0;
      fe_store_wait <= 1'b0;
    end else begin
      if (wr_valid && wr_ready) begin
        write_t expect_w;
        if (write_q.size() == 0) $fatal(1, "WRITE %09h with no capture", wr_block);
        expect_w = write_q.pop_front();
        if (wr_block !== expect_w.block || wr_mask !== expect_w.mask)
          $fatal(
              1,
              "WRITE %09h mask %016h, expected %09h mask %016h",
              wr_block,
              wr_mask,
              expect_w.block,
              expect_w.mask
          );
        for (int e = 0; e < SPW_EPOCHS; e++) begin
          if (mshr_unsent_ep[e] && 3'(fence_e - 3'(e)) > 3'(fence_e - expect_w.epoch))
            $fatal(1, "WRITE %09h sent while an older load of epoch %0d is unsent", wr_block, e);
        end
        for (int i = 0; i < SPW_L2_MASK_W; i++) begin
          if (wr_mask[i]) begin
            longint a;
            a = longint'({wr_block, 6'(i)});
            if (wr_data[i*8+:8] !== expect_w.data[i*8+:8])
              $fatal(
                  1,
                  "WRITE byte %010h is %02h, captured %02h",
                  a,
                  wr_data[i*8+:8],
                  expect_w.data[i*8+:8]
              );
            if (!stored.exists(a)) $fatal(1, "WRITE carries byte %010h never stored", a);
            l2_mem[a] = wr_data[i*8+:8];
          end
        end
        if (wr_scope != expect_w.scope)
          $fatal(1, "WRITE %09h scope %0d, expected %0d", wr_block, wr_scope, expect_w.scope);
        ack_due.push_back(cyc + ACK_DELAY);
        ack_block.push_back(wr_block);
        writes_seen++;
      end
      l2w_ack <= 1'b0;
      l2w_err <= 1'b0;
      if (ack_due.size() != 0 && ack_due[0] <= cyc + 1) begin
        void'(ack_due.pop_front());
        ack_expect <= ack_block.pop_front();
        l2w_ack <= 1'b1;
        l2w_err <= err_next_write && err_write_skip == 0;
        if (err_next_write && err_write_skip != 0) begin
          err_write_skip--;
        end else if (err_next_write) begin
          err_next_write = 1'b0;
          rel_expect_err = 1'b1;
        end
      end

      if (fl_valid && fl_ready) fence_due.push_back(cyc + FENCE_DELAY);
      l2f_ack <= 1'b0;
      l2f_err <= 1'b0;
      if (fence_due.size() != 0 && fence_due[0] <= cyc + 1) begin
        void'(fence_due.pop_front());
        l2f_ack <= 1'b1;
        l2f_err <= err_next_fence;
        err_next_fence = 1'b0;
      end

      wr_ready <= $urandom_range(0, 99) < wr_ready_pct;
      fl_ready <= $urandom_range(0, 99) < fl_ready_pct;
      claim_stall <= $urandom_range(0, 99) < claim_stall_pct;
      fe_store_wait <= $urandom_range(0, 99) < store_wait_pct;
    end
  end

  // the failed write's own block
  wire [SPW_ADDR_W-1:0] err_expect = {ack_expect, 6'd0};
  always @(posedge clk) begin
    if (rst_n && l2w_ack && l2w_err) begin
      if (err_write_addr !== err_expect)
        $fatal(
            1,
            "write error reported at %010h, the failed WRITE was %010h",
            err_write_addr,
            err_expect
        );
      errors_checked++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cyc <= cyc + 1;
      if (carve_done) carve_pulses++;
      if (cyc > max_cycles) $fatal(1, "watchdog at cycle %0d", cyc);
    end
  end

  final $display("cycles %0d", cyc);

  // sweep covers every set and F takes the start epoch
  logic swp_running_q;
  logic [SPW_EPOCH_W-1:0] epoch_q;
  logic [SPW_EPOCH_W-1:0] sweep_start_model;
  int sweep_ops;
  int sweeps_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swp_running_q <= 1'b0;
    end else begin
      swp_running_q <= swp_running;
      epoch_q <= fence_e;
      if (swp_running && !swp_running_q) begin
        sweep_start_model = epoch_q;
        sweep_ops = 0;
      end
      if (swp_valid && swp_grant) sweep_ops++;
      if (!swp_running && swp_running_q) begin
        if (fence_f != sweep_start_model)
          $fatal(1, "sweep from epoch %0d left F at %0d", sweep_start_model, fence_f);
        if (sweep_ops != SPW_SETS) $fatal(1, "sweep issued %0d ops", sweep_ops);
        sweeps_done++;
      end
    end
  end

  // stimulus helpers
  function automatic store_t make_store(input int set, input int tag, input bit full);
    store_t s;
    s.set = SPW_SET_W'(set);
    s.tag = SPW_TAG_W'(tag);
    for (int i = 0; i < SPW_LINE_BYTES; i++) begin
      s.be[i] = full ? 1'b1 : ($urandom_range(0, 7) == 0);
      s.data[i*8+:8] = 8'($urandom);
    end
    if (s.be == '0) s.be[$urandom_range(0, SPW_LINE_BYTES-1)] = 1'b1;
    return s;
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain_stores();
    while (store_q.size() != 0 || st_valid) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  task automatic release_fence(input logic [SPW_FENCE_W-1:0] kind,
                               input logic [SPW_SCOPE_W-1:0] scope, output int latency);
    int   done_before;
    rel_t r;
    while (store_q.size() != 0 || st_valid) @(posedge clk);
    done_before = releases_done;
    r.kind = kind;
    r.scope = scope;
    r.id = SPW_ID_W'($urandom);
    rel_q.push_back(r);
    for (int n = 0; releases_done == done_before; n++) begin
      if (n > REL_TIMEOUT) $fatal(1, "release %0d did not complete", r.id);
      @(posedge clk);
    end
    latency = rel_wait_cycles;
  endtask

  task automatic fill_lines(input int count, input int set_base, input bit full);
    for (int n = 0; n < count; n++) begin
      store_q.push_back(make_store(set_base + n / 4, 16'h100 + n % 4, full));
    end
    drain_stores();
  endtask

  task automatic reset_unit();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    for (int s = 0; s < SPW_SETS; s++) begin
      for (int w = 0; w < SPW_WAYS; w++) begin
        fr_pend[s][w] = 1'b0;
      end
    end
    stored.delete();
    l2_mem.delete();
    write_q.delete();
    ack_due.delete();
    ack_block.delete();
    fence_due.delete();
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  // line re-dirtied during its own write-back
  task automatic test_redirty();
    int lat;
    int enq_before;
    fill_lines(6, 8, 0);
    cap_log.delete();
    store_wait_pct = 100;
    while (cap_log.size() == 0) @(posedge clk);
    store_wait_pct = 0;
    store_q.push_back(make_store(int'(cap_log[0].set), int'(cap_log[0].tag), 0));
    enq_before = enq_log.size();
    drain_stores();
    if (enq_log.size() != enq_before + 1 || enq_log[$].set != cap_log[0].set ||
        enq_log[$].tag != cap_log[0].tag)
      $fatal(1, "re-dirtied line was not enqueued again");
    release_fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE, lat);
    $display("redirty: line set %0d re-enqueued and written back again, %0d WRITEs so far",
             cap_log[0].set, writes_seen);
  endtask

  // pending entry moves to the tail
  task automatic test_pending_tail();
    int   lat;
    cap_t order[$];
    fill_lines(8, 32, 0);
    fr_pend[32][0] = 1'b1;
    fr_pend[33][1] = 1'b1;
    cap_log.delete();
    claim_log.delete();
    fork
      release_fence(SPW_FENCE_RELEASE, SPW_SCOPE_CLUSTER, lat);
      begin
        wait_cycles(80);
        fr_pend[32][0] = 1'b0;
        wait_cycles(40);
        fr_pend[33][1] = 1'b0;
      end
    join
    foreach (cap_log[n]) order.push_back(cap_log[n]);
    if (order.size() != 8) $fatal(1, "drain captured %0d lines, expected 8", order.size());
    if (!(order[6].set == 32 && order[6].way == 0 && order[7].set == 33 && order[7].way == 1))
      $fatal(1, "pending lines were not claimed last");
    for (int n = 0; n < 6; n++) begin
      if (order[n].set != 32 + (n + 1 + (n >= 4 ? 1 : 0)) / 4 ||
          order[n].way != 3'((n + 1 + (n >= 4 ? 1 : 0)) % 4))
        $fatal(1, "drain order broken at capture %0d", n);
    end
    $display("pending: 8 lines drained, both pending lines claimed after their fills, %0d claims",
             claim_log.size());
  endtask

  // release bound
  task automatic test_bound(input int occupancy);
    int lat;
    int bound;
    wr_ready_pct = 100;
    claim_stall_pct = 0;
    store_wait_pct = 0;
    enq_log.delete();
    for (int n = 0; n < occupancy; n++)
      store_q.push_back(make_store(64 + n / 4, 16'h100 + n % 4, 1));
    release_fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE, lat);
    if (enq_log.size() < occupancy) $fatal(1, "bound test enqueued too few lines");
    bound = 2 * occupancy + 72;
    $display(
        "bound: %0d dirty lines (%0d in the FIFO at acceptance), acceptance in D to response op grant %0d cycles, access port %0d cycles, bound %0d",
        occupancy, rel_accept_occ, lat, lat + 4, bound);
    if (lat + 4 > bound) $fatal(1, "release bound missed at occupancy %0d", occupancy);
  endtask

  // write and fence errors
  task automatic test_errors();
    int lat;
    fill_lines(4, 100, 0);
    err_next_write = 1'b1;
    release_fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE, lat);
    if (rel_expect_err) $fatal(1, "write error was not reported");
    fill_lines(2, 104, 0);
    release_fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE, lat);
    fill_lines(2, 108, 0);
    err_next_fence = 1'b1;
    rel_expect_err = 1'b1;
    release_fence(SPW_FENCE_RELEASE, SPW_SCOPE_SYSTEM, lat);
    $display("errors: write and fence errors reported by the next release");
  endtask

  // writes behind older unsent loads
  task automatic test_write_hold();
    int lat;
    int writes_before;
    acq_q.push_back(SPW_SCOPE_CLUSTER);
    while (acq_q.size() != 0 || acq_valid) @(posedge clk);
    wait_cycles(2);
    mshr_unsent_ep = SPW_EPOCHS'(1) << 3'(fence_e - 3'd1);
    fill_lines(6, 120, 0);
    writes_before  = writes_seen;
    store_wait_pct = 100;
    wait_cycles(60);
    store_wait_pct = 0;
    if (writes_seen != writes_before) $fatal(1, "WRITEs sent while an older load was unsent");
    mshr_unsent_ep = SPW_EPOCHS'(1) << fence_e;
    wait_cycles(30);
    if (writes_seen == writes_before) $fatal(1, "WRITEs held by a load of their own epoch");
    mshr_unsent_ep = '0;
    release_fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE, lat);
    $display("hold: WRITEs of epoch %0d waited for an unsent load of epoch %0d", fence_e,
             3'(fence_e - 3'd1));
  endtask

  // a failed write in the middle of a burst
  task automatic test_err_addr();
    int lat;
    int checked_before;
    checked_before = errors_checked;
    fill_lines(8, 160, 1);
    err_next_write = 1'b1;
    err_write_skip = 5;
    release_fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE, lat);
    if (rel_expect_err || errors_checked != checked_before + 1)
      $fatal(1, "the sixth WRITE's error was not reported");
    $display("err addr: the sixth of 16 outstanding WRITEs failed and was reported by block");
  endtask

  task automatic advance_epoch();
    acq_q.push_back(SPW_SCOPE_DEVICE);
    do @(negedge clk); while (!epoch_adv);
  endtask

  // A held entry sees E come round to its epoch, and then a younger load
  // group of its line turns old as well.
  task automatic test_old_hold();
    int lat;
    int writes_before;
    logic [SPW_EPOCH_W-1:0] capture_epoch;
    logic [SPW_EPOCH_W-1:0] older_epoch;
    logic [SPW_EPOCH_W-1:0] younger_epoch;
    @(negedge clk);
    capture_epoch = fence_e;
    older_epoch = capture_epoch - 3'd1;
    younger_epoch = capture_epoch + 3'd1;
    mshr_unsent_ep = SPW_EPOCHS'(1) << older_epoch;
    fill_lines(6, 180, 0);
    writes_before  = writes_seen;
    store_wait_pct = 100;
    wait_cycles(60);
    store_wait_pct = 0;
    for (int n = 0; n < 9; n++) begin
      advance_epoch();
      if (fence_e == older_epoch) begin
        @(negedge clk);
        mshr_unsent_ep  = '0;
        mshr_old_unsent = SPW_EPOCHS'(1) << older_epoch;
      end
      if (n == 8) begin
        @(negedge clk);
        mshr_old_unsent = mshr_old_unsent | (SPW_EPOCHS'(1) << younger_epoch);
      end
    end
    wait_cycles(40);
    if (writes_seen != writes_before)
      $fatal(1, "old WRITEs sent while an older old load was unsent");
    @(negedge clk);
    mshr_old_unsent = SPW_EPOCHS'(1) << younger_epoch;
    wait_cycles(40);
    if (writes_seen == writes_before) $fatal(1, "old WRITEs held by a younger old load");
    @(negedge clk);
    mshr_old_unsent = '0;
    release_fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE, lat);
    $display("old hold: WRITEs of epoch %0d waited for old epoch %0d only, not old epoch %0d",
             capture_epoch, older_epoch, younger_epoch);
  endtask

  // acquires against the floor
  task automatic test_acquire();
    longint start;
    acq_wait_max = 0;
    for (int n = 0; n < 10; n++) acq_q.push_back(SPW_SCOPE_DEVICE);
    start = cyc;
    while (acq_q.size() != 0 || acq_valid) begin
      if (cyc - start > 4000) $fatal(1, "acquires stuck");
      @(posedge clk);
    end
    $display("acquire: 10 device acquires, E=%0d F=%0d, longest wait %0d cycles", fence_e, fence_f,
             acq_wait_max);
    if (acq_wait_max > 260) $fatal(1, "acquire waited %0d cycles for the sweep", acq_wait_max);
  endtask

  // carve-out with dirty lines
  task automatic test_carve(input int ways_to, input logic [SPW_WAYS-1:0] expect_ways);
    int walks_before;
    int ways_from;
    fill_lines(12, 140, 0);
    ways_from = int'(cfg_ways);
    walks_before = carve_walks;
    carve_pulses = 0;
    carve_ways = SPW_WAY_W'(ways_to);
    carve_req = 1'b1;
    @(posedge clk);
    carve_req = 1'b0;
    while (carve_pulses == 0) begin
      if (walk_valid && walk_ways != expect_ways) $fatal(1, "walk names ways %b", walk_ways);
      @(posedge clk);
    end
    @(posedge clk);
    if (carve_walks - walks_before != (expect_ways == '0 ? 0 : SPW_SETS))
      $fatal(1, "walk issued %0d ops", carve_walks - walks_before);
    if (expect_ways != '0) begin
      if (wb_count != 0 || !wb_empty) $fatal(1, "carve-out left dirty lines");
      foreach (stored[a])
      if (!l2_mem.exists(a) || l2_mem[a] !== stored[a]) $fatal(1, "carve-out lost byte %010h", a);
    end
    cfg_ways = SPW_WAY_W'(ways_to);
    $display("carve: %0d to %0d ways, %0d walk ops naming ways %b", ways_from, ways_to,
             carve_walks - walks_before, expect_ways);
  endtask

  // random traffic
  task automatic test_random(input int rounds);
    int lat;
    for (int r = 0; r < rounds; r++) begin
      claim_stall_pct = 20;
      wr_ready_pct = 60;
      fl_ready_pct = 50;
      store_wait_pct = 10;
      for (int n = 0; n < 40; n++) begin
        store_q.push_back(make_store($urandom_range(0, 15), $urandom_range(0, 7), 0));
        if ($urandom_range(0, 9) == 0) begin
          int s;
          int w;
          s = $urandom_range(0, 15);
          w = $urandom_range(0, 3);
          if (fr_valid[s][w]) begin
            fork
              begin
                automatic int ps = s;
                automatic int pw = w;
                fr_pend[ps][pw] = 1'b1;
                wait_cycles($urandom_range(10, 80));
                fr_pend[ps][pw] = 1'b0;
              end
            join_none
          end
        end
        if ($urandom_range(0, 15) == 0) acq_q.push_back(SPW_SCOPE_W'($urandom_range(0, 3)));
        wait_cycles($urandom_range(0, 3));
      end
      while (acq_q.size() != 0 || acq_valid) @(posedge clk);
      release_fence(SPW_FENCE_W'($urandom_range(1, 2)), SPW_SCOPE_W'($urandom_range(0, 3)), lat);
    end
    wait_cycles(100);
    release_fence(SPW_FENCE_RELEASE, SPW_SCOPE_DEVICE, lat);
    $display("random: %0d rounds, %0d releases, %0d WRITEs", rounds, releases_done, writes_seen);
  endtask

  initial begin
    int lat;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    cyc = 0;
    claim_stall_pct = 0;
    wr_ready_pct = 100;
    fl_ready_pct = 100;
    store_wait_pct = 0;
    err_next_write = 1'b0;
    err_write_skip = 0;
    errors_checked = 0;
    err_next_fence = 1'b0;
    rel_expect_err = 1'b0;
    releases_done = 0;
    sweeps_done = 0;
    writes_seen = 0;
    carve_walks = 0;
    carve_req = 1'b0;
    carve_ways = 3'd4;
    cfg_ways = 3'd4;
    bk_wq_empty = 1'b1;
    mshr_parked_store = 1'b0;
    mshr_unsent_ep = '0;
    mshr_old_unsent = '0;
    mshr_idle = 1'b1;
    fe_idle = 1'b1;
    reset_unit();

    test_redirty();
    test_pending_tail();
    test_bound(64);
    test_bound(32);
    test_bound(8);
    test_errors();
    test_write_hold();
    test_err_addr();
    test_old_hold();
    test_acquire();
    release_fence(SPW_FENCE_ACQ_REL, SPW_SCOPE_SYSTEM, lat);
    wait_cycles(4);
    if (fence_read_hold) $fatal(1, "FENCE acquire was not sent");
    $display("acq-rel: system scope completed in %0d cycles, E=%0d", lat, fence_e);
    test_random(30);
    test_carve(6, 6'b110000);
    test_carve(6, 6'b000000);
    test_carve(2, 6'b111100);
    test_carve(4, 6'b001100);

    // reset under traffic, then traffic again
    for (int n = 0; n < 20; n++) store_q.push_back(make_store(n, 3, 0));
    wait_cycles(12);
    store_q.delete();
    reset_unit();
    cfg_ways = 3'd4;
    test_random(5);

    $display("sweeps: %0d completed", sweeps_done);
    if (sweeps_done == 0) $fatal(1, "no sweep completed");
    $display("PASS");
    $finish;
  end

endmodule
