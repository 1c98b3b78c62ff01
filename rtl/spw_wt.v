module spw_wt (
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
    err_write_addr
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

  localparam COUNT_W = SPW_FIFO_W + 1;
  localparam WBB_COUNT_W = SPW_WBB_W + 1;
  localparam HALF_BYTES = SPW_L2_MASK_W;
  localparam PEND = 2 * SPW_WBB;
  localparam SLOT_W = SPW_WBB_W + 1;
  localparam [WBB_COUNT_W-1:0] WBB_FULL = SPW_WBB;
  localparam BLOCK_OFFSET_W = SPW_ADDR_W - SPW_BLOCK_W;

  input wire clk;
  input wire rst_n;

  output wire fifo_cr_avail;
  output wire wbb_cr_avail;
  input wire d_wbb_take;
  input wire t_wbb_give;
  output wire wb_admit_ok;

  // the claim, FIFO and drain ports of spw_wb are kept so that one core
  // wiring serves both builds, and the inference pipeline leaves them idle
  /* verilator lint_off UNUSEDSIGNAL */
  input wire d_fifo_take;
  input wire t_fifo_give;
  input wire fe_store_wait;
  input wire wb_op_grant;
  input wire t_wb_enq_valid;
  input wire [SPW_SET_W-1:0] t_wb_enq_set;
  input wire [SPW_WAY_W-1:0] t_wb_enq_way;
  input wire [SPW_TAG_W-1:0] t_wb_enq_tag;
  input wire [SPW_FIFO_W-1:0] t_wb_cap_slot;
  input wire [SPW_WAY_W-1:0] t_wb_cap_way;
  input wire t_wb_nack_valid;
  input wire t_wb_nack_pending;
  input wire [SPW_FIFO_W-1:0] t_wb_nack_slot;
  input wire [SPW_EPOCHS-1:0] mshr_unsent_ep;
  input wire mshr_unsent_old;
  input wire fence_drain;
  input wire [SPW_SCOPE_W-1:0] fence_scope;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire wb_op_valid;
  output wire [SPW_SET_W-1:0] wb_op_set;
  output wire [SPW_WAY_W-1:0] wb_op_way;
  output wire [SPW_TAG_W-1:0] wb_op_tag;
  output wire [SPW_FIFO_W-1:0] wb_op_slot;

  input wire t_wb_cap_valid;
  input wire [SPW_CAP_W-1:0] t_wb_cap_kind;
  input wire [SPW_SET_W-1:0] t_wb_cap_set;
  input wire [SPW_TAG_W-1:0] t_wb_cap_tag;
  input wire [SPW_LINE_BYTES-1:0] t_wb_cap_mask;
  input wire [SPW_EPOCH_W-1:0] t_wb_cap_epoch;
  input wire t_wb_cap_old;
  input wire [SPW_LINE_W-1:0] b_wb_cap_data;

  input wire [SPW_EPOCH_W-1:0] fence_e;
  input wire epoch_adv;
  input wire [SPW_EPOCHS-1:0] mshr_unans_ep;
  input wire mshr_unans_old;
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
  output wire wb_empty;
  output wire [COUNT_W-1:0] wb_count;
  output reg wb_write_err;
  output wire err_write;
  output wire [SPW_ADDR_W-1:0] err_write_addr;

  integer i;
  integer j;

  // no fifo and no claims
  assign fifo_cr_avail = 1'b1;
  assign wb_admit_ok = 1'b1;
  assign wb_count = {COUNT_W{1'b0}};
  assign wb_op_valid = 1'b0;
  assign wb_op_set = {SPW_SET_W{1'b0}};
  assign wb_op_way = {SPW_WAY_W{1'b0}};
  assign wb_op_tag = {SPW_TAG_W{1'b0}};
  assign wb_op_slot = {SPW_FIFO_W{1'b0}};

  // buffer entries, one store group each
  reg [SPW_WBB-1:0] ent_valid;
  reg [SPW_WBB-1:0] ent_data_ok;
  reg [SPW_WBB-1:0] ent_old;
  reg [SPW_WBB-1:0] ent_older[0:SPW_WBB-1];
  reg [1:0] ent_todo[0:SPW_WBB-1];
  reg [1:0] ent_unack[0:SPW_WBB-1];
  reg [SPW_EPOCH_W-1:0] ent_epoch[0:SPW_WBB-1];
  reg [SPW_LINE_ADDR_W-1:0] ent_line[0:SPW_WBB-1];
  reg [SPW_LINE_BYTES-1:0] ent_mask[0:SPW_WBB-1];
  reg [SPW_LINE_W-1:0] ent_data[0:SPW_WBB-1];
  reg [WBB_COUNT_W-1:0] ent_used;
  reg [WBB_COUNT_W-1:0] ent_resv;
  reg b_cap_valid;
  reg [SPW_WBB_W-1:0] b_cap_idx;

  // write presented to the request mux
  reg out_valid;
  reg [SPW_WBB_W-1:0] out_idx;
  reg out_half;

  // accepted writes in acknowledgment order, {entry, half}
  reg [SLOT_W-1:0] ackq_slot[0:PEND-1];
  reg [SLOT_W:0] ackq_head;
  reg [SLOT_W:0] ackq_tail;

  // credits
  wire cap = t_wb_cap_valid & (t_wb_cap_kind == SPW_CAP_WT);
  wire [WBB_COUNT_W-1:0] ent_claimed = ent_used + ent_resv;
  assign wbb_cr_avail = ent_claimed < WBB_FULL;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_resv <= {WBB_COUNT_W{1'b0}};
    end else begin
      ent_resv <= ent_resv + {{(WBB_COUNT_W - 1) {1'b0}}, d_wbb_take} -
          {{(WBB_COUNT_W - 1) {1'b0}}, t_wbb_give} - {{(WBB_COUNT_W - 1) {1'b0}}, cap};
    end
  end

  // capture into the lowest free entry
  reg [SPW_WBB_W-1:0] cap_idx;
  always @(*) begin
    cap_idx = {SPW_WBB_W{1'b0}};
    for (i = SPW_WBB - 1; i >= 0; i = i - 1) begin
      if (!ent_valid[i]) cap_idx = i[SPW_WBB_W-1:0];
    end
  end

  wire [1:0] cap_halves = {
    |t_wb_cap_mask[SPW_LINE_BYTES-1:HALF_BYTES], |t_wb_cap_mask[HALF_BYTES-1:0]
  };

  // rule 3, write half: an entry waits while a load group of an older epoch
  // than its own is unanswered
  reg [SPW_WBB-1:0] hold;
  reg [SPW_EPOCH_W-1:0] ent_age;
  reg [SPW_EPOCH_W-1:0] load_age;
  always @(*) begin
    load_age = {SPW_EPOCH_W{1'b0}};
    for (i = 0; i < SPW_WBB; i = i + 1) begin
      ent_age = fence_e - ent_epoch[i];
      hold[i] = mshr_unans_old;
      if (!ent_old[i]) begin
        for (j = 0; j < SPW_EPOCHS; j = j + 1) begin
          load_age = fence_e - j[SPW_EPOCH_W-1:0];
          if (mshr_unans_ep[j] && load_age > ent_age) hold[i] = 1'b1;
        end
      end
    end
  end

  // A half waits for every older entry that still has an unchosen write to
  // the same block, so the writes to one block reach L2 in capture order.
  reg [1:0] cand[0:SPW_WBB-1];
  reg [1:0] same_block;
  reg [SPW_WBB-1:0] data_here;
  always @(*) begin
    for (i = 0; i < SPW_WBB; i = i + 1) begin
      same_block = 2'b00;
      for (j = 0; j < SPW_WBB; j = j + 1) begin
        if (ent_older[i][j] && ent_line[j] == ent_line[i]) begin
          same_block = same_block | ent_todo[j];
        end
      end
      data_here[i] = ent_data_ok[i] | (b_cap_valid & (b_cap_idx == i[SPW_WBB_W-1:0]));
      cand[i] = ent_todo[i] & ~same_block & {2{ent_valid[i] & data_here[i] & ~hold[i]}};
    end
  end

  // oldest candidate entry, lower half first
  reg pick_any;
  reg [SPW_WBB_W-1:0] pick_idx;
  reg pick_half;
  reg older_cand;
  always @(*) begin
    pick_any   = 1'b0;
    pick_idx   = {SPW_WBB_W{1'b0}};
    pick_half  = 1'b0;
    older_cand = 1'b0;
    for (i = 0; i < SPW_WBB; i = i + 1) begin
      if (|cand[i]) begin
        older_cand = 1'b0;
        for (j = 0; j < SPW_WBB; j = j + 1) begin
          if (ent_older[i][j] && |cand[j]) older_cand = 1'b1;
        end
        if (!older_cand) begin
          pick_any  = 1'b1;
          pick_idx  = i[SPW_WBB_W-1:0];
          pick_half = ~cand[i][0];
        end
      end
    end
  end

  wire out_free = ~out_valid | wr_ready;
  wire pick = pick_any & out_free;
  wire wr_accept = out_valid & wr_ready;

  assign wr_valid = out_valid;
  assign wr_block = {ent_line[out_idx], out_half};
  assign wr_mask = out_half ? ent_mask[out_idx][SPW_LINE_BYTES-1:HALF_BYTES] :
      ent_mask[out_idx][HALF_BYTES-1:0];
  assign wr_data = out_half ? ent_data[out_idx][SPW_LINE_W-1:SPW_L2_DATA_W] :
      ent_data[out_idx][SPW_L2_DATA_W-1:0];
  assign wr_scope = SPW_SCOPE_TILE;

  // acknowledgments come back in the order the writes were accepted
  wire ack_any = ackq_head != ackq_tail;
  wire ack_take = l2w_ack & ack_any;
  wire [SLOT_W-1:0] ack_slot = ackq_slot[ackq_head[SLOT_W-1:0]];
  wire [SPW_WBB_W-1:0] ack_idx = ack_slot[SLOT_W-1:1];
  wire ack_half = ack_slot[0];

  // entry release
  reg [SPW_WBB-1:0] ent_done;
  always @(*) begin
    for (i = 0; i < SPW_WBB; i = i + 1) begin
      ent_done[i] = ent_valid[i] & ent_data_ok[i] & (ent_todo[i] == 2'b00) &
          ~(out_valid & (out_idx == i[SPW_WBB_W-1:0])) & (ent_unack[i] == 2'b00);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= {SPW_WBB{1'b0}};
      ent_data_ok <= {SPW_WBB{1'b0}};
      ent_old <= {SPW_WBB{1'b0}};
      for (i = 0; i < SPW_WBB; i = i + 1) begin
        ent_older[i] <= {SPW_WBB{1'b0}};
        ent_todo[i]  <= 2'b00;
        ent_unack[i] <= 2'b00;
      end
      ent_used <= {WBB_COUNT_W{1'b0}};
      b_cap_valid <= 1'b0;
      b_cap_idx <= {SPW_WBB_W{1'b0}};
      out_valid <= 1'b0;
      out_idx <= {SPW_WBB_W{1'b0}};
      out_half <= 1'b0;
      ackq_head <= {(SLOT_W + 1) {1'b0}};
      ackq_tail <= {(SLOT_W + 1) {1'b0}};
    end else begin
      if (epoch_adv) begin
        for (i = 0; i < SPW_WBB; i = i + 1) begin
          if (ent_valid[i] && ent_epoch[i] == fence_e) ent_old[i] <= 1'b1;
        end
      end

      // release
      for (i = 0; i < SPW_WBB; i = i + 1) begin
        ent_older[i] <= ent_older[i] & ~ent_done;
      end
      ent_valid <= ent_valid & ~ent_done;

      // capture at t, data in b
      if (cap) begin
        ent_valid[cap_idx] <= 1'b1;
        ent_data_ok[cap_idx] <= 1'b0;
        ent_old[cap_idx] <= t_wb_cap_old | (epoch_adv & (t_wb_cap_epoch == fence_e));
        ent_todo[cap_idx] <= cap_halves;
        ent_unack[cap_idx] <= 2'b00;
        ent_older[cap_idx] <= ent_valid & ~ent_done;
      end
      b_cap_valid <= cap;
      b_cap_idx   <= cap_idx;
      if (b_cap_valid) begin
        ent_data_ok[b_cap_idx] <= 1'b1;
      end

      ent_used <= ent_used + {{(WBB_COUNT_W - 1) {1'b0}}, cap} -
          {{(WBB_COUNT_W - 1) {1'b0}}, |ent_done};

      // choose, send, acknowledge
      if (pick) begin
        ent_todo[pick_idx][pick_half] <= 1'b0;
      end
      if (out_free) begin
        out_valid <= pick_any;
        out_idx   <= pick_idx;
        out_half  <= pick_half;
      end
      if (wr_accept) begin
        ent_unack[out_idx][out_half] <= 1'b1;
        ackq_tail <= ackq_tail + 1'b1;
      end
      if (ack_take) begin
        ent_unack[ack_idx][ack_half] <= 1'b0;
        ackq_head <= ackq_head + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cap) begin
      ent_epoch[cap_idx] <= t_wb_cap_epoch;
      ent_line[cap_idx]  <= {t_wb_cap_tag, t_wb_cap_set};
      ent_mask[cap_idx]  <= t_wb_cap_mask;
    end
    if (b_cap_valid) begin
      ent_data[b_cap_idx] <= b_wb_cap_data;
    end
    if (wr_accept) begin
      ackq_slot[ackq_tail[SLOT_W-1:0]] <= {out_idx, out_half};
    end
  end

  // blocks with a write between capture and its acknowledgment
  wire [SLOT_W-1:0] out_slot = {out_idx, out_half};

  genvar g;
  generate
    for (g = 0; g < PEND; g = g + 1) begin : g_pend
      localparam [SLOT_W-1:0] SLOT = g;
      assign wb_pend_valid[g] = ent_valid[g/2] &
          (ent_todo[g/2][g%2] | ent_unack[g/2][g%2] | (out_valid & (out_slot == SLOT)));
      assign wb_pend_block[g*SPW_BLOCK_W+:SPW_BLOCK_W] = {ent_line[g/2], SLOT[0]};
    end
  endgenerate

  // errors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_write_err <= 1'b0;
    end else if (err_write) begin
      wb_write_err <= 1'b1;
    end else if (fence_err_clear) begin
      wb_write_err <= 1'b0;
    end
  end

  assign err_write = ack_take & l2w_err;
  assign err_write_addr = {ent_line[ack_idx], ack_half, {BLOCK_OFFSET_W{1'b0}}};
  assign wb_empty = ~|ent_valid;

endmodule
