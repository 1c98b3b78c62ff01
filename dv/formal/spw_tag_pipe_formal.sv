module spw_tag_pipe_formal (
    clk,
    rst_n,
    cfg_ways,
    fe_d_new,
    fe_valid,
    fe_kind,
    fe_id,
    fe_line,
    fe_c_lanes,
    fe_s_lanes,
    fe_e_lanes,
    fe_sel,
    fe_c_wdata,
    fe_c_wbe,
    fe_c_wr_banks,
    fe_s_rd_banks,
    fe_s_wr_banks,
    fe_s_rows,
    fe_s_wdata,
    fe_s_wbe,
    fe_last,
    fe_acq_scope,
    fe_tried,
    mshr_cr_avail,
    park_cr_avail,
    pay_cr_avail,
    mshr_way_pend,
    mshr_way_idx,
    mshr_way_sent,
    mshr_way_filled,
    mshr_set_parked,
    mshr_alloc_idx,
    mshr_freeing,
    mshr_more,
    mshr_wb_flag,
    mshr_op_valid,
    mshr_op_kind,
    mshr_op_replay,
    mshr_op_setpark,
    mshr_op_mshr,
    mshr_op_line,
    mshr_op_way,
    mshr_op_epoch,
    mshr_op_old,
    mshr_op_err,
    mshr_op_info,
    mshr_op_wdata,
    mshr_op_wbe,
    mshr_op_hold,
    fifo_cr_avail,
    wbb_cr_avail,
    wb_op_valid,
    wb_op_set,
    wb_op_way,
    wb_op_tag,
    wb_op_slot,
    fence_e,
    fence_acq_ok,
    fence_op_valid,
    fence_op_id,
    fence_op_err,
    fence_op_acq,
    swp_valid,
    swp_urgent,
    swp_set,
    swp_epoch,
    walk_valid,
    walk_set,
    walk_ways,
    amo_op_valid,
    amo_op_kind,
    amo_op_cache,
    amo_op_id,
    amo_op_line,
    amo_op_sel,
    amo_op_row,
    amo_op_lanes,
    amo_op_err,
    amo_op_data,
    fence_drain,
    b_bk_rdata,
    bk_wq_avail,
    bk_hold
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

  input wire clk;
  input wire rst_n;
  input wire [SPW_WAY_W-1:0] cfg_ways;
  input wire fe_d_new;
  input wire fe_valid;
  input wire [SPW_PK_W-1:0] fe_kind;
  input wire [SPW_ID_W-1:0] fe_id;
  input wire [SPW_LINE_ADDR_W-1:0] fe_line;
  input wire [SPW_LANES-1:0] fe_c_lanes;
  input wire [SPW_LANES-1:0] fe_s_lanes;
  input wire [SPW_LANES-1:0] fe_e_lanes;
  input wire [SPW_SELS_W-1:0] fe_sel;
  input wire [SPW_LINE_W-1:0] fe_c_wdata;
  input wire [SPW_LINE_BYTES-1:0] fe_c_wbe;
  input wire [SPW_BANKS-1:0] fe_c_wr_banks;
  input wire [SPW_BANKS-1:0] fe_s_rd_banks;
  input wire [SPW_BANKS-1:0] fe_s_wr_banks;
  input wire [SPW_BANKS*SPW_ROW_W-1:0] fe_s_rows;
  input wire [SPW_BANKS*SPW_BANK_W-1:0] fe_s_wdata;
  input wire [SPW_BANKS*SPW_BANK_BYTES-1:0] fe_s_wbe;
  input wire fe_last;
  input wire [SPW_SCOPE_W-1:0] fe_acq_scope;
  input wire fe_tried;
  input wire mshr_cr_avail;
  input wire park_cr_avail;
  input wire pay_cr_avail;
  input wire [SPW_WAYS-1:0] mshr_way_pend;
  input wire [SPW_WAYS*SPW_MSHR_W-1:0] mshr_way_idx;
  input wire [SPW_WAYS-1:0] mshr_way_sent;
  input wire [SPW_WAYS-1:0] mshr_way_filled;
  input wire mshr_set_parked;
  input wire [SPW_MSHR_W-1:0] mshr_alloc_idx;
  input wire mshr_freeing;
  input wire [SPW_MSHRS-1:0] mshr_more;
  input wire [SPW_MSHRS-1:0] mshr_wb_flag;
  input wire mshr_op_valid;
  input wire [SPW_PK_W-1:0] mshr_op_kind;
  input wire mshr_op_replay;
  input wire mshr_op_setpark;
  input wire [SPW_MSHR_W-1:0] mshr_op_mshr;
  input wire [SPW_LINE_ADDR_W-1:0] mshr_op_line;
  input wire [SPW_WAY_W-1:0] mshr_op_way;
  input wire [SPW_EPOCH_W-1:0] mshr_op_epoch;
  input wire mshr_op_old;
  input wire mshr_op_err;
  input wire [SPW_INFO_W-1:0] mshr_op_info;
  input wire [SPW_LINE_W-1:0] mshr_op_wdata;
  input wire [SPW_LINE_BYTES-1:0] mshr_op_wbe;
  input wire [SPW_HOLD_W-1:0] mshr_op_hold;
  input wire fifo_cr_avail;
  input wire wbb_cr_avail;
  input wire wb_op_valid;
  input wire [SPW_SET_W-1:0] wb_op_set;
  input wire [SPW_WAY_W-1:0] wb_op_way;
  input wire [SPW_TAG_W-1:0] wb_op_tag;
  input wire [SPW_FIFO_W-1:0] wb_op_slot;
  input wire [SPW_EPOCH_W-1:0] fence_e;
  input wire fence_acq_ok;
  input wire fence_op_valid;
  input wire [SPW_ID_W-1:0] fence_op_id;
  input wire fence_op_err;
  input wire fence_op_acq;
  input wire swp_valid;
  input wire swp_urgent;
  input wire [SPW_SET_W-1:0] swp_set;
  input wire [SPW_EPOCH_W-1:0] swp_epoch;
  input wire walk_valid;
  input wire [SPW_SET_W-1:0] walk_set;
  input wire [SPW_WAYS-1:0] walk_ways;
  input wire amo_op_valid;
  input wire [SPW_PK_W-1:0] amo_op_kind;
  input wire amo_op_cache;
  input wire [SPW_ID_W-1:0] amo_op_id;
  input wire [SPW_LINE_ADDR_W-1:0] amo_op_line;
  input wire [SPW_SEL_W-1:0] amo_op_sel;
  input wire [SPW_ROW_W-1:0] amo_op_row;
  input wire [SPW_LANES-1:0] amo_op_lanes;
  input wire [SPW_LANES-1:0] amo_op_err;
  input wire [SPW_WORD_W-1:0] amo_op_data;
  input wire fence_drain;
  input wire [SPW_BANKS*SPW_BANK_W-1:0] b_bk_rdata;
  input wire [SPW_BANKS-1:0] bk_wq_avail;
  input wire [SPW_BANKS-1:0] bk_hold;

  wire fe_grant;
  wire fe_try;
  wire t_try_return;
  wire d_mshr_take;
  wire d_park_take;
  wire d_pay_take;
  wire t_mshr_give;
  wire t_park_give;
  wire t_pay_give;
  wire [SPW_SET_W-1:0] t_set;
  wire t_alloc_valid;
  wire [SPW_LINE_ADDR_W-1:0] t_alloc_line;
  wire [SPW_WAY_W-1:0] t_alloc_way;
  wire [SPW_EPOCH_W-1:0] t_alloc_epoch;
  wire t_alloc_old;
  wire t_park_valid;
  wire t_park_on_set;
  wire [SPW_MSHR_W-1:0] t_park_mshr;
  wire t_park_primary;
  wire t_park_store;
  wire [SPW_LINE_ADDR_W-1:0] t_park_line;
  wire [SPW_EPOCH_W-1:0] t_park_epoch;
  wire t_park_old;
  wire [SPW_INFO_W-1:0] t_park_info;
  wire [SPW_LINE_W-1:0] t_park_wdata;
  wire [SPW_LINE_BYTES-1:0] t_park_wbe;
  wire [SPW_HOLD_W-1:0] t_park_hold;
  wire t_claim_keep;
  wire [SPW_MSHR_W-1:0] t_claim_mshr;
  wire t_done_valid;
  wire [SPW_MSHR_W-1:0] t_done_mshr;
  wire t_done_fill;
  wire mshr_op_grant;
  wire d_fifo_take;
  wire d_wbb_take;
  wire t_fifo_give;
  wire t_wbb_give;
  wire wb_op_grant;
  wire t_wb_enq_valid;
  wire [SPW_SET_W-1:0] t_wb_enq_set;
  wire [SPW_WAY_W-1:0] t_wb_enq_way;
  wire [SPW_TAG_W-1:0] t_wb_enq_tag;
  wire t_wb_cap_valid;
  wire [SPW_CAP_W-1:0] t_wb_cap_kind;
  wire [SPW_FIFO_W-1:0] t_wb_cap_slot;
  wire [SPW_SET_W-1:0] t_wb_cap_set;
  wire [SPW_WAY_W-1:0] t_wb_cap_way;
  wire [SPW_TAG_W-1:0] t_wb_cap_tag;
  wire [SPW_LINE_BYTES-1:0] t_wb_cap_mask;
  wire [SPW_EPOCH_W-1:0] t_wb_cap_epoch;
  wire t_wb_cap_old;
  wire t_wb_nack_valid;
  wire t_wb_nack_pending;
  wire [SPW_FIFO_W-1:0] t_wb_nack_slot;
  wire [SPW_LINE_W-1:0] b_wb_cap_data;
  wire d_acquire;
  wire [SPW_SCOPE_W-1:0] d_acquire_scope;
  wire d_acquire_wait;
  wire fence_op_grant;
  wire swp_grant;
  wire walk_grant;
  wire amo_op_grant;
  wire t_amo_valid;
  wire t_amo_ok;
  wire [SPW_ROW_W-1:0] t_amo_row;
  wire [SPW_BANKS-1:0] t_bk_rd;
  wire [SPW_BANKS*SPW_ROW_W-1:0] t_bk_row;
  wire [SPW_BANKS-1:0] t_bk_wr;
  wire [SPW_BANKS*SPW_BANK_W-1:0] t_bk_wdata;
  wire [SPW_BANKS*SPW_BANK_BYTES-1:0] t_bk_wbe;
  wire [SPW_BANKS-1:0] d_wq_take;
  wire [SPW_BANKS-1:0] t_wq_give;
  wire b_xb_valid;
  wire [SPW_ID_W-1:0] b_xb_id;
  wire [SPW_LANES-1:0] b_xb_lanes;
  wire [SPW_LANES-1:0] b_xb_err;
  wire [SPW_SELS_W-1:0] b_xb_sel;
  wire [SPW_BANKS*SPW_BANK_W-1:0] b_xb_word;
  wire b_xb_fence;
  wire b_xb_fence_err;
  wire pipe_idle;
  wire pipe_rel_idle;

`ifdef INFERENCE
  localparam TRAINING = 0;
`else
  localparam TRAINING = 1;
`endif

  spw_tag_pipe #(
      .TRAINING(TRAINING)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ways(cfg_ways),
      .fe_d_new(fe_d_new),
      .fe_valid(fe_valid),
      .fe_kind(fe_kind),
      .fe_id(fe_id),
      .fe_line(fe_line),
      .fe_c_lanes(fe_c_lanes),
      .fe_s_lanes(fe_s_lanes),
      .fe_e_lanes(fe_e_lanes),
      .fe_sel(fe_sel),
      .fe_c_wdata(fe_c_wdata),
      .fe_c_wbe(fe_c_wbe),
      .fe_c_wr_banks(fe_c_wr_banks),
      .fe_s_rd_banks(fe_s_rd_banks),
      .fe_s_wr_banks(fe_s_wr_banks),
      .fe_s_rows(fe_s_rows),
      .fe_s_wdata(fe_s_wdata),
      .fe_s_wbe(fe_s_wbe),
      .fe_last(fe_last),
      .fe_acq_scope(fe_acq_scope),
      .fe_tried(fe_tried),
      .fe_grant(fe_grant),
      .fe_try(fe_try),
      .t_try_return(t_try_return),
      .mshr_cr_avail(mshr_cr_avail),
      .park_cr_avail(park_cr_avail),
      .pay_cr_avail(pay_cr_avail),
      .d_mshr_take(d_mshr_take),
      .d_park_take(d_park_take),
      .d_pay_take(d_pay_take),
      .t_mshr_give(t_mshr_give),
      .t_park_give(t_park_give),
      .t_pay_give(t_pay_give),
      .t_set(t_set),
      .mshr_way_pend(mshr_way_pend),
      .mshr_way_idx(mshr_way_idx),
      .mshr_way_sent(mshr_way_sent),
      .mshr_way_filled(mshr_way_filled),
      .mshr_set_parked(mshr_set_parked),
      .mshr_alloc_idx(mshr_alloc_idx),
      .mshr_freeing(mshr_freeing),
      .t_alloc_valid(t_alloc_valid),
      .t_alloc_line(t_alloc_line),
      .t_alloc_way(t_alloc_way),
      .t_alloc_epoch(t_alloc_epoch),
      .t_alloc_old(t_alloc_old),
      .t_park_valid(t_park_valid),
      .t_park_on_set(t_park_on_set),
      .t_park_mshr(t_park_mshr),
      .t_park_primary(t_park_primary),
      .t_park_store(t_park_store),
      .t_park_line(t_park_line),
      .t_park_epoch(t_park_epoch),
      .t_park_old(t_park_old),
      .t_park_info(t_park_info),
      .t_park_wdata(t_park_wdata),
      .t_park_wbe(t_park_wbe),
      .t_park_hold(t_park_hold),
      .t_claim_keep(t_claim_keep),
      .t_claim_mshr(t_claim_mshr),
      .t_done_valid(t_done_valid),
      .t_done_mshr(t_done_mshr),
      .t_done_fill(t_done_fill),
      .mshr_more(mshr_more),
      .mshr_wb_flag(mshr_wb_flag),
      .mshr_op_valid(mshr_op_valid),
      .mshr_op_kind(mshr_op_kind),
      .mshr_op_replay(mshr_op_replay),
      .mshr_op_setpark(mshr_op_setpark),
      .mshr_op_mshr(mshr_op_mshr),
      .mshr_op_line(mshr_op_line),
      .mshr_op_way(mshr_op_way),
      .mshr_op_epoch(mshr_op_epoch),
      .mshr_op_old(mshr_op_old),
      .mshr_op_err(mshr_op_err),
      .mshr_op_info(mshr_op_info),
      .mshr_op_wdata(mshr_op_wdata),
      .mshr_op_wbe(mshr_op_wbe),
      .mshr_op_hold(mshr_op_hold),
      .mshr_op_grant(mshr_op_grant),
      .fifo_cr_avail(fifo_cr_avail),
      .wbb_cr_avail(wbb_cr_avail),
      .d_fifo_take(d_fifo_take),
      .d_wbb_take(d_wbb_take),
      .t_fifo_give(t_fifo_give),
      .t_wbb_give(t_wbb_give),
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
      .fence_acq_ok(fence_acq_ok),
      .d_acquire(d_acquire),
      .d_acquire_scope(d_acquire_scope),
      .d_acquire_wait(d_acquire_wait),
      .fence_op_valid(fence_op_valid),
      .fence_op_id(fence_op_id),
      .fence_op_err(fence_op_err),
      .fence_op_acq(fence_op_acq),
      .fence_op_grant(fence_op_grant),
      .swp_valid(swp_valid),
      .swp_urgent(swp_urgent),
      .swp_set(swp_set),
      .swp_epoch(swp_epoch),
      .swp_grant(swp_grant),
      .walk_valid(walk_valid),
      .walk_set(walk_set),
      .walk_ways(walk_ways),
      .walk_grant(walk_grant),
      .amo_op_valid(amo_op_valid),
      .amo_op_kind(amo_op_kind),
      .amo_op_cache(amo_op_cache),
      .amo_op_id(amo_op_id),
      .amo_op_line(amo_op_line),
      .amo_op_sel(amo_op_sel),
      .amo_op_row(amo_op_row),
      .amo_op_lanes(amo_op_lanes),
      .amo_op_err(amo_op_err),
      .amo_op_data(amo_op_data),
      .amo_op_grant(amo_op_grant),
      .t_amo_valid(t_amo_valid),
      .t_amo_ok(t_amo_ok),
      .t_amo_row(t_amo_row),
      .fence_drain(fence_drain),
      .t_bk_rd(t_bk_rd),
      .t_bk_row(t_bk_row),
      .t_bk_wr(t_bk_wr),
      .t_bk_wdata(t_bk_wdata),
      .t_bk_wbe(t_bk_wbe),
      .b_bk_rdata(b_bk_rdata),
      .bk_wq_avail(bk_wq_avail),
      .d_wq_take(d_wq_take),
      .t_wq_give(t_wq_give),
      .bk_hold(bk_hold),
      .b_xb_valid(b_xb_valid),
      .b_xb_id(b_xb_id),
      .b_xb_lanes(b_xb_lanes),
      .b_xb_err(b_xb_err),
      .b_xb_sel(b_xb_sel),
      .b_xb_word(b_xb_word),
      .b_xb_fence(b_xb_fence),
      .b_xb_fence_err(b_xb_fence_err),
      .pipe_idle(pipe_idle),
      .pipe_rel_idle(pipe_rel_idle)
  );

  localparam TAG_WORD_W = SPW_WAYS * (SPW_TAG_W + SPW_EPOCH_W + 3) + SPW_WAYS;
  localparam HALF_BANKS = SPW_BANKS / 2;

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // front-end rules: a load group pushes no bank write, and a lane is in one group
  always @(*) begin
    if (fe_kind == SPW_PK_LOAD) assume (fe_s_wr_banks == {SPW_BANKS{1'b0}});
    assume ((fe_c_lanes & (fe_s_lanes | fe_e_lanes)) == {SPW_LANES{1'b0}});
    assume ((fe_s_lanes & fe_e_lanes) == {SPW_LANES{1'b0}});
  end

  // stored tag, plru and dirty state of one symbolic set
  reg [SPW_SET_W-1:0] watch_set;
  always @(posedge clk) watch_set <= watch_set;

  wire [TAG_WORD_W-1:0] tag_now = dut.u_store.u_tag_ram.mem[watch_set];
  wire [SPW_WAYS*SPW_LINE_BYTES-1:0] dirty_now;

  genvar way;
  generate
    for (way = 0; way < SPW_WAYS; way = way + 1) begin : g_dirty
      if (TRAINING != 0) begin : g_ram
        assign dirty_now[way*SPW_LINE_BYTES+:SPW_LINE_BYTES] =
            dut.u_store.g_dirty.g_way[way].u_dirty_ram.mem[watch_set];
      end else begin : g_none
        assign dirty_now[way*SPW_LINE_BYTES+:SPW_LINE_BYTES] = {SPW_LINE_BYTES{1'b0}};
      end
    end
  endgenerate

  // the store writes its RAMs one edge after T, so the RAMs are compared
  // one cycle later than the write registers
  reg returned;
  reg returned_late;
  reg [SPW_LANES-1:0] returned_lanes;
  reg [TAG_WORD_W-1:0] tag_before;
  reg [SPW_WAYS*SPW_LINE_BYTES-1:0] dirty_before;
  always @(posedge clk) begin
    if (!rst_n) begin
      returned <= 1'b0;
      returned_late <= 1'b0;
    end else begin
      returned <= t_try_return;
      returned_late <= returned;
    end
    returned_lanes <= dut.t_c_lanes;
    tag_before <= tag_now;
    dirty_before <= dirty_now;
  end

  wire t_try = dut.t_valid && dut.t_try;
  wire [SPW_BANKS-1:0] t_half = dut.t_line[0] ? {{HALF_BANKS{1'b1}}, {HALF_BANKS{1'b0}}}
                                              : {{HALF_BANKS{1'b0}}, {HALF_BANKS{1'b1}}};

`ifdef CHECK_TRY
  // a returned try writes nothing, and its credits go back
  always @(*) begin
    if (rst_n && t_try_return) begin
      assert (!dut.tag_we);
      assert (dut.dirty_we == {SPW_WAYS{1'b0}});
      assert (dut.plru_touch == {SPW_WAYS{1'b0}});
      assert (!t_alloc_valid && !t_park_valid && !t_done_valid);
      assert (!t_wb_enq_valid && !t_wb_cap_valid && !t_wb_nack_valid);
      assert (t_bk_wr == {SPW_BANKS{1'b0}});
      assert ((t_bk_rd & t_half) == {SPW_BANKS{1'b0}});
      assert (t_mshr_give == dut.t_res_mshr);
      assert (t_park_give == dut.t_res_park);
      assert (t_wbb_give == dut.t_res_wbb);
    end
    if (rst_n && returned) begin
      assert (!dut.u_store.wr_tag_q);
      assert (dut.u_store.wr_dirty_q == {SPW_WAYS{1'b0}});
      assert (!dut.u_store.fwd_tag_new_q);
      assert (dut.u_store.fwd_dirty_new_q == {SPW_WAYS{1'b0}});
      assert ((b_xb_lanes & returned_lanes) == {SPW_LANES{1'b0}});
    end
    if (rst_n && returned_late) begin
      assert (tag_now == tag_before);
      assert (dirty_now == dirty_before);
    end
  end

  // a try that goes ahead uses only the credits it reserved
  always @(*) begin
    if (rst_n && t_try && !t_try_return) begin
      if (t_alloc_valid) assert (dut.t_res_mshr);
      if (t_park_valid) assert (dut.t_res_park);
      if (t_park_hold[SPW_HOLD_MSHR]) assert (dut.t_res_mshr);
      if (t_park_hold[SPW_HOLD_WBB]) assert (dut.t_res_wbb);
      if (t_wb_cap_valid) assert (dut.t_res_wbb);
    end
  end
`endif

`ifdef COVER_TRY
  // returns of each kind, and tries that go ahead
  always @(*) begin
    if (rst_n) begin
      cover (t_try_return && dut.hit && dut.hit_pend);
      cover (t_try_return && dut.try_miss);
      cover (t_try_return && dut.try_alloc && dut.victim_dirty);
      cover (t_try_return && dut.try_on_set);
      cover (returned && returned_lanes != {SPW_LANES{1'b0}});
      cover (t_try && !t_try_return && t_park_valid);
      cover (t_try && !t_try_return && t_alloc_valid);
    end
  end
`endif

endmodule
