module spw_sram_1rw_be #(
    parameter DEPTH  = 1024,
    parameter WIDTH  = 128,
    parameter ADDR_W = 10
) (
    input  wire               clk,
    input  wire               en,
    input  wire               we,
    input  wire [ ADDR_W-1:0] addr,
    input  wire [WIDTH/8-1:0] be,
    input  wire [  WIDTH-1:0] wdata,
    output wire [  WIDTH-1:0] rdata
);

  localparam BYTES = WIDTH / 8;

`ifdef SPW_SRAM_MACROS

  // The ASAP7 fakeram macros have no write mask, so every byte lane is its
  // own column of 512 x 8 macros and a write enables only the columns of
  // its set byte enables.
  localparam MACRO_ROWS = 512;
  localparam MACRO_ADDR_W = 9;
  localparam BLOCKS = DEPTH / MACRO_ROWS;
  localparam BLOCK_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;

  wire [BLOCK_W-1:0] block;
  reg [BLOCK_W-1:0] block_q;
  wire [BLOCKS*WIDTH-1:0] block_rdata;

  generate
    if (BLOCKS > 1) begin : g_block_addr
      assign block = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_block
      assign block = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (en && !we) begin
      block_q <= block;
    end
  end

  genvar row_block;
  genvar column;
  generate
    for (row_block = 0; row_block < BLOCKS; row_block = row_block + 1) begin : g_row_block
      localparam [BLOCK_W-1:0] BLOCK_ID = row_block;

      for (column = 0; column < BYTES; column = column + 1) begin : g_column
        wire macro_ce;

        assign macro_ce = en && (block == BLOCK_ID) && (!we || be[column]);

        fakeram_512x8 u_macro (
            .clk    (clk),
            .ce_in  (macro_ce),
            .we_in  (we),
            .addr_in(addr[MACRO_ADDR_W-1:0]),
            .wd_in  (wdata[column*8+:8]),
            .rd_out (block_rdata[row_block*WIDTH+column*8+:8])
        );
      end
    end
  endgenerate

  assign rdata = block_rdata[block_q*WIDTH+:WIDTH];

`else

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;
  integer byte_index;

  always @(posedge clk) begin
    if (en && we) begin
      for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin
        if (be[byte_index]) begin
          mem[addr][byte_index*8+:8] <= wdata[byte_index*8+:8];
        end
      end
    end
    if (en && !we) begin
      rdata_q <= mem[addr];
    end
  end

  assign rdata = rdata_q;

`endif

endmodule
