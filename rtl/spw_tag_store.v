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

  // registered write
  // tag_next and dirty_next are settled late in T, too late to reach the
  // write pins of every RAM in that cycle, so they are registered here and
  // written at the next edge. Reads of the set are forwarded meanwhile.
  reg wr_tag_q;
  reg [SPW_WAYS-1:0] wr_dirty_q;
  reg [SPW_SET_W-1:0] wr_set;
  reg [TAG_WORD_W-1:0] wr_tag_word;
  reg [SPW_LINE_BYTES-1:0] wr_dirty_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_tag_q   <= 1'b0;
      wr_dirty_q <= {SPW_WAYS{1'b0}};
    end else begin
      wr_tag_q   <= tag_we;
      wr_dirty_q <= dirty_we;
    end
  end

  always @(posedge clk) begin
    wr_set        <= t_set;
    wr_tag_word   <= tag_next;
    wr_dirty_mask <= dirty_next;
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
      .wr_en  (wr_tag_q),
      .wr_addr(wr_set),
      .wr_data(wr_tag_word)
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
            .wr_en  (wr_dirty_q[ram]),
            .wr_addr(wr_set),
            .wr_data(wr_dirty_mask)
        );
      end
    end else begin : g_clean
      assign dirty_rdata = {(SPW_WAYS * SPW_LINE_BYTES) {1'b0}};
    end
  endgenerate

  // t to d forwarding
  // a read of a set in the cycle of its write in T, or at the edge that
  // writes the registered word into the RAM, returns the old word, so the
  // written word replaces the read data in the next cycle. The write in T
  // is the newer of the two.
  reg fwd_tag_new_q;
  reg fwd_tag_old_q;
  reg [SPW_WAYS-1:0] fwd_dirty_new_q;
  reg [SPW_WAYS-1:0] fwd_dirty_old_q;
  reg [TAG_WORD_W-1:0] fwd_tag_word;
  reg [SPW_LINE_BYTES-1:0] fwd_dirty_mask;
  wire fwd_hit = d_tag_rd && (d_set == t_set);
  wire fwd_old_hit = d_tag_rd && (d_set == wr_set);
  wire fwd_tag_new = fwd_hit && tag_we;
  wire fwd_tag_old = fwd_old_hit && wr_tag_q;
  wire [SPW_WAYS-1:0] fwd_dirty_new = fwd_hit ? dirty_we : {SPW_WAYS{1'b0}};
  wire [SPW_WAYS-1:0] fwd_dirty_old = fwd_old_hit ? wr_dirty_q : {SPW_WAYS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_tag_new_q   <= 1'b0;
      fwd_tag_old_q   <= 1'b0;
      fwd_dirty_new_q <= {SPW_WAYS{1'b0}};
      fwd_dirty_old_q <= {SPW_WAYS{1'b0}};
    end else begin
      fwd_tag_new_q   <= fwd_tag_new;
      fwd_tag_old_q   <= fwd_tag_old && !fwd_tag_new;
      fwd_dirty_new_q <= fwd_dirty_new;
      fwd_dirty_old_q <= fwd_dirty_old & ~fwd_dirty_new;
    end
  end

  always @(posedge clk) begin
    if (fwd_tag_old) fwd_tag_word <= wr_tag_word;
    if (|fwd_dirty_old) fwd_dirty_mask <= wr_dirty_mask;
  end

  // the forwarded words are selected from flops ahead of the RAM data
  wire [TAG_WORD_W-1:0] fwd_tag = fwd_tag_new_q ? wr_tag_word : fwd_tag_word;

  assign tag_word = (fwd_tag_new_q || fwd_tag_old_q) ? fwd_tag : tag_rdata;

  always @* begin
    for (way = 0; way < SPW_WAYS; way = way + 1) begin
      dirty_word[way*SPW_LINE_BYTES+:SPW_LINE_BYTES] =
          (fwd_dirty_new_q[way] || fwd_dirty_old_q[way]) ?
          (fwd_dirty_new_q[way] ? wr_dirty_mask : fwd_dirty_mask)
          : dirty_rdata[way*SPW_LINE_BYTES+:SPW_LINE_BYTES];
    end
  end

endmodule
