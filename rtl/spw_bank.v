module spw_bank (
    clk,
    rst_n,
    t_rd,
    t_row,
    t_wr,
    t_wdata,
    t_wbe,
    a_wr,
    a_row,
    a_wdata,
    a_wbe,
    b_rdata,
    d_take,
    t_give,
    wq_avail,
    wq_hold,
    wq_empty,
    wq_drain
);

  // the shared include also holds the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter WQ_DEPTH = SPW_WQ_DEPTH;

  localparam SLOT_W = (WQ_DEPTH > 1) ? $clog2(WQ_DEPTH) : 1;
  localparam COUNT_W = $clog2(WQ_DEPTH + 1);
  localparam integer LAST_INDEX = WQ_DEPTH - 1;
  localparam integer WRAP_INDEX = WQ_DEPTH % (1 << SLOT_W);
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_INDEX[SLOT_W-1:0];
  localparam [SLOT_W-1:0] AGE_WRAP = WRAP_INDEX[SLOT_W-1:0];
  localparam integer DEPTH_INDEX = WQ_DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_INDEX[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire t_rd;
  input wire [SPW_ROW_W-1:0] t_row;
  input wire t_wr;
  input wire [SPW_BANK_W-1:0] t_wdata;
  input wire [SPW_BANK_BYTES-1:0] t_wbe;
  input wire a_wr;
  input wire [SPW_ROW_W-1:0] a_row;
  input wire [SPW_BANK_W-1:0] a_wdata;
  input wire [SPW_BANK_BYTES-1:0] a_wbe;
  output reg [SPW_BANK_W-1:0] b_rdata;
  input wire d_take;
  input wire t_give;
  output reg wq_avail;
  output reg wq_hold;
  output wire wq_empty;
  output wire wq_drain;

  // write queue
  reg [WQ_DEPTH-1:0] slot_valid;
  reg [SPW_ROW_W-1:0] slot_row[0:WQ_DEPTH-1];
  reg [SPW_BANK_W-1:0] slot_data[0:WQ_DEPTH-1];
  reg [SPW_BANK_BYTES-1:0] slot_be[0:WQ_DEPTH-1];
  reg [SLOT_W-1:0] head;
  reg [SLOT_W-1:0] tail;
  reg [COUNT_W-1:0] count;
  reg [COUNT_W-1:0] reserved;

  // read in B
  reg [SPW_ROW_W-1:0] b_row;
  reg [WQ_DEPTH-1:0] b_own;

  // oldest entry, copied into its own flops
  reg wr_valid;
  reg [SPW_ROW_W-1:0] wr_row;
  reg [SPW_BANK_W-1:0] wr_data;
  reg [SPW_BANK_BYTES-1:0] wr_be;

  wire [SPW_BANK_W-1:0] sram_rdata;
  wire [COUNT_W-1:0] committed_next;
  wire [COUNT_W-1:0] reserved_next;
  wire [COUNT_W-1:0] count_next;

  assign wq_drain = wr_valid && !t_rd;
  assign wq_empty = count == {COUNT_W{1'b0}};

  // macro port
  // The write side is driven from the head copy, so the 16 tiles of a bank
  // see flops and a gate on t_rd rather than the queue's head select.
  spw_sram_1rw_be #(
      .DEPTH (SPW_BANK_ROWS),
      .WIDTH (SPW_BANK_W),
      .ADDR_W(SPW_ROW_W)
  ) u_sram (
      .clk    (clk),
      .rd     (t_rd),
      .rd_addr(t_row),
      .wr     (wq_drain),
      .wr_addr(wr_row),
      .be     (wr_be),
      .wdata  (wr_data),
      .rdata  (sram_rdata)
  );

  // queue pointers and credits
  // An alu push enters ahead of a push from T at the same edge, because the
  // alu result belongs to an older op and the op in T must forward it.
  function [SLOT_W-1:0] next_slot;
    input [SLOT_W-1:0] current;
    begin
      next_slot = (current == LAST_SLOT) ? {SLOT_W{1'b0}} : current + 1'b1;
    end
  endfunction

  wire [SLOT_W-1:0] t_slot = a_wr ? next_slot(tail) : tail;
  wire [SLOT_W-1:0] tail_next = t_wr ? next_slot(t_slot) : t_slot;
  wire [SLOT_W-1:0] head_after = next_slot(head);

  assign reserved_next = reserved + {{(COUNT_W - 1) {1'b0}}, d_take}
                         - {{(COUNT_W - 1) {1'b0}}, t_give}
                         - {{(COUNT_W - 1) {1'b0}}, t_wr}
                         - {{(COUNT_W - 1) {1'b0}}, a_wr};
  assign count_next = count + {{(COUNT_W - 1) {1'b0}}, t_wr} + {{(COUNT_W - 1) {1'b0}}, a_wr}
                      - {{(COUNT_W - 1) {1'b0}}, wq_drain};

  // The credit flags go to the tag arbiter, whose grant is the long path at
  // D, so they are registered instead of decoded after the counters. Pushes
  // move a credit from reserved to count and leave the sum unchanged.
  assign committed_next = count + reserved + {{(COUNT_W - 1) {1'b0}}, d_take}
                          - {{(COUNT_W - 1) {1'b0}}, t_give}
                          - {{(COUNT_W - 1) {1'b0}}, wq_drain};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= {WQ_DEPTH{1'b0}};
      head <= {SLOT_W{1'b0}};
      tail <= {SLOT_W{1'b0}};
      count <= {COUNT_W{1'b0}};
      reserved <= {COUNT_W{1'b0}};
      wr_valid <= 1'b0;
      wq_avail <= 1'b1;
      wq_hold <= 1'b0;
      b_own <= {WQ_DEPTH{1'b0}};
    end else begin
      if (wq_drain) begin
        slot_valid[head] <= 1'b0;
        head <= (head == LAST_SLOT) ? {SLOT_W{1'b0}} : head + 1'b1;
      end
      if (a_wr) begin
        slot_valid[tail] <= 1'b1;
      end
      if (t_wr) begin
        slot_valid[t_slot] <= 1'b1;
      end
      tail <= tail_next;
      count <= count_next;
      reserved <= reserved_next;
      wr_valid <= count_next != {COUNT_W{1'b0}};
      wq_avail <= committed_next < FULL_COUNT;
      wq_hold <= count_next == FULL_COUNT;
      b_own <= {WQ_DEPTH{1'b0}};
      if (t_wr) begin
        b_own[t_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (a_wr) begin
      slot_row[tail]  <= a_row;
      slot_data[tail] <= a_wdata;
      slot_be[tail]   <= a_wbe;
    end
    if (t_wr) begin
      slot_row[t_slot]  <= t_row;
      slot_data[t_slot] <= t_wdata;
      slot_be[t_slot]   <= t_wbe;
    end
    if (t_rd) begin
      b_row <= t_row;
    end
  end

  // head copy
  // After a drain the next oldest entry is already in the queue unless the
  // drained one was the last, and an empty queue takes the first push of the
  // edge, which is the alu push when both arrive.
  wire last_entry = count == {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire refill = wq_drain && !last_entry;
  wire empty_after = wq_drain ? last_entry : !wr_valid;

  always @(posedge clk) begin
    if (refill) begin
      wr_row  <= slot_row[head_after];
      wr_data <= slot_data[head_after];
      wr_be   <= slot_be[head_after];
    end else if (empty_after && a_wr) begin
      wr_row  <= a_row;
      wr_data <= a_wdata;
      wr_be   <= a_wbe;
    end else if (empty_after && t_wr) begin
      wr_row  <= t_row;
      wr_data <= t_wdata;
      wr_be   <= t_wbe;
    end
  end

  // forwarding
  // Compares and byte priorities come from flops and settle during the macro
  // access, which leaves one byte mux after clock-to-q. The entry pushed by
  // the same op (b_own) is masked because its read must return the row
  // before its own write.
  reg [WQ_DEPTH-1:0] hit;
  reg [SLOT_W-1:0] age[0:WQ_DEPTH-1];
  reg [SPW_BANK_BYTES-1:0] forward;
  reg [SPW_BANK_W-1:0] forward_data;
  reg newer_hit;
  integer slot;
  integer other;
  integer byte_index;

  always @* begin
    for (slot = 0; slot < WQ_DEPTH; slot = slot + 1) begin
      hit[slot] = slot_valid[slot] && !b_own[slot] && (slot_row[slot] == b_row);
      age[slot] = slot[SLOT_W-1:0] - head;
      if (slot[SLOT_W-1:0] < head) begin
        age[slot] = age[slot] + AGE_WRAP;
      end
    end

    forward = {SPW_BANK_BYTES{1'b0}};
    forward_data = {SPW_BANK_W{1'b0}};
    for (byte_index = 0; byte_index < SPW_BANK_BYTES; byte_index = byte_index + 1) begin
      for (slot = 0; slot < WQ_DEPTH; slot = slot + 1) begin
        newer_hit = 1'b0;
        for (other = 0; other < WQ_DEPTH; other = other + 1) begin
          if (hit[other] && slot_be[other][byte_index] && (age[other] > age[slot])) begin
            newer_hit = 1'b1;
          end
        end
        if (hit[slot] && slot_be[slot][byte_index] && !newer_hit) begin
          forward[byte_index] = 1'b1;
          forward_data[byte_index*8+:8] = forward_data[byte_index*8+:8]
                                          | slot_data[slot][byte_index*8+:8];
        end
      end
    end

    for (byte_index = 0; byte_index < SPW_BANK_BYTES; byte_index = byte_index + 1) begin
      b_rdata[byte_index*8+:8] = forward[byte_index] ? forward_data[byte_index*8+:8]
                                                     : sram_rdata[byte_index*8+:8];
    end
  end

endmodule
