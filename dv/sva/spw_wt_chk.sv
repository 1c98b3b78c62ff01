module spw_wt_chk (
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
    mshr_unsent_old,
    mshr_unans_ep,
    mshr_unans_old,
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
    ent_valid,
    ent_used,
    ent_resv,
    ent_older,
    ent_todo,
    ent_unack,
    ent_line,
    ent_epoch,
    ent_old,
    cap,
    hold,
    pick,
    pick_idx,
    pick_half,
    out_valid,
    wr_accept,
    ack_take,
    ackq_head,
    ackq_tail,
    ack_slot
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

  localparam COUNT_W = SPW_FIFO_W + 1;
  localparam WBB_COUNT_W = SPW_WBB_W + 1;
  localparam PEND = 2 * SPW_WBB;
  localparam SLOT_W = SPW_WBB_W + 1;

  // the checker takes every port of the unit, whether it checks it or not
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
  input wire mshr_unsent_old;
  input wire [SPW_EPOCHS-1:0] mshr_unans_ep;
  input wire mshr_unans_old;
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
  input wire [SPW_WBB-1:0] ent_valid;
  input wire [WBB_COUNT_W-1:0] ent_used;
  input wire [WBB_COUNT_W-1:0] ent_resv;
  input wire [SPW_WBB-1:0] ent_older[0:SPW_WBB-1];
  input wire [1:0] ent_todo[0:SPW_WBB-1];
  input wire [1:0] ent_unack[0:SPW_WBB-1];
  input wire [SPW_LINE_ADDR_W-1:0] ent_line[0:SPW_WBB-1];
  input wire [SPW_EPOCH_W-1:0] ent_epoch[0:SPW_WBB-1];
  input wire [SPW_WBB-1:0] ent_old;
  input wire cap;
  input wire [SPW_WBB-1:0] hold;
  input wire pick;
  input wire [SPW_WBB_W-1:0] pick_idx;
  input wire pick_half;
  input wire out_valid;
  input wire wr_accept;
  input wire ack_take;
  input wire [SLOT_W:0] ackq_head;
  input wire [SLOT_W:0] ackq_tail;
  input wire [SLOT_W-1:0] ack_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SLOT_W:0] ack_count = ackq_tail - ackq_head;

  // an older entry still holding an unchosen write to the block picked now
  logic order_broken;
  always_comb begin
    order_broken = 1'b0;
    for (int j = 0; j < SPW_WBB; j++) begin
      if (ent_older[pick_idx][j] && ent_line[j] == ent_line[pick_idx] &&
          ent_todo[j][pick_half]) begin
        order_broken = 1'b1;
      end
    end
  end

  // rule 3, recomputed from the inputs: an old load group is older than any
  // entry that is not old, and old entries wait for every old group
  logic pick_held;
  always_comb begin
    logic [SPW_EPOCH_W-1:0] entry_age;
    logic [SPW_EPOCH_W-1:0] load_age;
    entry_age = fence_e - ent_epoch[pick_idx];
    pick_held = mshr_unans_old;
    for (int v = 0; v < SPW_EPOCHS; v++) begin
      load_age = fence_e - SPW_EPOCH_W'(v);
      if (!ent_old[pick_idx] && mshr_unans_ep[v] && load_age > entry_age) pick_held = 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the inference pipeline sends only write-through captures
  a_cap_kind :
  assert property (t_wb_cap_valid |-> t_wb_cap_kind == SPW_CAP_WT);
  a_no_enq :
  assert property (!t_wb_enq_valid && !t_wb_nack_valid);
  a_no_claim :
  assert property (!wb_op_valid);

  // credits
  a_cap_reserved :
  assert property (cap |-> ent_resv != 0);
  a_cap_room :
  assert property (cap |-> ent_used < SPW_WBB);
  a_credit :
  assert property (ent_used + ent_resv <= SPW_WBB);
  a_give :
  assert property (t_wbb_give |-> ent_resv != 0 && !cap);
  a_used :
  assert property (ent_used == $countones(ent_valid));

  // writes
  a_wr_mask :
  assert property (wr_valid |-> wr_mask != '0);
  a_wr_stable :
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_block
  ) && $stable(
      wr_mask
  ) && $stable(
      wr_data
  ));
  a_wr_rule3 :
  assert property (pick |-> !pick_held);
  a_wr_block_order :
  assert property (pick |-> !order_broken);

  // acknowledgments
  a_ack_expected :
  assert property (l2w_ack |-> ack_count != 0);
  a_ack_bound :
  assert property (ack_count <= PEND);
  a_ack_listed :
  assert property (ack_count != 0 |-> wb_pend_valid[ack_slot]);
  a_empty :
  assert property (wb_empty |-> ent_used == 0 && ack_count == 0 && !out_valid);
  a_err_sticky :
  assert property (err_write |=> wb_write_err);

  c_all_held :
  cover property (hold == {SPW_WBB{1'b1}} && ent_valid == {SPW_WBB{1'b1}});
  c_out_of_order :
  cover property (pick && ent_older[pick_idx] != '0);
  c_wr_stall :
  cover property (wr_valid && !wr_ready);

endmodule
