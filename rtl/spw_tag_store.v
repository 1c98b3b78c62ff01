module spw_tag_store #(
    parameter TRAINING   = 1,
    parameter TAG_WORD_W = 192
) (
    clk,
    rst_n,
    cfg_ways,
    carved,
    d_tag_rd,
    d_set,
    t_set,
    tag_we,
    tag_next,
    tag_word,
    dirty_we,
    dirty_next,
    dirty_word
);

  // the shared include also holds the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [SPW_WAY_W-1:0] cfg_ways;
  output reg [SPW_WAYS-1:0] carved;
  input wire d_tag_rd;
  input wire [SPW_SET_W-1:0] d_set;
  input wire [SPW_SET_W-1:0] t_set;
  input wire tag_we;
  input wire [TAG_WORD_W-1:0] tag_next;
  output wire [TAG_WORD_W-1:0] tag_word;
  input wire [SPW_WAYS-1:0] dirty_we;
  input wire [SPW_LINE_BYTES-1:0] dirty_next;
  output reg [SPW_WAYS*SPW_LINE_BYTES-1:0] dirty_word;

  integer way;

  // carved-out ways
  always @* begin
    for (way = 0; way < SPW_WAYS; way = way + 1) begin
      carved[way] = way < cfg_ways;
    end
  end

  // tag-state ram
  wire [TAG_WORD_W-1:0] tag_rdata;

  spw_sram_1r1w #(
      .DEPTH (SPW_SETS),
      .WIDTH (TAG_WORD_W),
      .ADDR_W(SPW_SET_W)
  ) u_tag_ram (
      .clk    (clk),
      .rd_en  (d_tag_rd && (|carved)),
      .rd_addr(d_set),
      .rd_data(tag_rdata),
      .wr_en  (tag_we),
      .wr_addr(t_set),
      .wr_data(tag_next)
  );

  // dirty-mask rams
  wire [SPW_WAYS*SPW_LINE_BYTES-1:0] dirty_rdata;

  genvar ram;
  generate
    if (TRAINING != 0) begin : g_dirty
      for (ram = 0; ram < SPW_WAYS; ram = ram + 1) begin : g_way
        spw_sram_1r1w #(
            .DEPTH (SPW_SETS),
            .WIDTH (SPW_LINE_BYTES),
            .ADDR_W(SPW_SET_W)
        ) u_dirty_ram (
            .clk    (clk),
            .rd_en  (d_tag_rd && carved[ram]),
            .rd_addr(d_set),
            .rd_data(dirty_rdata[ram*SPW_LINE_BYTES+:SPW_LINE_BYTES]),
            .wr_en  (dirty_we[ram]),
            .wr_addr(t_set),
            .wr_data(dirty_next)
        );
      end
    end else begin : g_clean
      assign dirty_rdata = {(SPW_WAYS * SPW_LINE_BYTES) {1'b0}};
    end
  endgenerate

  // t to d forwarding
  // a RAM read and write of one set at one edge return the old word, so the
  // written word is kept and replaces the read data in the next cycle.
  reg fwd_tag_q;
  reg [SPW_WAYS-1:0] fwd_dirty_q;
  reg [TAG_WORD_W-1:0] fwd_tag_word;
  reg [SPW_LINE_BYTES-1:0] fwd_dirty_mask;
  wire fwd_hit = d_tag_rd && (d_set == t_set);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_tag_q   <= 1'b0;
      fwd_dirty_q <= {SPW_WAYS{1'b0}};
    end else begin
      fwd_tag_q   <= fwd_hit && tag_we;
      fwd_dirty_q <= fwd_hit ? dirty_we : {SPW_WAYS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (fwd_hit) begin
      fwd_tag_word   <= tag_next;
      fwd_dirty_mask <= dirty_next;
    end
  end

  assign tag_word = fwd_tag_q ? fwd_tag_word : tag_rdata;

  always @* begin
    for (way = 0; way < SPW_WAYS; way = way + 1) begin
      dirty_word[way*SPW_LINE_BYTES+:SPW_LINE_BYTES] = fwd_dirty_q[way] ? fwd_dirty_mask
          : dirty_rdata[way*SPW_LINE_BYTES+:SPW_LINE_BYTES];
    end
  end

endmodule
