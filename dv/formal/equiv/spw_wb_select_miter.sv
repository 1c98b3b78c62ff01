module spw_wb_select_miter #(
    parameter FIFO = 64,
    parameter WBB  = 4
) (
    clk,
    rst_n,
    d_fifo_take,
    d_wbb_take,
    t_fifo_give,
    t_wbb_give,
    fe_store_wait,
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
    wr_ready,
    l2w_ack,
    l2w_err
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

  localparam FIFO_W = $clog2(FIFO);
  localparam COUNT_W = FIFO_W + 1;
  localparam PEND = 2 * WBB;

  input wire clk;
  input wire rst_n;
  input wire d_fifo_take;
  input wire d_wbb_take;
  input wire t_fifo_give;
  input wire t_wbb_give;
  input wire fe_store_wait;
  input wire wb_op_grant;
  input wire t_wb_enq_valid;
  input wire [SPW_SET_W-1:0] t_wb_enq_set;
  input wire [SPW_WAY_W-1:0] t_wb_enq_way;
  input wire [SPW_TAG_W-1:0] t_wb_enq_tag;
  input wire t_wb_cap_valid;
  input wire [SPW_CAP_W-1:0] t_wb_cap_kind;
  input wire [FIFO_W-1:0] t_wb_cap_slot;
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
  input wire wr_ready;
  input wire l2w_ack;
  input wire l2w_err;

  wire gold_fifo_cr_avail;
  wire gold_wbb_cr_avail;
  wire gold_wb_admit_ok;
  wire gold_wb_op_valid;
  wire [SPW_SET_W-1:0] gold_wb_op_set;
  wire [SPW_WAY_W-1:0] gold_wb_op_way;
  wire [SPW_TAG_W-1:0] gold_wb_op_tag;
  wire [FIFO_W-1:0] gold_wb_op_slot;
  wire gold_wr_valid;
  wire [SPW_BLOCK_W-1:0] gold_wr_block;
  wire [SPW_L2_MASK_W-1:0] gold_wr_mask;
  wire [SPW_L2_DATA_W-1:0] gold_wr_data;
  wire [SPW_SCOPE_W-1:0] gold_wr_scope;
  wire [PEND-1:0] gold_wb_pend_valid;
  wire [PEND*SPW_BLOCK_W-1:0] gold_wb_pend_block;
  wire [SPW_EPOCHS-1:0] gold_wb_old_ep;
  wire gold_wb_empty;
  wire [COUNT_W-1:0] gold_wb_count;
  wire gold_wb_write_err;
  wire gold_err_write;
  wire [SPW_ADDR_W-1:0] gold_err_write_addr;

  wire revised_fifo_cr_avail;
  wire revised_wbb_cr_avail;
  wire revised_wb_admit_ok;
  wire revised_wb_op_valid;
  wire [SPW_SET_W-1:0] revised_wb_op_set;
  wire [SPW_WAY_W-1:0] revised_wb_op_way;
  wire [SPW_TAG_W-1:0] revised_wb_op_tag;
  wire [FIFO_W-1:0] revised_wb_op_slot;
  wire revised_wr_valid;
  wire [SPW_BLOCK_W-1:0] revised_wr_block;
  wire [SPW_L2_MASK_W-1:0] revised_wr_mask;
  wire [SPW_L2_DATA_W-1:0] revised_wr_data;
  wire [SPW_SCOPE_W-1:0] revised_wr_scope;
  wire [PEND-1:0] revised_wb_pend_valid;
  wire [PEND*SPW_BLOCK_W-1:0] revised_wb_pend_block;
  wire [SPW_EPOCHS-1:0] revised_wb_old_ep;
  wire revised_wb_empty;
  wire [COUNT_W-1:0] revised_wb_count;
  wire revised_wb_write_err;
  wire revised_err_write;
  wire [SPW_ADDR_W-1:0] revised_err_write_addr;

  spw_wb_gold #(
      .FIFO(FIFO),
      .WBB (WBB)
  ) gold (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_cr_avail(gold_fifo_cr_avail),
      .wbb_cr_avail(gold_wbb_cr_avail),
      .d_fifo_take(d_fifo_take),
      .d_wbb_take(d_wbb_take),
      .t_fifo_give(t_fifo_give),
      .t_wbb_give(t_wbb_give),
      .wb_admit_ok(gold_wb_admit_ok),
      .fe_store_wait(fe_store_wait),
      .wb_op_valid(gold_wb_op_valid),
      .wb_op_set(gold_wb_op_set),
      .wb_op_way(gold_wb_op_way),
      .wb_op_tag(gold_wb_op_tag),
      .wb_op_slot(gold_wb_op_slot),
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
      .t_wb_cap_epoch(t_wb_cap_epoch),
      .t_wb_cap_old(t_wb_cap_old),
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
      .wr_valid(gold_wr_valid),
      .wr_ready(wr_ready),
      .wr_block(gold_wr_block),
      .wr_mask(gold_wr_mask),
      .wr_data(gold_wr_data),
      .wr_scope(gold_wr_scope),
      .l2w_ack(l2w_ack),
      .l2w_err(l2w_err),
      .wb_pend_valid(gold_wb_pend_valid),
      .wb_pend_block(gold_wb_pend_block),
      .wb_old_ep(gold_wb_old_ep),
      .wb_empty(gold_wb_empty),
      .wb_count(gold_wb_count),
      .wb_write_err(gold_wb_write_err),
      .err_write(gold_err_write),
      .err_write_addr(gold_err_write_addr)
  );

  spw_wb #(
      .FIFO(FIFO),
      .WBB (WBB)
  ) revised (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_cr_avail(revised_fifo_cr_avail),
      .wbb_cr_avail(revised_wbb_cr_avail),
      .d_fifo_take(d_fifo_take),
      .d_wbb_take(d_wbb_take),
      .t_fifo_give(t_fifo_give),
      .t_wbb_give(t_wbb_give),
      .wb_admit_ok(revised_wb_admit_ok),
      .fe_store_wait(fe_store_wait),
      .wb_op_valid(revised_wb_op_valid),
      .wb_op_set(revised_wb_op_set),
      .wb_op_way(revised_wb_op_way),
      .wb_op_tag(revised_wb_op_tag),
      .wb_op_slot(revised_wb_op_slot),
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
      .t_wb_cap_epoch(t_wb_cap_epoch),
      .t_wb_cap_old(t_wb_cap_old),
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
      .wr_valid(revised_wr_valid),
      .wr_ready(wr_ready),
      .wr_block(revised_wr_block),
      .wr_mask(revised_wr_mask),
      .wr_data(revised_wr_data),
      .wr_scope(revised_wr_scope),
      .l2w_ack(l2w_ack),
      .l2w_err(l2w_err),
      .wb_pend_valid(revised_wb_pend_valid),
      .wb_pend_block(revised_wb_pend_block),
      .wb_old_ep(revised_wb_old_ep),
      .wb_empty(revised_wb_empty),
      .wb_count(revised_wb_count),
      .wb_write_err(revised_wb_write_err),
      .err_write(revised_err_write),
      .err_write_addr(revised_err_write_addr)
  );

  // reset in the first cycle, free afterwards
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // every flop agrees
  integer i;
  reg same_state;

  always @(*) begin
    same_state = gold.fifo_valid == revised.fifo_valid;
    same_state = same_state && gold.fifo_count == revised.fifo_count;
    same_state = same_state && gold.fifo_resv == revised.fifo_resv;
    same_state = same_state && gold.wbb_ext == revised.wbb_ext;
    same_state = same_state && gold.claim_resv == revised.claim_resv;
    same_state = same_state && gold.claim_inflight == revised.claim_inflight;
    same_state = same_state && gold.claim_drain == revised.claim_drain;
    same_state = same_state && gold.claim_scope == revised.claim_scope;
    same_state = same_state && gold.claim_set == revised.claim_set;
    same_state = same_state && gold.claim_way == revised.claim_way;
    same_state = same_state && gold.claim_tag == revised.claim_tag;
    same_state = same_state && gold.claim_slot == revised.claim_slot;
    same_state = same_state && gold.claim_seq == revised.claim_seq;
    same_state = same_state && gold.claim_backoff == revised.claim_backoff;
    same_state = same_state && gold.wbb_valid == revised.wbb_valid;
    same_state = same_state && gold.wbb_data_ok == revised.wbb_data_ok;
    same_state = same_state && gold.wbb_old == revised.wbb_old;
    same_state = same_state && gold.b_cap_valid == revised.b_cap_valid;
    same_state = same_state && gold.b_cap_idx == revised.b_cap_idx;
    same_state = same_state && gold.wr_stuck == revised.wr_stuck;
    same_state = same_state && gold.wr_idx_q == revised.wr_idx_q;
    same_state = same_state && gold.wr_out == revised.wr_out;
    same_state = same_state && gold.wr_rec_head == revised.wr_rec_head;
    same_state = same_state && gold.wr_rec_tail == revised.wr_rec_tail;
    same_state = same_state && gold.write_err_q == revised.write_err_q;
    for (i = 0; i < FIFO; i = i + 1) begin
      same_state = same_state && gold.fifo_set[i] == revised.fifo_set[i];
      same_state = same_state && gold.fifo_way[i] == revised.fifo_way[i];
      same_state = same_state && gold.fifo_tag[i] == revised.fifo_tag[i];
    end
    for (i = 0; i < gold.WR_REC; i = i + 1) begin
      same_state = same_state && gold.wr_rec_block[i] == revised.wr_rec_block[i];
    end
    for (i = 0; i < WBB; i = i + 1) begin
      same_state = same_state && gold.wbb_dirty[i] == revised.wbb_dirty[i];
      same_state = same_state && gold.wbb_sent[i] == revised.wbb_sent[i];
      same_state = same_state && gold.wbb_mask[i] == revised.wbb_mask[i];
      same_state = same_state && gold.wbb_line[i] == revised.wbb_line[i];
      same_state = same_state && gold.wbb_data[i] == revised.wbb_data[i];
      same_state = same_state && gold.wbb_epoch[i] == revised.wbb_epoch[i];
      same_state = same_state && gold.wbb_scope[i] == revised.wbb_scope[i];
      same_state = same_state && gold.wbb_before[i] == revised.wbb_before[i];
    end
  end

  // the power-up state is shared
  always @(*) begin
    if (!started) assume (same_state);
  end

  // every output in every cycle
  always @(*) begin
    if (started) begin
      assert (gold_fifo_cr_avail == revised_fifo_cr_avail);
      assert (gold_wbb_cr_avail == revised_wbb_cr_avail);
      assert (gold_wb_admit_ok == revised_wb_admit_ok);
      assert (gold_wb_op_valid == revised_wb_op_valid);
      assert (gold_wb_op_set == revised_wb_op_set);
      assert (gold_wb_op_way == revised_wb_op_way);
      assert (gold_wb_op_tag == revised_wb_op_tag);
      assert (gold_wb_op_slot == revised_wb_op_slot);
      assert (gold_wr_valid == revised_wr_valid);
      assert (gold_wr_block == revised_wr_block);
      assert (gold_wr_mask == revised_wr_mask);
      assert (gold_wr_data == revised_wr_data);
      assert (gold_wr_scope == revised_wr_scope);
      assert (gold_wb_pend_valid == revised_wb_pend_valid);
      assert (gold_wb_pend_block == revised_wb_pend_block);
      assert (gold_wb_old_ep == revised_wb_old_ep);
      assert (gold_wb_empty == revised_wb_empty);
      assert (gold_wb_count == revised_wb_count);
      assert (gold_wb_write_err == revised_wb_write_err);
      assert (gold_err_write == revised_err_write);
      assert (gold_err_write_addr == revised_err_write_addr);
    end
  end

  // lemmas for the induction
  always @(*) begin
    if (started) begin
      assert (same_state);
    end
  end

endmodule
