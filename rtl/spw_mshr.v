module spw_mshr #(
    parameter MSHRS = 32,
    parameter PARK = 64,
    parameter PAYLOADS = 4,
    parameter WB_PEND = 8,
    parameter MSHR_W = $clog2(MSHRS),
    parameter PARK_W = $clog2(PARK),
    parameter PAYLOAD_W = $clog2(PAYLOADS)
) (
    input wire clk,
    input wire rst_n,

    // credits
    output wire mshr_cr_avail,
    output wire park_cr_avail,
    output wire pay_cr_avail,
    input  wire d_mshr_take,
    input  wire d_park_take,
    input  wire d_pay_take,
    input  wire t_mshr_give,
    input  wire t_park_give,
    input  wire t_pay_give,

    // lookup at T
    input  wire [         7:0] t_set,
    output reg  [         5:0] mshr_way_pend,
    output reg  [6*MSHR_W-1:0] mshr_way_idx,
    output reg  [         5:0] mshr_way_sent,
    output reg  [         5:0] mshr_way_filled,
    output wire                mshr_set_parked,
    output reg  [  MSHR_W-1:0] mshr_alloc_idx,
    output wire                mshr_freeing,

    // allocation at T
    input wire        t_alloc_valid,
    input wire [32:0] t_alloc_line,
    input wire [ 2:0] t_alloc_way,
    input wire [ 2:0] t_alloc_epoch,
    input wire        t_alloc_old,

    // park at T
    input wire              t_park_valid,
    input wire              t_park_on_set,
    input wire [MSHR_W-1:0] t_park_mshr,
    input wire              t_park_primary,
    input wire              t_park_store,
    input wire [      32:0] t_park_line,
    input wire [       2:0] t_park_epoch,
    input wire              t_park_old,
    input wire [     197:0] t_park_info,
    input wire [    1023:0] t_park_wdata,
    input wire [     127:0] t_park_wbe,
    input wire [       2:0] t_park_hold,

    // claim of a pending frame that keeps its mask
    input wire              t_claim_keep,
    input wire [MSHR_W-1:0] t_claim_mshr,

    // fill or replay passed T
    input  wire              t_done_valid,
    input  wire [MSHR_W-1:0] t_done_mshr,
    input  wire              t_done_fill,
    output wire [ MSHRS-1:0] mshr_more,
    output wire [ MSHRS-1:0] mshr_wb_flag,

    // fill and replay ops
    output wire              mshr_op_valid,
    output reg  [       3:0] mshr_op_kind,
    output wire              mshr_op_replay,
    output wire              mshr_op_setpark,
    output wire [MSHR_W-1:0] mshr_op_mshr,
    output wire [      32:0] mshr_op_line,
    output wire [       2:0] mshr_op_way,
    output wire [       2:0] mshr_op_epoch,
    output wire              mshr_op_old,
    output wire              mshr_op_err,
    output wire [     197:0] mshr_op_info,
    output wire [    1023:0] mshr_op_wdata,
    output wire [     127:0] mshr_op_wbe,
    output wire [       2:0] mshr_op_hold,
    input  wire              mshr_op_grant,

    // read requests
    output wire              rd_valid,
    input  wire              rd_ready,
    output wire [      32:0] rd_line,
    output wire [MSHR_W-1:0] rd_mshr,

    // read data
    input  wire              l2r_valid,
    output wire              l2r_ready,
    input  wire [MSHR_W-1:0] l2r_mshr,
    input  wire [     511:0] l2r_data,
    input  wire              l2r_err,

    // ordering
    input wire [   WB_PEND-1:0] wb_pend_valid,
    input wire [34*WB_PEND-1:0] wb_pend_block,
    input wire [           2:0] fence_e,
    input wire                  epoch_adv,
    input wire                  fence_read_hold,
    input wire [           7:0] amo_unans_ep,
    input wire [           7:0] amo_old_unans,

    // status
    output reg  [ 7:0] mshr_unsent_ep,
    output wire        mshr_unsent_old,
    output reg  [ 7:0] mshr_unans_ep,
    output wire        mshr_unans_old,
    output wire [ 7:0] mshr_old_unsent,
    output wire [ 7:0] mshr_old_unans,
    output wire [ 7:0] mshr_old_store,
    output wire        mshr_parked_store,
    output wire        mshr_idle,
    output wire        err_read,
    output wire [39:0] err_read_addr
);

  // the shared includes also hold the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  `include "spw_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_RD_WAIT = 3'd0;
  localparam [ST_W-1:0] ST_RD_ISSUE = 3'd1;
  localparam [ST_W-1:0] ST_RD_SENT = 3'd2;
  localparam [ST_W-1:0] ST_STAGED = 3'd3;
  localparam [ST_W-1:0] ST_FILL_GO = 3'd4;
  localparam [ST_W-1:0] ST_REPLAY = 3'd5;

  localparam OP_W = 2;
  localparam [OP_W-1:0] OP_FILL = 2'd0;
  localparam [OP_W-1:0] OP_REPLAY = 2'd1;
  localparam [OP_W-1:0] OP_SETPARK = 2'd2;

  localparam CNT_W = MSHR_W + 1;

  integer i;
  integer j;

  // mshr entries
  reg [MSHRS-1:0] m_valid;
  reg [ST_W-1:0] m_state[0:MSHRS-1];
  reg [SPW_LINE_ADDR_W-1:0] m_line[0:MSHRS-1];
  reg [SPW_WAY_W-1:0] m_way[0:MSHRS-1];
  reg [SPW_EPOCH_W-1:0] m_epoch[0:MSHRS-1];
  reg [MSHRS-1:0] m_old;
  reg [MSHRS-1:0] m_err;
  reg [MSHRS-1:0] m_prim;
  reg [MSHRS-1:0] m_wb;
  reg [MSHRS-1:0] m_older[0:MSHRS-1];

  // presented op
  reg op_valid_q;
  reg [OP_W-1:0] op_kind_q;
  reg [MSHR_W-1:0] op_mshr_q;
  reg [PARK_W-1:0] op_entry_q;
  reg op_has_entry_q;
  reg op_slot_q;
  reg [MSHR_W-1:0] rr_q;

  // read request
  reg rq_valid_q;
  reg [MSHR_W-1:0] rq_mshr_q;

  // credits
  reg [CNT_W-1:0] mshr_used_q;
  reg [CNT_W-1:0] mshr_res_q;

  // pool
  wire [MSHRS-1:0] lst_nonempty;
  wire [MSHRS-1:0] lst_single;
  wire [MSHRS-1:0] lst_unsent;
  wire [MSHRS*PARK_W-1:0] lst_head;
  wire [MSHRS-1:0] hd_store;
  wire [MSHRS*3-1:0] hd_epoch;
  wire [MSHRS-1:0] hd_old;
  wire [MSHRS-1:0] hd_late;
  wire sl_ready;
  wire [PARK_W-1:0] sl_head;
  wire info_rd_en;
  wire [PARK_W-1:0] info_rd_addr;
  wire [222:0] info_rd_data;
  wire fld_store;
  wire [2:0] fld_epoch;
  wire fld_old;
  wire [2:0] fld_hold;
  wire [7:0] fld_set;
  wire [1023:0] fld_wdata;
  wire [127:0] fld_wbe;
  wire [7:0] pool_unans_new;
  wire [7:0] pool_unans_old;
  wire [7:0] pool_unsent_new;
  wire [7:0] pool_unsent_old;
  wire [7:0] pool_store_old;
  wire pool_busy;

  // credit counts are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PARK_W:0] park_used;
  wire [PARK_W:0] park_res;
  wire [PAYLOAD_W:0] pay_used;
  wire [PAYLOAD_W:0] pay_res;
  /* verilator lint_on UNUSEDSIGNAL */

  // staging
  wire [1:0] stage_full;
  wire [2*MSHR_W-1:0] stage_mshr;
  wire [1:0] stage_err;
  wire stage_older;
  wire [2047:0] stage_data;
  wire stage_done;
  wire [MSHR_W-1:0] stage_done_mshr;
  wire stage_done_err;
  wire stage_done_slot;

  // grant of the presented op
  wire grant = op_valid_q && mshr_op_grant;
  wire grant_fill = grant && op_kind_q == OP_FILL;
  wire grant_replay = grant && op_kind_q == OP_REPLAY;
  wire grant_setpark = grant && op_kind_q == OP_SETPARK;
  wire pop_valid = grant_replay || (grant_fill && op_has_entry_q);

  // read handshake
  wire rd_accept = rq_valid_q && rd_ready;
  wire [SPW_EPOCH_W-1:0] rq_epoch = m_epoch[rq_mshr_q];

  // release of an mshr when its last fill or replay passes T
  wire done_state_ok = m_state[t_done_mshr] == ST_REPLAY
      || (t_done_fill && m_state[t_done_mshr] == ST_FILL_GO);
  wire free_valid = t_done_valid && done_state_ok && !lst_nonempty[t_done_mshr];
  wire [7:0] free_set = m_line[t_done_mshr][SPW_SET_W-1:0];

  // lowest free mshr
  always @* begin
    mshr_alloc_idx = {MSHR_W{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (!m_valid[i]) begin
        mshr_alloc_idx = i[MSHR_W-1:0];
      end
    end
  end

  // claim state of each mshr
  // A claim may take the dirty bytes of a pending frame only while no READ of
  // its line is still to come: the MSHR READ is accepted and no load group
  // parked on it waits for a READ of its own. Such a READ would wait for the
  // captured WRITE under rule 2 while rule 3 holds that WRITE behind the group.
  reg [MSHRS-1:0] m_claim_sent;
  reg [MSHRS-1:0] m_claim_filled;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      m_claim_sent[i] = !lst_unsent[i] && (m_state[i] == ST_RD_SENT || m_state[i] == ST_STAGED
          || m_state[i] == ST_FILL_GO);
      m_claim_filled[i] = !lst_unsent[i] && m_state[i] == ST_REPLAY;
    end
  end

  // ways of t_set held by mshrs
  always @* begin
    mshr_way_pend = 6'd0;
    mshr_way_idx = {6 * MSHR_W{1'b0}};
    mshr_way_sent = 6'd0;
    mshr_way_filled = 6'd0;
    for (i = 0; i < MSHRS; i = i + 1) begin
      for (j = 0; j < SPW_WAYS; j = j + 1) begin
        if (m_valid[i] && m_line[i][SPW_SET_W-1:0] == t_set && m_way[i] == j[SPW_WAY_W-1:0]) begin
          mshr_way_pend[j] = 1'b1;
          mshr_way_idx[j*MSHR_W+:MSHR_W] = mshr_way_idx[j*MSHR_W+:MSHR_W] | i[MSHR_W-1:0];
          mshr_way_sent[j] = mshr_way_sent[j] | m_claim_sent[i];
          mshr_way_filled[j] = mshr_way_filled[j] | m_claim_filled[i];
        end
      end
    end
  end

  // mshr credit
  // An MSHR freed at T is offered to D in the same cycle. The op granted on
  // it allocates at its own T, one edge after the free.
  wire [CNT_W:0] mshr_count = {1'b0, mshr_used_q} + {1'b0, mshr_res_q};
  assign mshr_cr_avail = (mshr_count < MSHRS[CNT_W:0])
      || (free_valid && mshr_count == MSHRS[CNT_W:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_used_q <= {CNT_W{1'b0}};
      mshr_res_q  <= {CNT_W{1'b0}};
    end else begin
      mshr_used_q <= mshr_used_q + {{MSHR_W{1'b0}}, t_alloc_valid} - {{MSHR_W{1'b0}}, free_valid};
      mshr_res_q <= mshr_res_q + {{MSHR_W{1'b0}}, d_mshr_take}
          - {{MSHR_W{1'b0}}, t_mshr_give} - {{MSHR_W{1'b0}}, t_alloc_valid};
    end
  end

  // mshrs about to free
  // A staged fill that leaves nothing behind its primary frees its MSHR when
  // it passes T, so a front-end load waits for that credit rather than trying.
  reg [MSHRS-1:0] m_freeing;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      m_freeing[i] = m_valid[i] && ((m_state[i] == ST_STAGED
          && (!lst_nonempty[i] || (lst_single[i] && m_prim[i])))
          || (m_state[i] == ST_FILL_GO && !lst_nonempty[i]));
    end
  end

  assign mshr_freeing = |m_freeing;

  // epoch summaries
  reg [7:0] m_unans_new;
  reg [7:0] m_unans_old;
  reg [7:0] m_unsent_new;
  reg [7:0] m_unsent_old;
  reg [7:0] all_unans_old;
  reg [7:0] all_unsent_old;

  // A group that still holds the epoch E has just come round to is marked old
  // only at the next edge, so it is reported old in the epoch_adv cycle
  // already. Nothing of the new E has reached an MSHR by then.
  wire [7:0] adv_oh = epoch_adv ? (8'd1 << fence_e) : 8'd0;

  always @* begin
    m_unans_new  = 8'd0;
    m_unans_old  = 8'd0;
    m_unsent_new = 8'd0;
    m_unsent_old = 8'd0;
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (m_valid[i] && (m_state[i] == ST_RD_WAIT || m_state[i] == ST_RD_ISSUE
                         || m_state[i] == ST_RD_SENT)) begin
        if (m_old[i]) begin
          m_unans_old[m_epoch[i]] = 1'b1;
        end else begin
          m_unans_new[m_epoch[i]] = 1'b1;
        end
      end
      if (m_valid[i] && (m_state[i] == ST_RD_WAIT || m_state[i] == ST_RD_ISSUE)) begin
        if (m_old[i]) begin
          m_unsent_old[m_epoch[i]] = 1'b1;
        end else begin
          m_unsent_new[m_epoch[i]] = 1'b1;
        end
      end
    end
    mshr_unans_ep  = (m_unans_new | pool_unans_new) & ~adv_oh;
    mshr_unsent_ep = (m_unsent_new | pool_unsent_new) & ~adv_oh;
    all_unans_old  = m_unans_old | pool_unans_old | ((m_unans_new | pool_unans_new) & adv_oh);
    all_unsent_old = m_unsent_old | pool_unsent_old | ((m_unsent_new | pool_unsent_new) & adv_oh);
  end

  assign mshr_old_unans  = all_unans_old;
  assign mshr_old_unsent = all_unsent_old;
  assign mshr_unans_old  = |mshr_old_unans;
  assign mshr_unsent_old = |mshr_old_unsent;

  // old parked stores
  // An MSHR replay leaves the pool at its grant and is captured by the write
  // buffer at the end of T, so the epoch of an old store is kept here for the
  // cycle in between. The acquire wait then sees it in every cycle.
  reg [7:0] fly_store_old;
  wire       grant_store_old = grant_replay && fld_store
      && (fld_old || (epoch_adv && fld_epoch == fence_e));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fly_store_old <= 8'd0;
    end else begin
      fly_store_old <= grant_store_old ? (8'd1 << fld_epoch) : 8'd0;
    end
  end

  assign mshr_old_store = pool_store_old | fly_store_old;

  // rule 3: an epoch is held while a load group or far atomic of an older
  // epoch is unanswered
  wire [7:0] read_unans_new = mshr_unans_ep | amo_unans_ep;
  wire [7:0] read_unans_old = all_unans_old | amo_old_unans;
  reg  [7:0] hold_new;
  reg  [7:0] hold_old;
  reg  [2:0] age_v;
  reg  [2:0] age_c;

  always @* begin
    for (i = 0; i < SPW_EPOCHS; i = i + 1) begin
      age_c = fence_e - i[2:0];
      hold_new[i] = |read_unans_old;
      hold_old[i] = 1'b0;
      for (j = 0; j < SPW_EPOCHS; j = j + 1) begin
        age_v = fence_e - j[2:0];
        if (age_v > age_c) begin
          hold_new[i] = hold_new[i] | read_unans_new[j];
          hold_old[i] = hold_old[i] | read_unans_old[j];
        end
      end
    end
  end

  // read candidates
  reg [MSHRS-1:0] rd_block;
  reg [MSHRS-1:0] rd_cand;
  reg [MSHRS-1:0] rd_pick;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      rd_block[i] = m_old[i] ? hold_old[m_epoch[i]] : hold_new[m_epoch[i]];
      for (j = 0; j < WB_PEND; j = j + 1) begin
        if (wb_pend_valid[j] && wb_pend_block[j*SPW_BLOCK_W+1+:SPW_LINE_ADDR_W] == m_line[i]) begin
          rd_block[i] = 1'b1;
        end
      end
      rd_cand[i] = m_valid[i] && m_state[i] == ST_RD_WAIT && !rd_block[i] && !fence_read_hold;
    end
    for (i = 0; i < MSHRS; i = i + 1) begin
      rd_pick[i] = rd_cand[i] && !(|(rd_cand & m_older[i]));
    end
  end

  reg [MSHR_W-1:0] rd_pick_idx;
  always @* begin
    rd_pick_idx = {MSHR_W{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (rd_pick[i]) begin
        rd_pick_idx = i[MSHR_W-1:0];
      end
    end
  end

  wire rq_load = |rd_cand && (!rq_valid_q || rd_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_q <= 1'b0;
      rq_mshr_q  <= {MSHR_W{1'b0}};
    end else if (!rq_valid_q || rd_ready) begin
      rq_valid_q <= |rd_cand;
      rq_mshr_q  <= rd_pick_idx;
    end
  end

  assign rd_valid = rq_valid_q;
  assign rd_mshr  = rq_mshr_q;
  assign rd_line  = m_line[rq_mshr_q];

  // replay candidates
  reg [MSHRS-1:0] rp_cand;
  reg [MSHRS-1:0] mm_switch;
  reg [PARK_W-1:0] head_of[0:MSHRS-1];
  reg head_match;
  reg head_served;

  // After a failed fill, loads parked before it passed T replay with the
  // error whatever their epoch, and a load parked later reads again.
  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      head_of[i] = lst_head[i*PARK_W+:PARK_W];
      head_match = hd_epoch[i*3+:3] == m_epoch[i] && hd_old[i] == m_old[i];
      head_served = hd_store[i] || (m_err[i] ? !hd_late[i] : head_match);
      rp_cand[i] = m_valid[i] && lst_nonempty[i]
          && (m_state[i] == ST_FILL_GO || m_state[i] == ST_REPLAY) && head_served
          && !(op_valid_q && op_kind_q == OP_REPLAY && op_mshr_q == i[MSHR_W-1:0]);
      mm_switch[i] = m_valid[i] && lst_nonempty[i] && m_state[i] == ST_REPLAY && !head_served;
    end
  end

  // round robin over replays
  reg [MSHR_W-1:0] rp_idx;
  reg rp_any;
  reg [MSHR_W-1:0] rot;

  always @* begin
    rp_idx = {MSHR_W{1'b0}};
    rp_any = 1'b0;
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      rot = rr_q + i[MSHR_W-1:0];
      if (rp_cand[rot]) begin
        rp_idx = rot;
        rp_any = 1'b1;
      end
    end
  end

  // fills first, then replays and set-park replays in turn
  // A line whose second beat arrives now is offered as a fill from the next
  // cycle when no staged line waits, so a staging slot turns round in three
  // cycles and l2r_ready stays high at one line every two cycles.
  wire [1:0] fill_staged = stage_full
      & ~((op_valid_q && op_kind_q == OP_FILL) ? (2'b01 << op_slot_q) : 2'b00);
  wire [1:0] fill_cand = (fill_staged == 2'b00 && stage_done) ? (2'b01 << stage_done_slot)
                                                               : fill_staged;
  wire fill_slot = (fill_cand == 2'b11) ? stage_older : fill_cand[1];
  wire [MSHR_W-1:0] fill_mshr = stage_mshr[fill_slot*MSHR_W+:MSHR_W];
  wire sp_cand = sl_ready && !(op_valid_q && op_kind_q == OP_SETPARK);
  reg sp_turn_q;

  reg pick_valid;
  reg [OP_W-1:0] pick_kind;
  reg [MSHR_W-1:0] pick_mshr;
  reg [PARK_W-1:0] pick_entry;
  reg pick_has_entry;

  always @* begin
    pick_valid = 1'b1;
    pick_kind = OP_FILL;
    pick_mshr = fill_mshr;
    pick_entry = head_of[fill_mshr];
    pick_has_entry = m_prim[fill_mshr];
    if (fill_cand == 2'b00) begin
      if (rp_any && !(sp_cand && sp_turn_q)) begin
        pick_kind = OP_REPLAY;
        pick_mshr = rp_idx;
        pick_entry = head_of[rp_idx];
        pick_has_entry = 1'b1;
      end else if (sp_cand) begin
        pick_kind = OP_SETPARK;
        pick_entry = sl_head;
        pick_has_entry = 1'b1;
      end else begin
        pick_valid = 1'b0;
      end
    end
  end

  wire op_load = pick_valid && (!op_valid_q || mshr_op_grant);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_kind_q <= OP_FILL;
      op_mshr_q <= {MSHR_W{1'b0}};
      op_entry_q <= {PARK_W{1'b0}};
      op_has_entry_q <= 1'b0;
      op_slot_q <= 1'b0;
      rr_q <= {MSHR_W{1'b0}};
      sp_turn_q <= 1'b0;
    end else begin
      if (grant) begin
        op_valid_q <= 1'b0;
      end
      if (op_load) begin
        op_valid_q <= 1'b1;
        op_kind_q <= pick_kind;
        op_mshr_q <= pick_mshr;
        op_entry_q <= pick_entry;
        op_has_entry_q <= pick_has_entry;
        op_slot_q <= fill_slot;
        if (pick_kind == OP_REPLAY) begin
          rr_q <= pick_mshr + 1'b1;
          sp_turn_q <= 1'b1;
        end
        if (pick_kind == OP_SETPARK) begin
          sp_turn_q <= 1'b0;
        end
      end
    end
  end

  // lane info is read the cycle before the op is presented and while it waits
  assign info_rd_en   = op_load || op_valid_q;
  assign info_rd_addr = op_load ? pick_entry : op_entry_q;

  // op outputs
  wire op_fill = op_kind_q == OP_FILL;

  always @* begin
    if (op_fill) begin
      mshr_op_kind = SPW_PK_FILL;
    end else if (fld_store) begin
      mshr_op_kind = SPW_PK_STORE;
    end else begin
      mshr_op_kind = SPW_PK_LOAD;
    end
  end

  assign mshr_op_valid = op_valid_q;
  assign mshr_op_replay = op_kind_q == OP_REPLAY;
  assign mshr_op_setpark = op_kind_q == OP_SETPARK;
  assign mshr_op_mshr = op_mshr_q;
  assign mshr_op_line = (op_kind_q == OP_SETPARK) ? {info_rd_data[222:198], fld_set}
                                                  : m_line[op_mshr_q];
  assign mshr_op_way = m_way[op_mshr_q];
  assign mshr_op_epoch = op_fill ? m_epoch[op_mshr_q] : fld_epoch;
  // an op granted in the epoch_adv cycle reads its mark before the edge that sets it
  assign mshr_op_old = (op_fill ? m_old[op_mshr_q] : fld_old)
      || (epoch_adv && mshr_op_epoch == fence_e);
  assign mshr_op_err = op_fill ? stage_err[op_slot_q]
                               : (op_kind_q == OP_REPLAY && !fld_store && m_err[op_mshr_q]);
  assign mshr_op_info = op_has_entry_q ? info_rd_data[197:0] : {SPW_INFO_W{1'b0}};
  assign mshr_op_wdata = op_fill ? stage_data[op_slot_q*SPW_LINE_W+:SPW_LINE_W]
                                 : (fld_store ? fld_wdata : {SPW_LINE_W{1'b0}});
  assign mshr_op_wbe = (!op_fill && fld_store) ? fld_wbe : {SPW_LINE_BYTES{1'b0}};
  assign mshr_op_hold = op_fill ? {SPW_HOLD_W{1'b0}} : fld_hold;

  // park bookkeeping from the target mshr
  // A group that parks while its mshr switches to a new read is left unsent
  // and unmarked, because the new read serves it.
  wire park_late = t_park_valid && !t_park_on_set && !t_park_store && m_err[t_park_mshr]
      && m_state[t_park_mshr] == ST_REPLAY && !mm_switch[t_park_mshr];
  wire park_sent = t_park_valid && !t_park_on_set && !t_park_primary && !park_late
      && !mm_switch[t_park_mshr]
      && t_park_epoch == m_epoch[t_park_mshr] && t_park_old == m_old[t_park_mshr]
      && (m_state[t_park_mshr] >= ST_RD_SENT
          || (m_state[t_park_mshr] == ST_RD_ISSUE && rd_accept && rq_mshr_q == t_park_mshr));

  // mshr state
  reg [MSHRS-1:0] enter_wait;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      enter_wait[i] = mm_switch[i] || (t_alloc_valid && mshr_alloc_idx == i[MSHR_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid <= {MSHRS{1'b0}};
      m_old   <= {MSHRS{1'b0}};
      m_err   <= {MSHRS{1'b0}};
      m_prim  <= {MSHRS{1'b0}};
      m_wb    <= {MSHRS{1'b0}};
      for (i = 0; i < MSHRS; i = i + 1) begin
        m_state[i] <= ST_RD_WAIT;
        m_line[i]  <= {SPW_LINE_ADDR_W{1'b0}};
        m_way[i]   <= {SPW_WAY_W{1'b0}};
        m_epoch[i] <= {SPW_EPOCH_W{1'b0}};
        m_older[i] <= {MSHRS{1'b0}};
      end
    end else begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (epoch_adv && m_valid[i] && m_epoch[i] == fence_e) begin
          m_old[i] <= 1'b1;
        end

        // head not served by this fill: read again for that group
        if (mm_switch[i]) begin
          m_state[i] <= ST_RD_WAIT;
          m_epoch[i] <= hd_epoch[i*3+:3];
          m_old[i]   <= hd_old[i] || (epoch_adv && hd_epoch[i*3+:3] == fence_e);
          m_err[i]   <= 1'b0;
          m_prim[i]  <= 1'b1;
        end

        // m_older[i][j]: j waits for its read longer than i
        for (j = 0; j < MSHRS; j = j + 1) begin
          if (enter_wait[i] && i != j) begin
            m_older[i][j] <= !enter_wait[j] || j < i;
          end else if (enter_wait[j]) begin
            m_older[i][j] <= 1'b0;
          end
        end
      end

      if (t_alloc_valid) begin
        m_valid[mshr_alloc_idx] <= 1'b1;
        m_state[mshr_alloc_idx] <= ST_RD_WAIT;
        m_line[mshr_alloc_idx]  <= t_alloc_line;
        m_way[mshr_alloc_idx]   <= t_alloc_way;
        m_epoch[mshr_alloc_idx] <= t_alloc_epoch;
        m_old[mshr_alloc_idx]   <= t_alloc_old || (epoch_adv && t_alloc_epoch == fence_e);
        m_err[mshr_alloc_idx]   <= 1'b0;
        m_prim[mshr_alloc_idx]  <= t_park_valid && t_park_primary;
        m_wb[mshr_alloc_idx]    <= 1'b0;
      end

      // written-back flag, cleared by the fill that merges under the mask
      if (t_claim_keep) begin
        m_wb[t_claim_mshr] <= 1'b1;
      end
      if (t_done_valid && t_done_fill) begin
        m_wb[t_done_mshr] <= 1'b0;
      end

      if (rq_load) begin
        m_state[rd_pick_idx] <= ST_RD_ISSUE;
      end
      if (rd_accept) begin
        m_state[rq_mshr_q] <= ST_RD_SENT;
      end

      if (stage_done) begin
        m_state[stage_done_mshr] <= ST_STAGED;
        m_err[stage_done_mshr]   <= stage_done_err;
      end

      if (grant_fill) begin
        m_state[op_mshr_q] <= ST_FILL_GO;
        m_prim[op_mshr_q]  <= 1'b0;
      end

      if (t_done_valid && t_done_fill && m_state[t_done_mshr] == ST_FILL_GO) begin
        m_state[t_done_mshr] <= ST_REPLAY;
      end
      if (free_valid) begin
        m_valid[t_done_mshr] <= 1'b0;
      end
    end
  end

  assign mshr_more = lst_nonempty;
  assign mshr_wb_flag = m_wb;

  spw_park_pool #(
      .MSHRS    (MSHRS),
      .MSHR_W   (MSHR_W),
      .PARK     (PARK),
      .PARK_W   (PARK_W),
      .PAYLOADS (PAYLOADS),
      .PAYLOAD_W(PAYLOAD_W)
  ) u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .park_cr_avail(park_cr_avail),
      .pay_cr_avail (pay_cr_avail),
      .d_park_take  (d_park_take),
      .d_pay_take   (d_pay_take),
      .t_park_give  (t_park_give),
      .t_pay_give   (t_pay_give),
      .d_sp_grant   (grant_setpark),
      .park_valid   (t_park_valid),
      .park_on_set  (t_park_on_set),
      .park_mshr    (t_park_mshr),
      .park_store   (t_park_store),
      .park_sent    (park_sent),
      .park_late    (park_late),
      .park_line    (t_park_line),
      .park_epoch   (t_park_epoch),
      .park_old     (t_park_old),
      .park_info    (t_park_info),
      .park_wdata   (t_park_wdata),
      .park_wbe     (t_park_wbe),
      .park_hold    (t_park_hold),
      .pop_valid    (pop_valid),
      .pop_mshr     (op_mshr_q),
      .sp_pop       (grant_setpark),
      .sent_valid   (rd_accept),
      .sent_mshr    (rq_mshr_q),
      .sent_epoch   (rq_epoch),
      .sent_old     (m_old[rq_mshr_q]),
      .reread       (mm_switch),
      .wake_valid   (free_valid),
      .wake_set     (free_set),
      .fence_e      (fence_e),
      .epoch_adv    (epoch_adv),
      .t_set        (t_set),
      .set_parked   (mshr_set_parked),
      .lst_nonempty (lst_nonempty),
      .lst_single   (lst_single),
      .lst_unsent   (lst_unsent),
      .lst_head     (lst_head),
      .hd_store     (hd_store),
      .hd_epoch     (hd_epoch),
      .hd_old       (hd_old),
      .hd_late      (hd_late),
      .sl_ready     (sl_ready),
      .sl_head      (sl_head),
      .info_rd_en   (info_rd_en),
      .info_rd_addr (info_rd_addr),
      .info_rd_data (info_rd_data),
      .fld_entry    (op_entry_q),
      .fld_store    (fld_store),
      .fld_epoch    (fld_epoch),
      .fld_old      (fld_old),
      .fld_hold     (fld_hold),
      .fld_set      (fld_set),
      .fld_wdata    (fld_wdata),
      .fld_wbe      (fld_wbe),
      .unans_new    (pool_unans_new),
      .unans_old    (pool_unans_old),
      .unsent_new   (pool_unsent_new),
      .unsent_old   (pool_unsent_old),
      .store_old    (pool_store_old),
      .parked_store (mshr_parked_store),
      .pool_busy    (pool_busy),
      .park_used    (park_used),
      .park_res     (park_res),
      .pay_used     (pay_used),
      .pay_res      (pay_res)
  );

  spw_fill_stage #(
      .MSHR_W(MSHR_W)
  ) u_stage (
      .clk            (clk),
      .rst_n          (rst_n),
      .l2r_valid      (l2r_valid),
      .l2r_ready      (l2r_ready),
      .l2r_mshr       (l2r_mshr),
      .l2r_data       (l2r_data),
      .l2r_err        (l2r_err),
      .stage_full     (stage_full),
      .stage_mshr     (stage_mshr),
      .stage_err      (stage_err),
      .stage_older    (stage_older),
      .stage_data     (stage_data),
      .stage_done     (stage_done),
      .stage_done_mshr(stage_done_mshr),
      .stage_done_err (stage_done_err),
      .stage_done_slot(stage_done_slot),
      .stage_free     (grant_fill),
      .stage_free_slot(op_slot_q)
  );

  assign err_read = stage_done && stage_done_err;
  assign err_read_addr = {m_line[stage_done_mshr], 7'd0};

  assign mshr_idle = !(|m_valid) && !pool_busy && stage_full == 2'b00 && !op_valid_q && !rq_valid_q;

endmodule
