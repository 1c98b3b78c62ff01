module spw_wt #(
    parameter ENTRIES = 4,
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
    wb_old_ep,
    wb_empty,
    wb_count,
    wb_write_err,
    err_write,
    err_write_addr
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

  localparam ENTRY_W = $clog2(ENTRIES);
  localparam COUNT_W = SPW_FIFO_W + 1;
  localparam WBB_COUNT_W = ENTRY_W + 1;
  localparam HALF_BYTES = SPW_L2_MASK_W;
  localparam PEND_W = $clog2(PEND);
  localparam PEND_COUNT_W = $clog2(PEND + 1);
  localparam PEND_LAST = PEND - 1;
  localparam [WBB_COUNT_W-1:0] WBB_FULL = ENTRIES[WBB_COUNT_W-1:0];
  localparam [31:0] PEND_FULL = PEND;
  localparam CLAIM_W = PEND_COUNT_W + 1;
  localparam [CLAIM_W-1:0] CLAIM_TWO = 2;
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
  input wire [SPW_EPOCHS-1:0] mshr_old_unsent;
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
  input wire [SPW_EPOCHS-1:0] mshr_old_unans;
  input wire fence_err_clear;

  output wire wr_valid;
  input wire wr_ready;
  output wire [SPW_BLOCK_W-1:0] wr_block;
  output wire [SPW_L2_MASK_W-1:0] wr_mask;
  output wire [SPW_L2_DATA_W-1:0] wr_data;
  output wire [SPW_SCOPE_W-1:0] wr_scope;
  input wire l2w_ack;
  input wire l2w_err;

  output reg [PEND-1:0] wb_pend_valid;
  output wire [PEND*SPW_BLOCK_W-1:0] wb_pend_block;
  output wire [SPW_EPOCHS-1:0] wb_old_ep;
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

  // data entries, held until their last write is accepted
  reg [ENTRIES-1:0] ent_valid;
  reg [ENTRIES-1:0] ent_data_ok;
  reg [ENTRIES-1:0] ent_old;
  reg [ENTRIES-1:0] ent_older[0:ENTRIES-1];
  reg [1:0] ent_todo[0:ENTRIES-1];
  reg [SPW_EPOCH_W-1:0] ent_epoch[0:ENTRIES-1];
  reg [SPW_LINE_ADDR_W-1:0] ent_line[0:ENTRIES-1];
  reg [SPW_LINE_BYTES-1:0] ent_mask[0:ENTRIES-1];
  reg [SPW_LINE_W-1:0] ent_data[0:ENTRIES-1];
  reg [PEND_W-1:0] ent_slot[0:2*ENTRIES-1];
  reg [WBB_COUNT_W-1:0] ent_used;
  reg [WBB_COUNT_W-1:0] ent_resv;

  // pending-response list, one block per write from capture to its acknowledgment
  reg [SPW_BLOCK_W-1:0] pend_block[0:PEND-1];
  reg [PEND_COUNT_W-1:0] pend_used;

  // store data of the capture in t, one target entry per half
  reg b_own_valid;
  reg [ENTRY_W-1:0] b_own_idx;
  reg [1:0] b_half_valid;
  reg [ENTRY_W-1:0] b_half_idx[0:1];
  reg [SPW_LINE_BYTES-1:0] b_mask;

  // write presented to the request mux
  reg out_valid;
  reg [ENTRY_W-1:0] out_idx;
  reg out_half;

  // accepted writes in acknowledgment order
  reg [PEND_W-1:0] ackq_slot[0:PEND-1];
  reg [PEND_W-1:0] ackq_head;
  reg [PEND_W-1:0] ackq_tail;
  reg [PEND_COUNT_W-1:0] ackq_count;

  // credits
  // Each reservation may need two list slots because the halves of the group
  // are not known at D.
  wire cap = t_wb_cap_valid & (t_wb_cap_kind == SPW_CAP_WT);
  wire [WBB_COUNT_W-1:0] ent_claimed = ent_used + ent_resv;
  wire [CLAIM_W-1:0] pend_claimed = {1'b0, pend_used} +
      {{(CLAIM_W - WBB_COUNT_W - 1) {1'b0}}, ent_resv, 1'b0} + CLAIM_TWO;
  assign wbb_cr_avail = (ent_claimed < WBB_FULL) & (pend_claimed <= PEND_FULL[CLAIM_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_resv <= {WBB_COUNT_W{1'b0}};
    end else begin
      ent_resv <= ent_resv + {{(WBB_COUNT_W - 1) {1'b0}}, d_wbb_take} -
          {{(WBB_COUNT_W - 1) {1'b0}}, t_wbb_give} - {{(WBB_COUNT_W - 1) {1'b0}}, cap};
    end
  end

  // rule 3 hold
  // AXI orders no read against a write, so an entry waits for the load
  // groups of older epochs to be answered, not only sent.
  wire [ENTRIES-1:0] hold;
  reg [ENTRIES-1:0] ent_open;
  reg [ENTRIES*SPW_EPOCH_W-1:0] ent_epochs;
  reg [SPW_EPOCH_W-1:0] ent_age[0:ENTRIES-1];

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      ent_open[i] = ent_valid[i] & (|ent_todo[i]);
      ent_epochs[i*SPW_EPOCH_W+:SPW_EPOCH_W] = ent_epoch[i];
      ent_age[i] = fence_e - ent_epoch[i];
    end
  end

  spw_write_hold #(
      .ENTRIES(ENTRIES)
  ) u_hold (
      .fence_e    (fence_e),
      .epoch_adv  (epoch_adv),
      .load_ep    (mshr_unans_ep),
      .load_old_ep(mshr_old_unans),
      .entry_epoch(ent_epochs),
      .entry_old  (ent_old),
      .entry_open (ent_open),
      .entry_hold (hold),
      .old_open_ep(wb_old_ep)
  );

  // oldest entry with a sendable half, lower half first
  reg [1:0] cand[0:ENTRIES-1];
  reg [ENTRIES-1:0] data_here;
  reg pick_any;
  reg [ENTRY_W-1:0] pick_idx;
  reg pick_half;
  reg older_cand;
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      data_here[i] = ent_data_ok[i] | (b_own_valid & (b_own_idx == i[ENTRY_W-1:0]));
      cand[i] = ent_todo[i] & {2{data_here[i] & ~hold[i]}};
    end
    pick_any   = 1'b0;
    pick_idx   = {ENTRY_W{1'b0}};
    pick_half  = 1'b0;
    older_cand = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (|cand[i]) begin
        older_cand = 1'b0;
        for (j = 0; j < ENTRIES; j = j + 1) begin
          if (ent_older[i][j] && |cand[j]) older_cand = 1'b1;
        end
        if (!older_cand) begin
          pick_any  = 1'b1;
          pick_idx  = i[ENTRY_W-1:0];
          pick_half = ~cand[i][0];
        end
      end
    end
  end

  wire out_free = ~out_valid | wr_ready;
  wire pick = pick_any & out_free;
  wire wr_accept = out_valid & wr_ready;

  // A capture merges each half into the entry that still has an unsent write
  // to that block, so a write always carries the newest bytes captured before
  // it is chosen and one block never has two unsent writes. A half chosen in
  // this cycle is no longer open because its data is about to be presented.
  wire [SPW_LINE_ADDR_W-1:0] cap_line = {t_wb_cap_tag, t_wb_cap_set};
  wire [1:0] cap_halves = {
    |t_wb_cap_mask[SPW_LINE_BYTES-1:HALF_BYTES], |t_wb_cap_mask[HALF_BYTES-1:0]
  };

  reg [1:0] merge;
  reg [ENTRY_W-1:0] merge_idx[0:1];
  reg [ENTRIES-1:0] merge_ent;
  always @(*) begin
    merge_ent = {ENTRIES{1'b0}};
    for (j = 0; j < 2; j = j + 1) begin
      merge[j] = 1'b0;
      merge_idx[j] = {ENTRY_W{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (ent_todo[i][j] && ent_line[i] == cap_line &&
            !(pick && pick_idx == i[ENTRY_W-1:0] && pick_half == j[0])) begin
          merge[j] = cap_halves[j];
          merge_idx[j] = i[ENTRY_W-1:0];
        end
      end
      if (cap && merge[j]) merge_ent[merge_idx[j]] = 1'b1;
    end
  end

  wire [1:0] own_halves = cap_halves & ~merge;
  wire own = cap & (|own_halves);

  // A merged entry takes the epoch that waits longer under rule 3, which is
  // the younger one, and a live epoch is younger than an old one.
  wire cap_old_now = t_wb_cap_old | (epoch_adv & (t_wb_cap_epoch == fence_e));
  wire [SPW_EPOCH_W-1:0] cap_age = fence_e - t_wb_cap_epoch;
  reg [ENTRIES-1:0] ent_old_now;
  reg [ENTRIES-1:0] take_epoch;
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      ent_old_now[i] = ent_old[i] | (epoch_adv & (ent_epoch[i] == fence_e));
      take_epoch[i] = merge_ent[i] & ((ent_old_now[i] & ~cap_old_now) |
          ((ent_old_now[i] == cap_old_now) & (cap_age < ent_age[i])));
    end
  end

  // capture into the lowest free entry
  reg [ENTRY_W-1:0] cap_idx;
  always @(*) begin
    cap_idx = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!ent_valid[i]) cap_idx = i[ENTRY_W-1:0];
    end
  end

  // list slots: the lower half takes the lowest free slot and the upper half
  // the highest, which differ because a reservation keeps two slots free
  reg [PEND_W-1:0] slot_low;
  reg [PEND_W-1:0] slot_high;
  always @(*) begin
    slot_low  = {PEND_W{1'b0}};
    slot_high = {PEND_W{1'b0}};
    for (i = PEND - 1; i >= 0; i = i - 1) begin
      if (!wb_pend_valid[i]) slot_low = i[PEND_W-1:0];
    end
    for (i = 0; i < PEND; i = i + 1) begin
      if (!wb_pend_valid[i]) slot_high = i[PEND_W-1:0];
    end
  end

  wire [1:0] slot_take = own ? own_halves : 2'b00;
  wire [PEND_W-1:0] half_slot[0:1];
  assign half_slot[0] = slot_low;
  assign half_slot[1] = slot_high;

  // acknowledgments come back in the order the writes were accepted
  wire ack_take = l2w_ack & (ackq_count != {PEND_COUNT_W{1'b0}});
  wire [PEND_W-1:0] ack_slot = ackq_slot[ackq_head];
  wire [PEND_W-1:0] out_slot = ent_slot[{out_idx, out_half}];

  // an entry is freed when the write of its last open half is accepted
  wire ent_done = wr_accept & (ent_todo[out_idx] == 2'b00);
  wire [ENTRIES-1:0] done_vec = {{(ENTRIES - 1) {1'b0}}, ent_done} << out_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= {ENTRIES{1'b0}};
      ent_data_ok <= {ENTRIES{1'b0}};
      ent_old <= {ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        ent_older[i] <= {ENTRIES{1'b0}};
        ent_todo[i]  <= 2'b00;
      end
      ent_used <= {WBB_COUNT_W{1'b0}};
      wb_pend_valid <= {PEND{1'b0}};
      pend_used <= {PEND_COUNT_W{1'b0}};
      b_own_valid <= 1'b0;
      b_own_idx <= {ENTRY_W{1'b0}};
      b_half_valid <= 2'b00;
      b_half_idx[0] <= {ENTRY_W{1'b0}};
      b_half_idx[1] <= {ENTRY_W{1'b0}};
      out_valid <= 1'b0;
      out_idx <= {ENTRY_W{1'b0}};
      out_half <= 1'b0;
      ackq_head <= {PEND_W{1'b0}};
      ackq_tail <= {PEND_W{1'b0}};
      ackq_count <= {PEND_COUNT_W{1'b0}};
    end else begin
      // epochs and merges
      for (i = 0; i < ENTRIES; i = i + 1) begin
        ent_old[i] <= take_epoch[i] ? cap_old_now : ent_old_now[i];
      end

      // release
      for (i = 0; i < ENTRIES; i = i + 1) begin
        ent_older[i] <= ent_older[i] & ~done_vec;
      end
      ent_valid <= ent_valid & ~done_vec;

      // capture at t, data in b
      if (own) begin
        ent_valid[cap_idx] <= 1'b1;
        ent_data_ok[cap_idx] <= 1'b0;
        ent_old[cap_idx] <= cap_old_now;
        ent_todo[cap_idx] <= own_halves;
        ent_older[cap_idx] <= ent_valid & ~done_vec;
      end
      for (j = 0; j < 2; j = j + 1) begin
        if (slot_take[j]) wb_pend_valid[half_slot[j]] <= 1'b1;
      end
      b_own_valid <= own;
      b_own_idx <= cap_idx;
      b_half_valid <= cap ? cap_halves : 2'b00;
      for (j = 0; j < 2; j = j + 1) begin
        b_half_idx[j] <= merge[j] ? merge_idx[j] : cap_idx;
      end
      if (b_own_valid) begin
        ent_data_ok[b_own_idx] <= 1'b1;
      end

      ent_used <= ent_used + {{(WBB_COUNT_W - 1) {1'b0}}, own} -
          {{(WBB_COUNT_W - 1) {1'b0}}, ent_done};
      pend_used <= pend_used + {{(PEND_COUNT_W - 1) {1'b0}}, slot_take[0]} +
          {{(PEND_COUNT_W - 1) {1'b0}}, slot_take[1]} -
          {{(PEND_COUNT_W - 1) {1'b0}}, ack_take};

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
        ackq_tail <= (ackq_tail == PEND_LAST[PEND_W-1:0]) ? {PEND_W{1'b0}} : ackq_tail + 1'b1;
      end
      if (ack_take) begin
        wb_pend_valid[ack_slot] <= 1'b0;
        ackq_head <= (ackq_head == PEND_LAST[PEND_W-1:0]) ? {PEND_W{1'b0}} : ackq_head + 1'b1;
      end
      ackq_count <= ackq_count + {{(PEND_COUNT_W - 1) {1'b0}}, wr_accept} -
          {{(PEND_COUNT_W - 1) {1'b0}}, ack_take};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (take_epoch[i]) ent_epoch[i] <= t_wb_cap_epoch;
      for (j = 0; j < 2; j = j + 1) begin
        if (cap && merge[j] && merge_idx[j] == i[ENTRY_W-1:0]) begin
          ent_mask[i][j*HALF_BYTES+:HALF_BYTES] <= ent_mask[i][j*HALF_BYTES+:HALF_BYTES] |
              t_wb_cap_mask[j*HALF_BYTES+:HALF_BYTES];
        end
      end
    end
    if (own) begin
      ent_epoch[cap_idx] <= t_wb_cap_epoch;
      ent_line[cap_idx]  <= cap_line;
      ent_mask[cap_idx]  <= t_wb_cap_mask;
    end
    for (j = 0; j < 2; j = j + 1) begin
      if (slot_take[j]) begin
        ent_slot[{cap_idx, j[0]}] <= half_slot[j];
        pend_block[half_slot[j]]  <= {cap_line, j[0]};
      end
    end
    if (cap) begin
      b_mask <= t_wb_cap_mask;
    end

    // store bytes go to the entry that sends their half
    for (i = 0; i < ENTRIES; i = i + 1) begin
      for (j = 0; j < SPW_LINE_BYTES; j = j + 1) begin
        if (b_half_valid[j/HALF_BYTES] && b_half_idx[j/HALF_BYTES] == i[ENTRY_W-1:0] &&
            b_mask[j]) begin
          ent_data[i][j*8+:8] <= b_wb_cap_data[j*8+:8];
        end
      end
    end
    if (wr_accept) begin
      ackq_slot[ackq_tail] <= out_slot;
    end
  end

  assign wr_valid = out_valid;
  assign wr_block = {ent_line[out_idx], out_half};
  assign wr_mask = out_half ? ent_mask[out_idx][SPW_LINE_BYTES-1:HALF_BYTES] :
      ent_mask[out_idx][HALF_BYTES-1:0];
  assign wr_data = out_half ? ent_data[out_idx][SPW_LINE_W-1:SPW_L2_DATA_W] :
      ent_data[out_idx][SPW_L2_DATA_W-1:0];
  assign wr_scope = SPW_SCOPE_TILE;

  genvar g;
  generate
    for (g = 0; g < PEND; g = g + 1) begin : g_pend
      assign wb_pend_block[g*SPW_BLOCK_W+:SPW_BLOCK_W] = pend_block[g];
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
  assign err_write_addr = {pend_block[ack_slot], {BLOCK_OFFSET_W{1'b0}}};
  assign wb_empty = ~|ent_valid & ~|wb_pend_valid;

endmodule
