module spw_wb_sent_miter (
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

  localparam COUNT_W = SPW_FIFO_W + 1;
  localparam PEND = 2 * SPW_WBB;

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
  wire [SPW_FIFO_W-1:0] gold_wb_op_slot;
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

  wire mutant_fifo_cr_avail;
  wire mutant_wbb_cr_avail;
  wire mutant_wb_admit_ok;
  wire mutant_wb_op_valid;
  wire [SPW_SET_W-1:0] mutant_wb_op_set;
  wire [SPW_WAY_W-1:0] mutant_wb_op_way;
  wire [SPW_TAG_W-1:0] mutant_wb_op_tag;
  wire [SPW_FIFO_W-1:0] mutant_wb_op_slot;
  wire mutant_wr_valid;
  wire [SPW_BLOCK_W-1:0] mutant_wr_block;
  wire [SPW_L2_MASK_W-1:0] mutant_wr_mask;
  wire [SPW_L2_DATA_W-1:0] mutant_wr_data;
  wire [SPW_SCOPE_W-1:0] mutant_wr_scope;
  wire [PEND-1:0] mutant_wb_pend_valid;
  wire [PEND*SPW_BLOCK_W-1:0] mutant_wb_pend_block;
  wire [SPW_EPOCHS-1:0] mutant_wb_old_ep;
  wire mutant_wb_empty;
  wire [COUNT_W-1:0] mutant_wb_count;
  wire mutant_wb_write_err;
  wire mutant_err_write;
  wire [SPW_ADDR_W-1:0] mutant_err_write_addr;

  spw_wb gold (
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

  spw_wb_mutant mutant (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_cr_avail(mutant_fifo_cr_avail),
      .wbb_cr_avail(mutant_wbb_cr_avail),
      .d_fifo_take(d_fifo_take),
      .d_wbb_take(d_wbb_take),
      .t_fifo_give(t_fifo_give),
      .t_wbb_give(t_wbb_give),
      .wb_admit_ok(mutant_wb_admit_ok),
      .fe_store_wait(fe_store_wait),
      .wb_op_valid(mutant_wb_op_valid),
      .wb_op_set(mutant_wb_op_set),
      .wb_op_way(mutant_wb_op_way),
      .wb_op_tag(mutant_wb_op_tag),
      .wb_op_slot(mutant_wb_op_slot),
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
      .wr_valid(mutant_wr_valid),
      .wr_ready(wr_ready),
      .wr_block(mutant_wr_block),
      .wr_mask(mutant_wr_mask),
      .wr_data(mutant_wr_data),
      .wr_scope(mutant_wr_scope),
      .l2w_ack(l2w_ack),
      .l2w_err(l2w_err),
      .wb_pend_valid(mutant_wb_pend_valid),
      .wb_pend_block(mutant_wb_pend_block),
      .wb_old_ep(mutant_wb_old_ep),
      .wb_empty(mutant_wb_empty),
      .wb_count(mutant_wb_count),
      .wb_write_err(mutant_wb_write_err),
      .err_write(mutant_err_write),
      .err_write_addr(mutant_err_write_addr)
  );

  // reset in the first cycle, free afterwards
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // buffer entries captured since the last reset
  reg [SPW_WBB-1:0] captured_q;
  wire [SPW_WBB-1:0] captured = rst_n ? captured_q : {SPW_WBB{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      captured_q <= {SPW_WBB{1'b0}};
    end else if (t_wb_cap_valid) begin
      captured_q[gold.cap_idx] <= 1'b1;
    end
  end

  // every flop but wbb_sent agrees
  integer i;
  reg same_state;

  always @(*) begin
    same_state = gold.fifo_valid == mutant.fifo_valid;
    same_state = same_state && gold.fifo_count == mutant.fifo_count;
    same_state = same_state && gold.fifo_resv == mutant.fifo_resv;
    same_state = same_state && gold.wbb_ext == mutant.wbb_ext;
    same_state = same_state && gold.claim_resv == mutant.claim_resv;
    same_state = same_state && gold.claim_inflight == mutant.claim_inflight;
    same_state = same_state && gold.claim_drain == mutant.claim_drain;
    same_state = same_state && gold.claim_scope == mutant.claim_scope;
    same_state = same_state && gold.claim_set == mutant.claim_set;
    same_state = same_state && gold.claim_way == mutant.claim_way;
    same_state = same_state && gold.claim_tag == mutant.claim_tag;
    same_state = same_state && gold.claim_slot == mutant.claim_slot;
    same_state = same_state && gold.claim_seq == mutant.claim_seq;
    same_state = same_state && gold.claim_backoff == mutant.claim_backoff;
    same_state = same_state && gold.wbb_valid == mutant.wbb_valid;
    same_state = same_state && gold.wbb_data_ok == mutant.wbb_data_ok;
    same_state = same_state && gold.wbb_old == mutant.wbb_old;
    same_state = same_state && gold.b_cap_valid == mutant.b_cap_valid;
    same_state = same_state && gold.b_cap_idx == mutant.b_cap_idx;
    same_state = same_state && gold.wr_stuck == mutant.wr_stuck;
    same_state = same_state && gold.wr_idx_q == mutant.wr_idx_q;
    same_state = same_state && gold.wr_out == mutant.wr_out;
    same_state = same_state && gold.wr_rec_head == mutant.wr_rec_head;
    same_state = same_state && gold.wr_rec_tail == mutant.wr_rec_tail;
    same_state = same_state && gold.write_err_q == mutant.write_err_q;
    for (i = 0; i < SPW_FIFO; i = i + 1) begin
      same_state = same_state && gold.fifo_set[i] == mutant.fifo_set[i];
      same_state = same_state && gold.fifo_way[i] == mutant.fifo_way[i];
      same_state = same_state && gold.fifo_tag[i] == mutant.fifo_tag[i];
    end
    for (i = 0; i < gold.WR_REC; i = i + 1) begin
      same_state = same_state && gold.wr_rec_block[i] == mutant.wr_rec_block[i];
    end
    for (i = 0; i < SPW_WBB; i = i + 1) begin
      same_state = same_state && gold.wbb_dirty[i] == mutant.wbb_dirty[i];
      same_state = same_state && gold.wbb_mask[i] == mutant.wbb_mask[i];
      same_state = same_state && gold.wbb_line[i] == mutant.wbb_line[i];
      same_state = same_state && gold.wbb_data[i] == mutant.wbb_data[i];
      same_state = same_state && gold.wbb_epoch[i] == mutant.wbb_epoch[i];
      same_state = same_state && gold.wbb_scope[i] == mutant.wbb_scope[i];
      same_state = same_state && gold.wbb_before[i] == mutant.wbb_before[i];
    end
  end

  // the power-up state is shared
  always @(*) begin
    if (!started) assume (same_state);
  end

  // outputs, with the write payload compared only under wr_valid
  always @(*) begin
    if (started) begin
      assert (gold_fifo_cr_avail == mutant_fifo_cr_avail);
      assert (gold_wbb_cr_avail == mutant_wbb_cr_avail);
      assert (gold_wb_admit_ok == mutant_wb_admit_ok);
      assert (gold_wb_op_valid == mutant_wb_op_valid);
      assert (gold_wb_op_set == mutant_wb_op_set);
      assert (gold_wb_op_way == mutant_wb_op_way);
      assert (gold_wb_op_tag == mutant_wb_op_tag);
      assert (gold_wb_op_slot == mutant_wb_op_slot);
      assert (gold_wr_valid == mutant_wr_valid);
      assert (gold_wr_scope == mutant_wr_scope);
      assert (gold_wb_pend_valid == mutant_wb_pend_valid);
      assert (gold_wb_pend_block == mutant_wb_pend_block);
      assert (gold_wb_old_ep == mutant_wb_old_ep);
      assert (gold_wb_empty == mutant_wb_empty);
      assert (gold_wb_count == mutant_wb_count);
      assert (gold_wb_write_err == mutant_wb_write_err);
      assert (gold_err_write == mutant_err_write);
      assert (gold_err_write_addr == mutant_err_write_addr);
      if (gold_wr_valid) begin
        assert (gold_wr_block == mutant_wr_block);
        assert (gold_wr_mask == mutant_wr_mask);
        assert (gold_wr_data == mutant_wr_data);
      end
    end
  end

  // lemmas for the induction
  always @(*) begin
    if (started) begin
      assert (same_state);
      if (gold.wr_stuck) assert (captured[gold.wr_idx_q]);
      for (i = 0; i < SPW_WBB; i = i + 1) begin
        if (captured[i]) assert (gold.wbb_sent[i] == mutant.wbb_sent[i]);
        if (gold.wbb_valid[i]) assert (captured[i]);
        if (captured[i]) assert (captured[0]);
      end
    end
  end

endmodule
