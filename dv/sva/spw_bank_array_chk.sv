module spw_bank_array_chk (
    clk,
    rst_n,
    t_bk_rd,
    t_bk_row,
    t_bk_wr,
    t_bk_wdata,
    t_bk_wbe,
    a_bk_wr,
    a_bk_row,
    a_bk_wdata,
    a_bk_wbe,
    b_bk_rdata,
    bk_wq_avail,
    d_wq_take,
    t_wq_give,
    bk_hold,
    bk_wq_empty,
    bk_wq_drain
);

  // the shared include also holds the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter int WQ_DEPTH = SPW_WQ_DEPTH;

  input logic clk;
  input logic rst_n;
  input logic [SPW_BANKS-1:0] t_bk_rd;
  // data and rows are checked by the testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [SPW_BANKS*SPW_ROW_W-1:0] t_bk_row;
  input logic [SPW_BANKS*SPW_BANK_W-1:0] t_bk_wdata;
  input logic [SPW_BANKS*SPW_BANK_BYTES-1:0] t_bk_wbe;
  input logic [SPW_ROW_W-1:0] a_bk_row;
  input logic [SPW_BANK_W-1:0] a_bk_wdata;

  input logic [SPW_BANKS*SPW_BANK_W-1:0] b_bk_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [SPW_BANKS-1:0] t_bk_wr;
  input logic [SPW_BANKS-1:0] a_bk_wr;
  input logic [SPW_BANK_BYTES-1:0] a_bk_wbe;

  input logic [SPW_BANKS-1:0] bk_wq_avail;
  input logic [SPW_BANKS-1:0] d_wq_take;
  input logic [SPW_BANKS-1:0] t_wq_give;
  input logic [SPW_BANKS-1:0] bk_hold;
  input logic bk_wq_empty;
  input logic [SPW_BANKS-1:0] bk_wq_drain;

  // the unit comes up with random state, so nothing is checked before its
  // reset has been seen at a clock edge
  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // shadow credits and occupancy
  int reserved[SPW_BANKS];
  int queued[SPW_BANKS];
  logic [SPW_BANKS-1:0] hold_q;
  logic [SPW_BANKS-1:0] read_q;
  logic all_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < SPW_BANKS; bank++) begin
        reserved[bank] <= 0;
        queued[bank]   <= 0;
      end
      hold_q <= '0;
      read_q <= '0;
    end else begin
      for (int bank = 0; bank < SPW_BANKS; bank++) begin
        reserved[bank] <= reserved[bank] + int'(d_wq_take[bank]) - int'(t_wq_give[bank])
            - int'(t_bk_wr[bank]) - int'(a_bk_wr[bank]);
queued[bank] <= queued[bank] + int'(t_bk_wr[bank]) + int'(a_bk_wr[bank])
            - int'(bk_wq_drain[bank]);
      end
      hold_q <= bk_hold;
      read_q <= t_bk_rd;
    end
  end

  always_comb begin
    all_empty = 1'b1;
    for (int bank = 0; bank < SPW_BANKS; bank++) begin
      if (queued[bank] != 0) all_empty = 1'b0;
    end
  end

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) bk_wq_empty == all_empty);

  // alu pushes
  a_alu_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(a_bk_wr));
  a_alu_word_wbe :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      a_bk_wr != '0 |-> a_bk_wbe inside {16'h000f, 16'h00f0, 16'h0f00, 16'hf000});


  for (genvar bank = 0; bank < SPW_BANKS; bank++) begin : g_bank

    // credits
    a_take_avail :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) d_wq_take[bank] |-> bk_wq_avail[bank]);
    a_push_or_give :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) !(t_bk_wr[bank] && t_wq_give[bank]));
    a_push_reserved :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        int'(t_bk_wr[bank]) + int'(a_bk_wr[bank]) <= reserved[bank]);
    a_give_reserved :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) t_wq_give[bank] |-> reserved[bank] > 0);
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        reserved[bank] >= 0 && queued[bank] >= 0 && reserved[bank] + queued[bank] <= WQ_DEPTH);
    a_avail :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        bk_wq_avail[bank] == (reserved[bank] + queued[bank] < WQ_DEPTH));

    // queue
    a_push_room :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        queued[bank] + int'(t_bk_wr[bank]) + int'(a_bk_wr[bank]) <= WQ_DEPTH);
    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) bk_hold[bank] == (queued[bank] == WQ_DEPTH));
    a_drain_legal :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        bk_wq_drain[bank] |-> queued[bank] > 0 && !t_bk_rd[bank]);
    a_drain_idle :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        queued[bank] > 0 && !t_bk_rd[bank] |-> bk_wq_drain[bank]);
    a_full_drains :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        bk_hold[bank] && !bk_wq_drain[bank] |=> bk_wq_drain[bank]);

    // A bank held in the cycle before is read only if it was not read then,
    // so its queue has written an entry into the macro and has no reservation.
    a_held_read_after_drain :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        hold_q[bank] && t_bk_rd[bank] |-> !read_q[bank]);
    a_held_read_no_push :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        hold_q[bank] && t_bk_rd[bank]
        |-> queued[bank] < WQ_DEPTH && reserved[bank] == 0 && !t_bk_wr[bank] && !a_bk_wr[bank]);
  end

