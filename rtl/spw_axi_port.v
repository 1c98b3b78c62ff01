module spw_axi_port #(
    parameter OUTSTANDING_W = 8
) (
    input wire clk,
    input wire l2_rst_n,
    input wire l2_rst_in_n,
    input wire core_open,
    input wire l2_open,

    input  wire         creq_valid,
    output wire         creq_ready,
    input  wire [  1:0] creq_type,
    input  wire [  6:0] creq_id,
    // reads and writes are line and block aligned, AXI carries no scope, and
    // atomics and fences are refused
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 39:0] creq_addr,
    input  wire [  1:0] creq_scope,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 63:0] creq_mask,
    input  wire [511:0] creq_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  3:0] creq_amo_op,
    input  wire [  1:0] creq_fence_kind,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire         crsp_valid,
    input  wire         crsp_ready,
    output wire [  1:0] crsp_type,
    output wire [  6:0] crsp_id,
    output wire         crsp_err,
    output wire [511:0] crsp_data,

    output wire [  3:0] m_axi_awid,
    output wire [ 39:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [511:0] m_axi_wdata,
    output wire [ 63:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    // every request uses id 0, so response ids carry nothing, and only bit 1
    // of a response is read because SLVERR and DECERR both fail the request
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 39:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  3:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [511:0] m_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

  localparam AXI_ID_W = 4;
  localparam [7:0] AXI_LEN_LINE = 8'd1;
  localparam [7:0] AXI_LEN_BLOCK = 8'd0;
  localparam [2:0] AXI_SIZE_64 = 3'd6;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam LINE_OFFSET_W = SPW_ADDR_W - SPW_LINE_ADDR_W;
  localparam BLOCK_OFFSET_W = SPW_ADDR_W - SPW_BLOCK_W;
  localparam WQ_DEPTH = 4;
  localparam WQ_W = 2;
  localparam IDQ_W = SPW_MSHR_W;
  localparam RSP_W = SPW_L2_TYPE_W + SPW_L2_ID_W + 1 + SPW_L2_DATA_W;
  localparam SEL_W = 2;
  localparam [SEL_W-1:0] SEL_R = 2'd0;
  localparam [SEL_W-1:0] SEL_B = 2'd1;
  localparam [SEL_W-1:0] SEL_LOCAL = 2'd2;
  localparam [OUTSTANDING_W-1:0] WRITE_CAP = SPW_WT_LIST;

  // stale traffic of a reset core
  reg stale;
  wire absorb = ~core_open | stale;
  wire chan_open = core_open & l2_open;

  // core request channel
  reg ar_out_valid;
  reg ar_skid_valid;
  reg [WQ_W:0] wq_in;
  reg [WQ_W:0] wq_aw;
  reg [WQ_W:0] wq_w;
  reg local_valid;

  wire [WQ_W:0] wq_count = wq_in - wq_w;
  wire wq_room = wq_count < WQ_DEPTH;

  assign creq_ready = l2_open & ~absorb & ~ar_skid_valid & wq_room & ~local_valid;

  wire creq_take = creq_valid & creq_ready;
  wire take_rd = creq_take & (creq_type == SPW_L2_READ);
  wire take_wr = creq_take & (creq_type == SPW_L2_WRITE);
  wire take_local = creq_take & (creq_type != SPW_L2_READ) & (creq_type != SPW_L2_WRITE);

  // read address slice
  // A presented AR stays through a core reset and the skid entry is dropped,
  // because the subordinate has not seen it.
  reg [SPW_LINE_ADDR_W-1:0] ar_out_line;
  reg [SPW_MSHR_W-1:0] ar_out_mshr;
  reg [SPW_LINE_ADDR_W-1:0] ar_skid_line;
  reg [SPW_MSHR_W-1:0] ar_skid_mshr;

  wire ar_accept = m_axi_arvalid & m_axi_arready;
  wire ar_out_free = ~ar_out_valid | ar_accept;
  wire ar_skid_live = ar_skid_valid & ~absorb;
  wire [SPW_LINE_ADDR_W-1:0] creq_line = creq_addr[SPW_ADDR_W-1:LINE_OFFSET_W];

  always @(posedge clk or negedge l2_rst_n) begin
    if (!l2_rst_n) begin
      ar_out_valid  <= 1'b0;
      ar_skid_valid <= 1'b0;
    end else if (ar_out_free) begin
      ar_out_valid  <= ar_skid_live | take_rd;
      ar_skid_valid <= 1'b0;
    end else begin
      ar_skid_valid <= ar_skid_live | take_rd;
    end
  end

  always @(posedge clk) begin
    if (ar_out_free) begin
      ar_out_line <= ar_skid_valid ? ar_skid_line : creq_line;
      ar_out_mshr <= ar_skid_valid ? ar_skid_mshr : creq_id[SPW_MSHR_W-1:0];
    end
    if (!ar_skid_valid) begin
      ar_skid_line <= creq_line;
      ar_skid_mshr <= creq_id[SPW_MSHR_W-1:0];
    end
  end

  // held low from the reset pin because the domain reset lags it by three edges
  assign m_axi_arvalid = ar_out_valid & l2_rst_in_n;
  assign m_axi_arid = {AXI_ID_W{1'b0}};
  assign m_axi_araddr = {ar_out_line, {LINE_OFFSET_W{1'b0}}};
  assign m_axi_arlen = AXI_LEN_LINE;
  assign m_axi_arsize = AXI_SIZE_64;
  assign m_axi_arburst = AXI_BURST_INCR;

  // write queue
  // Entries from wq_w to wq_aw have their AW accepted and owe a W beat. The
  // entry at wq_aw is presented on AW, and the rest wait.
  reg [SPW_BLOCK_W-1:0] wq_block[0:WQ_DEPTH-1];
  reg [SPW_L2_MASK_W-1:0] wq_mask[0:WQ_DEPTH-1];
  reg [SPW_L2_DATA_W-1:0] wq_data[0:WQ_DEPTH-1];

  wire aw_pending = wq_aw != wq_in;
  wire w_pending = wq_w != wq_aw;
  wire aw_accept = m_axi_awvalid & m_axi_awready;
  wire w_accept = m_axi_wvalid & m_axi_wready;

  always @(posedge clk or negedge l2_rst_n) begin
    if (!l2_rst_n) begin
      wq_in <= {(WQ_W + 1) {1'b0}};
      wq_aw <= {(WQ_W + 1) {1'b0}};
      wq_w  <= {(WQ_W + 1) {1'b0}};
    end else begin
      // a core reset keeps the presented AW and every W owed, and drops the rest
      if (absorb) begin
        wq_in <= wq_aw + {{WQ_W{1'b0}}, aw_pending};
      end else if (take_wr) begin
        wq_in <= wq_in + 1'b1;
      end
      if (aw_accept) begin
        wq_aw <= wq_aw + 1'b1;
      end
      if (w_accept) begin
        wq_w <= wq_w + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_wr) begin
      wq_block[wq_in[WQ_W-1:0]] <= creq_addr[SPW_ADDR_W-1:BLOCK_OFFSET_W];
      wq_mask[wq_in[WQ_W-1:0]]  <= creq_mask;
      wq_data[wq_in[WQ_W-1:0]]  <= creq_data;
    end
  end

  // The core matches each B to its block through the write-through list, so
  // no more AWs than the list holds may be outstanding.
  reg [OUTSTANDING_W-1:0] wr_count;
  wire aw_room = wr_count != WRITE_CAP;

  assign m_axi_awvalid = aw_pending & aw_room & l2_rst_in_n;
  assign m_axi_awid = {AXI_ID_W{1'b0}};
  assign m_axi_awaddr = {wq_block[wq_aw[WQ_W-1:0]], {BLOCK_OFFSET_W{1'b0}}};
  assign m_axi_awlen = AXI_LEN_BLOCK;
  assign m_axi_awsize = AXI_SIZE_64;
  assign m_axi_awburst = AXI_BURST_INCR;

  assign m_axi_wvalid = w_pending & l2_rst_in_n;
  assign m_axi_wdata = wq_data[wq_w[WQ_W-1:0]];
  assign m_axi_wstrb = wq_mask[wq_w[WQ_W-1:0]];
  assign m_axi_wlast = 1'b1;

  // mshr index of every accepted read, in AR order
  reg [SPW_MSHR_W-1:0] idq_mshr[0:SPW_MSHRS-1];
  reg [IDQ_W:0] idq_head;
  reg [IDQ_W:0] idq_tail;
  wire [SPW_MSHR_W-1:0] r_mshr = idq_mshr[idq_head[IDQ_W-1:0]];
  wire r_accept = m_axi_rvalid & m_axi_rready;
  wire r_done = r_accept & m_axi_rlast;

  always @(posedge clk or negedge l2_rst_n) begin
    if (!l2_rst_n) begin
      idq_head <= {(IDQ_W + 1) {1'b0}};
      idq_tail <= {(IDQ_W + 1) {1'b0}};
    end else begin
      if (ar_accept) begin
        idq_tail <= idq_tail + 1'b1;
      end
      if (r_done) begin
        idq_head <= idq_head + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_accept) begin
      idq_mshr[idq_tail[IDQ_W-1:0]] <= ar_out_mshr;
    end
  end

  // refused atomics and fences
  reg [SPW_L2_TYPE_W-1:0] local_type;
  reg [SPW_L2_ID_W-1:0] local_id;

  // response slice
  // The slice takes one source per cycle. Once the first R beat of a line is
  // in, only R is taken until its last beat, so the two READ_DATA beats
  // reach the core back to back.
  reg rsp_out_valid;
  reg [RSP_W-1:0] rsp_out;
  reg rsp_skid_valid;
  reg [RSP_W-1:0] rsp_skid;
  reg [SEL_W-1:0] sel;
  reg r_mid;
  reg last_r;

  wire slice_ready = absorb | ~rsp_skid_valid;
  wire local_take = (sel == SEL_LOCAL) & local_valid & ~rsp_skid_valid;
  wire b_accept = m_axi_bvalid & m_axi_bready;

  assign m_axi_rready = slice_ready & (absorb | (sel == SEL_R)) & l2_rst_in_n;
  assign m_axi_bready = slice_ready & (absorb | (sel == SEL_B)) & l2_rst_in_n;

  reg rsp_keep;
  reg [RSP_W-1:0] rsp_in;
  always @(*) begin
    case (sel)
      SEL_R: begin
        rsp_keep = r_accept & ~absorb;
        rsp_in   = {SPW_L2_READ_DATA, SPW_L2_ID_CLASS_READ, r_mshr, m_axi_rresp[1], m_axi_rdata};
      end
      SEL_B: begin
        rsp_keep = b_accept & ~absorb;
        rsp_in = {
          SPW_L2_WRITE_ACK,
          SPW_L2_ID_CLASS_WRITE,
          {SPW_MSHR_W{1'b0}},
          m_axi_bresp[1],
          {SPW_L2_DATA_W{1'b0}}
        };
      end
      default: begin
        rsp_keep = local_take & ~absorb;
        rsp_in   = {local_type, local_id, 1'b1, {SPW_L2_DATA_W{1'b0}}};
      end
    endcase
  end

  wire rsp_sent = crsp_valid & crsp_ready;
  wire rsp_out_free = ~rsp_out_valid | rsp_sent;

  always @(posedge clk or negedge l2_rst_n) begin
    if (!l2_rst_n) begin
      rsp_out_valid  <= 1'b0;
      rsp_skid_valid <= 1'b0;
    end else if (absorb) begin
      rsp_out_valid  <= 1'b0;
      rsp_skid_valid <= 1'b0;
    end else if (rsp_out_free) begin
      rsp_out_valid  <= rsp_skid_valid | rsp_keep;
      rsp_skid_valid <= 1'b0;
    end else begin
      rsp_skid_valid <= rsp_skid_valid | rsp_keep;
    end
  end

  always @(posedge clk) begin
    if (rsp_out_free) begin
      rsp_out <= rsp_skid_valid ? rsp_skid : rsp_in;
    end
    if (!rsp_skid_valid) begin
      rsp_skid <= rsp_in;
    end
  end

  assign crsp_valid = rsp_out_valid & chan_open;
  assign {crsp_type, crsp_id, crsp_err, crsp_data} = rsp_out;

  // next source: an open R burst, a refused request, then R and B in turn
  wire r_mid_next = r_accept ? ~m_axi_rlast : r_mid;
  wire local_next = (local_valid & ~local_take & ~absorb) | take_local;
  wire r_wait = m_axi_rvalid & ~r_accept;
  wire b_wait = m_axi_bvalid & ~b_accept;
  wire last_r_next = r_accept | (last_r & ~b_accept);

  always @(posedge clk or negedge l2_rst_n) begin
    if (!l2_rst_n) begin
      sel <= SEL_R;
      r_mid <= 1'b0;
      last_r <= 1'b0;
      local_valid <= 1'b0;
    end else begin
      r_mid <= r_mid_next;
      last_r <= last_r_next;
      local_valid <= local_next;
      if (r_mid_next) begin
        sel <= SEL_R;
      end else if (local_next) begin
        sel <= SEL_LOCAL;
      end else if (b_wait & (~r_wait | last_r_next)) begin
        sel <= SEL_B;
      end else begin
        sel <= SEL_R;
      end
    end
  end

  always @(posedge clk) begin
    if (take_local) begin
      local_type <= (creq_type == SPW_L2_ATOMIC) ? SPW_L2_ATOMIC_DATA : SPW_L2_FENCE_ACK;
      local_id   <= creq_id;
    end
  end

  // writes accepted on AW and not yet answered on B
  wire busy = ar_out_valid | aw_pending | w_pending | (idq_head != idq_tail) |
      (wr_count != {OUTSTANDING_W{1'b0}});

  always @(posedge clk or negedge l2_rst_n) begin
    if (!l2_rst_n) begin
      wr_count <= {OUTSTANDING_W{1'b0}};
      stale <= 1'b0;
    end else begin
      wr_count <= wr_count + {{(OUTSTANDING_W - 1) {1'b0}}, aw_accept} -
          {{(OUTSTANDING_W - 1) {1'b0}}, b_accept};
      stale <= absorb & busy;
    end
  end

endmodule
