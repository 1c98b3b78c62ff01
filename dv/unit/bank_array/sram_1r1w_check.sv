module sram_1r1w_check #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 128,
    parameter int ADDR_W = 8
) (
    input  logic clk,
    input  logic rst_n,
    output int   checks
);

  localparam int WORDS = (WIDTH + 31) / 32;

  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;

  spw_sram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic known[DEPTH];
  logic exp_valid;
  logic [WIDTH-1:0] exp_data;
  logic [WORDS*32-1:0] random_words;

  initial checks = 0;

  // the reference model is updated in place inside the clocked process
  /* verilator lint_off BLKSEQ */

  // A read and a write of one row at one edge must return the old word.
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_en <= 1'b0;
      wr_en <= 1'b0;
      exp_valid <= 1'b0;
      for (int row = 0; row < DEPTH; row++) known[row] = 1'b0;
    end else begin
      if (exp_valid) begin
        checks++;
        if (rd_data != exp_data) $fatal(1, "spw_sram_1r1w %0dx%0d: read mismatch", DEPTH, WIDTH);
      end

      exp_valid <= rd_en && known[rd_addr];
      exp_data  <= model[rd_addr];
      if (wr_en) begin
        model[wr_addr] = wr_data;
        known[wr_addr] = 1'b1;
      end

      rd_en   <= $urandom_range(99) < 70;
      wr_en   <= $urandom_range(99) < 60;
      rd_addr <= ADDR_W'($urandom_range(DEPTH - 1));
      wr_addr <= ADDR_W'($urandom_range(DEPTH - 1));
      if ($urandom_range(99) < 30) begin
        logic [ADDR_W-1:0] same;
        same = ADDR_W'($urandom_range(DEPTH - 1));
        rd_addr <= same;
        wr_addr <= same;
      end

      // Fill whole words first and then take WIDTH bits, because a 32-bit
      // slice that runs past WIDTH corrupts the word under Verilator.
      for (int word = 0; word < WORDS; word++) random_words[word*32+:32] = $urandom();
      wr_data <= random_words[WIDTH-1:0];
    end
  end

endmodule
