// shared sizes and encodings, included inside module bodies

// every unit includes the whole file and uses only part of it
/* verilator lint_off UNUSEDPARAM */

// access port
localparam SPW_LANES = 32;
localparam SPW_LANE_W = 5;
localparam SPW_ADDR_W = 40;
localparam SPW_WORD_W = 32;
localparam SPW_STRB_W = 4;
localparam SPW_ID_W = 6;

localparam SPW_OP_W = 2;
localparam [SPW_OP_W-1:0] SPW_OP_LOAD = 2'd0;
localparam [SPW_OP_W-1:0] SPW_OP_STORE = 2'd1;
localparam [SPW_OP_W-1:0] SPW_OP_ATOMIC = 2'd2;
localparam [SPW_OP_W-1:0] SPW_OP_FENCE = 2'd3;

localparam SPW_SCOPE_W = 2;
localparam [SPW_SCOPE_W-1:0] SPW_SCOPE_TILE = 2'd0;
localparam [SPW_SCOPE_W-1:0] SPW_SCOPE_CLUSTER = 2'd1;
localparam [SPW_SCOPE_W-1:0] SPW_SCOPE_DEVICE = 2'd2;
localparam [SPW_SCOPE_W-1:0] SPW_SCOPE_SYSTEM = 2'd3;

localparam SPW_FENCE_W = 2;
localparam [SPW_FENCE_W-1:0] SPW_FENCE_ACQUIRE = 2'd0;
localparam [SPW_FENCE_W-1:0] SPW_FENCE_RELEASE = 2'd1;
localparam [SPW_FENCE_W-1:0] SPW_FENCE_ACQ_REL = 2'd2;

localparam SPW_AMO_W = 4;
localparam [SPW_AMO_W-1:0] SPW_AMO_ADD = 4'd0;
localparam [SPW_AMO_W-1:0] SPW_AMO_AND = 4'd1;
localparam [SPW_AMO_W-1:0] SPW_AMO_OR = 4'd2;
localparam [SPW_AMO_W-1:0] SPW_AMO_XOR = 4'd3;
localparam [SPW_AMO_W-1:0] SPW_AMO_MIN = 4'd4;
localparam [SPW_AMO_W-1:0] SPW_AMO_MAX = 4'd5;
localparam [SPW_AMO_W-1:0] SPW_AMO_MINU = 4'd6;
localparam [SPW_AMO_W-1:0] SPW_AMO_MAXU = 4'd7;
localparam [SPW_AMO_W-1:0] SPW_AMO_SWAP = 4'd8;
localparam [SPW_AMO_W-1:0] SPW_AMO_CAS = 4'd9;
localparam [SPW_AMO_W-1:0] SPW_AMO_FADD = 4'd10;

// storage
localparam SPW_BANKS = 16;
localparam SPW_BANK_SEL_W = 4;
localparam SPW_BANK_ROWS = 1024;
localparam SPW_ROW_W = 10;
localparam SPW_BANK_BYTES = 16;
localparam SPW_BANK_W = 128;
localparam SPW_WORD_SEL_W = 2;
localparam SPW_LINE_BYTES = 128;
localparam SPW_LINE_W = 1024;
localparam SPW_LINE_BANKS = 8;
localparam SPW_SETS = 256;
localparam SPW_SET_W = 8;
localparam SPW_TAG_W = 25;
localparam SPW_LINE_ADDR_W = 33;
localparam SPW_WAYS = 6;
localparam SPW_WAY_W = 3;
localparam SPW_WAY_ROWS = 128;
localparam SPW_EPOCH_W = 3;
localparam SPW_EPOCHS = 8;
localparam SPW_WORDS_PER_LINE = 32;

// scratchpad window
localparam SPW_SPAD_BASE_W = 22;
localparam SPW_SPAD_OFF_W = 18;
localparam SPW_WAY_BYTES_LOG2 = 15;

// queues and credits
localparam SPW_WQ_DEPTH = 4;
localparam SPW_MSHRS = 32;
localparam SPW_MSHR_W = 5;
localparam SPW_PARK = 64;
localparam SPW_PARK_W = 6;
localparam SPW_PAYLOADS = 4;
localparam SPW_PAYLOAD_W = 2;
localparam SPW_WBB = 4;
localparam SPW_WBB_W = 2;
localparam SPW_FIFO = 64;
localparam SPW_FIFO_W = 6;
localparam SPW_STORE_ADMIT = 32;
localparam SPW_FAR_AMOS = 16;

// write-through list: one full store request plus two blocks per buffer entry
localparam SPW_WT_LIST = SPW_LANES + 2 * SPW_WBB;

// l2 port
localparam SPW_L2_ID_W = 7;
localparam SPW_L2_DATA_W = 512;
localparam SPW_L2_MASK_W = 64;
localparam SPW_L2_TYPE_W = 2;
localparam [SPW_L2_TYPE_W-1:0] SPW_L2_READ = 2'd0;
localparam [SPW_L2_TYPE_W-1:0] SPW_L2_WRITE = 2'd1;
localparam [SPW_L2_TYPE_W-1:0] SPW_L2_ATOMIC = 2'd2;
localparam [SPW_L2_TYPE_W-1:0] SPW_L2_FENCE = 2'd3;
localparam [SPW_L2_TYPE_W-1:0] SPW_L2_READ_DATA = 2'd0;
localparam [SPW_L2_TYPE_W-1:0] SPW_L2_WRITE_ACK = 2'd1;
localparam [SPW_L2_TYPE_W-1:0] SPW_L2_ATOMIC_DATA = 2'd2;
localparam [SPW_L2_TYPE_W-1:0] SPW_L2_FENCE_ACK = 2'd3;
localparam [1:0] SPW_L2_ID_CLASS_READ = 2'd0;
localparam [1:0] SPW_L2_ID_CLASS_WRITE = 2'd1;
localparam [1:0] SPW_L2_ID_CLASS_ATOMIC = 2'd2;
localparam [1:0] SPW_L2_ID_CLASS_FENCE = 2'd3;

// apb registers
localparam SPW_APB_ADDR_W = 12;
localparam SPW_APB_DATA_W = 32;
/* verilator lint_on UNUSEDPARAM */