endmodule

// the crossbar belongs to this unit, so its checker shares the file
/* verilator lint_off DECLFILENAME */
module spw_xbar_chk (
    clk,
    rst_n,
    b_xb_valid,
    b_xb_id,
    b_xb_lanes,
    b_xb_err,
    b_xb_sel,
    b_xb_word,
    b_xb_fence,
    b_xb_fence_err,
    rsp_valid,
    rsp_id,
    rsp_lane_mask,
    rsp_lane_err,
    rsp_data,
    rsp_fence,
    rsp_fence_err
);

  // the shared includes also hold the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  `include "spw_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic b_xb_valid;
  input logic [SPW_LANES-1:0] b_xb_lanes;
  input logic [SPW_LANES-1:0] b_xb_err;
  input logic b_xb_fence;
  input logic rsp_valid;
  input logic [SPW_LANES-1:0] rsp_lane_mask;
  input logic [SPW_LANES-1:0] rsp_lane_err;
  input logic [SPW_LANES*SPW_WORD_W-1:0] rsp_data;
  input logic rsp_fence;
  input logic rsp_fence_err;
  // ids and selected data are checked by the testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [SPW_ID_W-1:0] b_xb_id;
  input logic [SPW_SELS_W-1:0] b_xb_sel;
  input logic [SPW_BANKS*SPW_BANK_W-1:0] b_xb_word;
  input logic b_xb_fence_err;
  input logic [SPW_ID_W-1:0] rsp_id;
  /* verilator lint_on UNUSEDSIGNAL */

  // the unit comes up with random state, so nothing is checked before its
  // reset has been seen at a clock edge
  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  logic valid_q;
  logic err_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= 1'b0;
    else valid_q <= b_xb_valid;
  end

  always_comb begin
    err_data = 1'b0;
    for (int lane = 0; lane < SPW_LANES; lane++) begin
      if (rsp_lane_err[lane] && rsp_data[lane*SPW_WORD_W+:SPW_WORD_W] != '0) err_data = 1'b1;
    end
  end

  // beat in B
  a_in_err_subset :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      b_xb_valid |-> (b_xb_err & ~b_xb_lanes) == '0);
  a_in_fence_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      b_xb_valid && b_xb_fence |-> b_xb_lanes == '0);

  // beat in R
  a_valid_timing :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rsp_valid == valid_q);
  a_err_subset :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (rsp_lane_err & ~rsp_lane_mask) == '0);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !rsp_valid |-> rsp_lane_mask == '0 && !rsp_fence && !rsp_fence_err);
  a_fence_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      rsp_fence |-> rsp_lane_mask == '0 && rsp_valid);
  a_fence_err :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rsp_fence_err |-> rsp_fence);
  a_err_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rsp_valid |-> !err_data);

endmodule
/* verilator lint_on DECLFILENAME */

// each bank's head copy is checked against its queue
/* verilator lint_off DECLFILENAME */
module spw_bank_chk (
    clk,
    rst_n,
    head,
    count,
    slot_row,
    slot_data,
    slot_be,
    wr_valid,
    wr_row,
    wr_data,
    wr_be
);

  // the shared include also holds the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter int WQ_DEPTH = SPW_WQ_DEPTH;

  localparam int SLOT_W = (WQ_DEPTH > 1) ? $clog2(WQ_DEPTH) : 1;
  localparam int COUNT_W = $clog2(WQ_DEPTH + 1);

  input logic clk;
  input logic rst_n;
  input logic [SLOT_W-1:0] head;
  input logic [COUNT_W-1:0] count;
  input logic [SPW_ROW_W-1:0] slot_row[WQ_DEPTH];
  input logic [SPW_BANK_W-1:0] slot_data[WQ_DEPTH];
  input logic [SPW_BANK_BYTES-1:0] slot_be[WQ_DEPTH];
  input logic wr_valid;
  input logic [SPW_ROW_W-1:0] wr_row;
  input logic [SPW_BANK_W-1:0] wr_data;
  input logic [SPW_BANK_BYTES-1:0] wr_be;

  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) wr_valid == (count != '0));
  a_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      wr_valid |-> wr_row == slot_row[head] && wr_data == slot_data[head]
      && wr_be == slot_be[head]);

endmodule
/* verilator lint_on DECLFILENAME */
