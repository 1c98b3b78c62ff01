module spw_wb_formal (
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
    l2w_err,
    watch_pick
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

  localparam COUNT_W = SPW_FIFO_W + 1;
  localparam OUT_W = 8;
  localparam HALF_BYTES = SPW_L2_MASK_W;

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
  input wire watch_pick;

  wire fifo_cr_avail;
  wire wbb_cr_avail;
  wire wb_admit_ok;
  wire wb_op_valid;
  wire [SPW_SET_W-1:0] wb_op_set;
  wire [SPW_WAY_W-1:0] wb_op_way;
  wire [SPW_TAG_W-1:0] wb_op_tag;
  wire [SPW_FIFO_W-1:0] wb_op_slot;
  wire wr_valid;
  wire [SPW_BLOCK_W-1:0] wr_block;
  wire [SPW_L2_MASK_W-1:0] wr_mask;
  wire [SPW_L2_DATA_W-1:0] wr_data;
  wire [SPW_SCOPE_W-1:0] wr_scope;
  wire [2*SPW_WBB-1:0] wb_pend_valid;
  wire [2*SPW_WBB*SPW_BLOCK_W-1:0] wb_pend_block;
  wire wb_empty;
  wire [COUNT_W-1:0] wb_count;
  wire wb_write_err;
  wire err_write;
  wire [SPW_ADDR_W-1:0] err_write_addr;

  spw_wb dut (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_cr_avail(fifo_cr_avail),
      .wbb_cr_avail(wbb_cr_avail),
      .d_fifo_take(d_fifo_take),
      .d_wbb_take(d_wbb_take),
      .t_fifo_give(t_fifo_give),
      .t_wbb_give(t_wbb_give),
      .wb_admit_ok(wb_admit_ok),
      .fe_store_wait(fe_store_wait),
      .wb_op_valid(wb_op_valid),
      .wb_op_set(wb_op_set),
      .wb_op_way(wb_op_way),
      .wb_op_tag(wb_op_tag),
      .wb_op_slot(wb_op_slot),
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
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_block(wr_block),
      .wr_mask(wr_mask),
      .wr_data(wr_data),
      .wr_scope(wr_scope),
      .l2w_ack(l2w_ack),
      .l2w_err(l2w_err),
      .wb_pend_valid(wb_pend_valid),
      .wb_pend_block(wb_pend_block),
      .wb_empty(wb_empty),
      .wb_count(wb_count),
      .wb_write_err(wb_write_err),
      .err_write(err_write),
      .err_write_addr(err_write_addr)
  );

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // symbolic frame and byte, constant over a trace
  reg [SPW_SET_W-1:0] frame_set;
  reg [SPW_WAY_W-1:0] frame_way;
  reg [6:0] byte_sel;
  always @(posedge clk) begin
    frame_set <= frame_set;
    frame_way <= frame_way;
    byte_sel  <= byte_sel;
  end

  // tag pipeline messages
  wire cap_claim = t_wb_cap_valid && t_wb_cap_kind == SPW_CAP_CLAIM;
  wire cap_ext = t_wb_cap_valid && t_wb_cap_kind != SPW_CAP_CLAIM;
  wire enq_frame = t_wb_enq_valid && t_wb_enq_set == frame_set && t_wb_enq_way == frame_way;
  wire cap_frame = t_wb_cap_valid && t_wb_cap_set == frame_set && t_wb_cap_way == frame_way;

  always @(*) begin
    assume (t_wb_cap_kind != SPW_CAP_WT);
    assume (!(t_wb_cap_valid && t_wb_nack_valid));
    assume (!(t_wb_enq_valid && (cap_claim || t_wb_nack_valid)));
    assume (!(t_fifo_give && t_wb_enq_valid));
    assume (!(t_wbb_give && cap_ext));
  end

  // credits held between d and t
  reg [7:0] fifo_held;
  reg [3:0] wbb_held;
  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_held <= 8'd0;
      wbb_held  <= 4'd0;
    end else begin
      fifo_held <= fifo_held + d_fifo_take - t_fifo_give - t_wb_enq_valid;
      wbb_held  <= wbb_held + d_wbb_take - t_wbb_give - cap_ext;
    end
  end

  always @(*) begin
    if (d_fifo_take) assume (fifo_cr_avail);
    if (d_wbb_take) assume (wbb_cr_avail);
    if (t_fifo_give || t_wb_enq_valid) assume (fifo_held != 8'd0);
    if (t_wbb_give || cap_ext) assume (wbb_held != 4'd0);
  end

  // claims are answered at t in the next cycle
  reg claim_q;
  reg [SPW_SET_W-1:0] claim_set;
  reg [SPW_WAY_W-1:0] claim_way;
  reg [SPW_TAG_W-1:0] claim_tag;
  reg [SPW_FIFO_W-1:0] claim_slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      claim_q <= 1'b0;
    end else begin
      claim_q <= wb_op_valid && wb_op_grant;
    end
    claim_set  <= wb_op_set;
    claim_way  <= wb_op_way;
    claim_tag  <= wb_op_tag;
    claim_slot <= wb_op_slot;
  end

  always @(*) begin
    if (rst_n) assume ((cap_claim || t_wb_nack_valid) == claim_q);
    if (t_wb_nack_valid) assume (t_wb_nack_slot == claim_slot);
    if (cap_claim) begin
      assume (t_wb_cap_set == claim_set);
      assume (t_wb_cap_way == claim_way);
      assume (t_wb_cap_tag == claim_tag);
      assume (t_wb_cap_slot == claim_slot);
    end
  end

  // the symbolic frame as the tag pipeline holds it
  reg frame_dirty;
  reg [SPW_TAG_W-1:0] frame_tag;
  wire claim_frame = claim_q && claim_set == frame_set && claim_way == frame_way;
  wire claim_holds = claim_frame && frame_dirty && claim_tag == frame_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_dirty <= 1'b0;
    end else if (enq_frame) begin
      frame_dirty <= 1'b1;
      frame_tag   <= t_wb_enq_tag;
    end else if (cap_frame) begin
      frame_dirty <= 1'b0;
    end
  end

  // A retried claim of another frame would move an entry that may have left
  // already, so only claims of the symbolic frame are retried.
  always @(*) begin
    if (claim_q && !claim_frame && t_wb_nack_valid) assume (!t_wb_nack_pending);
  end

  always @(*) begin
    if (enq_frame) assume (!frame_dirty || (cap_ext && cap_frame));
    if (cap_frame) begin
      assume (frame_dirty && t_wb_cap_tag == frame_tag);
      assume (t_wb_cap_mask != {SPW_LINE_BYTES{1'b0}});
    end
    if (claim_frame && t_wb_nack_valid) assume (t_wb_nack_pending == claim_holds);
    if (claim_frame && !claim_holds) assume (!cap_claim);
  end

  // exactly once in the fifo
  integer i;
  reg [COUNT_W-1:0] frame_count;
  reg frame_stale;
  always @(*) begin
    frame_count = {COUNT_W{1'b0}};
    frame_stale = 1'b0;
    for (i = 0; i < SPW_FIFO; i = i + 1) begin
      if (dut.fifo_valid[i] && dut.fifo_set[i] == frame_set && dut.fifo_way[i] == frame_way) begin
        frame_count = frame_count + 1'b1;
        if (dut.fifo_tag[i] != frame_tag) frame_stale = 1'b1;
      end
    end
  end

`ifdef CHECK_ONCE
  always @(*) begin
    if (rst_n) begin
      assert (frame_count == {{(COUNT_W - 1) {1'b0}}, frame_dirty});
      assert (!frame_stale);
    end
  end

  // place of the frame's entry, moved as the fifo shifts
  reg [SPW_FIFO_W-1:0] frame_pos;
  wire append_frame = dut.append && dut.append_set == frame_set && dut.append_way == frame_way;

  always @(posedge clk) begin
    if (append_frame) begin
      frame_pos <= dut.fifo_count[SPW_FIFO_W-1:0] - {{(SPW_FIFO_W - 1) {1'b0}}, dut.removed};
    end else if (dut.fifo_shift[frame_pos]) begin
      frame_pos <= frame_pos - 1'b1;
    end
  end

  // lemmas for the induction
  always @(*) begin
    if (rst_n) begin
      for (i = 0; i < SPW_FIFO; i = i + 1) begin
        assert ((dut.fifo_valid[i] && dut.fifo_set[i] == frame_set && dut.fifo_way[i] == frame_way)
                == (frame_dirty && frame_pos == i));
      end
      if (frame_dirty) assert (dut.fifo_tag[frame_pos] == frame_tag);
      for (i = 0; i < SPW_FIFO; i = i + 1) assert (dut.fifo_valid[i] == (i < dut.fifo_count));
      assert (dut.fifo_count <= SPW_FIFO);
      assert ({1'b0, dut.fifo_resv} == fifo_held);
      assert ({1'b0, dut.fifo_count} + fifo_held <= SPW_FIFO);
      assert (dut.claim_inflight == claim_q);
      if (claim_q) begin
        assert (dut.claim_set == claim_set);
        assert (dut.claim_way == claim_way);
        assert (dut.claim_tag == claim_tag);
        assert (dut.claim_slot == claim_slot);
      end
    end
  end
`endif

  // writes accepted and not yet acknowledged
  wire wr_accept = wr_valid && wr_ready;
  reg [OUT_W:0] outstanding;
  always @(posedge clk) begin
    if (!rst_n) outstanding <= {(OUT_W + 1) {1'b0}};
    else outstanding <= outstanding + wr_accept - l2w_ack;
  end

  always @(*) begin
    if (l2w_ack) assume (outstanding != {(OUT_W + 1) {1'b0}});
  end

`ifdef CHECK_COUNT
  always @(*) begin
    if (rst_n) begin
      assert (dut.wr_out == outstanding[OUT_W-1:0]);
      assert (!outstanding[OUT_W]);
      assert (dut.wr_out <= dut.OUT_MAX);
      if (dut.wr_stuck) assert (dut.wr_out != dut.OUT_MAX);
    end
  end
`endif

  // one capture is followed to its writes
  reg watching;
  reg watch_data;
  reg [SPW_WBB_W-1:0] watch_idx;
  reg [SPW_LINE_ADDR_W-1:0] watch_line;
  reg [SPW_LINE_BYTES-1:0] watch_mask;
  reg [7:0] watch_byte;
  reg [1:0] watch_sent;
  wire [1:0] watch_dirty = {|watch_mask[SPW_LINE_BYTES-1:HALF_BYTES], |watch_mask[HALF_BYTES-1:0]};
  wire watch_start = t_wb_cap_valid && watch_pick && !watching;
  wire watch_write = watching && wr_accept && dut.wr_idx == watch_idx;
  wire watch_half = wr_block[0];
  wire [HALF_BYTES-1:0] half_mask = watch_half ? watch_mask[SPW_LINE_BYTES-1:HALF_BYTES]
                                               : watch_mask[HALF_BYTES-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
      watch_data <= 1'b0;
    end else begin
      watch_data <= watch_start;
      if (watch_start) begin
        watching   <= 1'b1;
        watch_idx  <= dut.cap_idx;
        watch_line <= {t_wb_cap_tag, t_wb_cap_set};
        watch_mask <= t_wb_cap_mask;
        watch_sent <= 2'b00;
      end else if (watching && !dut.wbb_valid[watch_idx]) begin
        watching <= 1'b0;
      end
      if (watch_data) watch_byte <= b_wb_cap_data[byte_sel*8+:8];
      if (watch_write) watch_sent[watch_half] <= 1'b1;
    end
  end

  wire [7:0] expect_byte = watch_data ? b_wb_cap_data[byte_sel*8+:8] : watch_byte;

`ifdef CHECK_WRITE
  always @(*) begin
    if (rst_n && watching) begin
      if (!dut.wbb_valid[watch_idx]) assert (watch_sent == watch_dirty);
      if (watch_write) begin
        assert (wr_block == {watch_line, watch_half});
        assert (watch_dirty[watch_half] && !watch_sent[watch_half]);
        assert (wr_mask == half_mask);
        if (byte_sel[6] == watch_half && half_mask[byte_sel[5:0]]) begin
          assert (wr_data[byte_sel[5:0]*8+:8] == expect_byte);
        end
      end
    end
  end

  // lemmas for the induction
  integer j;
  integer k;
  always @(*) begin
    if (rst_n) begin
      assert ({1'b0, dut.wbb_ext} == wbb_held);
      assert ({1'b0, dut.wbb_used} + dut.wbb_ext + dut.claim_resv <= SPW_WBB);
      assert (dut.claim_inflight == claim_q);
      if (dut.claim_inflight) assert (dut.claim_resv);
      if (dut.b_cap_valid) assert (dut.wbb_valid[dut.b_cap_idx] && !dut.wbb_data_ok[dut.b_cap_idx]);
      if (dut.wr_stuck) begin
        assert (dut.wbb_valid[dut.wr_idx_q]);
        assert (dut.todo[dut.wr_idx_q] != 2'b00);
        assert (dut.data_in[dut.wr_idx_q]);
      end
      for (i = 0; i < SPW_WBB; i = i + 1) begin
        if (dut.wbb_valid[i]) assert ((dut.wbb_sent[i] & ~dut.wbb_dirty[i]) == 2'b00);
        assert (!dut.wbb_before[i][i]);
        for (j = 0; j < SPW_WBB; j = j + 1) begin
          if (i != j && dut.wbb_valid[i] && dut.wbb_valid[j]) begin
            assert (dut.wbb_before[i][j] != dut.wbb_before[j][i]);
            for (k = 0; k < SPW_WBB; k = k + 1) begin
              if (dut.wbb_valid[k] && dut.wbb_before[i][j] && dut.wbb_before[j][k]) begin
                assert (dut.wbb_before[i][k]);
              end
            end
          end
        end
      end
      if (watching && dut.wbb_valid[watch_idx]) begin
        assert (dut.wbb_line[watch_idx] == watch_line);
        assert (dut.wbb_mask[watch_idx] == watch_mask);
        assert (dut.wbb_dirty[watch_idx] == watch_dirty);
        assert (dut.wbb_sent[watch_idx] == watch_sent);
        assert (dut.wbb_data_ok[watch_idx] == !watch_data);
        if (!watch_data) assert (dut.wbb_data[watch_idx][byte_sel*8+:8] == watch_byte);
      end
      if (watching) begin
        assert ((watch_sent & ~watch_dirty) == 2'b00);
        assert (watch_data == (dut.b_cap_valid && dut.b_cap_idx == watch_idx));
      end
    end
  end
`endif

endmodule
