module spw_sram_1rw_be #(
    parameter DEPTH  = 1024,
    parameter WIDTH  = 128,
    parameter ADDR_W = 10
) (
    input  wire               clk,
    input  wire               rd,
    input  wire [ ADDR_W-1:0] rd_addr,
    input  wire               wr,
    input  wire [ ADDR_W-1:0] wr_addr,
    input  wire [WIDTH/8-1:0] be,
    input  wire [  WIDTH-1:0] wdata,
    output wire [  WIDTH-1:0] rdata
);

  // One access per edge. The read and write addresses arrive on separate
  // inputs so that a registered write address does not pass the read select,
  // and a read wins if both strobes are high.
  localparam BYTES = WIDTH / 8;

`ifdef SPW_SRAM_MACROS

  // Each tile is an ASAP7 fakeregfile_128x64 used as a single port. It is the
  // only platform macro with a write mask, so byte enables become mask bits
  // and a 1024 x 128 bank takes 16 tiles instead of 32 byte-wide fakeram
  // columns.
  localparam TILE_W = 64;
  localparam TILE_ROWS = 128;
  localparam TILE_ADDR_W = 7;
  localparam TILE_BYTES = TILE_W / 8;
  localparam BLOCKS = DEPTH / TILE_ROWS;
  localparam BLOCK_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;
  localparam COLUMNS = WIDTH / TILE_W;

  wire [BLOCK_W-1:0] rd_block;
  wire [BLOCK_W-1:0] wr_block;
  reg [BLOCK_W-1:0] rd_block_q;
  wire write = wr && !rd;
  wire [BLOCKS*WIDTH-1:0] block_rdata;

  generate
    if (BLOCKS > 1) begin : g_block_addr
      assign rd_block = rd_addr[ADDR_W-1:TILE_ADDR_W];
      assign wr_block = wr_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_block
      assign rd_block = 1'b0;
      assign wr_block = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (rd) begin
      rd_block_q <= rd_block;
    end
  end

  // The read address and the write mask of each row block are gated by its
  // own block select. Only the selected block needs them, and the gating
  // gives each block its own drivers instead of one net to every tile, which
  // the hierarchical mapping does not buffer.
  genvar row_block;
  genvar column;
  genvar byte_lane;
  generate
    for (row_block = 0; row_block < BLOCKS; row_block = row_block + 1) begin : g_row_block
      localparam [BLOCK_W-1:0] BLOCK_ID = row_block;

      wire block_hit = rd_block == BLOCK_ID;
      wire block_read = rd && block_hit;
      wire block_write = wr_block == BLOCK_ID;
      wire [TILE_ADDR_W-1:0] block_raddr = rd_addr[TILE_ADDR_W-1:0] & {TILE_ADDR_W{block_hit}};
      wire [WIDTH-1:0] block_mask;

      for (byte_lane = 0; byte_lane < BYTES; byte_lane = byte_lane + 1) begin : g_mask
        assign block_mask[byte_lane*8+:8] = {8{be[byte_lane] && block_write}};
      end

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        wire tile_wen = write && block_write && (|be[column*TILE_BYTES+:TILE_BYTES]);

        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (block_read),
            .raddr_in (block_raddr),
            .rdata_out(block_rdata[row_block*WIDTH+column*TILE_W+:TILE_W]),
            .wen_in   (tile_wen),
            .waddr_in (wr_addr[TILE_ADDR_W-1:0]),
            .wdata_in (wdata[column*TILE_W+:TILE_W]),
            .wmask_in (block_mask[column*TILE_W+:TILE_W])
        );
      end
    end
  endgenerate

  assign rdata = block_rdata[rd_block_q*WIDTH+:WIDTH];

`else

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;
  wire [ADDR_W-1:0] addr = rd ? rd_addr : wr_addr;
  integer byte_index;

  always @(posedge clk) begin
    if (wr && !rd) begin
      for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin
        if (be[byte_index]) begin
          mem[addr][byte_index*8+:8] <= wdata[byte_index*8+:8];
        end
      end
    end
    if (rd) begin
      rdata_q <= mem[addr];
    end
  end

  assign rdata = rdata_q;

`endif

endmodule
