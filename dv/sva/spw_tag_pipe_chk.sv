// ports are bound by name, and some buses are checked only in part
/* verilator lint_off UNUSEDSIGNAL */
// the reset is also the disable condition of every property
/* verilator lint_off SYNCASYNCNET */
module spw_tag_pipe_chk #(
    parameter TRAINING = 1
) (
    input logic clk,
    input logic rst_n,
    input logic fe_d_new,
    input logic fe_valid,
    input logic [3:0] fe_kind,
    input logic [32:0] fe_line,
    input logic [15:0] fe_c_wr_banks,
    input logic [15:0] fe_s_rd_banks,
    input logic [15:0] fe_s_wr_banks,
    input logic [31:0] fe_c_lanes,
    input logic [31:0] fe_s_lanes,
    input logic [31:0] fe_e_lanes,
    input logic [1:0] fe_acq_scope,
    input logic fe_tried,
    input logic fe_grant,
    input logic fe_try,
    input logic t_try,
    input logic t_try_return,
    input logic mshr_freeing,
    input logic tag_we,
    input logic [5:0] plru_touch,
    input logic [31:0] t_c_lanes,
    input logic mshr_cr_avail,
    input logic park_cr_avail,
    input logic pay_cr_avail,
    input logic fifo_cr_avail,
    input logic wbb_cr_avail,
    input logic d_mshr_take,
    input logic d_park_take,
    input logic d_pay_take,
    input logic d_fifo_take,
    input logic d_wbb_take,
    input logic t_mshr_give,
    input logic t_park_give,
    input logic t_pay_give,
    input logic t_fifo_give,
    input logic t_wbb_give,
    input logic [5:0] mshr_way_pend,
    input logic [29:0] mshr_way_idx,
    input logic [5:0] mshr_way_sent,
    input logic [5:0] mshr_way_filled,
    input logic [31:0] mshr_wb_flag,
    input logic [4:0] t_mshr,
    input logic t_claim_keep,
    input logic [4:0] t_claim_mshr,
    input logic t_alloc_valid,
    input logic t_park_valid,
    input logic t_park_on_set,
    input logic t_park_primary,
    input logic t_park_store,
    input logic [2:0] t_park_hold,
    input logic t_done_valid,
    input logic mshr_op_valid,
    input logic [3:0] mshr_op_kind,
    input logic mshr_op_replay,
    input logic mshr_op_setpark,
    input logic [32:0] mshr_op_line,
    input logic [127:0] mshr_op_wbe,
    input logic [2:0] mshr_op_hold,
    input logic mshr_op_grant,
    input logic wb_op_valid,
    input logic [7:0] wb_op_set,
    input logic wb_op_grant,
    input logic t_wb_enq_valid,
    input logic t_wb_cap_valid,
    input logic [1:0] t_wb_cap_kind,
    input logic [7:0] t_wb_cap_set,
    input logic [24:0] t_wb_cap_tag,
    input logic [127:0] t_wb_cap_mask,
    input logic [1023:0] b_wb_cap_data,
    input logic [32:0] t_line,
    input logic [7:0] t_set,
    input logic [1023:0] t_park_wdata,
    input logic [127:0] t_park_wbe,
    input logic [2:0] t_wb_cap_epoch,
    input logic t_wb_cap_old,
    input logic [2:0] t_epoch,
    input logic t_old,
    input logic mshr_set_parked,
    input logic t_wb_nack_valid,
    input logic fence_acq_ok,
    input logic d_acquire,
    input logic fence_op_valid,
    input logic fence_op_acq,
    input logic fence_op_grant,
    input logic swp_valid,
    input logic swp_urgent,
    input logic swp_grant,
    input logic walk_valid,
    input logic walk_grant,
    input logic [15:0] t_bk_rd,
    input logic [15:0] t_bk_wr,
    input logic [15:0] bk_wq_avail,
    input logic [15:0] d_wq_take,
    input logic [15:0] t_wq_give,
    input logic [15:0] bk_hold,
    input logic t_cache,
    input logic [15:0] t_s_rd,
    input logic b_xb_valid,
    input logic [31:0] b_xb_lanes,
    input logic [31:0] b_xb_err,
    input logic b_xb_fence,
    input logic pipe_idle,
    input logic pipe_rel_idle,
    input logic t_valid,
    input logic t_tags,
    input logic t_replay,
    input logic t_fe,
    input logic t_err,
    input logic [3:0] t_kind,
    input logic [5:0] carved,
    input logic [5:0] f_pend,
    input logic [5:0] match,
    input logic [5:0] victim,
    input logic [5:0] sel_oh,
    input logic [5:0] t_way_oh,
    input logic [767:0] dirty,
    input logic [5:0] dirty_we,
    input logic [127:0] dirty_next,
    input logic all_hit,
    input logic alloc_frame,
    input logic t_res_mshr,
    input logic t_res_park,
    input logic t_res_pay,
    input logic t_res_fifo,
    input logic t_res_wbb,
    input logic [15:0] t_res_wq,
    input logic amo_op_valid,
    input logic amo_op_grant,
    input logic [3:0] amo_op_kind,
    input logic [5:0] amo_op_sel,
    input logic t_amo_ok,
    input logic [15:0] t_amo_banks

);

  localparam logic [3:0] PK_AMO = 4'd8;
  localparam logic [3:0] PK_LOAD = 4'd1;
  localparam logic [3:0] PK_STORE = 4'd2;
  localparam logic [3:0] PK_FILL = 4'd3;
  localparam logic [3:0] PK_CLAIM = 4'd4;
  localparam logic [3:0] PK_SWEEP = 4'd6;
  localparam logic [3:0] PK_INVAL = 4'd7;
  localparam logic [3:0] PK_SPAD = 4'd11;
  localparam logic [3:0] PK_ACQUIRE = 4'd12;
  localparam int HOLD_FIFO = 0;
  localparam int HOLD_MSHR = 1;
  localparam int HOLD_WBB = 2;
  localparam logic [1:0] CAP_CLAIM = 2'd0;
  localparam logic [1:0] CAP_EVICT = 2'd1;
  localparam logic [1:0] CAP_WT = 2'd3;

  default clocking cb @(posedge clk);
  endclocking
  // the unit comes up with random state, so nothing is checked before its
  // reset has been seen at a clock edge
  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  default disable iff (!rst_n || !armed);

  function automatic logic [15:0] half_of(input logic parity);
    return parity ? 16'hff00 : 16'h00ff;
  endfunction

  // eligibility, rebuilt from the ports
  logic fe_load;
  logic fe_store;
  logic fe_cache;
  logic fe_ok;
  logic m_fill;
  logic m_load;
  logic m_store;
  logic [7:0] m_store_words;
  logic [15:0] m_pushes;
  logic [15:0] m_reads;
  logic m_ok;
  logic w_ok;
  logic f_ok;
  logic wb_credits;

  assign wb_credits = TRAINING != 0;
  assign fe_load = fe_kind == PK_LOAD;
  assign fe_store = fe_kind == PK_STORE;
  assign fe_cache = fe_load || fe_store;
  // banks withheld behind an atomic result still in the alu
  logic [15:0] amo_hold_1;
  logic [15:0] amo_hold_2;
  logic [15:0] amo_hold_3;
  logic [15:0] amo_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_hold_1 <= 16'h0;
      amo_hold_2 <= 16'h0;
      amo_hold_3 <= 16'h0;
    end else begin
      amo_hold_1 <= (amo_op_grant && amo_op_kind == PK_AMO) ? 16'h1 << amo_op_sel[5:2] : 16'h0;
      amo_hold_2 <= amo_hold_1;
      amo_hold_3 <= amo_hold_2;
    end
  end

  assign amo_hold = amo_hold_1 | amo_hold_2 | amo_hold_3;

  // first request after a wide acquire, tracked from the grants
  logic acq_armed;
  logic acq_req_q;
  logic acq_first_q;
  logic acq_req;
  logic acq_first;

  assign acq_req   = fe_d_new ? acq_armed : acq_req_q;
  assign acq_first = fe_d_new || acq_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_armed   <= 1'b0;
      acq_req_q   <= 1'b0;
      acq_first_q <= 1'b0;
    end else begin
      if ((fe_grant && fe_kind == PK_ACQUIRE) || (fence_op_grant && fence_op_acq))
        acq_armed <= 1'b1;
      else if (fe_d_new) acq_armed <= 1'b0;
      acq_req_q   <= acq_req;
      acq_first_q <= acq_first && !fe_grant;
    end
  end

  // waiting for a freeing MSHR is allowed while the request has shown more
  // lanes than it has spent cycles in D, with the lanes of a bundle loaded
  // at the edge counted as one in its first cycle
  logic [31:0] shown_q;
  logic [31:0] shown;
  int cycles_q;
  int cycles_in_d;
  logic slack_q;
  logic fe_slack;

  assign shown = (fe_d_new ? 32'h0 : shown_q) | fe_c_lanes | fe_s_lanes | fe_e_lanes;
  assign cycles_in_d = fe_d_new ? 0 : cycles_q;
  assign fe_slack = fe_d_new || slack_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_q  <= 32'h0;
      cycles_q <= 0;
      slack_q  <= 1'b0;
    end else begin
      shown_q  <= shown;
      cycles_q <= cycles_in_d < 32 ? cycles_in_d + 1 : 32;
      slack_q  <= $countones(shown) > (fe_grant ? cycles_in_d : cycles_in_d + 1);
    end
  end

  // the one-bank bound: a wait leaves every lane not yet shown a cycle of its own
  a_slack_exact :
  assert property (fe_valid && fe_load && !fe_tried && fe_slack |-> $countones(shown) > cycles_in_d);

  // a full queue holds back only reads of banks that the op in T may read
  logic [15:0] t_reads;
  logic [15:0] held;

  assign t_reads = (t_cache ? half_of(t_line[0]) : 16'h0) | t_s_rd;
  assign held = bk_hold & t_reads;

  logic fe_credits;
  logic fe_try_ok;

  assign fe_credits = (!fe_load || mshr_cr_avail) && (!fe_cache || park_cr_avail)
      && (!(wb_credits ? fe_cache : fe_store) || wbb_cr_avail);
  assign fe_try_ok = fe_load && !fe_tried && (acq_req || !mshr_freeing || !fe_slack);
  assign fe_ok = fe_valid
      && ((((fe_cache ? half_of(fe_line[0]) : 16'h0) | fe_s_rd_banks
            | (fe_store ? fe_c_wr_banks : 16'h0) | fe_s_wr_banks) & amo_hold) == 16'h0)
      && !(fe_kind == PK_ACQUIRE && fe_acq_scope != 2'd0 && !fence_acq_ok)
      && (fe_credits || fe_try_ok)
      && (!fe_store || pay_cr_avail) && (!(fe_store && wb_credits) || fifo_cr_avail)
      && ((((fe_store ? fe_c_wr_banks : 16'h0) | fe_s_wr_banks) & ~bk_wq_avail) == 16'h0)
      && ((((fe_cache ? half_of(
      fe_line[0]
  ) : 16'h0) | fe_s_rd_banks) & held) == 16'h0);

  always_comb begin
    for (int word = 0; word < 8; word++) begin
      m_store_words[word] = |mshr_op_wbe[word*16+:16];
    end
  end

  assign m_fill = mshr_op_kind == PK_FILL;
  assign m_load = mshr_op_kind == PK_LOAD;
  assign m_store = mshr_op_kind == PK_STORE;
  assign m_pushes = half_of(
      mshr_op_line[0]
  ) & {2{m_fill ? 8'hff : (m_store ? m_store_words : 8'h00)}};
  assign m_reads = (m_fill || m_load || (m_store && mshr_op_setpark)) ? half_of(
      mshr_op_line[0]
  ) : 16'h0;
  assign m_ok = mshr_op_valid && (((m_reads | m_pushes) & amo_hold) == 16'h0)
      && (!(mshr_op_setpark && m_load && !mshr_op_hold[HOLD_MSHR]) || mshr_cr_avail)
      && (!(m_store && !mshr_op_hold[HOLD_FIFO] && wb_credits) || fifo_cr_avail)
      && (!((wb_credits ? mshr_op_setpark : m_store) && !mshr_op_hold[HOLD_WBB]) || wbb_cr_avail)
      && ((m_pushes & ~bk_wq_avail) == 16'h0) && ((m_reads & held) == 16'h0);
  assign w_ok = wb_op_valid && ((half_of(wb_op_set[0]) & (held | amo_hold)) == 16'h0);
  assign f_ok = fence_op_valid && (!fence_op_acq || fence_acq_ok);

  // early marks, tracked independently of the arbiter
  logic [2:0] early_q;
  logic [2:0] src_valid;
  logic [2:0] src_grant;
  logic [2:0] early;

  assign src_valid = {fence_op_valid, wb_op_valid, mshr_op_valid};
  assign src_grant = {fence_op_grant, wb_op_grant, mshr_op_grant};
  assign early = fe_d_new ? src_valid : early_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_q <= 3'b000;
    end else begin
      early_q <= src_valid & early & ~src_grant;
    end
  end

  logic early_waits;
  logic any_waits;

  assign early_waits = (m_ok && early[0]) || (w_ok && early[1]) || (f_ok && early[2]);
  assign any_waits   = m_ok || w_ok || f_ok;

  // one grant, only to a valid op
  a_one_grant :
  assert property ($onehot0(
      {fe_grant, mshr_op_grant, wb_op_grant, fence_op_grant, swp_grant, walk_grant, amo_op_grant}
  ));
  a_grant_valid :
  assert property ((!fe_grant || fe_valid) && (!mshr_op_grant || mshr_op_valid)
                   && (!wb_op_grant || wb_op_valid) && (!fence_op_grant || fence_op_valid)
                   && (!swp_grant || swp_valid) && (!walk_grant || walk_valid));

  // slot order
  a_urgent_sweep_first :
  assert property (swp_valid && swp_urgent |-> swp_grant);
  logic fe_first_slot;

  assign fe_first_slot = fe_kind == PK_ACQUIRE || (acq_req && acq_first);

  a_fe_after_early :
  assert property (fe_grant && !fe_first_slot |-> !early_waits);
  // An early op passed by an ACQUIRE bundle or the first bundle after it is
  // served before the next ACQUIRE. The front end keeps the next fence out of
  // D until D has been empty for a cycle, so this checks the port rule too.
  // Atomic ops are not modelled here, and an urgent sweep may take that cycle.
  logic passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= 1'b0;
    end else begin
      passed_q <= early_waits && !amo_op_grant
          && !((mshr_op_grant && early[0]) || (wb_op_grant && early[1])
               || (fence_op_grant && early[2]) || (swp_grant && swp_urgent))
          && (passed_q || (fe_grant && fe_first_slot));
    end
  end

  a_acquired_first :
  assert property (fe_ok && fe_first_slot && !(swp_valid && swp_urgent) |-> fe_grant);
  a_acquire_fair :
  assert property (fe_grant && fe_kind == PK_ACQUIRE |-> !(passed_q && early_waits));
  a_late_after_fe :
  assert property ((mshr_op_grant && !early[0]) || (wb_op_grant && !early[1])
                   || (fence_op_grant && !early[2]) |-> !fe_ok && !early_waits);
  a_background_last :
  assert property ((swp_grant && !swp_urgent) || walk_grant |-> !fe_ok && !any_waits);
  a_work_conserving :
  assert property (fe_ok || any_waits || swp_valid || walk_valid
                   |-> fe_grant || mshr_op_grant || wb_op_grant || fence_op_grant || swp_grant
                       || walk_grant || amo_op_grant);
  a_grant_eligible :
  assert property ((!fe_grant || fe_ok) && (!mshr_op_grant || m_ok) && (!wb_op_grant || w_ok)
                   && (!fence_op_grant || f_ok));

  // load try
  logic [15:0] t_half;
  logic return_q;
  logic [31:0] return_lanes_q;

  assign t_half = half_of(t_line[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_q <= 1'b0;
      return_lanes_q <= 32'h0;
    end else begin
      return_q <= t_try_return;
      return_lanes_q <= t_c_lanes;
    end
  end

  a_try_short :
  assert property (!fe_try || (fe_grant && fe_kind == PK_LOAD && !fe_credits && fe_try_ok));
  a_try_takes_offered :
  assert property (!fe_try || (d_mshr_take == mshr_cr_avail && d_park_take == park_cr_avail
                               && d_wbb_take == (wb_credits && wbb_cr_avail)));
  a_return_is_try :
  assert property (!t_try_return || (t_valid && t_try && t_fe && t_kind == PK_LOAD && !t_replay));
  a_return_no_state :
  assert property (!t_try_return || (!tag_we && dirty_we == 6'h0 && plru_touch == 6'h0
                                     && !t_alloc_valid && !t_park_valid && !t_done_valid
                                     && !t_wb_enq_valid && !t_wb_cap_valid && !t_wb_nack_valid
                                     && t_bk_wr == 16'h0 && (t_bk_rd & t_half) == 16'h0));
  a_return_gives :
  assert property (!t_try_return || (t_mshr_give == t_res_mshr && t_park_give == t_res_park
                                     && t_wbb_give == t_res_wbb));
  a_return_unanswered :
  assert property (!return_q || (b_xb_lanes & return_lanes_q) == 32'h0);

  // acquire needs the epoch to advance
  a_acquire_ok :
  assert property (d_acquire |-> fe_acq_scope == 2'd0 || fence_acq_ok);
  a_acq_rel_ok :
  assert property (fence_op_grant && fence_op_acq |-> fence_acq_ok);

  // credits taken only when offered
  a_take_avail :
  assert property ((!d_mshr_take || mshr_cr_avail) && (!d_park_take || park_cr_avail)
                   && (!d_pay_take || pay_cr_avail) && (!d_fifo_take || fifo_cr_avail)
                   && (!d_wbb_take || wbb_cr_avail) && ((d_wq_take & ~bk_wq_avail) == 16'h0));
  a_take_granted :
  assert property (d_mshr_take || d_park_take || d_pay_take || d_fifo_take || d_wbb_take
                   || (|d_wq_take) |-> fe_grant || mshr_op_grant || amo_op_grant);

  // each reservation is used, kept by a park, or returned, exactly once
  a_mshr_credit :
  assert property (t_res_mshr == (t_mshr_give + t_alloc_valid
                                  + (t_park_valid && t_park_hold[HOLD_MSHR]) == 1));
  a_mshr_single :
  assert property (t_mshr_give + t_alloc_valid + (t_park_valid && t_park_hold[HOLD_MSHR]) <= 1);
  // a set-park replay reuses its own park entry and payload slot
  logic setpark_t;

  assign setpark_t = t_valid && !t_fe && !t_replay && (t_kind == PK_LOAD || t_kind == PK_STORE);

  a_park_credit :
  assert property (t_res_park == (t_park_give ^ (t_park_valid && !setpark_t)));
  a_park_single :
  assert property (!(t_park_give && t_park_valid));
  a_pay_credit :
  assert property (t_res_pay == (t_pay_give ^ (t_park_valid && t_park_store && !setpark_t)));
  a_setpark_no_take :
  assert property (setpark_t |-> !t_res_park && !t_res_pay);
  a_fifo_credit :
  assert property (t_res_fifo == (t_fifo_give + t_wb_enq_valid
                                  + (t_park_valid && t_park_hold[HOLD_FIFO]) == 1));
  a_fifo_single :
  assert property (t_fifo_give + t_wb_enq_valid + (t_park_valid && t_park_hold[HOLD_FIFO]) <= 1);
  a_wbb_credit :
  assert property (t_res_wbb == (t_wbb_give + (t_wb_cap_valid && t_wb_cap_kind != CAP_CLAIM)
                                 + (t_park_valid && t_park_hold[HOLD_WBB]) == 1));
  a_wq_credit :
  assert property ((t_bk_wr & ~t_res_wq) == 16'h0 &&t_wq_give == (t_res_wq & ~t_bk_wr & ~(t_amo_ok ? t_amo_banks : 16'h0)));
  a_primary_alloc :
  assert property (t_park_primary == (t_alloc_valid && t_kind != PK_AMO));
  a_alloc_parks :
  assert property (t_alloc_valid && t_kind != PK_AMO |-> t_park_valid && !t_park_on_set);
  a_amo_alloc_alone :
  assert property (t_alloc_valid && t_kind == PK_AMO |-> !t_park_valid);

  // a held bank is read only behind a cycle without a read of it
  a_hold_read :
  assert property ((t_bk_rd & $past(bk_hold) & $past(t_bk_rd)) == 16'h0);
  a_reads_in_mask :
  assert property ((t_bk_rd & ~t_reads) == 16'h0);

  // tag state
  a_set_copy :
  assert property (t_valid |-> t_set == t_line[7:0]);
  a_one_match :
  assert property (t_valid && t_tags |-> $onehot0(match));
  a_pend_agrees :
  assert property (t_valid && t_tags |-> (f_pend & carved) == (mshr_way_pend & carved));
  a_victim_free :
  assert property (alloc_frame |-> (victim & f_pend) == 6'h0);
  a_frame_kept :
  assert property (t_valid && (t_kind == PK_FILL || t_replay) |-> match == t_way_oh);
  a_replay_hits :
  assert property (t_valid && t_replay && t_kind == PK_LOAD && !t_err |-> all_hit);
  // a pending frame is claimed only once no READ of its line is still to come
  a_claim_pending :
  assert property (t_wb_cap_valid && t_wb_cap_kind == CAP_CLAIM && (sel_oh & f_pend) != 6'h0
                   |-> (sel_oh & (mshr_way_sent | mshr_way_filled)) != 6'h0);
  a_claim_keep :
  assert property (t_claim_keep |-> t_wb_cap_valid && t_wb_cap_kind == CAP_CLAIM
                                    && (sel_oh & f_pend & mshr_way_sent) != 6'h0
                                    && (sel_oh & dirty_we) == 6'h0);
  a_claim_keep_index :
  assert property (t_claim_keep |-> !mshr_wb_flag[t_claim_mshr]);
  a_claim_clears :
  assert property (t_wb_cap_valid && t_wb_cap_kind == CAP_CLAIM && !t_claim_keep
                   |-> (sel_oh & dirty_we) == sel_oh && dirty_next == 128'h0);
  a_claim_set_parked :
  assert property (t_wb_cap_valid && t_wb_cap_kind == CAP_CLAIM |-> !mshr_set_parked);
  a_cap_epoch :
  assert property (t_wb_cap_valid |-> t_wb_cap_epoch == t_epoch && t_wb_cap_old == t_old);
  a_claim_answer :
  assert property (t_valid && t_kind == PK_CLAIM |-> t_wb_cap_valid != t_wb_nack_valid);
  a_done_kind :
  assert property (t_done_valid |-> t_valid && (t_kind == PK_FILL || t_replay));

  // dirty masks
  logic [127:0] sel_mask;

  always_comb begin
    sel_mask = '0;
    for (int way = 0; way < 6; way++) begin
      if (sel_oh[way]) sel_mask |= dirty[way*128+:128];
    end
  end

  // A dirty bit of a pending frame clears only at the fill of a flagged MSHR,
  // or by a claim once that fill has passed T.
  logic fill_t;
  logic fill_flagged;

  assign fill_t = t_valid && t_kind == PK_FILL;
  assign fill_flagged = fill_t && mshr_wb_flag[t_mshr];

  a_flagged_fill_clears :
  assert property (fill_flagged |-> (dirty_we & sel_oh) == sel_oh && dirty_next == 128'h0);

  genvar way;
  generate
    for (way = 0; way < 6; way++) begin : g_way
      logic way_flagged;

      assign way_flagged = mshr_way_pend[way] && mshr_wb_flag[mshr_way_idx[way*5+:5]];

      a_pending_keeps_dirty :
      assert property (t_valid && f_pend[way] && dirty_we[way]
                       && !(fill_flagged && sel_oh[way])
                       && !(t_kind == PK_CLAIM && sel_oh[way] && mshr_way_filled[way])
                       |-> (dirty[way*128+:128] & ~dirty_next) == 128'h0);
      a_flagged_not_dirtied :
      assert property (t_valid && f_pend[way] && way_flagged && dirty_we[way]
                       |-> (dirty_next & ~dirty[way*128+:128]) == 128'h0);
    end
  endgenerate

  a_enqueue_on_first_dirty :
  assert property (t_valid && (t_kind == PK_STORE) && (|(dirty_we & sel_oh))
                   && (alloc_frame || sel_mask == 128'h0) && dirty_next != 128'h0
                   |-> t_wb_enq_valid);
  a_enqueue_once :
  assert property (t_wb_enq_valid |-> alloc_frame || sel_mask == 128'h0);
  a_capture_mask :
  assert property (wb_credits && t_wb_cap_valid |-> t_wb_cap_mask == sel_mask);

  // write-through captures
  logic store_t;

  assign store_t = t_valid && t_kind == PK_STORE;

  a_wt_capture :
  assert property (!wb_credits && store_t && !t_park_valid && t_park_wbe != 128'h0
                   |-> t_wb_cap_valid);
  a_wt_capture_store :
  assert property (!wb_credits && t_wb_cap_valid
                   |-> store_t && !t_park_valid && t_wb_cap_kind == CAP_WT
                       && t_wb_cap_mask == t_park_wbe && t_wb_cap_mask != 128'h0
                       && {t_wb_cap_tag, t_wb_cap_set} == t_line);
  a_wt_capture_data :
  assert property (!wb_credits && t_wb_cap_valid |=> b_wb_cap_data == $past(t_park_wdata));
  a_wt_no_alloc :
  assert property (!wb_credits && store_t |-> !alloc_frame);
  a_wt_no_fifo :
  assert property (!wb_credits |-> !t_wb_enq_valid && !t_wb_nack_valid && !wb_op_grant);
  a_wt_store_keeps :
  assert property (!wb_credits && t_park_valid && t_park_store |-> t_park_hold[HOLD_WBB]);
  a_wt_load_none :
  assert property (!wb_credits && fe_grant && fe_load |-> !d_wbb_take);

  // response beat
  a_err_in_lanes :
  assert property ((b_xb_err & ~b_xb_lanes) == 32'h0);
  a_fence_empty :
  assert property (b_xb_fence |-> b_xb_valid && b_xb_lanes == 32'h0);
  a_beat_valid :
  assert property (b_xb_valid |-> b_xb_fence || b_xb_lanes != 32'h0
                   || $past(t_fe && t_kind == PK_SPAD));
  a_beat_empty :
  assert property (t_valid && t_fe && t_kind == PK_SPAD |=> b_xb_valid && !b_xb_fence);
  a_idle :
  assert property (pipe_idle |-> !fe_grant && !mshr_op_grant && !wb_op_grant);

  // release idle
  logic d_rel_free;
  logic t_rel_free;

  assign d_rel_free = mshr_op_grant && !mshr_op_setpark
      && (mshr_op_kind == PK_FILL || (mshr_op_replay && mshr_op_kind == PK_LOAD));
  assign t_rel_free = !t_valid || t_kind == PK_FILL || t_kind == PK_SWEEP || t_kind == PK_INVAL
      || (t_replay && t_kind == PK_LOAD);

  a_rel_idle_wider :
  assert property (pipe_idle |-> pipe_rel_idle);
  a_rel_idle_d :
  assert property (pipe_rel_idle |-> !fe_grant && !wb_op_grant && !fence_op_grant
                   && !amo_op_grant && (!mshr_op_grant || d_rel_free));
  a_rel_idle_t :
  assert property (pipe_rel_idle |-> t_rel_free);
  a_rel_idle_b :
  assert property (pipe_rel_idle |-> $past(t_rel_free));
  a_rel_idle_effects :
  assert property (pipe_rel_idle |-> !t_alloc_valid && !t_park_valid && !t_wb_enq_valid
                   && !t_wb_cap_valid && (dirty_we == 6'h0 || dirty_next == 128'h0));

  c_claim_keep :
  cover property (t_claim_keep);
  c_claim_after_fill :
  cover property (t_wb_cap_valid && t_wb_cap_kind == CAP_CLAIM
                  && (sel_oh & f_pend & mshr_way_filled) != 6'h0);
  c_claim_refused_unsent :
  cover property (t_wb_nack_valid && (sel_oh & f_pend & mshr_way_pend) != 6'h0
                  && (sel_oh & (mshr_way_sent | mshr_way_filled)) == 6'h0);

endmodule
