module wb_eq (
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
    err_write_addr
);
  `include "spw_params.vh"
  `include "spw_ops.vh"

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
  output wire [SPW_FIFO_W-1:0] wb_op_slot;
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
  output wire wr_valid;
  input wire wr_ready;
  output wire [SPW_BLOCK_W-1:0] wr_block;
  output wire [SPW_L2_MASK_W-1:0] wr_mask;
  output wire [SPW_L2_DATA_W-1:0] wr_data;
  output wire [SPW_SCOPE_W-1:0] wr_scope;
  input wire l2w_ack;
  input wire l2w_err;
  output wire [(2 * SPW_WBB)-1:0] wb_pend_valid;
  output wire [(2 * SPW_WBB)*SPW_BLOCK_W-1:0] wb_pend_block;
  output wire wb_empty;
  output wire [(SPW_FIFO_W + 1)-1:0] wb_count;
  output wire wb_write_err;
  output wire err_write;
  output wire [SPW_ADDR_W-1:0] err_write_addr;
  wire raw_fifo_cr_avail;
  wire raw_wbb_cr_avail;
  wire raw_wb_admit_ok;
  wire raw_wb_op_valid;
  wire [SPW_SET_W-1:0] raw_wb_op_set;
  wire [SPW_WAY_W-1:0] raw_wb_op_way;
  wire [SPW_TAG_W-1:0] raw_wb_op_tag;
  wire [SPW_FIFO_W-1:0] raw_wb_op_slot;
  wire raw_wr_valid;
  wire [SPW_BLOCK_W-1:0] raw_wr_block;
  wire [SPW_L2_MASK_W-1:0] raw_wr_mask;
  wire [SPW_L2_DATA_W-1:0] raw_wr_data;
  wire [SPW_SCOPE_W-1:0] raw_wr_scope;
  wire [(2 * SPW_WBB)-1:0] raw_wb_pend_valid;
  wire [(2 * SPW_WBB)*SPW_BLOCK_W-1:0] raw_wb_pend_block;
  wire raw_wb_empty;
  wire [(SPW_FIFO_W + 1)-1:0] raw_wb_count;
  wire raw_wb_write_err;
  wire raw_err_write;
  wire [SPW_ADDR_W-1:0] raw_err_write_addr;

  reg started = 1'b0;
  reg written = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
    if (!(rst_n & started)) written <= 1'b0;
    else if (raw_wr_valid & wr_ready) written <= 1'b1;
  end

  spw_wb dut (
      .clk(clk),
      .rst_n(rst_n & started),
      .fifo_cr_avail(raw_fifo_cr_avail),
      .wbb_cr_avail(raw_wbb_cr_avail),
      .d_fifo_take(d_fifo_take),
      .d_wbb_take(d_wbb_take),
      .t_fifo_give(t_fifo_give),
      .t_wbb_give(t_wbb_give),
      .wb_admit_ok(raw_wb_admit_ok),
      .fe_store_wait(fe_store_wait),
      .wb_op_valid(raw_wb_op_valid),
      .wb_op_set(raw_wb_op_set),
      .wb_op_way(raw_wb_op_way),
      .wb_op_tag(raw_wb_op_tag),
      .wb_op_slot(raw_wb_op_slot),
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
      .wr_valid(raw_wr_valid),
      .wr_ready(wr_ready),
      .wr_block(raw_wr_block),
      .wr_mask(raw_wr_mask),
      .wr_data(raw_wr_data),
      .wr_scope(raw_wr_scope),
      .l2w_ack(l2w_ack),
      .l2w_err(l2w_err),
      .wb_pend_valid(raw_wb_pend_valid),
      .wb_pend_block(raw_wb_pend_block),
      .wb_empty(raw_wb_empty),
      .wb_count(raw_wb_count),
      .wb_write_err(raw_wb_write_err),
      .err_write(raw_err_write),
      .err_write_addr(raw_err_write_addr)
  );

  assign fifo_cr_avail = raw_fifo_cr_avail;
  assign wbb_cr_avail = raw_wbb_cr_avail;
  assign wb_admit_ok = raw_wb_admit_ok;
  assign wb_op_valid = raw_wb_op_valid;
  assign wb_op_set = (wb_op_valid) ? raw_wb_op_set : {$bits(raw_wb_op_set){1'b0}};
  assign wb_op_way = (wb_op_valid) ? raw_wb_op_way : {$bits(raw_wb_op_way){1'b0}};
  assign wb_op_tag = (wb_op_valid) ? raw_wb_op_tag : {$bits(raw_wb_op_tag){1'b0}};
  assign wb_op_slot = (wb_op_valid) ? raw_wb_op_slot : {$bits(raw_wb_op_slot){1'b0}};
  assign wr_valid = raw_wr_valid;
  assign wr_block = (wr_valid) ? raw_wr_block : {$bits(raw_wr_block){1'b0}};
  assign wr_mask = (wr_valid) ? raw_wr_mask : {$bits(raw_wr_mask){1'b0}};
  assign wr_data = (wr_valid) ? raw_wr_data : {$bits(raw_wr_data){1'b0}};
  assign wr_scope = (wr_valid) ? raw_wr_scope : {$bits(raw_wr_scope){1'b0}};
  assign wb_pend_valid = raw_wb_pend_valid;
  genvar g;
  generate
    for (g = 0; g < 2 * SPW_WBB; g = g + 1) begin : g_pend
      assign wb_pend_block[g*SPW_BLOCK_W+:SPW_BLOCK_W] = raw_wb_pend_valid[g] ? raw_wb_pend_block[g*SPW_BLOCK_W+:SPW_BLOCK_W] : {SPW_BLOCK_W{1'b0}};
    end
  endgenerate
  assign wb_empty = raw_wb_empty;
  assign wb_count = raw_wb_count;
  assign wb_write_err = raw_wb_write_err;
  assign err_write = raw_err_write;
  assign err_write_addr = (err_write & written) ? raw_err_write_addr : {$bits(raw_err_write_addr){1'b0}};
endmodule
