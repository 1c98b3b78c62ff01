module spw_l2_mux (
    clk,
    rst_n,
    l2_open,
    fl_valid,
    fl_ready,
    fl_kind,
    fl_scope,
    wr_valid,
    wr_ready,
    wr_block,
    wr_mask,
    wr_data,
    wr_scope,
    rd_valid,
    rd_ready,
    rd_line,
    rd_mshr,
    at_valid,
    at_ready,
    at_slot,
    at_addr,
    at_op,
    at_operand,
    at_cmp,
    at_scope,
    creq_valid,
    creq_ready,
    creq_type,
    creq_id,
    creq_addr,
    creq_scope,
    creq_mask,
    creq_data,
    creq_amo_op,
    creq_fence_kind,
    crsp_valid,
    crsp_ready,
    crsp_type,
    crsp_id,
    crsp_err,
    crsp_data,
    l2r_valid,
    l2r_ready,
    l2r_mshr,
    l2r_data,
    l2r_err,
    l2w_ack,
    l2w_err,
    l2f_ack,
    l2f_err,
    l2a_valid,
    l2a_slot,
    l2a_data,
    l2a_err
);

  `include "spw_params.vh"

  parameter OUTSTANDING_W = 8;

  // Reduced only for unit layout. It must stay at least 64 bits, because an
  // ATOMIC request carries its operand and compare words in the low bits.
  parameter DATA_W = SPW_L2_DATA_W;

  localparam MASK_W = DATA_W / 8;
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_MAX = {OUTSTANDING_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire l2_open;

  input wire fl_valid;
  output wire fl_ready;
  input wire [1:0] fl_kind;
  input wire [1:0] fl_scope;

  input wire wr_valid;
  output wire wr_ready;
  input wire [33:0] wr_block;
  input wire [MASK_W-1:0] wr_mask;
  input wire [DATA_W-1:0] wr_data;
  input wire [1:0] wr_scope;

  input wire rd_valid;
  output wire rd_ready;
  input wire [32:0] rd_line;
  input wire [4:0] rd_mshr;

  input wire at_valid;
  output wire at_ready;
  input wire [3:0] at_slot;
  input wire [39:0] at_addr;
  input wire [3:0] at_op;
  input wire [31:0] at_operand;
  input wire [31:0] at_cmp;
  input wire [1:0] at_scope;

  output wire creq_valid;
  input wire creq_ready;
  output reg [1:0] creq_type;
  output reg [6:0] creq_id;
  output reg [39:0] creq_addr;
  output reg [1:0] creq_scope;
  output wire [MASK_W-1:0] creq_mask;
  output reg [DATA_W-1:0] creq_data;
  output wire [3:0] creq_amo_op;
  output wire [1:0] creq_fence_kind;

  input wire crsp_valid;
  output wire crsp_ready;
  input wire [1:0] crsp_type;
  // routing uses the type, so the class bits of the id are not read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [6:0] crsp_id;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire crsp_err;
  input wire [DATA_W-1:0] crsp_data;

  output wire l2r_valid;
  input wire l2r_ready;
  output wire [4:0] l2r_mshr;
  output wire [DATA_W-1:0] l2r_data;
  output wire l2r_err;

  output wire l2w_ack;
  output wire l2w_err;

  output wire l2f_ack;
  output wire l2f_err;

  output wire l2a_valid;
  output wire [3:0] l2a_slot;
  output wire [31:0] l2a_data;
  output wire l2a_err;

  // outstanding requests, kept here so that they survive l2_rst_n
  reg  [    SPW_MSHRS-1:0] rd_out;
  reg                      rd_half;
  reg  [   SPW_MSHR_W-1:0] rd_half_mshr;
  reg  [OUTSTANDING_W-1:0] wr_out;
  reg  [OUTSTANDING_W-1:0] fl_out;
  reg  [ SPW_FAR_AMOS-1:0] at_out;
  reg                      flush;

  // request arbitration
  wire                     send_ok = l2_open & ~flush;
  wire                     pick_fl = fl_valid & (fl_out != OUTSTANDING_MAX);
  wire                     pick_wr = ~pick_fl & wr_valid & (wr_out != OUTSTANDING_MAX);
  wire                     pick_rd = ~pick_fl & ~pick_wr & rd_valid;
  wire                     pick_at = ~pick_fl & ~pick_wr & ~rd_valid & at_valid;
  wire                     grant = send_ok & creq_ready;

  assign creq_valid = send_ok & (pick_fl | pick_wr | pick_rd | pick_at);
  assign fl_ready = grant & pick_fl;
  assign wr_ready = grant & pick_wr;
  assign rd_ready = grant & pick_rd;
  assign at_ready = grant & pick_at;

  assign creq_mask = pick_wr ? wr_mask : {MASK_W{1'b0}};
  assign creq_amo_op = at_op;
  assign creq_fence_kind = fl_kind;

  always @(*) begin
    creq_type = SPW_L2_ATOMIC;
    creq_id = {SPW_L2_ID_CLASS_ATOMIC, 1'b0, at_slot};
    creq_addr = at_addr;
    creq_scope = at_scope;
    creq_data = {DATA_W{1'b0}};
    creq_data[2*SPW_WORD_W-1:0] = {at_cmp, at_operand};
    if (pick_fl) begin
      creq_type  = SPW_L2_FENCE;
      creq_id    = {SPW_L2_ID_CLASS_FENCE, {SPW_MSHR_W{1'b0}}};
      creq_addr  = {SPW_ADDR_W{1'b0}};
      creq_scope = fl_scope;
      creq_data  = {DATA_W{1'b0}};
    end else if (pick_wr) begin
      creq_type  = SPW_L2_WRITE;
      creq_id    = {SPW_L2_ID_CLASS_WRITE, {SPW_MSHR_W{1'b0}}};
      creq_addr  = {wr_block, 6'd0};
      creq_scope = wr_scope;
      creq_data  = wr_data;
    end else if (pick_rd) begin
      creq_type  = SPW_L2_READ;
      creq_id    = {SPW_L2_ID_CLASS_READ, rd_mshr};
      creq_addr  = {rd_line, 7'd0};
      creq_scope = SPW_SCOPE_DEVICE;
      creq_data  = {DATA_W{1'b0}};
    end
  end

  // response routing
  wire rsp_rd = crsp_type == SPW_L2_READ_DATA;
  wire rsp_wr = crsp_type == SPW_L2_WRITE_ACK;
  wire rsp_fl = crsp_type == SPW_L2_FENCE_ACK;
  wire rsp_at = crsp_type == SPW_L2_ATOMIC_DATA;
  wire rsp_take = crsp_valid & ~flush;

  assign crsp_ready = ~flush & (~rsp_rd | l2r_ready);

  // error answers while the adapter is in reset
  reg     [SPW_MSHR_W-1:0] flush_rd_mshr;
  reg     [           3:0] flush_at_slot;
  integer                  rd_index;
  integer                  at_index;

  always @(*) begin
    flush_rd_mshr = {SPW_MSHR_W{1'b0}};
    for (rd_index = SPW_MSHRS - 1; rd_index >= 0; rd_index = rd_index - 1) begin
      if (rd_out[rd_index]) flush_rd_mshr = rd_index[SPW_MSHR_W-1:0];
    end
    if (rd_half) flush_rd_mshr = rd_half_mshr;
  end

  always @(*) begin
    flush_at_slot = 4'd0;
    for (at_index = SPW_FAR_AMOS - 1; at_index >= 0; at_index = at_index - 1) begin
      if (at_out[at_index]) flush_at_slot = at_index[3:0];
    end
  end

  wire flush_rd = flush & (rd_half | (|rd_out));
  wire flush_wr = flush & (wr_out != {OUTSTANDING_W{1'b0}});
  wire flush_fl = flush & (fl_out != {OUTSTANDING_W{1'b0}});
  wire flush_at = flush & (|at_out);

  assign l2r_valid = flush ? flush_rd : rsp_take & rsp_rd;
  assign l2r_mshr  = flush ? flush_rd_mshr : crsp_id[SPW_MSHR_W-1:0];
  assign l2r_data  = flush ? {DATA_W{1'b0}} : crsp_data;
  assign l2r_err   = flush | crsp_err;

  assign l2w_ack   = flush ? flush_wr : rsp_take & rsp_wr;
  assign l2w_err   = flush | crsp_err;

  assign l2f_ack   = flush ? flush_fl : rsp_take & rsp_fl;
  assign l2f_err   = flush | crsp_err;

  assign l2a_valid = flush ? flush_at : rsp_take & rsp_at;
  assign l2a_slot  = flush ? flush_at_slot : crsp_id[3:0];
  assign l2a_data  = flush ? {SPW_WORD_W{1'b0}} : crsp_data[SPW_WORD_W-1:0];
  assign l2a_err   = flush | crsp_err;

  // tracker update
  wire send_rd = rd_ready;
  wire send_wr = wr_ready;
  wire send_fl = fl_ready;
  wire send_at = at_ready;
  wire beat_rd = l2r_valid & l2r_ready;
  wire done_wr = l2w_ack;
  wire done_fl = l2f_ack;
  wire done_at = l2a_valid;

  reg [SPW_MSHRS-1:0] rd_out_next;
  reg [SPW_FAR_AMOS-1:0] at_out_next;
  wire                     outstanding = rd_half | (|rd_out) | (wr_out != {OUTSTANDING_W{1'b0}}) |
                                         (fl_out != {OUTSTANDING_W{1'b0}}) | (|at_out);

  always @(*) begin
    rd_out_next = rd_out;
    if (beat_rd & rd_half) rd_out_next[l2r_mshr] = 1'b0;
    if (send_rd) rd_out_next[rd_mshr] = 1'b1;
    at_out_next = at_out;
    if (done_at) at_out_next[l2a_slot] = 1'b0;
    if (send_at) at_out_next[at_slot] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out       <= {SPW_MSHRS{1'b0}};
      rd_half      <= 1'b0;
      rd_half_mshr <= {SPW_MSHR_W{1'b0}};
      wr_out       <= {OUTSTANDING_W{1'b0}};
      fl_out       <= {OUTSTANDING_W{1'b0}};
      at_out       <= {SPW_FAR_AMOS{1'b0}};
      flush        <= 1'b0;
    end else begin
      rd_out <= rd_out_next;
      at_out <= at_out_next;
      if (beat_rd) begin
        rd_half      <= ~rd_half;
        rd_half_mshr <= l2r_mshr;
      end
      wr_out <= wr_out + {{(OUTSTANDING_W - 1) {1'b0}}, send_wr} -
          {{(OUTSTANDING_W - 1) {1'b0}}, done_wr};
      fl_out <= fl_out + {{(OUTSTANDING_W - 1) {1'b0}}, send_fl} -
          {{(OUTSTANDING_W - 1) {1'b0}}, done_fl};
      flush <= ~l2_open | (flush & outstanding);
    end
  end

endmodule
