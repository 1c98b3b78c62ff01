module spw_bank_array (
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
    bk_wq_empty
);

  // the shared include also holds the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter WQ_DEPTH = SPW_WQ_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire [SPW_BANKS-1:0] t_bk_rd;
  input wire [SPW_BANKS*SPW_ROW_W-1:0] t_bk_row;
  input wire [SPW_BANKS-1:0] t_bk_wr;
  input wire [SPW_BANKS*SPW_BANK_W-1:0] t_bk_wdata;
  input wire [SPW_BANKS*SPW_BANK_BYTES-1:0] t_bk_wbe;
  input wire [SPW_BANKS-1:0] a_bk_wr;
  input wire [SPW_ROW_W-1:0] a_bk_row;
  input wire [SPW_BANK_W-1:0] a_bk_wdata;
  input wire [SPW_BANK_BYTES-1:0] a_bk_wbe;
  output wire [SPW_BANKS*SPW_BANK_W-1:0] b_bk_rdata;
  output wire [SPW_BANKS-1:0] bk_wq_avail;
  input wire [SPW_BANKS-1:0] d_wq_take;
  input wire [SPW_BANKS-1:0] t_wq_give;
  output wire [SPW_BANKS-1:0] bk_hold;
  output wire bk_wq_empty;

  wire [SPW_BANKS-1:0] bank_empty;

  // Drain strobes feed only the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPW_BANKS-1:0] bk_wq_drain;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar bank;
  generate
    for (bank = 0; bank < SPW_BANKS; bank = bank + 1) begin : g_bank
      spw_bank #(
          .WQ_DEPTH(WQ_DEPTH)
      ) u_bank (
          .clk     (clk),
          .rst_n   (rst_n),
          .t_rd    (t_bk_rd[bank]),
          .t_row   (t_bk_row[bank*SPW_ROW_W+:SPW_ROW_W]),
          .t_wr    (t_bk_wr[bank]),
          .t_wdata (t_bk_wdata[bank*SPW_BANK_W+:SPW_BANK_W]),
          .t_wbe   (t_bk_wbe[bank*SPW_BANK_BYTES+:SPW_BANK_BYTES]),
          .a_wr    (a_bk_wr[bank]),
          .a_row   (a_bk_row),
          .a_wdata (a_bk_wdata),
          .a_wbe   (a_bk_wbe),
          .b_rdata (b_bk_rdata[bank*SPW_BANK_W+:SPW_BANK_W]),
          .d_take  (d_wq_take[bank]),
          .t_give  (t_wq_give[bank]),
          .wq_avail(bk_wq_avail[bank]),
          .wq_hold (bk_hold[bank]),
          .wq_empty(bank_empty[bank]),
          .wq_drain(bk_wq_drain[bank])
      );
    end
  endgenerate

  assign bk_wq_empty = &bank_empty;

endmodule
