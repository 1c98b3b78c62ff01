// pipeline op kinds and bundle layouts, included inside module bodies

// every unit includes the whole file and uses only part of it
/* verilator lint_off UNUSEDPARAM */

localparam SPW_PK_W = 4;
localparam [SPW_PK_W-1:0] SPW_PK_NONE = 4'd0;
localparam [SPW_PK_W-1:0] SPW_PK_LOAD = 4'd1;
localparam [SPW_PK_W-1:0] SPW_PK_STORE = 4'd2;
localparam [SPW_PK_W-1:0] SPW_PK_FILL = 4'd3;
localparam [SPW_PK_W-1:0] SPW_PK_CLAIM = 4'd4;
localparam [SPW_PK_W-1:0] SPW_PK_FLUSH = 4'd5;
localparam [SPW_PK_W-1:0] SPW_PK_SWEEP = 4'd6;
localparam [SPW_PK_W-1:0] SPW_PK_INVAL = 4'd7;
localparam [SPW_PK_W-1:0] SPW_PK_AMO = 4'd8;
localparam [SPW_PK_W-1:0] SPW_PK_AMO_RET = 4'd9;
localparam [SPW_PK_W-1:0] SPW_PK_FENCE_RSP = 4'd10;
localparam [SPW_PK_W-1:0] SPW_PK_SPAD = 4'd11;
localparam [SPW_PK_W-1:0] SPW_PK_ACQUIRE = 4'd12;

// per-lane return select: {bank[3:0], word[1:0]}
localparam SPW_SEL_W = 6;
localparam SPW_SELS_W = 192;

// group lane info as parked: {id, lane mask, 32 x word-in-line[4:0]}
localparam SPW_WIDX_W = 5;
localparam SPW_INFO_W = 198;
localparam SPW_INFO_ID_LSB = 192;
localparam SPW_INFO_MASK_LSB = 160;
localparam SPW_INFO_WIDX_LSB = 0;

// credits a parked group keeps until its replay passes T: {wbb, mshr, fifo}
localparam SPW_HOLD_W = 3;
localparam SPW_HOLD_FIFO = 0;
localparam SPW_HOLD_MSHR = 1;
localparam SPW_HOLD_WBB = 2;

// write-back capture kinds
localparam SPW_CAP_W = 2;
localparam [SPW_CAP_W-1:0] SPW_CAP_CLAIM = 2'd0;
localparam [SPW_CAP_W-1:0] SPW_CAP_EVICT = 2'd1;
localparam [SPW_CAP_W-1:0] SPW_CAP_FLUSH = 2'd2;
localparam [SPW_CAP_W-1:0] SPW_CAP_WT = 2'd3;

// 64-byte block address
localparam SPW_BLOCK_W = 34;
/* verilator lint_on UNUSEDPARAM */
