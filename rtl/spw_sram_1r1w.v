module spw_sram_1r1w #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 128,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

`ifdef SPW_SRAM_MACROS

  // Tiled from ASAP7 fakeregfile macros, 128 rows deep where the depth
  // allows and 64 otherwise, or 32x46 for 32 rows or fewer, which take less
  // than half the area of a 64-row tile. The width is padded to whole tiles,
  // and the upper row bits of a shallow RAM are tied low. The mapping relies
  // on the macro returning the old word when one edge reads and writes the
  // same row.
  localparam NARROW = DEPTH <= 32;
  localparam TILE_W = NARROW ? 46 : 64;
  localparam TILE_ROWS = NARROW ? 32 : (DEPTH % 128 == 0) ? 128 : 64;
  localparam TILE_ADDR_W = NARROW ? 5 : (TILE_ROWS == 128) ? 7 : 6;
  localparam ROW_W = (ADDR_W < TILE_ADDR_W) ? ADDR_W : TILE_ADDR_W;
  localparam BLOCKS = (DEPTH + TILE_ROWS - 1) / TILE_ROWS;
  localparam BLOCK_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;
  localparam COLUMNS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam PAD_W = COLUMNS * TILE_W;

  wire [BLOCK_W-1:0] rd_block;
  wire [BLOCK_W-1:0] wr_block;
  wire [TILE_ADDR_W-1:0] rd_row;
  wire [TILE_ADDR_W-1:0] wr_row;
  reg [BLOCK_W-1:0] rd_block_q;
  wire [PAD_W-1:0] wr_data_pad;
  wire [BLOCKS*PAD_W-1:0] block_rdata;

  generate
    if (BLOCKS > 1) begin : g_block_addr
      assign rd_block = rd_addr[ADDR_W-1:TILE_ADDR_W];
      assign wr_block = wr_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_block
      assign rd_block = 1'b0;
      assign wr_block = 1'b0;
    end

    if (ROW_W < TILE_ADDR_W) begin : g_row_pad
      assign rd_row = {{(TILE_ADDR_W - ROW_W) {1'b0}}, rd_addr[ROW_W-1:0]};
      assign wr_row = {{(TILE_ADDR_W - ROW_W) {1'b0}}, wr_addr[ROW_W-1:0]};
    end else begin : g_row
      assign rd_row = rd_addr[TILE_ADDR_W-1:0];
      assign wr_row = wr_addr[TILE_ADDR_W-1:0];
    end

    if (PAD_W > WIDTH) begin : g_pad
      assign wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
    end else begin : g_no_pad
      assign wr_data_pad = wr_data;
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) begin
      rd_block_q <= rd_block;
    end
  end

  // The read address of each row block is gated by its block select, which
  // gives every block its own drivers instead of one net to every tile. The
  // hierarchical mapping does not buffer a net into macro pins.
  genvar row_block;
  genvar column;
  generate
    for (row_block = 0; row_block < BLOCKS; row_block = row_block + 1) begin : g_row_block
      localparam [BLOCK_W-1:0] BLOCK_ID = row_block;

      wire block_hit = rd_block == BLOCK_ID;
      wire [TILE_ADDR_W-1:0] block_raddr = rd_row & {TILE_ADDR_W{block_hit}};

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        wire tile_ren;
        wire tile_wen;
        wire [TILE_W-1:0] tile_rdata;

        assign tile_ren = rd_en && block_hit;
        assign tile_wen = wr_en && (wr_block == BLOCK_ID);
        assign block_rdata[row_block*PAD_W+column*TILE_W+:TILE_W] = tile_rdata;

        if (NARROW) begin : g_narrow
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (block_raddr),
              .rdata_out(tile_rdata),
              .wen_in   (tile_wen),
              .waddr_in (wr_row),
              .wdata_in (wr_data_pad[column*TILE_W+:TILE_W]),
              .wmask_in ({TILE_W{1'b1}})
          );
        end else if (TILE_ROWS == 128) begin : g_deep
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (block_raddr),
              .rdata_out(tile_rdata),
              .wen_in   (tile_wen),
              .waddr_in (wr_row),
              .wdata_in (wr_data_pad[column*TILE_W+:TILE_W]),
              .wmask_in ({TILE_W{1'b1}})
          );
        end else begin : g_shallow
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (block_raddr),
              .rdata_out(tile_rdata),
              .wen_in   (tile_wen),
              .waddr_in (wr_row),
              .wdata_in (wr_data_pad[column*TILE_W+:TILE_W]),
              .wmask_in ({TILE_W{1'b1}})
          );
        end
      end
    end
  endgenerate

  assign rd_data = block_rdata[rd_block_q*PAD_W+:WIDTH];

`else

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data_q <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

`endif

endmodule
