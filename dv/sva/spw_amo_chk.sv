module spw_amo_chk #(
    parameter WB_PEND = 8
) (
    clk,
    rst_n,
    fe_d_new,
    fe_amo_valid,
    amo_done,
    amo_op_valid,
    amo_op_kind,
    amo_op_id,
    amo_op_line,
    amo_op_sel,
    amo_op_lanes,
    amo_op_err,
    amo_op_data,
    amo_op_grant,
    t_amo_valid,
    t_amo_ok,
    a1_valid,
    a2_valid,
    a_bk_wr,
    fence_e,
    epoch_adv,
    mshr_unans_ep,
    mshr_unans_old,
    amo_unans_ep,
    amo_old_unans,
    fence_read_hold,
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
    l2a_err,
    err_atomic
);

  // the shared includes also hold the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  `include "spw_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic fe_d_new;
  input logic fe_amo_valid;
  input logic amo_done;
  input logic amo_op_valid;
  input logic [SPW_PK_W-1:0] amo_op_kind;
  input logic [SPW_ID_W-1:0] amo_op_id;
  input logic [SPW_LINE_ADDR_W-1:0] amo_op_line;
  input logic [SPW_SEL_W-1:0] amo_op_sel;
  input logic [SPW_LANES-1:0] amo_op_lanes;
  input logic [SPW_LANES-1:0] amo_op_err;
  input logic [SPW_WORD_W-1:0] amo_op_data;
  input logic amo_op_grant;
  input logic t_amo_valid;
  input logic t_amo_ok;
  input logic a1_valid;
  input logic a2_valid;
  input logic [SPW_BANKS-1:0] a_bk_wr;
  input logic [SPW_EPOCH_W-1:0] fence_e;
  input logic epoch_adv;
  input logic [SPW_EPOCHS-1:0] mshr_unans_ep;
  input logic mshr_unans_old;
  input logic [SPW_EPOCHS-1:0] amo_unans_ep;
  input logic [SPW_EPOCHS-1:0] amo_old_unans;
  input logic fence_read_hold;
  input logic [WB_PEND-1:0] wb_pend_valid;
  input logic [WB_PEND*SPW_BLOCK_W-1:0] wb_pend_block;
  input logic at_valid;
  input logic at_ready;
  input logic [3:0] at_slot;
  input logic [SPW_ADDR_W-1:0] at_addr;
  input logic [SPW_AMO_W-1:0] at_op;
  input logic [SPW_WORD_W-1:0] at_operand;
  input logic [SPW_WORD_W-1:0] at_cmp;
  input logic [SPW_SCOPE_W-1:0] at_scope;
  input logic l2a_valid;
  input logic [3:0] l2a_slot;
  input logic l2a_err;
  input logic err_atomic;

  // the unit comes up with random state, so nothing is checked before its
  // reset has been seen at a clock edge
  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // far slots seen from the ports
  logic [SPW_FAR_AMOS-1:0] open_slots;
  logic block_pend;
  logic older_unans;
  logic local_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_slots <= '0;
    end else begin
      if (at_valid && at_ready) open_slots[at_slot] <= 1'b1;
      if (l2a_valid) open_slots[l2a_slot] <= 1'b0;
    end
  end

  always_comb begin
    block_pend = 1'b0;
    for (int pend = 0; pend < WB_PEND; pend++) begin
      if (wb_pend_valid[pend] && wb_pend_block[pend*SPW_BLOCK_W+:SPW_BLOCK_W] == at_addr[39:6])
        block_pend = 1'b1;
    end
    older_unans = mshr_unans_old;
    for (int epoch = 0; epoch < SPW_EPOCHS; epoch++) begin
      if (mshr_unans_ep[epoch] && epoch != int'(fence_e)) older_unans = 1'b1;
    end
  end

  assign local_op = amo_op_kind == SPW_PK_AMO || amo_op_kind == SPW_PK_FLUSH;

  // far atomics from loading until their result, with the epoch of the load
  logic at_valid_q;
  logic at_taken_q;
  logic [SPW_EPOCH_W-1:0] fence_e_q;
  logic [SPW_FAR_AMOS-1:0] held_q;
  logic [SPW_FAR_AMOS-1:0] marked_q;
  logic [SPW_EPOCH_W-1:0] held_epoch[SPW_FAR_AMOS];
  logic at_new;
  logic [SPW_FAR_AMOS-1:0] held;
  logic [SPW_FAR_AMOS-1:0] held_old;
  logic [SPW_EPOCH_W-1:0] epochs[SPW_FAR_AMOS];
  logic [SPW_EPOCHS-1:0] expect_new;
  logic [SPW_EPOCHS-1:0] expect_old;
  logic at_passes_older;
  logic adv_onto_old;

  assign at_new = at_valid && (!at_valid_q || at_taken_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_valid_q <= 1'b0;
      at_taken_q <= 1'b0;
      fence_e_q <= '0;
      held_q <= '0;
      marked_q <= '0;
    end else begin
      at_valid_q <= at_valid;
      at_taken_q <= at_valid && at_ready;
      fence_e_q  <= fence_e;
      for (int slot = 0; slot < SPW_FAR_AMOS; slot++) begin
        if (epoch_adv && held_epoch[slot] == fence_e) marked_q[slot] <= 1'b1;
      end
      if (l2a_valid) held_q[l2a_slot] <= 1'b0;
      if (at_new) begin
        held_q[at_slot] <= 1'b1;
        marked_q[at_slot] <= 1'b0;
        held_epoch[at_slot] <= fence_e_q;
      end
    end
  end

  function automatic logic [SPW_EPOCH_W-1:0] age(input logic [SPW_EPOCH_W-1:0] epoch);
    return fence_e - epoch;
  endfunction

  always_comb begin
    held = held_q;
    held_old = marked_q;
    epochs = held_epoch;
    for (int slot = 0; slot < SPW_FAR_AMOS; slot++) begin
      if (epoch_adv && held_epoch[slot] == fence_e) held_old[slot] = 1'b1;
    end
    if (at_new) begin
      held[at_slot] = 1'b1;
      held_old[at_slot] = 1'b0;
      epochs[at_slot] = fence_e_q;
    end
    expect_new = '0;
    expect_old = '0;
    at_passes_older = 1'b0;
    adv_onto_old = 1'b0;
    for (int slot = 0; slot < SPW_FAR_AMOS; slot++) begin
      if (held[slot]) begin
        if (held_old[slot]) expect_old[epochs[slot]] = 1'b1;
        else expect_new[epochs[slot]] = 1'b1;
        if (slot != int'(at_slot) && ((held_old[slot] && !held_old[at_slot])
            || (held_old[slot] == held_old[at_slot] && age(epochs[slot]) > age(epochs[at_slot])))) begin
          at_passes_older = 1'b1;
        end
        if (marked_q[slot] && !(at_new && slot == int'(at_slot)) && epochs[slot] == fence_e) begin
          adv_onto_old = 1'b1;
        end
      end
    end
  end

  // op handshake
  a_op_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      amo_op_valid |-> local_op || amo_op_kind == SPW_PK_AMO_RET);
  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      amo_op_valid && !amo_op_grant && !(t_amo_valid && !t_amo_ok) |=> amo_op_valid
      && $stable(amo_op_kind) && $stable(amo_op_id) && $stable(amo_op_lanes)
      && $stable(amo_op_err) && $stable(amo_op_data) && $stable(amo_op_line)
      && $stable(amo_op_sel));
  a_rmw_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      amo_op_valid && amo_op_kind == SPW_PK_AMO |-> $onehot(amo_op_lanes) && amo_op_err == '0);
  a_ret_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      amo_op_valid && amo_op_kind == SPW_PK_AMO_RET |-> (amo_op_lanes & amo_op_err) == '0
      && (amo_op_lanes | amo_op_err) != '0);
  a_t_result :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      t_amo_valid |-> $past(amo_op_valid && amo_op_grant && local_op));

  // alu result pushes
  a_push_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(a_bk_wr));
  a_push_with_result :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (a_bk_wr != '0) == a2_valid);
  a_alu_from_ok :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      a1_valid |-> $past(t_amo_valid && t_amo_ok, 2));

  // request hand-off
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) amo_done |-> fe_amo_valid && !fe_d_new);

  // far requests
  a_at_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      at_valid && !at_ready |=> at_valid && $stable(at_slot) && $stable(at_addr)
      && $stable(at_op) && $stable(at_operand) && $stable(at_cmp) && $stable(at_scope));
  a_at_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) at_valid |-> at_addr[1:0] == 2'b00);
  a_at_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      at_valid && at_ready |-> !open_slots[at_slot]);
  a_at_scope :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      at_valid |-> at_scope != SPW_SCOPE_TILE && at_op <= SPW_AMO_FADD);
  a_at_rule2 :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) at_valid && at_ready |-> !block_pend);
  a_at_rule3 :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) at_valid && at_ready |-> !older_unans);
  a_at_fence_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      at_valid && at_ready |-> !fence_read_hold);
  a_at_older_atomic :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      at_valid && at_ready |-> !at_passes_older);
  a_unans_report :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      amo_unans_ep == expect_new && amo_old_unans == expect_old);
  a_epoch_not_old :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) epoch_adv |-> !adv_onto_old);
  a_result_open :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) l2a_valid |-> open_slots[l2a_slot]);
  a_err_report :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      err_atomic == $past(l2a_valid && l2a_err));

  // port behaviour that the MSHR proofs assume of the two vectors
  logic [SPW_EPOCHS-1:0] unans_q;
  logic [SPW_EPOCHS-1:0] old_unans_q;
  logic [SPW_EPOCHS-1:0] new_rise;
  logic [SPW_EPOCHS-1:0] old_rise;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unans_q <= '0;
      old_unans_q <= '0;
    end else begin
      unans_q <= amo_unans_ep;
      old_unans_q <= amo_old_unans;
    end
  end

  assign new_rise = amo_unans_ep & ~unans_q;
  assign old_rise = amo_old_unans & ~old_unans_q;

  a_formal_unans_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (new_rise & ~(SPW_EPOCHS'(1) << fence_e_q)) == '0);
  a_formal_unans_adv :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) epoch_adv |-> !amo_unans_ep[fence_e]);
  a_formal_old_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (old_rise & ~(epoch_adv ? (SPW_EPOCHS'(1) << fence_e) & unans_q : '0)) == '0);

endmodule
