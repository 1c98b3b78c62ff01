module spw_wb #(
    parameter FIFO = 64,
    parameter WBB  = 4
) (
    clk,
    rst_n,
    fifo_cr_avail,
    wbb_cr_avail,
    d_fifo_take,
    d_wbb_take,
    t_fifo_give,
    t_wbb_give,
    wb_admit_ok,
    fe_store_wait,
    wb_op_valid,
    wb_op_set,
    wb_op_way,
    wb_op_tag,
    wb_op_slot,
    wb_op_grant,
    t_wb_enq_valid,
    t_wb_enq_set,
    t_wb_enq_way,
    t_wb_enq_tag,
    t_wb_cap_valid,
    t_wb_cap_kind,
    t_wb_cap_slot,
    t_wb_cap_set,
    t_wb_cap_way,
    t_wb_cap_tag,
    t_wb_cap_mask,
    t_wb_cap_epoch,
    t_wb_cap_old,
    t_wb_nack_valid,
    t_wb_nack_pending,
    t_wb_nack_slot,
    b_wb_cap_data,
    fence_e,
    epoch_adv,
    mshr_unsent_ep,
    mshr_old_unsent,
    fence_drain,
    fence_scope,
    fence_err_clear,
    wr_valid,
    wr_ready,
    wr_block,
    wr_mask,
    wr_data,
    wr_scope,
    l2w_ack,
    l2w_err,
    wb_pend_valid,
    wb_pend_block,
    wb_old_ep,
    wb_empty,
    wb_count,
    wb_write_err,
    err_write,
    err_write_addr
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

  localparam FIFO_W = $clog2(FIFO);
  localparam WBB_W = $clog2(WBB);
  localparam COUNT_W = FIFO_W + 1;
  localparam WBB_COUNT_W = WBB_W + 1;
  localparam HALF_BYTES = SPW_L2_MASK_W;
  localparam PEND = 2 * WBB;
  localparam OUT_W = 8;
  localparam WR_REC = 64;
  localparam WR_REC_W = 6;
  localparam [OUT_W-1:0] OUT_MAX = WR_REC;
  localparam BACKOFF_W = 3;
  localparam [BACKOFF_W-1:0] RETRY_GAP = 3'd6;
  localparam [COUNT_W-1:0] FIFO_FULL = FIFO[COUNT_W-1:0];
  localparam ADMIT_ROOM = FIFO - SPW_STORE_ADMIT;
  localparam [COUNT_W-1:0] ADMIT_LIMIT = ADMIT_ROOM[COUNT_W-1:0];
  localparam [WBB_COUNT_W-1:0] WBB_FULL = WBB[WBB_COUNT_W-1:0];
  localparam BLOCK_OFFSET_W = SPW_ADDR_W - SPW_BLOCK_W;
  localparam WAY_CODES = 1 << SPW_WAY_W;

  input wire clk;
  input wire rst_n;

  output wire fifo_cr_avail;
  output wire wbb_cr_avail;
  input wire d_fifo_take;
  input wire d_wbb_take;
  input wire t_fifo_give;
  input wire t_wbb_give;
  output wire wb_admit_ok;
  input wire fe_store_wait;

  output wire wb_op_valid;
  output wire [SPW_SET_W-1:0] wb_op_set;
  output wire [SPW_WAY_W-1:0] wb_op_way;
  output wire [SPW_TAG_W-1:0] wb_op_tag;
  output wire [FIFO_W-1:0] wb_op_slot;
  input wire wb_op_grant;

  input wire t_wb_enq_valid;
  input wire [SPW_SET_W-1:0] t_wb_enq_set;
  input wire [SPW_WAY_W-1:0] t_wb_enq_way;
  input wire [SPW_TAG_W-1:0] t_wb_enq_tag;

  input wire t_wb_cap_valid;
  input wire [SPW_CAP_W-1:0] t_wb_cap_kind;
  // claim captures are matched on (set, way, tag), so the echoed slot is
  // only checked by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [FIFO_W-1:0] t_wb_cap_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SPW_SET_W-1:0] t_wb_cap_set;
  input wire [SPW_WAY_W-1:0] t_wb_cap_way;
  input wire [SPW_TAG_W-1:0] t_wb_cap_tag;
  input wire [SPW_LINE_BYTES-1:0] t_wb_cap_mask;
  input wire [SPW_EPOCH_W-1:0] t_wb_cap_epoch;
  input wire t_wb_cap_old;
  input wire t_wb_nack_valid;
  input wire t_wb_nack_pending;
  input wire [FIFO_W-1:0] t_wb_nack_slot;
  input wire [SPW_LINE_W-1:0] b_wb_cap_data;

  input wire [SPW_EPOCH_W-1:0] fence_e;
  input wire epoch_adv;
  input wire [SPW_EPOCHS-1:0] mshr_unsent_ep;
  input wire [SPW_EPOCHS-1:0] mshr_old_unsent;
  input wire fence_drain;
  input wire [SPW_SCOPE_W-1:0] fence_scope;
  input wire fence_err_clear;

  output wire wr_valid;
  input wire wr_ready;
  output wire [SPW_BLOCK_W-1:0] wr_block;
  output wire [SPW_L2_MASK_W-1:0] wr_mask;
  output wire [SPW_L2_DATA_W-1:0] wr_data;
  output wire [SPW_SCOPE_W-1:0] wr_scope;
  input wire l2w_ack;
  input wire l2w_err;

  output wire [PEND-1:0] wb_pend_valid;
  output wire [PEND*SPW_BLOCK_W-1:0] wb_pend_block;
  output wire [SPW_EPOCHS-1:0] wb_old_ep;
  output wire wb_empty;
  output wire [COUNT_W-1:0] wb_count;
  output wire wb_write_err;
  output wire err_write;
  output wire [SPW_ADDR_W-1:0] err_write_addr;

  integer i;

  // dirty fifo, oldest entry at index 0
  reg [SPW_SET_W-1:0] fifo_set[0:FIFO-1];
  reg [SPW_WAY_W-1:0] fifo_way[0:FIFO-1];
  reg [SPW_TAG_W-1:0] fifo_tag[0:FIFO-1];
  reg [FIFO-1:0] fifo_valid;
  reg [COUNT_W-1:0] fifo_count;
  reg [COUNT_W-1:0] fifo_resv;

  // claim in flight
  reg claim_resv;
  reg claim_inflight;
  reg claim_drain;
  reg [SPW_SCOPE_W-1:0] claim_scope;
  reg [SPW_SET_W-1:0] claim_set;
  reg [SPW_WAY_W-1:0] claim_way;
  reg [SPW_TAG_W-1:0] claim_tag;
  reg [FIFO_W-1:0] claim_slot;
  reg [FIFO_W-1:0] claim_seq;
  reg [BACKOFF_W-1:0] claim_backoff;

  // write-back buffer
  reg [WBB-1:0] wbb_valid;
  reg [WBB-1:0] wbb_data_ok;
  reg [WBB-1:0] wbb_old;
  reg [1:0] wbb_dirty[0:WBB-1];
  reg [1:0] wbb_sent[0:WBB-1];
  reg [SPW_LINE_BYTES-1:0] wbb_mask[0:WBB-1];
  reg [SPW_LINE_ADDR_W-1:0] wbb_line[0:WBB-1];
  reg [SPW_LINE_W-1:0] wbb_data[0:WBB-1];
  reg [SPW_EPOCH_W-1:0] wbb_epoch[0:WBB-1];
  reg [SPW_SCOPE_W-1:0] wbb_scope[0:WBB-1];
  reg [WBB-1:0] wbb_before[0:WBB-1];
  reg [WBB_COUNT_W-1:0] wbb_used;
  reg [WBB_COUNT_W-1:0] wbb_ext;
  reg b_cap_valid;
  reg [WBB_W-1:0] b_cap_idx;

  // l2 writes
  reg wr_stuck;
  reg [WBB_W-1:0] wr_idx_q;
  reg [OUT_W-1:0] wr_out;
  reg [SPW_BLOCK_W-1:0] wr_rec_block[0:WR_REC-1];
  reg [WR_REC_W-1:0] wr_rec_head;
  reg [WR_REC_W-1:0] wr_rec_tail;

  // t-stage messages
  wire cap_claim = t_wb_cap_valid & (t_wb_cap_kind == SPW_CAP_CLAIM);
  wire cap_ext = t_wb_cap_valid & (t_wb_cap_kind != SPW_CAP_CLAIM);
  wire claim_echo = claim_inflight & (t_wb_nack_slot == claim_slot);
  wire nack_retry = t_wb_nack_valid & t_wb_nack_pending & claim_echo;
  wire nack_drop = t_wb_nack_valid & ~t_wb_nack_pending & claim_echo;
  wire claim_move = nack_retry & (claim_drain | fence_drain);

  // fifo removal and append
  // While a claim is in T the key comes from the claim registers, which hold
  // the same line as the T op. A capture matches on (set, way) alone, because
  // a frame with dirty bytes has exactly one entry and it carries the frame's
  // tag. Only a claim compares the tag, since its frame may have been refilled
  // after the grant.
  wire remove_req = t_wb_cap_valid | nack_drop | claim_move;
  wire [SPW_SET_W-1:0] key_set = claim_inflight ? claim_set : t_wb_cap_set;
  wire [SPW_WAY_W-1:0] key_way = claim_inflight ? claim_way : t_wb_cap_way;
  wire [WAY_CODES-1:0] key_way_oh = {{(WAY_CODES - 1) {1'b0}}, 1'b1} << key_way;
  wire append = t_wb_enq_valid | claim_move;
  wire [SPW_SET_W-1:0] append_set = t_wb_enq_valid ? t_wb_enq_set : claim_set;
  wire [SPW_WAY_W-1:0] append_way = t_wb_enq_valid ? t_wb_enq_way : claim_way;
  wire [SPW_TAG_W-1:0] append_tag = t_wb_enq_valid ? t_wb_enq_tag : claim_tag;

  reg [FIFO-1:0] set_hit;
  reg [WAY_CODES*FIFO-1:0] way_hit;
  reg [FIFO-1:0] hit_at_or_before;
  reg [FIFO-1:0] at_count;
  reg [FIFO-1:0] below_count;
  integer way;
  integer span;

  always @(*) begin
    for (i = 0; i < FIFO; i = i + 1) begin
      set_hit[i] = fifo_valid[i] & (fifo_set[i] == key_set) &
          (~claim_inflight | (fifo_tag[i] == claim_tag));
      at_count[i] = fifo_count == i[COUNT_W-1:0];
      below_count[i] = fifo_count == i[COUNT_W-1:0] + 1'b1;
    end
  end

  // A prefix or of the hits is formed for every way code, and the key way
  // picks one at the end, because the victim way of an eviction comes late
  // from T.
  always @(*) begin
    for (way = 0; way < WAY_CODES; way = way + 1) begin
      for (i = 0; i < FIFO; i = i + 1) begin
        way_hit[way*FIFO+i] = set_hit[i] & (fifo_way[i] == way[SPW_WAY_W-1:0]);
      end
      for (span = 1; span < FIFO; span = span * 2) begin
        way_hit[way*FIFO+:FIFO] = way_hit[way*FIFO+:FIFO] | (way_hit[way*FIFO+:FIFO] << span);
      end
    end
    hit_at_or_before = {FIFO{1'b0}};
    for (way = 0; way < WAY_CODES; way = way + 1) begin
      if (key_way_oh[way]) begin
        hit_at_or_before = hit_at_or_before | way_hit[way*FIFO+:FIFO];
      end
    end
  end

  // entries behind the removed one move up by one
  wire [FIFO-1:0] fifo_shift = remove_req ? hit_at_or_before : {FIFO{1'b0}};
  wire removed = fifo_shift[FIFO-1];
  wire [FIFO-1:0] append_here = !append ? {FIFO{1'b0}} : (removed ? below_count : at_count);
  wire [FIFO-1:0] valid_shifted = (fifo_valid & ~fifo_shift) |
      ({1'b0, fifo_valid[FIFO-1:1]} & fifo_shift);

  always @(posedge clk) begin
    for (i = 0; i < FIFO - 1; i = i + 1) begin
      if (append_here[i]) begin
        fifo_set[i] <= append_set;
        fifo_way[i] <= append_way;
        fifo_tag[i] <= append_tag;
      end else if (fifo_shift[i]) begin
        fifo_set[i] <= fifo_set[i+1];
        fifo_way[i] <= fifo_way[i+1];
        fifo_tag[i] <= fifo_tag[i+1];
      end
    end
    if (append_here[FIFO-1]) begin
      fifo_set[FIFO-1] <= append_set;
      fifo_way[FIFO-1] <= append_way;
      fifo_tag[FIFO-1] <= append_tag;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_valid <= {FIFO{1'b0}};
      fifo_count <= {COUNT_W{1'b0}};
    end else begin
      fifo_valid <= valid_shifted | append_here;
      fifo_count <= fifo_count - {{(COUNT_W - 1) {1'b0}}, removed} +
          {{(COUNT_W - 1) {1'b0}}, append};
    end
  end

  // fifo credits
  wire [COUNT_W:0] fifo_claimed = {1'b0, fifo_count} + {1'b0, fifo_resv};
  assign fifo_cr_avail = fifo_claimed < {1'b0, FIFO_FULL};
  assign wb_admit_ok = fifo_claimed <= {1'b0, ADMIT_LIMIT};
  assign wb_count = fifo_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_resv <= {COUNT_W{1'b0}};
    end else begin
      fifo_resv <= fifo_resv + {{(COUNT_W - 1) {1'b0}}, d_fifo_take} -
          {{(COUNT_W - 1) {1'b0}}, t_fifo_give} - {{(COUNT_W - 1) {1'b0}}, t_wb_enq_valid};
    end
  end

  // write-back buffer credits
  wire [WBB_COUNT_W-1:0] wbb_unres = WBB_FULL - wbb_used - wbb_ext -
      {{(WBB_COUNT_W - 1) {1'b0}}, claim_resv};
  wire [WBB_COUNT_W-1:0] wbb_take = {{(WBB_COUNT_W - 1) {1'b0}}, d_wbb_take};
  assign wbb_cr_avail = wbb_unres != {WBB_COUNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbb_ext <= {WBB_COUNT_W{1'b0}};
    end else begin
      wbb_ext <= wbb_ext + wbb_take - {{(WBB_COUNT_W - 1) {1'b0}}, t_wbb_give} -
          {{(WBB_COUNT_W - 1) {1'b0}}, cap_ext};
    end
  end

  // claim presentation
  wire claim_need = fence_drain | fe_store_wait | ~fifo_cr_avail;
  wire claim_grant = wb_op_valid & wb_op_grant;

  assign wb_op_valid = claim_resv & ~claim_inflight & fifo_valid[0] & claim_need &
      (fence_drain | (claim_backoff == {BACKOFF_W{1'b0}}));
  assign wb_op_set = fifo_set[0];
  assign wb_op_way = fifo_way[0];
  assign wb_op_tag = fifo_tag[0];
  assign wb_op_slot = claim_seq;

  // A buffer entry is kept for the next claim while there are dirty lines,
  // leaving one entry to evictions unless a claim is needed now.
  wire claim_room = claim_need ? (wbb_unres > wbb_take) : (wbb_unres > wbb_take + 1'b1);
  wire claim_grab = (~claim_resv | claim_inflight) & fifo_valid[0] & claim_room;
  wire claim_yield = claim_resv & ~claim_inflight & ~claim_grant &
      (~fifo_valid[0] | (~claim_need & (wbb_unres <= wbb_take)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_resv <= 1'b0;
      claim_inflight <= 1'b0;
      claim_seq <= {FIFO_W{1'b0}};
      claim_backoff <= {BACKOFF_W{1'b0}};
    end else begin
      if (claim_grab) begin
        claim_resv <= 1'b1;
      end else if (claim_inflight || claim_yield) begin
        claim_resv <= 1'b0;
      end

      claim_inflight <= claim_grant;
      if (claim_grant) begin
        claim_seq <= claim_seq + 1'b1;
      end

      if (nack_retry && !claim_move) begin
        claim_backoff <= RETRY_GAP;
      end else if (claim_backoff != {BACKOFF_W{1'b0}}) begin
        claim_backoff <= claim_backoff - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (claim_grant) begin
      claim_set   <= wb_op_set;
      claim_way   <= wb_op_way;
      claim_tag   <= wb_op_tag;
      claim_slot  <= claim_seq;
      claim_drain <= fence_drain;
      claim_scope <= fence_scope;
    end
  end

  // free entry for the next capture
  reg [WBB_W-1:0] cap_idx;

  always @(*) begin
    cap_idx  = {WBB_W{1'b0}};
    wbb_used = {WBB_COUNT_W{1'b0}};
    for (i = WBB - 1; i >= 0; i = i - 1) begin
      if (!wbb_valid[i]) begin
        cap_idx = i[WBB_W-1:0];
      end
      wbb_used = wbb_used + {{(WBB_COUNT_W - 1) {1'b0}}, wbb_valid[i]};
    end
  end

  // entries that may send
  // Entries of different lines may pass each other. An entry held by rule 3
  // must not block a younger one whose line a held load group waits to read.
  reg [1:0] todo[0:WBB-1];
  reg [WBB-1:0] wbb_open;
  reg [WBB*SPW_EPOCH_W-1:0] wbb_epochs;
  reg [WBB-1:0] data_in;
  wire [WBB-1:0] wr_hold;
  reg [WBB-1:0] line_behind;
  reg [WBB-1:0] wr_ready_vec;
  reg [WBB-1:0] wr_pick;
  reg [WBB_W-1:0] pick_idx;
  integer k;

  always @(*) begin
    for (i = 0; i < WBB; i = i + 1) begin
      todo[i] = wbb_dirty[i] & ~wbb_sent[i];
      wbb_open[i] = wbb_valid[i] & (|todo[i]);
      wbb_epochs[i*SPW_EPOCH_W+:SPW_EPOCH_W] = wbb_epoch[i];
    end
  end

  spw_write_hold #(
      .ENTRIES(WBB)
  ) u_hold (
      .fence_e    (fence_e),
      .epoch_adv  (epoch_adv),
      .load_ep    (mshr_unsent_ep),
      .load_old_ep(mshr_old_unsent),
      .entry_epoch(wbb_epochs),
      .entry_old  (wbb_old),
      .entry_open (wbb_open),
      .entry_hold (wr_hold),
      .old_open_ep(wb_old_ep)
  );

  always @(*) begin
    for (i = 0; i < WBB; i = i + 1) begin
      data_in[i] = wbb_data_ok[i] | (b_cap_valid & (b_cap_idx == i[WBB_W-1:0]));
      line_behind[i] = 1'b0;
      for (k = 0; k < WBB; k = k + 1) begin
        if (wbb_before[i][k] && wbb_valid[k] && wbb_line[k] == wbb_line[i]) begin
          line_behind[i] = 1'b1;
        end
      end
      wr_ready_vec[i] = wbb_valid[i] & data_in[i] & (|todo[i]) & ~wr_hold[i] & ~line_behind[i];
    end
    pick_idx = {WBB_W{1'b0}};
    for (i = WBB - 1; i >= 0; i = i - 1) begin
      wr_pick[i] = wr_ready_vec[i] & ~(|(wr_ready_vec & wbb_before[i]));
      if (wr_pick[i]) begin
        pick_idx = i[WBB_W-1:0];
      end
    end
  end

  // the next write
  wire [WBB_W-1:0] wr_idx = wr_stuck ? wr_idx_q : pick_idx;
  wire [1:0] wr_todo = todo[wr_idx];
  wire wr_half = ~wr_todo[0];

  assign wr_valid = wr_stuck | ((|wr_ready_vec) & (wr_out != OUT_MAX));
  wire wr_accept = wr_valid & wr_ready;
  wire wr_last = ~(wr_todo[0] & wr_todo[1]);

  reg [WBB-1:0] wbb_free;
  always @(*) begin
    for (i = 0; i < WBB; i = i + 1) begin
      wbb_free[i] = wbb_valid[i] & data_in[i] & ((todo[i] == 2'b00) |
          (wr_accept & wr_last & (wr_idx == i[WBB_W-1:0])));
    end
  end

  // write fields
  // Every entry forms its own next WRITE from registered state, and a one-hot
  // form of wr_idx picks one, so the hold and the pick reach the port through
  // a single AND-OR instead of the index decode and the half select.
  // A line may send from B, straight from the bank read data. If it is not
  // taken there, the same data is in the buffer from the next cycle.
  reg [WBB-1:0] wr_first;
  reg [WBB-1:0] wr_sel;
  reg entry_half;
  reg [SPW_LINE_W-1:0] entry_line;
  reg [SPW_BLOCK_W-1:0] wr_block_sel;
  reg [SPW_L2_MASK_W-1:0] wr_mask_sel;
  reg [SPW_L2_DATA_W-1:0] wr_data_sel;
  reg [SPW_SCOPE_W-1:0] wr_scope_sel;

  // wr_idx as one-hot, entry 0 when nothing is picked
  always @(*) begin
    wr_first[0] = wr_pick[0] | ~(|wr_pick[WBB-1:1]);
    for (i = 1; i < WBB; i = i + 1) begin
      wr_first[i] = wr_pick[i] & ~(|(wr_pick & ((1 << i) - 1)));
    end
    for (i = 0; i < WBB; i = i + 1) begin
      wr_sel[i] = wr_stuck ? (wr_idx_q == i[WBB_W-1:0]) : wr_first[i];
    end

    // fields of the selected entry
    wr_block_sel = {SPW_BLOCK_W{1'b0}};
    wr_mask_sel  = {SPW_L2_MASK_W{1'b0}};
    wr_data_sel  = {SPW_L2_DATA_W{1'b0}};
    wr_scope_sel = {SPW_SCOPE_W{1'b0}};
    for (i = 0; i < WBB; i = i + 1) begin
      entry_half = ~todo[i][0];
      entry_line = (b_cap_valid & (b_cap_idx == i[WBB_W-1:0])) ? b_wb_cap_data : wbb_data[i];
      wr_block_sel = wr_block_sel | ({SPW_BLOCK_W{wr_sel[i]}} & {wbb_line[i], entry_half});
      wr_mask_sel = wr_mask_sel | ({SPW_L2_MASK_W{wr_sel[i]}} &
          (entry_half ? wbb_mask[i][SPW_LINE_BYTES-1:HALF_BYTES] : wbb_mask[i][HALF_BYTES-1:0]));
      wr_data_sel = wr_data_sel | ({SPW_L2_DATA_W{wr_sel[i]}} &
          (entry_half ? entry_line[SPW_LINE_W-1:SPW_L2_DATA_W] : entry_line[SPW_L2_DATA_W-1:0]));
      wr_scope_sel = wr_scope_sel | ({SPW_SCOPE_W{wr_sel[i]}} & wbb_scope[i]);
    end
  end

  assign wr_block = wr_block_sel;
  assign wr_mask  = wr_mask_sel;
  assign wr_data  = wr_data_sel;
  assign wr_scope = wr_scope_sel;

  // capture at t, data in b
  wire [1:0] cap_dirty = {
    |t_wb_cap_mask[SPW_LINE_BYTES-1:HALF_BYTES], |t_wb_cap_mask[HALF_BYTES-1:0]
  };
  wire [SPW_SCOPE_W-1:0] cap_scope = (cap_claim & claim_drain) ? claim_scope : SPW_SCOPE_TILE;
  wire cap_old = t_wb_cap_old | (epoch_adv & (t_wb_cap_epoch == fence_e));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbb_valid <= {WBB{1'b0}};
      wbb_data_ok <= {WBB{1'b0}};
      wbb_old <= {WBB{1'b0}};
      for (i = 0; i < WBB; i = i + 1) begin
        wbb_sent[i]   <= 2'b00;
        wbb_before[i] <= {WBB{1'b0}};
      end
      b_cap_valid <= 1'b0;
      b_cap_idx   <= {WBB_W{1'b0}};
    end else begin
      if (epoch_adv) begin
        for (i = 0; i < WBB; i = i + 1) begin
          if (wbb_valid[i] && wbb_epoch[i] == fence_e) begin
            wbb_old[i] <= 1'b1;
          end
        end
      end

      if (wr_accept) begin
        wbb_sent[wr_idx][wr_half] <= 1'b1;
      end
      wbb_valid <= wbb_valid & ~wbb_free;

      if (t_wb_cap_valid) begin
        wbb_valid[cap_idx] <= 1'b1;
        wbb_data_ok[cap_idx] <= 1'b0;
        wbb_old[cap_idx] <= cap_old;
        wbb_sent[cap_idx] <= 2'b00;
        for (i = 0; i < WBB; i = i + 1) begin
          wbb_before[i][cap_idx] <= 1'b0;
        end
        wbb_before[cap_idx] <= wbb_valid & ~wbb_free;
      end
      b_cap_valid <= t_wb_cap_valid;
      b_cap_idx   <= cap_idx;
      if (b_cap_valid) begin
        wbb_data_ok[b_cap_idx] <= 1'b1;
      end
    end
  end

  // Evictions record the epoch of the op that made them. A set-park replay
  // keeps its own older epoch and carries only stores older than itself, and
  // tagging it with E would hold its WRITE behind the reload of the same line.
  always @(posedge clk) begin
    if (t_wb_cap_valid) begin
      wbb_dirty[cap_idx] <= cap_dirty;
      wbb_mask[cap_idx]  <= t_wb_cap_mask;
      wbb_line[cap_idx]  <= {t_wb_cap_tag, t_wb_cap_set};
      wbb_epoch[cap_idx] <= t_wb_cap_epoch;
      wbb_scope[cap_idx] <= cap_scope;
    end
    if (b_cap_valid) begin
      wbb_data[b_cap_idx] <= b_wb_cap_data;
    end
  end

  // blocks with a write not yet accepted
  genvar g;
  generate
    for (g = 0; g < PEND; g = g + 1) begin : g_pend
      assign wb_pend_valid[g] = wbb_valid[g/2] & wbb_dirty[g/2][g%2] & ~wbb_sent[g/2][g%2];
      assign wb_pend_block[g*SPW_BLOCK_W+:SPW_BLOCK_W] = {wbb_line[g/2], (g % 2) == 1};
    end
  endgenerate

  // acknowledgments and errors
  wire ack_take = l2w_ack & (wr_out != {OUT_W{1'b0}});
  wire ack_last = l2w_ack & (wr_out == {{(OUT_W - 1) {1'b0}}, 1'b1});
  reg  write_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_stuck <= 1'b0;
      wr_idx_q <= {WBB_W{1'b0}};
      wr_out <= {OUT_W{1'b0}};
      write_err_q <= 1'b0;
    end else begin
      wr_stuck <= wr_valid & ~wr_ready;
      wr_idx_q <= wr_idx;
      wr_out   <= wr_out + {{(OUT_W - 1) {1'b0}}, wr_accept} - {{(OUT_W - 1) {1'b0}}, ack_take};
      if (fence_err_clear) begin
        write_err_q <= 1'b0;
      end else if (err_write) begin
        write_err_q <= 1'b1;
      end
    end
  end

  // blocks of accepted writes in acknowledgment order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_rec_head <= {WR_REC_W{1'b0}};
      wr_rec_tail <= {WR_REC_W{1'b0}};
    end else begin
      if (wr_accept) begin
        wr_rec_tail <= wr_rec_tail + 1'b1;
      end
      if (ack_take) begin
        wr_rec_head <= wr_rec_head + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_accept) begin
      wr_rec_block[wr_rec_tail] <= wr_block;
    end
  end

  assign err_write = l2w_ack & l2w_err;
  assign err_write_addr = {wr_rec_block[wr_rec_head], {BLOCK_OFFSET_W{1'b0}}};

  // The last acknowledgment counts in its own cycle, so a release can end
  // there. Its error is shown at once and taken by that release's clear.
  assign wb_write_err = write_err_q | err_write;
  assign wb_empty = ~fifo_valid[0] & (wbb_used == {WBB_COUNT_W{1'b0}}) &
      ((wr_out == {OUT_W{1'b0}}) | ack_last) & ~claim_inflight;

endmodule
