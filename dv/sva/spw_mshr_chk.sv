module spw_mshr_chk #(
    parameter MSHRS = 32,
    parameter PARK = 64,
    parameter PAYLOADS = 4,
    parameter WB_PEND = 8,
    parameter MSHR_W = $clog2(MSHRS),
    parameter PARK_W = $clog2(PARK),
    parameter PAYLOAD_W = $clog2(PAYLOADS)
) (
    input logic clk,
    input logic rst_n,

    input logic mshr_cr_avail,
    input logic park_cr_avail,
    input logic pay_cr_avail,
    input logic d_mshr_take,
    input logic d_park_take,
    input logic d_pay_take,
    input logic t_mshr_give,
    input logic t_park_give,
    input logic t_pay_give,

    input logic [MSHR_W-1:0] mshr_alloc_idx,
    input logic t_alloc_valid,
    input logic [32:0] t_alloc_line,
    input logic [2:0] t_alloc_way,
    input logic t_park_valid,
    input logic t_park_on_set,
    input logic t_park_primary,
    input logic [MSHR_W-1:0] t_park_mshr,

    input logic t_done_valid,
    input logic [MSHR_W-1:0] t_done_mshr,
    input logic t_done_fill,

    input logic [7:0] t_set,
    input logic [5:0] mshr_way_pend,
    input logic [6*MSHR_W-1:0] mshr_way_idx,
    input logic [5:0] mshr_way_sent,
    input logic [5:0] mshr_way_filled,
    input logic t_claim_keep,
    input logic [MSHR_W-1:0] t_claim_mshr,
    input logic [MSHRS-1:0] m_wb,
    input logic [MSHRS-1:0] mm_switch,
    input logic grant_fill,
    input logic [MSHR_W-1:0] op_mshr_q,

    input logic mshr_op_valid,
    input logic [3:0] mshr_op_kind,
    input logic mshr_op_replay,
    input logic mshr_op_setpark,
    input logic [MSHR_W-1:0] mshr_op_mshr,
    input logic [32:0] mshr_op_line,
    input logic [2:0] mshr_op_epoch,
    input logic mshr_op_old,
    input logic mshr_op_err,
    input logic [197:0] mshr_op_info,
    input logic mshr_op_grant,

    input logic rd_valid,
    input logic rd_ready,
    input logic [32:0] rd_line,
    input logic [MSHR_W-1:0] rd_mshr,

    input logic l2r_valid,
    input logic l2r_ready,
    input logic [MSHR_W-1:0] l2r_mshr,

    input logic [WB_PEND-1:0] wb_pend_valid,
    input logic [34*WB_PEND-1:0] wb_pend_block,
    input logic fence_read_hold,
    input logic [7:0] amo_unans_ep,
    input logic [7:0] amo_old_unans,

    input logic free_valid,
    input logic [MSHR_W:0] mshr_used_q,
    input logic [MSHR_W:0] mshr_res_q,
    input logic [PARK_W:0] park_used,
    input logic [PARK_W:0] park_res,
    input logic [PAYLOAD_W:0] pay_used,
    input logic [PAYLOAD_W:0] pay_res,
    input logic [2:0] fence_e,
    input logic epoch_adv,
    input logic [MSHRS-1:0] m_valid,
    input logic [MSHRS-1:0] m_old,
    input logic [2:0] m_state[0:MSHRS-1],
    input logic [2:0] m_epoch[0:MSHRS-1],
    input logic [7:0] pool_unans_old,
    input logic [7:0] pool_store_old,
    input logic [7:0] fly_store_old,

    input logic [PARK-1:0] ent_valid,
    input logic [PARK-1:0] ent_store,
    input logic [PARK-1:0] ent_on_set,
    input logic [PARK-1:0] ent_sent,
    input logic [PARK-1:0] ent_old,
    input logic [2:0] ent_epoch[0:PARK-1],
    input logic [MSHR_W-1:0] ent_mshr[0:PARK-1],
    input logic [PAYLOAD_W-1:0] ent_pay[0:PARK-1],
    input logic [PAYLOADS-1:0] pay_valid,
    input logic sp_fly_q,
    input logic [PARK_W-1:0] sp_entry_q,
    input logic [PARK_W-1:0] park_entry
);

  `include "spw_ops.vh"

  // the unit comes up with random state, so nothing is checked before its
  // reset has been seen at a clock edge
  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // shadow of allocated mshrs
  logic [MSHRS-1:0] sh_valid;
  logic [32:0] sh_line[MSHRS];
  logic [2:0] sh_way[MSHRS];
  logic [MSHRS-1:0] rd_out;
  logic beat_half;
  logic [MSHR_W-1:0] beat_mshr;
  logic [1:0] staged;
  logic setpark_in_t;
  int unsigned entries;
  int unsigned list_count[MSHRS];
  int unsigned err_left[MSHRS];
  logic [MSHRS-1:0] fill_failed;

  logic alloc_line_clash;
  logic alloc_frame_clash;
  logic rd_blocked;

  always_comb begin
    alloc_line_clash  = 1'b0;
    alloc_frame_clash = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      if (sh_valid[i] && sh_line[i] == t_alloc_line) alloc_line_clash = 1'b1;
      if (sh_valid[i] && sh_line[i][7:0] == t_alloc_line[7:0] && sh_way[i] == t_alloc_way)
        alloc_frame_clash = 1'b1;
    end
    rd_blocked = 1'b0;
    for (int j = 0; j < WB_PEND; j++) begin
      if (wb_pend_valid[j] && wb_pend_block[j*34+1+:33] == rd_line) rd_blocked = 1'b1;
    end
  end

  wire op_grant = mshr_op_valid && mshr_op_grant;
  wire op_pops = op_grant && !mshr_op_setpark
      && (mshr_op_kind != SPW_PK_FILL || mshr_op_info[SPW_INFO_MASK_LSB+:32] != 32'd0);
  wire stage_upper = l2r_valid && l2r_ready && beat_half;

  // groups parked on an mshr when its failed fill passes T
  wire failed_fill_t = t_done_valid && t_done_fill && fill_failed[t_done_mshr];
  wire err_due = err_left[mshr_op_mshr] != 0 || (failed_fill_t && t_done_mshr == mshr_op_mshr);
  wire load_replay = op_grant && mshr_op_replay && mshr_op_kind == SPW_PK_LOAD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_valid <= '0;
      rd_out <= '0;
      beat_half <= 1'b0;
      beat_mshr <= '0;
      staged <= 2'd0;
      setpark_in_t <= 1'b0;
      entries <= 0;
      fill_failed <= '0;
      for (int i = 0; i < MSHRS; i++) begin
        list_count[i] <= 0;
        err_left[i]   <= 0;
      end
    end else begin
      if (free_valid) sh_valid[t_done_mshr] <= 1'b0;
      if (t_alloc_valid) begin
        sh_valid[mshr_alloc_idx] <= 1'b1;
        sh_line[mshr_alloc_idx]  <= t_alloc_line;
        sh_way[mshr_alloc_idx]   <= t_alloc_way;
      end
      if (rd_valid && rd_ready) rd_out[rd_mshr] <= 1'b1;
      if (stage_upper) rd_out[l2r_mshr] <= 1'b0;
      if (l2r_valid && l2r_ready) begin
        beat_half <= !beat_half;
        beat_mshr <= l2r_mshr;
      end
      staged <= staged + 2'(stage_upper) - 2'(op_grant && mshr_op_kind == SPW_PK_FILL);
      setpark_in_t <= op_grant && mshr_op_setpark;
      entries <= entries + 32'(t_park_valid && !setpark_in_t) - 32'(op_pops)
          - 32'(setpark_in_t && !t_park_valid);
      if (op_grant && mshr_op_kind == SPW_PK_FILL) fill_failed[mshr_op_mshr] <= mshr_op_err;
      for (int i = 0; i < MSHRS; i++) begin
        automatic bit park_here = t_park_valid && !t_park_on_set && t_park_mshr == MSHR_W'(i);
        automatic bit pop_here = op_pops && mshr_op_mshr == MSHR_W'(i);
        list_count[i] <= list_count[i] + 32'(park_here) - 32'(pop_here);
        if (failed_fill_t && t_done_mshr == MSHR_W'(i))
          err_left[i] <= list_count[i] - 32'(pop_here);
        else if (pop_here && err_left[i] != 0) err_left[i] <= err_left[i] - 1;
      end
    end
  end

  // READ accepted and fill passed T, per mshr, since its last READ was sent
  logic [MSHRS-1:0] sh_sent;
  logic [MSHRS-1:0] sh_filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_sent   <= '0;
      sh_filled <= '0;
    end else begin
      if (t_done_valid && t_done_fill) sh_filled[t_done_mshr] <= 1'b1;
      if (rd_valid && rd_ready) begin
        sh_sent[rd_mshr]   <= 1'b1;
        sh_filled[rd_mshr] <= 1'b0;
      end
      if (t_alloc_valid) begin
        sh_sent[mshr_alloc_idx]   <= 1'b0;
        sh_filled[mshr_alloc_idx] <= 1'b0;
      end
    end
  end

  // claim state and the written-back flag
  for (genvar way = 0; way < 6; way++) begin : g_way
    wire [MSHR_W-1:0] idx = mshr_way_idx[way*MSHR_W+:MSHR_W];

    a_way_sent :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        mshr_way_sent[way] |-> mshr_way_pend[way] && sh_valid[idx] && sh_sent[idx]
                               && !sh_filled[idx] && !mshr_way_filled[way]);
    a_way_filled :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        mshr_way_filled[way] |-> mshr_way_pend[way] && sh_valid[idx] && sh_filled[idx]);
  end

  for (genvar m = 0; m < MSHRS; m++) begin : g_flag
    a_flag_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        m_wb[m] |-> sh_valid[m] && sh_sent[m] && !sh_filled[m]);
  end

  a_keep_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      t_claim_keep |-> sh_valid[t_claim_mshr] && sh_sent[t_claim_mshr] && !sh_filled[t_claim_mshr]
                       && !m_wb[t_claim_mshr]);
  a_keep_sets_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      t_claim_keep |=> m_wb[$past(t_claim_mshr)]);
  a_fill_clears_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      t_done_valid && t_done_fill |=> !m_wb[$past(t_done_mshr)]);

  logic [MSHRS-1:0] was_flagged;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      was_flagged <= '0;
    end else begin
      if (t_claim_keep) was_flagged[t_claim_mshr] <= 1'b1;
      if (t_alloc_valid) was_flagged[mshr_alloc_idx] <= 1'b0;
    end
  end

  c_claim_keep :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) t_claim_keep);
  c_flagged_fill :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      t_done_valid && t_done_fill && m_wb[t_done_mshr]);
  c_flagged_fill_error :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      grant_fill && mshr_op_err && m_wb[op_mshr_q]);
  c_reread_after_claim :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) |(mm_switch & was_flagged));

  // allocation
  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) t_alloc_valid |-> !sh_valid[mshr_alloc_idx]);
  a_one_mshr_per_line :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) t_alloc_valid |-> !alloc_line_clash);
  a_one_mshr_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) t_alloc_valid |-> !alloc_frame_clash);
  a_primary_with_alloc :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      t_park_valid && t_park_primary |-> t_alloc_valid && t_park_mshr == mshr_alloc_idx);
  a_park_on_live_mshr :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      t_park_valid && !t_park_on_set && !t_park_primary |-> sh_valid[t_park_mshr]);
  a_done_live :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) t_done_valid |-> sh_valid[t_done_mshr]);

  // credits
  a_mshr_take_avail :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) d_mshr_take |-> mshr_cr_avail);
  a_mshr_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) mshr_used_q + mshr_res_q <= MSHRS);
  a_mshr_res_under :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (MSHR_W+1)'(t_mshr_give) + (MSHR_W+1)'(t_alloc_valid) <= mshr_res_q + (MSHR_W+1)'(d_mshr_take));
  a_mshr_used_count :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) mshr_used_q == $countones(sh_valid));
  a_park_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) park_used + park_res <= PARK);
  a_pay_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) pay_used + pay_res <= PAYLOADS);
  a_park_used_count :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) 32'(park_used) == entries);
  a_park_res_under :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !(park_res == 0 && !d_park_take && t_park_valid && !setpark_in_t));
  a_pay_res_under :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !(pay_res == 0 && !d_pay_take && t_pay_give && !setpark_in_t));

  // read requests
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_line
  ) && $stable(
      rd_mshr
  ));
  a_rd_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rd_valid && rd_ready |-> !rd_out[rd_mshr]);
  a_rd_live :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rd_valid |-> sh_valid[rd_mshr]);
  a_rd_line :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rd_valid |-> sh_line[rd_mshr] == rd_line);
  a_rd_rule2 :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rd_valid && rd_ready |-> !rd_blocked);

  // read data and staging
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      l2r_valid && l2r_ready && !beat_half |-> rd_out[l2r_mshr]);
  a_beat_pair :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      l2r_valid && l2r_ready && beat_half |-> l2r_mshr == beat_mshr);
  a_stage_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) staged <= 2);
  a_stage_full_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) staged == 2 && !beat_half |-> !l2r_ready);
  a_upper_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) beat_half |-> l2r_ready);

  // ops
  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mshr_op_valid && !mshr_op_grant |=> mshr_op_valid && $stable(
      mshr_op_kind
  ) && $stable(
      mshr_op_mshr
  ) && $stable(
      mshr_op_line
  ) && $stable(
      mshr_op_info
  ) && $stable(
      mshr_op_replay
  ) && $stable(
      mshr_op_setpark
  ));
  a_op_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) mshr_op_grant |-> mshr_op_valid);
  a_op_live :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mshr_op_valid && !mshr_op_setpark |-> sh_valid[mshr_op_mshr]);
  a_op_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mshr_op_valid |-> mshr_op_kind inside {SPW_PK_FILL, SPW_PK_LOAD, SPW_PK_STORE});
  a_err_replay_parked_before :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) load_replay && mshr_op_err |-> err_due);
  a_err_replay_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) load_replay && err_due |-> mshr_op_err);
  // E never comes round to an old load group that is still unanswered. Groups
  // reached by this step are marked at the next edge, so any old mark seen
  // here is from an earlier pass.
  localparam [2:0] ST_RD_SENT = 3'd2;
  logic old_reached;

  always_comb begin
    old_reached = pool_unans_old[fence_e];
    for (int i = 0; i < MSHRS; i++) begin
      if (m_valid[i] && m_old[i] && m_state[i] <= ST_RD_SENT && m_epoch[i] == fence_e) begin
        old_reached = 1'b1;
      end
    end
  end

  a_epoch_not_old :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) epoch_adv |-> !old_reached);
  a_epoch_not_old_store :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      epoch_adv |-> !pool_store_old[fence_e] && !fly_store_old[fence_e]);
  // rule 3 for far atomics, with marks due at this edge already applied
  logic rd_old;
  logic rd_amo_held;
  logic [2:0] rd_age;

  always_comb begin
    rd_old = m_old[rd_mshr] || (epoch_adv && m_epoch[rd_mshr] == fence_e);
    rd_age = fence_e - m_epoch[rd_mshr];
    rd_amo_held = !rd_old && amo_old_unans != 8'd0;
    for (int epoch = 0; epoch < 8; epoch++) begin
      if (3'(fence_e - 3'(epoch)) > rd_age) begin
        if (rd_old ? amo_old_unans[epoch] : amo_unans_ep[epoch]) rd_amo_held = 1'b1;
      end
    end
  end

  a_rd_rule3_amo :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rd_valid && rd_ready |-> !rd_amo_held);
  // an op or a re-request in the epoch_adv cycle that holds the epoch E came
  // round to is old
  a_op_old_adv :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mshr_op_valid && epoch_adv && mshr_op_epoch == fence_e |-> mshr_op_old);

  logic [MSHRS-1:0] adv_switch_q;
  logic [2:0] adv_epoch_q;
  logic switch_missed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adv_switch_q <= '0;
      adv_epoch_q  <= '0;
    end else begin
      adv_switch_q <= epoch_adv ? mm_switch : '0;
      adv_epoch_q  <= fence_e;
    end
  end

  always_comb begin
    switch_missed = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      if (adv_switch_q[i] && m_epoch[i] == adv_epoch_q && !m_old[i]) switch_missed = 1'b1;
    end
  end

  a_switch_old_adv :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !switch_missed);
  a_fill_not_replay :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mshr_op_valid && mshr_op_kind == SPW_PK_FILL |-> !mshr_op_replay && !mshr_op_setpark);


  // properties proved by make formal
  logic [MSHR_W+1:0] mshr_held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mshr_held <= '0;
    else mshr_held <= mshr_held + d_mshr_take - t_mshr_give - t_alloc_valid;
  end

  a_formal_mshr_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      {1'b0, mshr_res_q} == mshr_held);
  a_formal_pop_once :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      op_pops && !mshr_op_setpark |-> list_count[mshr_op_mshr] != 0);
  a_formal_free_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      free_valid |-> list_count[t_done_mshr] == 0);

  // claims of pending frames and the written-back flag
  logic [MSHRS-1:0] rd_done;
  logic [MSHRS-1:0] fill_done;
  logic [MSHRS-1:0] kept;
  logic [MSHRS-1:0] unsent_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done <= '0;
      fill_done <= '0;
      kept <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        automatic bit alloc_here = t_alloc_valid && mshr_alloc_idx == MSHR_W'(m);
        automatic bit fill_here = t_done_valid && t_done_fill && t_done_mshr == MSHR_W'(m);
        if (alloc_here || mm_switch[m]) begin
          rd_done[m]   <= 1'b0;
          fill_done[m] <= 1'b0;
        end else begin
          if (rd_valid && rd_ready && rd_mshr == MSHR_W'(m)) rd_done[m] <= 1'b1;
          if (fill_here) fill_done[m] <= 1'b1;
        end
        if (alloc_here || fill_here) kept[m] <= 1'b0;
        else if (t_claim_keep && t_claim_mshr == MSHR_W'(m)) kept[m] <= 1'b1;
      end
    end
  end

  always_comb begin
    unsent_on = '0;
    for (int e = 0; e < PARK; e++) begin
      if (ent_valid[e] && !ent_on_set[e] && !ent_store[e] && !ent_sent[e]) unsent_on[ent_mshr[e]] = 1'b1;
    end
  end

  for (genvar way = 0; way < 6; way++) begin : g_claim
    wire [MSHR_W-1:0] idx = mshr_way_idx[way*MSHR_W+:MSHR_W];

    a_formal_claim_refused :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        mshr_way_sent[way] || mshr_way_filled[way] |-> mshr_way_pend[way] && sh_valid[idx]
                                                      && rd_done[idx] && !unsent_on[idx]);
    a_formal_claim_sent :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        mshr_way_sent[way] |-> !fill_done[idx] && !mshr_way_filled[way]);
  end

  a_formal_flag_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) m_wb == kept);
  for (genvar m = 0; m < MSHRS; m++) begin : g_kept
    a_formal_flag_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        m_wb[m] |-> sh_valid[m] && rd_done[m] && !fill_done[m]);
  end

  // rule 3 for the READ presented, against load groups and far atomics
  function automatic bit older(logic [2:0] epoch_a, bit old_a, logic [2:0] epoch_b, bit old_b);
    return (old_a && !old_b) || (old_a == old_b && 3'(fence_e - epoch_a) > 3'(fence_e - epoch_b));
  endfunction

  logic read_passes;
  logic read_old_now;

  always_comb begin
    read_old_now = m_old[rd_mshr] || (epoch_adv && m_epoch[rd_mshr] == fence_e);
    read_passes = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      if (m_valid[m] && m_state[m] <= ST_RD_SENT
          && older(m_epoch[m], m_old[m] || (epoch_adv && m_epoch[m] == fence_e), m_epoch[rd_mshr],
                   read_old_now)) begin
        read_passes = 1'b1;
      end
    end
    for (int e = 0; e < PARK; e++) begin
      if (ent_valid[e] && !ent_store[e]
          && older(ent_epoch[e], ent_old[e] || (epoch_adv && ent_epoch[e] == fence_e),
                   m_epoch[rd_mshr], read_old_now)) begin
        read_passes = 1'b1;
      end
    end
    for (int epoch = 0; epoch < 8; epoch++) begin
      if (amo_unans_ep[epoch] && older(3'(epoch), 1'b0, m_epoch[rd_mshr], read_old_now)) read_passes = 1'b1;
      if (amo_old_unans[epoch] && older(3'(epoch), 1'b1, m_epoch[rd_mshr], read_old_now)) read_passes = 1'b1;
    end
  end

  a_formal_rd_rule3 :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rd_valid |-> !read_passes);

  // a set-parked group keeps its entry and payload slot until its replay passes T
  a_formal_set_park_fly :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      sp_fly_q |-> ent_valid[sp_entry_q] && ent_on_set[sp_entry_q]
                   && (!ent_store[sp_entry_q] || pay_valid[ent_pay[sp_entry_q]]));
  a_formal_set_park_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      t_park_valid && ent_valid[park_entry] |-> sp_fly_q && sp_entry_q == park_entry);
  for (genvar e = 0; e < PARK; e++) begin : g_set_park
    a_formal_set_park_keep :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        ent_valid[e] && ent_on_set[e] |=> ent_valid[e]
                                           || $past(sp_fly_q && sp_entry_q == PARK_W'(e)));
    a_formal_set_park_slot :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        ent_valid[e] && ent_on_set[e] && ent_store[e] |-> pay_valid[ent_pay[e]]);
  end

endmodule
