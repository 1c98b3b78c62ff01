module spw_wt_chk #(
    parameter PEND = 40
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
    mshr_unans_ep,
    mshr_old_unans,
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
    ent_line,
    ent_epoch,
    ent_old,
    ent_slot,
    pend_block,
    pend_used,
    cap,
    own,
    own_halves,
    merge,
    hold,
    pick,
    pick_idx,
    pick_half,
    out_valid,
    out_slot,
    wr_accept,
    ack_take,
    ackq_count,
    ack_slot
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

  localparam COUNT_W = SPW_FIFO_W + 1;
  localparam WBB_COUNT_W = SPW_WBB_W + 1;
  localparam PEND_W = $clog2(PEND);
  localparam PEND_COUNT_W = $clog2(PEND + 1);
  localparam HALF_BYTES = SPW_L2_MASK_W;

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
  input wire [SPW_EPOCHS-1:0] mshr_old_unsent;
  input wire [SPW_EPOCHS-1:0] mshr_unans_ep;
  input wire [SPW_EPOCHS-1:0] mshr_old_unans;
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
  input wire [SPW_LINE_ADDR_W-1:0] ent_line[0:SPW_WBB-1];
  input wire [SPW_EPOCH_W-1:0] ent_epoch[0:SPW_WBB-1];
  input wire [SPW_WBB-1:0] ent_old;
  input wire [PEND_W-1:0] ent_slot[0:2*SPW_WBB-1];
  input wire [SPW_BLOCK_W-1:0] pend_block[0:PEND-1];
  input wire [PEND_COUNT_W-1:0] pend_used;
  input wire cap;
  input wire own;
  input wire [1:0] own_halves;
  input wire [1:0] merge;
  input wire [SPW_WBB-1:0] hold;
  input wire pick;
  input wire [SPW_WBB_W-1:0] pick_idx;
  input wire pick_half;
  input wire out_valid;
  input wire [PEND_W-1:0] out_slot;
  input wire wr_accept;
  input wire ack_take;
  input wire [PEND_COUNT_W-1:0] ackq_count;
  input wire [PEND_W-1:0] ack_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  // the unit comes up with random state, so nothing is checked before its
  // reset has been seen at a clock edge
  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // rule 3, recomputed from the inputs: an old load group is older than any
  // entry that is not old, and old entries wait for old groups of older
  // epochs. Groups of the epoch just reached count as old from epoch_adv.
  logic pick_held;
  always_comb begin
    logic [SPW_EPOCH_W-1:0] entry_age;
    logic [SPW_EPOCH_W-1:0] load_age;
    entry_age = fence_e - ent_epoch[pick_idx];
    pick_held = !ent_old[pick_idx] && (mshr_old_unans != '0 || (epoch_adv && mshr_unans_ep[fence_e]));
    for (int v = 0; v < SPW_EPOCHS; v++) begin
      load_age = fence_e - SPW_EPOCH_W'(v);
      if (load_age > entry_age) begin
        if (ent_old[pick_idx] ? mshr_old_unans[v] : mshr_unans_ep[v]) pick_held = 1'b1;
      end
    end
  end

  // two entries with an unsent write to one block
  logic block_twice;
  always_comb begin
    block_twice = 1'b0;
    for (int a = 0; a < SPW_WBB; a++) begin
      for (int b = a + 1; b < SPW_WBB; b++) begin
        if ((ent_todo[a] & ent_todo[b]) != 2'b00 && ent_line[a] == ent_line[b]) block_twice = 1'b1;
      end
    end
  end

  // an unsent half whose block is missing from the list
  logic todo_unlisted;
  always_comb begin
    todo_unlisted = 1'b0;
    for (int e = 0; e < SPW_WBB; e++) begin
      for (int h = 0; h < 2; h++) begin
        if (ent_todo[e][h] && !(wb_pend_valid[ent_slot[2*e+h]] &&
            pend_block[ent_slot[2*e+h]] == {ent_line[e], h[0]})) begin
          todo_unlisted = 1'b1;
        end
      end
    end
  end

  // newest captured value of every byte, to check what a write carries
  logic [SPW_LINE_W-1:0] newest_data[logic [SPW_LINE_ADDR_W-1:0]];
  logic [SPW_LINE_BYTES-1:0] newest_mask[logic [SPW_LINE_ADDR_W-1:0]];
  logic b_cap;
  logic [SPW_LINE_ADDR_W-1:0] b_line;
  logic [SPW_LINE_BYTES-1:0] b_mask;
  logic wr_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      newest_data.delete();
      newest_mask.delete();
      b_cap   <= 1'b0;
      wr_held <= 1'b0;
    end else begin
      b_cap   <= cap;
      b_line  <= {t_wb_cap_tag, t_wb_cap_set};
      b_mask  <= t_wb_cap_mask;
      wr_held <= wr_valid && !wr_ready;
      if (b_cap) begin
        if (!newest_mask.exists(b_line)) begin
          newest_mask[b_line] = '0;
          newest_data[b_line] = '0;
        end
        for (int k = 0; k < SPW_LINE_BYTES; k++) begin
          if (b_mask[k]) newest_data[b_line][k*8+:8] = b_wb_cap_data[k*8+:8];
        end
        newest_mask[b_line] = newest_mask[b_line] | b_mask;
      end
    end
  end

  // A write first presented in cycle p carries, in every byte, the value of
  // the last capture whose data arrived by cycle p-1.
  logic wr_stale;
  always_comb begin
    logic [SPW_LINE_ADDR_W-1:0] line;
    int byte_idx;
    wr_stale = 1'b0;
    byte_idx = 0;
    line = wr_block[SPW_BLOCK_W-1:1];
    if (wr_valid) begin
      if (!newest_mask.exists(line)) begin
        wr_stale = 1'b1;
      end else begin
        for (int k = 0; k < HALF_BYTES; k++) begin
          byte_idx = HALF_BYTES * int'(wr_block[0]) + k;
          if (wr_mask[k] && (!newest_mask[line][byte_idx] ||
              newest_data[line][byte_idx*8+:8] != wr_data[k*8+:8])) begin
            wr_stale = 1'b1;
          end
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed);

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
  assert property (own |-> ent_used < SPW_WBB);
  a_credit :
  assert property (ent_used + ent_resv <= SPW_WBB);
  a_list_credit :
  assert property (pend_used + 2 * ent_resv <= PEND);
  a_give :
  assert property (t_wbb_give |-> ent_resv != 0 && !cap);
  a_used :
  assert property (ent_used == $countones(ent_valid));
  a_list_used :
  assert property (pend_used == $countones(wb_pend_valid));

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
  a_wr_listed :
  assert property (wr_valid |-> wb_pend_valid[out_slot] && pend_block[out_slot] == wr_block);
  a_wr_newest :
  assert property (wr_valid && !wr_held |-> !wr_stale);
  a_block_once :
  assert property (!block_twice);
  a_todo_listed :
  assert property (!todo_unlisted);

  // E never comes round to an old entry with a write still to send
  logic old_reached;
  always_comb begin
    old_reached = 1'b0;
    for (int i = 0; i < SPW_WBB; i++) begin
      if (ent_valid[i] && ent_old[i] && ent_todo[i] != 2'b00 && ent_epoch[i] == fence_e) begin
        old_reached = 1'b1;
      end
    end
  end

  a_epoch_not_old :
  assert property (epoch_adv |-> !old_reached);

  // acknowledgments
  a_ack_room :
  assert property (wr_accept |-> ackq_count < PEND);
  a_ack_expected :
  assert property (l2w_ack |-> ackq_count != 0);
  a_ack_bound :
  assert property (ackq_count <= pend_used);
  a_ack_listed :
  assert property (ackq_count != 0 |-> wb_pend_valid[ack_slot]);
  a_empty :
  assert property (wb_empty |-> ent_used == 0 && ackq_count == 0 && !out_valid && pend_used == 0);
  a_err_sticky :
  assert property (err_write |=> wb_write_err);

  c_all_held :
  cover property (hold == {SPW_WBB{1'b1}} && ent_valid == {SPW_WBB{1'b1}});
  c_out_of_order :
  cover property (pick && ent_older[pick_idx] != '0);
  c_merge_part :
  cover property (cap && own && merge != 2'b00);
  c_merge_whole :
  cover property (cap && !own);
  c_list_half :
  cover property (pend_used >= PEND / 2);
  c_wr_stall :
  cover property (wr_valid && !wr_ready);

endmodule
