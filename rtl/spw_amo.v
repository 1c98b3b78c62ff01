module spw_amo #(
    parameter TRAINING = 1,
    parameter WB_PEND  = 8,
    parameter LANES    = 32
) (
    clk,
    rst_n,
    fe_d_new,
    fe_amo_valid,
    fe_id,
    fe_amo_op,
    fe_amo_scope,
    fe_amo_c_lanes,
    fe_amo_s_lanes,
    fe_e_lanes,
    fe_amo_addr,
    fe_amo_wdata,
    fe_amo_cmp,
    amo_done,
    amo_op_valid,
    amo_op_kind,
    amo_op_cache,
    amo_op_id,
    amo_op_line,
    amo_op_sel,
    amo_op_row,
    amo_op_lanes,
    amo_op_err,
    amo_op_data,
    amo_op_grant,
    t_amo_valid,
    t_amo_ok,
    t_amo_row,
    b_bk_rdata,
    a1_valid,
    a1_op,
    a1_old,
    a1_operand,
    a1_cmp,
    a2_valid,
    a2_new,
    a2_old,
    a_bk_wr,
    a_bk_row,
    a_bk_wdata,
    a_bk_wbe,
    fence_e,
    epoch_adv,
    mshr_unans_ep,
    mshr_unans_old,
    amo_unans_ep,
    amo_old_unans,
    fence_read_hold,
    mshr_parked_store,
    wb_pend_valid,
    wb_pend_block,
    at_valid,
    at_ready,
    at_slot,
    at_addr,
    at_op,
    at_operand,
    at_cmp,
    at_scope,
    l2a_valid,
    l2a_slot,
    l2a_data,
    l2a_err,
    err_atomic,
    err_atomic_addr
);

  // the shared includes also hold the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  `include "spw_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = $clog2(LANES);
  localparam WADDR_W = SPW_ADDR_W - 2;
  localparam SLOT_W = 4;
  localparam RETRY_W = 4;
  localparam [RETRY_W-1:0] RETRY_WAIT = 4'd12;
  localparam [LANES-1:0] ONE_LANE = {{(LANES - 1) {1'b0}}, 1'b1};
  localparam [SPW_FAR_AMOS-1:0] ONE_SLOT = {{(SPW_FAR_AMOS - 1) {1'b0}}, 1'b1};
  localparam [SPW_BANKS-1:0] ONE_BANK = {{(SPW_BANKS - 1) {1'b0}}, 1'b1};
  localparam [0:0] FAR = (TRAINING != 0);

  input wire clk;
  input wire rst_n;

  input wire fe_d_new;
  input wire fe_amo_valid;
  input wire [SPW_ID_W-1:0] fe_id;
  input wire [SPW_AMO_W-1:0] fe_amo_op;
  input wire [SPW_SCOPE_W-1:0] fe_amo_scope;
  input wire [LANES-1:0] fe_amo_c_lanes;
  input wire [LANES-1:0] fe_amo_s_lanes;
  input wire [LANES-1:0] fe_e_lanes;
  input wire [LANES*WADDR_W-1:0] fe_amo_addr;
  input wire [LANES*SPW_WORD_W-1:0] fe_amo_wdata;
  input wire [LANES*SPW_WORD_W-1:0] fe_amo_cmp;
  output wire amo_done;

  output reg amo_op_valid;
  output reg [SPW_PK_W-1:0] amo_op_kind;
  output reg amo_op_cache;
  output reg [SPW_ID_W-1:0] amo_op_id;
  output reg [SPW_LINE_ADDR_W-1:0] amo_op_line;
  output reg [SPW_SEL_W-1:0] amo_op_sel;
  output reg [SPW_ROW_W-1:0] amo_op_row;
  output reg [LANES-1:0] amo_op_lanes;
  output reg [LANES-1:0] amo_op_err;
  output reg [SPW_WORD_W-1:0] amo_op_data;
  input wire amo_op_grant;
  input wire t_amo_valid;
  input wire t_amo_ok;
  input wire [SPW_ROW_W-1:0] t_amo_row;
  input wire [SPW_BANKS*SPW_BANK_W-1:0] b_bk_rdata;

  output reg a1_valid;
  output reg [SPW_AMO_W-1:0] a1_op;
  output reg [SPW_WORD_W-1:0] a1_old;
  output reg [SPW_WORD_W-1:0] a1_operand;
  output reg [SPW_WORD_W-1:0] a1_cmp;
  input wire a2_valid;
  input wire [SPW_WORD_W-1:0] a2_new;
  // the old value reaches the lane from the bank read at B, so the delayed
  // copy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SPW_WORD_W-1:0] a2_old;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [SPW_BANKS-1:0] a_bk_wr;
  output wire [SPW_ROW_W-1:0] a_bk_row;
  output wire [SPW_BANK_W-1:0] a_bk_wdata;
  output wire [SPW_BANK_BYTES-1:0] a_bk_wbe;

  input wire [SPW_EPOCH_W-1:0] fence_e;
  input wire epoch_adv;
  input wire [SPW_EPOCHS-1:0] mshr_unans_ep;
  input wire mshr_unans_old;
  output reg [SPW_EPOCHS-1:0] amo_unans_ep;
  output reg [SPW_EPOCHS-1:0] amo_old_unans;
  input wire fence_read_hold;
  input wire mshr_parked_store;
  input wire [WB_PEND-1:0] wb_pend_valid;
  input wire [WB_PEND*SPW_BLOCK_W-1:0] wb_pend_block;

  output reg at_valid;
  input wire at_ready;
  output reg [SLOT_W-1:0] at_slot;
  output wire [SPW_ADDR_W-1:0] at_addr;
  output reg [SPW_AMO_W-1:0] at_op;
  output reg [SPW_WORD_W-1:0] at_operand;
  output reg [SPW_WORD_W-1:0] at_cmp;
  output reg [SPW_SCOPE_W-1:0] at_scope;
  input wire l2a_valid;
  input wire [SLOT_W-1:0] l2a_slot;
  input wire [SPW_WORD_W-1:0] l2a_data;
  input wire l2a_err;
  output reg err_atomic;
  output reg [SPW_ADDR_W-1:0] err_atomic_addr;

  integer lane;
  integer slot;
  integer pend;

  // request state
  reg act_q;
  reg err_q;
  reg [LANES-1:0] loc_q;
  reg [LANES-1:0] fl_q;
  reg [LANES-1:0] snd_q;
  reg [RETRY_W-1:0] retry_q;

  // far slots
  reg [SPW_FAR_AMOS-1:0] sl_busy;
  reg [SPW_FAR_AMOS-1:0] sl_done;
  reg [SPW_FAR_AMOS-1:0] sl_err;
  reg [SPW_FAR_AMOS-1:0] sl_old;
  reg [SPW_EPOCH_W-1:0] sl_epoch[0:SPW_FAR_AMOS-1];
  reg [SPW_ID_W-1:0] sl_id[0:SPW_FAR_AMOS-1];
  reg [LANE_W-1:0] sl_lane[0:SPW_FAR_AMOS-1];
  reg [WADDR_W-1:0] sl_addr[0:SPW_FAR_AMOS-1];
  reg [SPW_WORD_W-1:0] sl_data[0:SPW_FAR_AMOS-1];

  // presented op
  localparam OPK_RET = 2'd0;
  localparam OPK_ERR = 2'd1;
  localparam OPK_AMO = 2'd2;
  localparam OPK_FLUSH = 2'd3;
  reg [1:0] opk_q;
  reg [LANE_W-1:0] op_lane_q;
  reg [SLOT_W-1:0] op_slot_q;
  reg [LANES-1:0] op_group_q;

  // shadow of ops in T, B and the alu
  reg pt_valid;
  reg pt_flush;
  reg pt_cache;
  reg [LANE_W-1:0] pt_lane;
  reg [SPW_SEL_W-1:0] pt_sel;
  reg [SPW_ROW_W-1:0] pt_row;
  reg [LANES-1:0] pt_group;
  reg pb_valid;
  reg [LANE_W-1:0] pb_lane;
  reg [SPW_SEL_W-1:0] pb_sel;
  reg [SPW_ROW_W-1:0] pb_row;
  reg [SPW_SEL_W-1:0] p3_sel;
  reg [SPW_ROW_W-1:0] p3_row;
  reg p4_valid;
  reg [SPW_SEL_W-1:0] p4_sel;
  reg [SPW_ROW_W-1:0] p4_row;
  reg [SPW_SEL_W-1:0] p5_sel;
  reg [SPW_ROW_W-1:0] p5_row;

  wire local_scope = (fe_amo_scope == SPW_SCOPE_TILE) || !FAR;
  wire start = fe_amo_valid && fe_d_new;
  wire grant = amo_op_valid && amo_op_grant;
  wire nack = pt_valid && t_amo_valid && !t_amo_ok;
  wire t_ok = pt_valid && t_amo_valid && t_amo_ok;

  // lane picks
  // The presented op is left out of the candidates while it is shown. The
  // picks load only when it is granted or when none is shown, so the grant
  // from the arbiter, which arrives late, reaches the op registers through
  // op_load alone.
  wire [LANES-1:0] op_lane_oh = ONE_LANE << op_lane_q;
  wire [LANES-1:0] loc_shown = (amo_op_valid && opk_q == OPK_AMO) ? op_lane_oh : {LANES{1'b0}};
  wire [LANES-1:0] fl_shown = (amo_op_valid && opk_q == OPK_FLUSH) ? op_group_q : {LANES{1'b0}};
  wire [LANES-1:0] loc_granted = grant ? loc_shown : {LANES{1'b0}};
  wire [LANES-1:0] fl_granted = grant ? fl_shown : {LANES{1'b0}};
  wire [LANES-1:0] loc_cand = loc_q & ~loc_shown;
  wire [LANES-1:0] fl_cand = fl_q & ~fl_shown;
  wire [SPW_FAR_AMOS-1:0] ret_cand = sl_done
      & ~((amo_op_valid && opk_q == OPK_RET) ? (ONE_SLOT << op_slot_q) : {SPW_FAR_AMOS{1'b0}});
  reg [LANE_W-1:0] loc_pick;
  reg [LANE_W-1:0] fl_pick;
  reg [LANE_W-1:0] snd_pick;
  reg [SLOT_W-1:0] ret_pick;
  reg [SLOT_W-1:0] free_pick;

  always @* begin
    loc_pick = {LANE_W{1'b0}};
    fl_pick  = {LANE_W{1'b0}};
    snd_pick = {LANE_W{1'b0}};
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      if (loc_cand[lane]) begin
        loc_pick = lane[LANE_W-1:0];
      end
      if (fl_cand[lane]) begin
        fl_pick = lane[LANE_W-1:0];
      end
      if (snd_q[lane]) begin
        snd_pick = lane[LANE_W-1:0];
      end
    end
    ret_pick  = {SLOT_W{1'b0}};
    free_pick = {SLOT_W{1'b0}};
    for (slot = SPW_FAR_AMOS - 1; slot >= 0; slot = slot - 1) begin
      if (ret_cand[slot]) begin
        ret_pick = slot[SLOT_W-1:0];
      end
      if (!sl_busy[slot]) begin
        free_pick = slot[SLOT_W-1:0];
      end
    end
  end

  function [WADDR_W-1:0] lane_addr;
    input [LANES*WADDR_W-1:0] addrs;
    input [LANE_W-1:0] index;
    begin
      lane_addr = addrs[index*WADDR_W+:WADDR_W];
    end
  endfunction

  wire [WADDR_W-1:0] loc_addr = lane_addr(fe_amo_addr, loc_pick);
  wire [WADDR_W-1:0] snd_addr = lane_addr(fe_amo_addr, snd_pick);
  wire [SPW_LINE_ADDR_W-1:0] fl_line = fe_amo_addr[fl_pick*WADDR_W+SPW_WIDX_W+:SPW_LINE_ADDR_W];

  // every far lane of the flushed line leaves the flush set with it
  reg [LANES-1:0] fl_group;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      fl_group[lane] = fl_cand[lane]
          && (fe_amo_addr[lane*WADDR_W+SPW_WIDX_W+:SPW_LINE_ADDR_W] == fl_line);
    end
  end

  // op choice: returns, the error beat, local lanes, then flushes
  wire may_retry = retry_q == {RETRY_W{1'b0}};
  wire pick_ret = |ret_cand;
  wire pick_err = act_q && err_q && !(amo_op_valid && opk_q == OPK_ERR);
  wire pick_loc = act_q && (|loc_cand) && may_retry;
  wire pick_fl = act_q && (|fl_cand) && may_retry && !mshr_parked_store;
  wire op_load = (!amo_op_valid || grant) && !nack && (pick_ret || pick_err || pick_loc || pick_fl);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_op_valid <= 1'b0;
      opk_q <= OPK_RET;
    end else begin
      if (nack || grant) begin
        amo_op_valid <= 1'b0;
      end
      if (op_load) begin
        amo_op_valid <= 1'b1;
        if (pick_ret) begin
          opk_q <= OPK_RET;
        end else if (pick_err) begin
          opk_q <= OPK_ERR;
        end else if (pick_loc) begin
          opk_q <= OPK_AMO;
        end else begin
          opk_q <= OPK_FLUSH;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (op_load) begin
      op_slot_q <= ret_pick;
      op_lane_q <= pick_loc ? loc_pick : fl_pick;
      op_group_q <= fl_group;
      amo_op_data <= sl_data[ret_pick];
      amo_op_lanes <= {LANES{1'b0}};
      amo_op_err <= {LANES{1'b0}};
      amo_op_cache <= 1'b0;
      amo_op_sel <= loc_addr[SPW_SEL_W-1:0];
      amo_op_row <= loc_addr[SPW_SEL_W+:SPW_ROW_W];
      amo_op_line <= loc_addr[WADDR_W-1:SPW_WIDX_W];
      if (pick_ret) begin
        amo_op_kind <= SPW_PK_AMO_RET;
        amo_op_id   <= sl_id[ret_pick];
        if (sl_err[ret_pick]) begin
          amo_op_err <= ONE_LANE << sl_lane[ret_pick];
        end else begin
          amo_op_lanes <= ONE_LANE << sl_lane[ret_pick];
        end
      end else if (pick_err) begin
        amo_op_kind <= SPW_PK_AMO_RET;
        amo_op_id   <= fe_id;
        amo_op_err  <= fe_e_lanes;
        amo_op_data <= {SPW_WORD_W{1'b0}};
      end else if (pick_loc) begin
        amo_op_kind <= SPW_PK_AMO;
        amo_op_id <= fe_id;
        amo_op_cache <= !fe_amo_s_lanes[loc_pick];
        amo_op_lanes <= ONE_LANE << loc_pick;
      end else begin
        amo_op_kind <= SPW_PK_FLUSH;
        amo_op_id <= fe_id;
        amo_op_cache <= 1'b1;
        amo_op_line <= fl_line;
      end
    end
  end

  // request bookkeeping
  wire [LANES-1:0] pt_lane_oh = ONE_LANE << pt_lane;
  wire alu_busy = pt_valid || pb_valid || a1_valid || p4_valid || a2_valid;
  wire snd_load;

  assign amo_done = act_q && !err_q && (loc_q == {LANES{1'b0}})
      && (fl_q == {LANES{1'b0}}) && (snd_q == {LANES{1'b0}}) && !at_valid && !alu_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q <= 1'b0;
      err_q <= 1'b0;
      loc_q <= {LANES{1'b0}};
      fl_q <= {LANES{1'b0}};
      snd_q <= {LANES{1'b0}};
      retry_q <= {RETRY_W{1'b0}};
    end else begin
      if (start) begin
        act_q <= 1'b1;
        err_q <= fe_e_lanes != {LANES{1'b0}};
        loc_q <= fe_amo_s_lanes | (local_scope ? fe_amo_c_lanes : {LANES{1'b0}});
        fl_q  <= local_scope ? {LANES{1'b0}} : fe_amo_c_lanes;
        snd_q <= local_scope ? {LANES{1'b0}} : fe_amo_c_lanes;
      end else begin
        if (amo_done) begin
          act_q <= 1'b0;
        end
        if (grant && opk_q == OPK_ERR) begin
          err_q <= 1'b0;
        end
        loc_q <= (loc_q & ~loc_granted) | ((nack && !pt_flush) ? pt_lane_oh : {LANES{1'b0}});
        fl_q  <= (fl_q & ~fl_granted) | ((nack && pt_flush) ? pt_group : {LANES{1'b0}});
        if (snd_load) begin
          snd_q[snd_pick] <= 1'b0;
        end
      end
      if (nack) begin
        retry_q <= RETRY_WAIT;
      end else if (!may_retry) begin
        retry_q <= retry_q - 1'b1;
      end
    end
  end

  // shadow pipeline
  wire [SPW_BANKS-1:0] p5_bank_oh = ONE_BANK << p5_sel[SPW_SEL_W-1:SPW_WORD_SEL_W];
  wire [SPW_BANK_BYTES-1:0] p5_wbe = {{(SPW_BANK_BYTES - SPW_STRB_W) {1'b0}}, {SPW_STRB_W{1'b1}}}
      << (p5_sel[SPW_WORD_SEL_W-1:0] * SPW_STRB_W);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pt_valid <= 1'b0;
      pt_flush <= 1'b0;
      pb_valid <= 1'b0;
      a1_valid <= 1'b0;
      p4_valid <= 1'b0;
    end else begin
      pt_valid <= grant && (opk_q == OPK_AMO || opk_q == OPK_FLUSH);
      pt_flush <= grant && opk_q == OPK_FLUSH;
      pb_valid <= t_ok && !pt_flush;
      a1_valid <= pb_valid;
      p4_valid <= a1_valid;
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      pt_cache <= amo_op_cache;
      pt_lane  <= op_lane_q;
      pt_sel   <= amo_op_sel;
      pt_row   <= amo_op_row;
      pt_group <= op_group_q;
    end
    if (t_ok) begin
      pb_lane <= pt_lane;
      pb_sel  <= pt_sel;
      pb_row  <= pt_cache ? t_amo_row : pt_row;
    end
    if (pb_valid) begin
      a1_op <= fe_amo_op;
      a1_old <= b_bk_rdata[pb_sel*SPW_WORD_W+:SPW_WORD_W];
      a1_operand <= fe_amo_wdata[pb_lane*SPW_WORD_W+:SPW_WORD_W];
      a1_cmp <= fe_amo_cmp[pb_lane*SPW_WORD_W+:SPW_WORD_W];
      p3_sel <= pb_sel;
      p3_row <= pb_row;
    end
    p4_sel <= p3_sel;
    p4_row <= p3_row;
    p5_sel <= p4_sel;
    p5_row <= p4_row;
  end

  // result push into the write queue
  assign a_bk_wr = a2_valid ? p5_bank_oh : {SPW_BANKS{1'b0}};
  assign a_bk_row = p5_row;
  assign a_bk_wdata = {(SPW_BANK_W / SPW_WORD_W) {a2_new}};
  assign a_bk_wbe = p5_wbe;

  // unanswered far atomics per epoch
  // A slot reached by E in the epoch_adv cycle is reported old at once, one
  // cycle ahead of its mark, so that no lane or READ of the new E passes it.
  always @* begin
    amo_unans_ep  = {SPW_EPOCHS{1'b0}};
    amo_old_unans = {SPW_EPOCHS{1'b0}};
    for (slot = 0; slot < SPW_FAR_AMOS; slot = slot + 1) begin
      if (sl_busy[slot] && !sl_done[slot]) begin
        if (sl_old[slot] || (epoch_adv && sl_epoch[slot] == fence_e)) begin
          amo_old_unans[sl_epoch[slot]] = 1'b1;
        end else begin
          amo_unans_ep[sl_epoch[slot]] = 1'b1;
        end
      end
    end
  end

  // far sends
  // Ordering rule 2 holds a lane while a write of its block is in flight, and
  // rule 3 while a load group or far atomic of an older epoch is unanswered.
  // A lane also waits, as a READ does, while a system acquire has not yet sent
  // its FENCE.
  wire [SPW_BLOCK_W-1:0] snd_block = snd_addr[WADDR_W-1:SPW_WIDX_W-1];
  wire [SPW_EPOCHS-1:0] e_oh = {{(SPW_EPOCHS - 1) {1'b0}}, 1'b1} << fence_e;
  wire older_unans = mshr_unans_old || ((mshr_unans_ep & ~e_oh) != {SPW_EPOCHS{1'b0}})
      || (amo_old_unans != {SPW_EPOCHS{1'b0}}) || ((amo_unans_ep & ~e_oh) != {SPW_EPOCHS{1'b0}});
  reg block_pend;

  always @* begin
    block_pend = 1'b0;
    for (pend = 0; pend < WB_PEND; pend = pend + 1) begin
      if (wb_pend_valid[pend] && wb_pend_block[pend*SPW_BLOCK_W+:SPW_BLOCK_W] == snd_block) begin
        block_pend = 1'b1;
      end
    end
  end

  wire flushes_done = (fl_q == {LANES{1'b0}}) && !(pt_valid && pt_flush);
  assign snd_load = FAR && act_q && (snd_q != {LANES{1'b0}}) && flushes_done
      && (!at_valid || at_ready) && !(&sl_busy) && !block_pend && !older_unans
      && !fence_read_hold;

  reg [WADDR_W-1:0] at_waddr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_valid <= 1'b0;
    end else if (snd_load) begin
      at_valid <= 1'b1;
    end else if (at_ready) begin
      at_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (snd_load) begin
      at_slot <= free_pick;
      at_waddr <= snd_addr;
      at_op <= fe_amo_op;
      at_operand <= fe_amo_wdata[snd_pick*SPW_WORD_W+:SPW_WORD_W];
      at_cmp <= fe_amo_cmp[snd_pick*SPW_WORD_W+:SPW_WORD_W];
      at_scope <= fe_amo_scope;
    end
  end

  assign at_addr = {at_waddr, 2'b00};

  // slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_busy <= {SPW_FAR_AMOS{1'b0}};
      sl_done <= {SPW_FAR_AMOS{1'b0}};
      sl_err  <= {SPW_FAR_AMOS{1'b0}};
      sl_old  <= {SPW_FAR_AMOS{1'b0}};
      for (slot = 0; slot < SPW_FAR_AMOS; slot = slot + 1) begin
        sl_epoch[slot] <= {SPW_EPOCH_W{1'b0}};
      end
      err_atomic <= 1'b0;
    end else begin
      for (slot = 0; slot < SPW_FAR_AMOS; slot = slot + 1) begin
        if (epoch_adv && sl_epoch[slot] == fence_e) begin
          sl_old[slot] <= 1'b1;
        end
      end
      if (snd_load) begin
        sl_busy[free_pick]  <= 1'b1;
        sl_old[free_pick]   <= 1'b0;
        sl_epoch[free_pick] <= fence_e;
      end
      if (l2a_valid) begin
        sl_done[l2a_slot] <= 1'b1;
        sl_err[l2a_slot]  <= l2a_err;
      end
      if (grant && opk_q == OPK_RET) begin
        sl_busy[op_slot_q] <= 1'b0;
        sl_done[op_slot_q] <= 1'b0;
      end
      err_atomic <= l2a_valid && l2a_err;
    end
  end

  always @(posedge clk) begin
    if (snd_load) begin
      sl_id[free_pick]   <= fe_id;
      sl_lane[free_pick] <= snd_pick;
      sl_addr[free_pick] <= snd_addr;
    end
    if (l2a_valid) begin
      sl_data[l2a_slot] <= l2a_data;
      err_atomic_addr   <= {sl_addr[l2a_slot], 2'b00};
    end
  end

endmodule
