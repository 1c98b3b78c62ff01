module spw_wb_chk (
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
    wb_empty,
    wb_count,
    wb_write_err,
    err_write,
    err_write_addr,
    fifo_valid,
    fifo_set,
    fifo_way,
    fifo_tag,
    fifo_count,
    fifo_resv,
    claim_resv,
    claim_inflight,
    claim_slot,
    claim_set,
    claim_way,
    claim_tag,
    nack_drop,
    removed,
    append,
    wbb_used,
    wbb_ext,
    wr_out,
    wr_accept,
    wbb_valid,
    wbb_line,
    wr_rec_block,
    wr_rec_head,
    wbb_old,
    wbb_epoch,
    wbb_dirty,
    wbb_sent
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

  localparam COUNT_W = SPW_FIFO_W + 1;
  localparam WBB_COUNT_W = SPW_WBB_W + 1;
  localparam PEND = 2 * SPW_WBB;
  localparam OUT_W = 8;
  localparam WR_REC = 64;
  localparam WR_REC_W = 6;
  localparam STALL_W = 12;

  // the checker takes every port of the unit, whether it checks it or not.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire clk;
  input wire rst_n;
  input wire fifo_cr_avail;
  input wire wbb_cr_avail;
  input wire d_fifo_take;
  input wire d_wbb_take;
  input wire t_fifo_give;
  input wire t_wbb_give;
  input wire wb_admit_ok;
  input wire fe_store_wait;
  input wire wb_op_valid;
  input wire [SPW_SET_W-1:0] wb_op_set;
  input wire [SPW_WAY_W-1:0] wb_op_way;
  input wire [SPW_TAG_W-1:0] wb_op_tag;
  input wire [SPW_FIFO_W-1:0] wb_op_slot;
  input wire wb_op_grant;
  input wire t_wb_enq_valid;
  input wire [SPW_SET_W-1:0] t_wb_enq_set;
  input wire [SPW_WAY_W-1:0] t_wb_enq_way;
  input wire [SPW_TAG_W-1:0] t_wb_enq_tag;
  input wire t_wb_cap_valid;
  input wire [SPW_CAP_W-1:0] t_wb_cap_kind;
  input wire [SPW_FIFO_W-1:0] t_wb_cap_slot;
  input wire [SPW_SET_W-1:0] t_wb_cap_set;
  input wire [SPW_WAY_W-1:0] t_wb_cap_way;
  input wire [SPW_TAG_W-1:0] t_wb_cap_tag;
  input wire [SPW_LINE_BYTES-1:0] t_wb_cap_mask;
  input wire [SPW_EPOCH_W-1:0] t_wb_cap_epoch;
  input wire t_wb_cap_old;
  input wire t_wb_nack_valid;
  input wire t_wb_nack_pending;
  input wire [SPW_FIFO_W-1:0] t_wb_nack_slot;
  input wire [SPW_LINE_W-1:0] b_wb_cap_data;
  input wire [SPW_EPOCH_W-1:0] fence_e;
  input wire epoch_adv;
  input wire [SPW_EPOCHS-1:0] mshr_unsent_ep;
  input wire [SPW_EPOCHS-1:0] mshr_old_unsent;
  input wire fence_drain;
  input wire [SPW_SCOPE_W-1:0] fence_scope;
  input wire fence_err_clear;
  input wire wr_valid;
  input wire wr_ready;
  input wire [SPW_BLOCK_W-1:0] wr_block;
  input wire [SPW_L2_MASK_W-1:0] wr_mask;
  input wire [SPW_L2_DATA_W-1:0] wr_data;
  input wire [SPW_SCOPE_W-1:0] wr_scope;
  input wire l2w_ack;
  input wire l2w_err;
  input wire [PEND-1:0] wb_pend_valid;
  input wire [PEND*SPW_BLOCK_W-1:0] wb_pend_block;
  input wire wb_empty;
  input wire [COUNT_W-1:0] wb_count;
  input wire wb_write_err;
  input wire err_write;
  input wire [SPW_ADDR_W-1:0] err_write_addr;
  input wire [SPW_FIFO-1:0] fifo_valid;
  input wire [SPW_SET_W-1:0] fifo_set[0:SPW_FIFO-1];
  input wire [SPW_WAY_W-1:0] fifo_way[0:SPW_FIFO-1];
  input wire [SPW_TAG_W-1:0] fifo_tag[0:SPW_FIFO-1];
  input wire [COUNT_W-1:0] fifo_count;
  input wire [COUNT_W-1:0] fifo_resv;
  input wire claim_resv;
  input wire claim_inflight;
  input wire [SPW_FIFO_W-1:0] claim_slot;
  input wire [SPW_SET_W-1:0] claim_set;
  input wire [SPW_WAY_W-1:0] claim_way;
  input wire [SPW_TAG_W-1:0] claim_tag;
  input wire nack_drop;
  input wire removed;
  input wire append;
  input wire [WBB_COUNT_W-1:0] wbb_used;
  input wire [WBB_COUNT_W-1:0] wbb_ext;
  input wire [OUT_W-1:0] wr_out;
  input wire wr_accept;
  input wire [SPW_WBB-1:0] wbb_valid;
  input wire [SPW_LINE_ADDR_W-1:0] wbb_line[0:SPW_WBB-1];
  input wire [SPW_BLOCK_W-1:0] wr_rec_block[0:WR_REC-1];
  input wire [WR_REC_W-1:0] wr_rec_head;
  input wire [SPW_WBB-1:0] wbb_old;
  input wire [SPW_EPOCH_W-1:0] wbb_epoch[0:SPW_WBB-1];
  input wire [1:0] wbb_dirty[0:SPW_WBB-1];
  input wire [1:0] wbb_sent[0:SPW_WBB-1];
  /* verilator lint_on UNUSEDSIGNAL */

  // exactly once
  logic fifo_dup;
  always_comb begin
    fifo_dup = 1'b0;
    for (int a = 0; a < SPW_FIFO; a++) begin
      for (int b = a + 1; b < SPW_FIFO; b++) begin
        if (fifo_valid[a] && fifo_valid[b] && fifo_set[a] == fifo_set[b] &&
            fifo_way[a] == fifo_way[b]) begin
          fifo_dup = 1'b1;
        end
      end
    end
  end

  // Frames with a non-zero mask and no written-back flag, as the tag pipeline
  // reports them: an enqueue when the mask leaves zero, a capture when it is
  // cleared or its MSHR takes the flag, a dropped claim when the line is gone.
  localparam FRAMES = (1 << SPW_SET_W) * (1 << SPW_WAY_W);

  logic [FRAMES-1:0] dirty_frame;
  logic [SPW_TAG_W-1:0] dirty_tag[FRAMES];
  int dirty_count;
  logic [FRAMES-1:0] dirty_next;
  int dirty_count_next;
  int cap_frame;
  int enq_frame;
  int drop_frame;

  always_comb begin
    dirty_next = dirty_frame;
    dirty_count_next = dirty_count;
    cap_frame = {t_wb_cap_set, t_wb_cap_way};
    enq_frame = {t_wb_enq_set, t_wb_enq_way};
    drop_frame = {claim_set, claim_way};
    if (t_wb_cap_valid && dirty_next[cap_frame]) begin
      dirty_next[cap_frame] = 1'b0;
      dirty_count_next--;
    end
    if (nack_drop && dirty_next[drop_frame] && dirty_tag[drop_frame] == claim_tag) begin
      dirty_next[drop_frame] = 1'b0;
      dirty_count_next--;
    end
    if (t_wb_enq_valid && !dirty_next[enq_frame]) begin
      dirty_next[enq_frame] = 1'b1;
      dirty_count_next++;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_frame <= '0;
      dirty_count <= 0;
    end else begin
      dirty_frame <= dirty_next;
      dirty_count <= dirty_count_next;
      if (t_wb_enq_valid) dirty_tag[enq_frame] <= t_wb_enq_tag;
    end
  end

  logic fifo_frames_ok;
  always_comb begin
    fifo_frames_ok = 1'b1;
    for (int a = 0; a < SPW_FIFO; a++) begin
      if (fifo_valid[a] && !(dirty_frame[{fifo_set[a], fifo_way[a]}]
                             && dirty_tag[{fifo_set[a], fifo_way[a]}] == fifo_tag[a])) begin
        fifo_frames_ok = 1'b0;
      end
    end
  end

  logic [SPW_FIFO-1:0] fifo_shape;
  always_comb begin
    for (int a = 0; a < SPW_FIFO; a++) begin
      fifo_shape[a] = a < fifo_count;
    end
  end

  // lines with a write-back in progress, from capture to acknowledgment
  wire [SPW_LINE_ADDR_W-1:0] enq_line = {t_wb_enq_tag, t_wb_enq_set};
  logic enq_writing_back;
  always_comb begin
    enq_writing_back = 1'b0;
    for (int a = 0; a < SPW_WBB; a++) begin
      if (wbb_valid[a] && wbb_line[a] == enq_line) enq_writing_back = 1'b1;
    end
    for (int a = 0; a < WR_REC; a++) begin
      if (WR_REC_W'(a - int'(wr_rec_head)) < wr_out &&
          wr_rec_block[a][SPW_BLOCK_W-1:1] == enq_line) begin
        enq_writing_back = 1'b1;
      end
    end
  end

  logic [SPW_SET_W-1:0] enq_set_q;
  logic [SPW_WAY_W-1:0] enq_way_q;
  logic [SPW_TAG_W-1:0] enq_tag_q;
  always_ff @(posedge clk) begin
    enq_set_q <= t_wb_enq_set;
    enq_way_q <= t_wb_enq_way;
    enq_tag_q <= t_wb_enq_tag;
  end

  int enq_copies;
  always_comb begin
    enq_copies = 0;
    for (int a = 0; a < SPW_FIFO; a++) begin
      if (fifo_valid[a] && fifo_set[a] == enq_set_q && fifo_way[a] == enq_way_q &&
          fifo_tag[a] == enq_tag_q) begin
        enq_copies++;
      end
    end
  end

  wire cap_claim = t_wb_cap_valid && t_wb_cap_kind == SPW_CAP_CLAIM;
  wire claim_result = cap_claim || t_wb_nack_valid;

  default clocking cb @(posedge clk);
  endclocking
  // the unit comes up with random state, so nothing is checked before its
  // reset has been seen at a clock edge
  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  default disable iff (!rst_n || !armed);

  // fifo
  // every such frame is in the fifo exactly once, with its tag
  a_fifo_once :
  assert property (!fifo_dup);
  a_fifo_frames :
  assert property (fifo_frames_ok && int'(fifo_count) == dirty_count);
  a_fifo_shape :
  assert property (fifo_valid == fifo_shape);
  a_fifo_overflow :
  assert property (!(append && !removed && fifo_count == SPW_FIFO));
  a_fifo_credit :
  assert property ({1'b0, fifo_count} + {1'b0, fifo_resv} <= SPW_FIFO);
  a_enq_reserved :
  assert property (t_wb_enq_valid |-> fifo_resv != 0);
  a_fifo_give :
  assert property (t_fifo_give |-> fifo_resv != 0 && !t_wb_enq_valid);
  a_cap_found :
  assert property (t_wb_cap_valid && (|t_wb_cap_mask) |-> removed);
  a_one_t_msg :
  assert property ($onehot0({t_wb_cap_valid, t_wb_nack_valid}));
  a_enq_not_claim :
  assert property (!(t_wb_enq_valid && claim_result));

  // claims
  a_claim_reserved :
  assert property (wb_op_valid |-> claim_resv);
  a_claim_once :
  assert property (wb_op_valid |-> !claim_inflight);
  a_claim_result :
  assert property (claim_inflight |-> claim_result);
  a_claim_echo :
  assert property (claim_result |-> claim_inflight &&
      (cap_claim ? t_wb_cap_slot : t_wb_nack_slot) == claim_slot);

  // write-back buffer
  a_wbb_room :
  assert property (t_wb_cap_valid |-> wbb_used < SPW_WBB);
  a_wbb_credit :
  assert property (wbb_used + wbb_ext + claim_resv <= SPW_WBB);
  a_wbb_give :
  assert property (t_wbb_give |-> wbb_ext != 0);

  // E never comes round to an old entry with a write still to send
  logic old_reached;
  always_comb begin
    old_reached = 1'b0;
    for (int i = 0; i < SPW_WBB; i++) begin
      if (wbb_valid[i] && wbb_old[i] && (wbb_dirty[i] & ~wbb_sent[i]) != 2'b00 &&
          wbb_epoch[i] == fence_e) begin
        old_reached = 1'b1;
      end
    end
  end

  a_epoch_not_old :
  assert property (epoch_adv |-> !old_reached);

  // l2 writes
  a_wr_mask :
  assert property (wr_valid |-> wr_mask != '0);
  a_wr_stable :
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_block
  ) && $stable(
      wr_mask
  ) && $stable(
      wr_data
  ) && $stable(
      wr_scope
  ));
  a_ack_underflow :
  assert property (l2w_ack |-> wr_out != 0);
  a_rec_room :
  assert property (wr_accept |-> wr_out < WR_REC);
  a_rec_count :
  assert property (wr_out <= WR_REC);

  // a line dirtied again while its write-back is in progress is queued again
  a_redirty_queued :
  assert property (t_wb_enq_valid && enq_writing_back |=> enq_copies == 1);
  a_empty :
  assert property (wb_empty |-> fifo_count == 0 && wbb_used == 0
                   && (wr_out == 0 || (wr_out == 1 && l2w_ack)));
  a_empty_next :
  assert property (wb_empty |=> wr_out == 0);
  a_err_shown :
  assert property (err_write |-> wb_write_err);
  a_err_sticky :
  assert property (wb_write_err && !fence_err_clear |=> wb_write_err);

  // A WRITE held inside the unit waits only for older load groups to send
  // their READs, which takes a few L2 read latencies. A longer wait is a
  // deadlock between the rule 2 and rule 3 holds.
  logic [STALL_W-1:0] held_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_cycles <= '0;
    else if (|wb_pend_valid && !wr_valid) held_cycles <= held_cycles + 1'b1;
    else held_cycles <= '0;
  end
  a_write_progress :
  assert property (held_cycles != '1);

  c_claim_move :
  cover property (t_wb_nack_valid && t_wb_nack_pending && fence_drain);
  c_fifo_full :
  cover property (fifo_count == SPW_FIFO);
  c_wr_stall :
  cover property (wr_valid && !wr_ready);
  c_redirty :
  cover property (t_wb_enq_valid && enq_writing_back);
  c_rec_full :
  cover property (wr_out == WR_REC);


  // properties proved by make formal

  // a frame is enqueued only while it is not in the fifo
  logic enq_found;
  always_comb begin
    enq_found = 1'b0;
    for (int a = 0; a < SPW_FIFO; a++) begin
      if (fifo_valid[a] && fifo_set[a] == t_wb_enq_set && fifo_way[a] == t_wb_enq_way) begin
        enq_found = 1'b1;
      end
    end
  end

  a_formal_enq_new :
  assert property (t_wb_enq_valid |-> !enq_found || (t_wb_cap_valid &&
      t_wb_cap_set == t_wb_enq_set && t_wb_cap_way == t_wb_enq_way));

  // the write counter follows accepted writes and acknowledgments
  logic [OUT_W:0] writes_out;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writes_out <= '0;
    else writes_out <= writes_out + wr_accept - l2w_ack;
  end

  a_formal_wr_out :
  assert property (wr_out == writes_out[OUT_W-1:0] && !writes_out[OUT_W]);

  // every write carries the mask and bytes of the oldest live capture of its line
  localparam CAPS = 8;
  logic [CAPS-1:0] cap_live;
  logic [SPW_LINE_ADDR_W-1:0] cap_line[CAPS];
  logic [SPW_LINE_BYTES-1:0] cap_mask[CAPS];
  logic [SPW_LINE_W-1:0] cap_data[CAPS];
  logic [1:0] cap_sent[CAPS];
  logic [31:0] cap_order[CAPS];
  logic [31:0] cap_seq;
  logic cap_fill;
  int cap_fill_idx;
  int cap_free;
  int write_idx;
  logic write_ok;
  logic [SPW_LINE_W-1:0] write_line_data;
  logic [SPW_L2_MASK_W-1:0] write_expect_mask;
  logic [1:0] write_halves;

  function automatic logic [1:0] halves(input logic [SPW_LINE_BYTES-1:0] mask);
    return {|mask[SPW_LINE_BYTES-1:SPW_L2_MASK_W], |mask[SPW_L2_MASK_W-1:0]};
  endfunction

  always_comb begin
    cap_free = -1;
    for (int a = CAPS - 1; a >= 0; a--) if (!cap_live[a]) cap_free = a;
    write_idx = -1;
    for (int a = 0; a < CAPS; a++) begin
      if (cap_live[a] && cap_line[a] == wr_block[SPW_BLOCK_W-1:1] &&
          (write_idx < 0 || cap_order[a] < cap_order[write_idx])) begin
        write_idx = a;
      end
    end
    write_ok = 1'b0;
    write_halves = 2'b00;
    write_expect_mask = '0;
    write_line_data = '0;
    if (write_idx >= 0) begin
      write_line_data = (cap_fill && cap_fill_idx == write_idx) ? b_wb_cap_data : cap_data[write_idx];
      write_expect_mask = wr_block[0] ? cap_mask[write_idx][SPW_LINE_BYTES-1:SPW_L2_MASK_W]
                                      : cap_mask[write_idx][SPW_L2_MASK_W-1:0];
      write_halves = halves(cap_mask[write_idx]);
      write_ok = write_halves[wr_block[0]] && !cap_sent[write_idx][wr_block[0]] &&
          wr_mask == write_expect_mask;
      for (int b = 0; b < SPW_L2_MASK_W; b++) begin
        if (write_expect_mask[b] && wr_data[b*8+:8] !=
            write_line_data[(wr_block[0] * SPW_L2_MASK_W + b)*8+:8]) begin
          write_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_live <= '0;
      cap_seq  <= '0;
      cap_fill <= 1'b0;
    end else begin
      cap_fill <= 1'b0;
      if (cap_fill) cap_data[cap_fill_idx] <= b_wb_cap_data;
      if (wr_accept && write_idx >= 0) begin
        cap_sent[write_idx][wr_block[0]] <= 1'b1;
        if ((cap_sent[write_idx] | (2'b01 << wr_block[0])) == halves(cap_mask[write_idx])) begin
          cap_live[write_idx] <= 1'b0;
        end
      end
      if (t_wb_cap_valid && halves(t_wb_cap_mask) != 2'b00 && cap_free >= 0) begin
        cap_live[cap_free]  <= 1'b1;
        cap_line[cap_free]  <= {t_wb_cap_tag, t_wb_cap_set};
        cap_mask[cap_free]  <= t_wb_cap_mask;
        cap_sent[cap_free]  <= 2'b00;
        cap_order[cap_free] <= cap_seq;
        cap_seq <= cap_seq + 1;
        cap_fill <= 1'b1;
        cap_fill_idx <= cap_free;
      end
    end
  end

  a_formal_cap_room :
  assert property (t_wb_cap_valid && halves(t_wb_cap_mask) != 2'b00 |-> cap_free >= 0);
  a_formal_write_bytes :
  assert property (wr_accept |-> write_idx >= 0 && write_ok);

endmodule
