module tb_axi_port;

  // the shared includes also hold the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  `include "spw_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SEED = 11;
  longint max_cycles = 600000;
  initial void'($value$plusargs("max_cycles=%d", max_cycles));
  localparam int DRAIN_LIMIT = 5000;
  localparam int AXI_IDS = 16;
  localparam int WRITES_MAX = 48;

  typedef struct packed {
    logic [SPW_MSHR_W-1:0] mshr;
    logic [SPW_LINE_ADDR_W-1:0] line;
  } read_t;

  typedef struct packed {
    logic [SPW_BLOCK_W-1:0]   block;
    logic [SPW_L2_MASK_W-1:0] mask;
    logic [SPW_L2_DATA_W-1:0] data;
    logic                     early;
  } write_t;

  typedef struct packed {
    logic [1:0] kind;
    logic [6:0] id;
  } local_t;

  typedef struct packed {
    longint due;
    logic [SPW_LINE_ADDR_W-1:0] line;
  } burst_t;

  typedef struct packed {
    longint due;
    logic   err;
  } bresp_t;

  logic   clk;
  logic   rst_n;
  logic   l2_rst_n;
  longint cyc;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // reset domains as in the top
  logic core_rst_n;
  logic core_open;
  logic l2_dom_rst_n;
  logic l2_open;

  spw_rst_sync u_core_reset (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n),
      .chan_open(core_open)
  );

  spw_rst_sync u_l2_reset (
      .clk      (clk),
      .rst_in_n (l2_rst_n),
      .rst_out_n(l2_dom_rst_n),
      .chan_open(l2_open)
  );

  // unit ports
  logic creq_valid;
  logic creq_ready;
  logic [1:0] creq_type;
  logic [6:0] creq_id;
  logic [39:0] creq_addr;
  logic [1:0] creq_scope;
  logic [63:0] creq_mask;
  logic [511:0] creq_data;
  logic [3:0] creq_amo_op;
  logic [1:0] creq_fence_kind;
  logic crsp_valid;
  logic crsp_ready;
  logic [1:0] crsp_type;
  logic [6:0] crsp_id;
  logic crsp_err;
  logic [511:0] crsp_data;
  // burst fields are checked by the bound checker, not here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [511:0] m_axi_wdata;
  logic [63:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  /* verilator lint_on UNUSEDSIGNAL */

  spw_axi_port dut (
      .clk            (clk),
      .l2_rst_n       (l2_dom_rst_n),
      .l2_rst_in_n    (l2_rst_n),
      .core_open      (core_open),
      .l2_open        (l2_open),
      .creq_valid     (creq_valid),
      .creq_ready     (creq_ready),
      .creq_type      (creq_type),
      .creq_id        (creq_id),
      .creq_addr      (creq_addr),
      .creq_scope     (creq_scope),
      .creq_mask      (creq_mask),
      .creq_data      (creq_data),
      .creq_amo_op    (creq_amo_op),
      .creq_fence_kind(creq_fence_kind),
      .crsp_valid     (crsp_valid),
      .crsp_ready     (crsp_ready),
      .crsp_type      (crsp_type),
      .crsp_id        (crsp_id),
      .crsp_err       (crsp_err),
      .crsp_data      (crsp_data),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready)
  );

  // knobs, in percent
  int pct_creq;
  int pct_crsp_ready;
  int pct_aw_ready;
  int pct_w_ready;
  int pct_ar_ready;
  int pct_r_gap;
  int pct_b_gap;
  int pct_local;
  int pct_write;
  int pct_switch;
  int lat_min;
  int lat_max;
  int err_rate;
  bit traffic_on;

  function automatic bit chance(int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  // read data and errors are a function of the line, so reads need no memory
  function automatic logic [511:0] read_pattern(logic [SPW_LINE_ADDR_W-1:0] line, int beat);
    logic [511:0] data;
    for (int w = 0; w < 16; w++) begin
      data[w*32+:32] = (32'(line) * 32'h9E37_79B1) ^ (32'(beat * 16 + w) * 32'h85EB_CA6B) ^
          32'(line >> 20);
    end
    return data;
  endfunction

  function automatic logic [1:0] read_resp(logic [SPW_LINE_ADDR_W-1:0] line, int beat);
    int h;
    h = int'((32'(line) * 32'h2545_F491) >> 8);
    if (err_rate == 0 || (h % err_rate) != 0) return 2'b00;
    if (((h >> 7) & 1) != beat) return 2'b00;
    return ((h >> 9) & 1) != 0 ? 2'b11 : 2'b10;
  endfunction

  // core side model (the request mux), cleared by the core reset
  read_t rd_exp[$];
  bit rd_busy[SPW_MSHRS];
  int rd_beat;
  int acks_owed;
  logic b_errs[$];
  local_t local_exp[$];
  write_t wr_exp[$];
  bit stale;
  int reads_done;
  int writes_done;
  int locals_done;
  int read_errs_seen;
  int write_errs_seen;
  longint first_rsp_cyc;
  longint last_rsp_cyc;

  // request offered to the unit: the working copy and its registered image
  logic nx_valid;
  logic [1:0] nx_type;
  logic [6:0] nx_id;
  logic [39:0] nx_addr;
  logic [63:0] nx_mask;
  logic [511:0] nx_data;
  logic offer_valid;
  logic [1:0] offer_type;
  logic [6:0] offer_id;
  logic [39:0] offer_addr;
  logic [63:0] offer_mask;
  logic [511:0] offer_data;

  assign creq_valid = offer_valid && l2_open && core_rst_n;
  assign creq_type = offer_type;
  assign creq_id = offer_id;
  assign creq_addr = offer_addr;
  assign creq_scope = 2'd2;
  assign creq_mask = offer_mask;
  assign creq_data = offer_data;
  assign creq_amo_op = 4'd0;
  assign creq_fence_kind = 2'd1;

  function automatic int free_mshr();
    int start;
    start = $urandom_range(SPW_MSHRS - 1, 0);
    for (int n = 0; n < SPW_MSHRS; n++) begin
      if (!rd_busy[(start+n)%SPW_MSHRS]) return (start + n) % SPW_MSHRS;
    end
    return -1;
  endfunction

  // a new request, or none
  task automatic make_offer();
    int m;
    nx_valid = 1'b0;
    if (!traffic_on || !chance(pct_creq)) return;
    if (chance(pct_local)) begin
      nx_type = chance(50) ? SPW_L2_ATOMIC : SPW_L2_FENCE;
      nx_id = (nx_type == SPW_L2_ATOMIC) ? {2'd2, 1'b0, 4'($urandom_range(15, 0))} : 7'h60;
      nx_addr = {8'($urandom), $urandom} & 40'hFF_FFFF_FFFC;
      nx_valid = 1'b1;
    end else if (chance(pct_write)) begin
      if (acks_owed + wr_exp.size() >= WRITES_MAX) return;
      nx_type = SPW_L2_WRITE;
      nx_id   = 7'h20;
      nx_addr = {1'b1, 5'($urandom_range(31, 0)), 28'($urandom), 6'd0};
      case ($urandom_range(
          3, 0
      ))
        0: nx_mask = '1;
        1: nx_mask = 64'hFFFF_FFFF << (32 * $urandom_range(1, 0));
        default: nx_mask = {$urandom, $urandom} | 64'h1 << $urandom_range(63, 0);
      endcase
      for (int w = 0; w < 16; w++) nx_data[w*32+:32] = $urandom;
      nx_valid = 1'b1;
    end else begin
      m = free_mshr();
      if (m < 0) return;
      rd_busy[m] = 1'b1;
      nx_type = SPW_L2_READ;
      nx_id = {2'd0, 5'(m)};
      nx_addr = {1'b0, 32'($urandom), 7'd0};
      nx_valid = 1'b1;
    end
  endtask

  task automatic drop_offer();
    if (nx_valid && nx_type == SPW_L2_READ) rd_busy[nx_id[4:0]] = 1'b0;
    nx_valid = 1'b0;
  endtask

  // forget everything the unit owed the core
  task automatic core_forget(bit keep_writes, bit keep_offer);
    logic [SPW_MSHR_W-1:0] held;
    held = nx_id[4:0];
    if (!keep_offer) drop_offer();
    rd_exp.delete();
    for (int m = 0; m < SPW_MSHRS; m++) rd_busy[m] = 1'b0;
    if (nx_valid && nx_type == SPW_L2_READ) rd_busy[held] = 1'b1;
    rd_beat   = 0;
    acks_owed = 0;
    b_errs.delete();
    local_exp.delete();
    if (keep_writes) begin
      foreach (wr_exp[n]) wr_exp[n].early = 1'b1;
    end else begin
      wr_exp.delete();
    end
  endtask

  // subordinate state, cleared by the L2 reset
  logic [39:0] sub_aw[$];
  logic [575:0] sub_w[$];
  bresp_t sub_b[AXI_IDS][$];
  burst_t sub_ar[AXI_IDS][$];
  int sub_beat[AXI_IDS];
  int sub_reads;
  int sub_writes;
  int sub_writes_peak;
  logic aw_ready_q;
  logic w_ready_q;
  logic ar_ready_q;
  logic crsp_ready_q;
  logic b_valid_q;
  logic [3:0] b_id_q;
  logic [1:0] b_resp_q;
  logic r_valid_q;
  logic [3:0] r_id_q;
  logic [SPW_LINE_ADDR_W-1:0] r_line_q;
  logic r_last_q;

  assign m_axi_awready = aw_ready_q;
  assign m_axi_wready = w_ready_q;
  assign m_axi_arready = ar_ready_q;
  assign crsp_ready = crsp_ready_q;
  assign m_axi_bvalid = b_valid_q;
  assign m_axi_bid = b_id_q;
  assign m_axi_bresp = b_resp_q;
  assign m_axi_rvalid = r_valid_q;
  assign m_axi_rid = r_id_q;
  assign m_axi_rlast = r_last_q;
  assign m_axi_rresp = read_resp(r_line_q, int'(r_last_q));
  assign m_axi_rdata = read_pattern(r_line_q, int'(r_last_q));

  task automatic sub_forget();
    sub_aw.delete();
    sub_w.delete();
    for (int i = 0; i < AXI_IDS; i++) begin
      sub_b[i].delete();
      sub_ar[i].delete();
      sub_beat[i] = 0;
    end
    sub_reads  = 0;
    sub_writes = 0;
    sub_writes_peak = 0;
  endtask

  function automatic int pick_due_b();
    int start;
    start = $urandom_range(AXI_IDS - 1, 0);
    for (int n = 0; n < AXI_IDS; n++) begin
      int i;
      i = (start + n) % AXI_IDS;
      if (sub_b[i].size() != 0 && sub_b[i][0].due <= cyc) return i;
    end
    return -1;
  endfunction

  // a burst already begun may be interleaved with another id, never within one id
  function automatic int pick_due_r();
    int start;
    start = $urandom_range(AXI_IDS - 1, 0);
    for (int n = 0; n < AXI_IDS; n++) begin
      int i;
      i = (start + n) % AXI_IDS;
      if (sub_ar[i].size() != 0 && sub_ar[i][0].due <= cyc) return i;
    end
    return -1;
  endfunction

  // the write performed by the subordinate must be the oldest one expected;
  // writes taken before a core reset may have been dropped unseen
  task automatic perform_write(logic [39:0] addr, logic [575:0] beat);
    write_t got;
    got.block = addr[39:6];
    got.data  = beat[575:64];
    got.mask  = beat[63:0];
    while (wr_exp.size() != 0 && wr_exp[0].early &&
           (wr_exp[0].block != got.block || wr_exp[0].mask != got.mask ||
            wr_exp[0].data != got.data)) begin
      void'(wr_exp.pop_front());
    end
    if (wr_exp.size() == 0) $fatal(1, "unexpected write to block %h", got.block);
    if (wr_exp[0].block != got.block)
      $fatal(1, "write to %h, expected %h", got.block, wr_exp[0].block);
    if (wr_exp[0].mask != got.mask)
      $fatal(1, "write strobes %h, expected %h", got.mask, wr_exp[0].mask);
    if (wr_exp[0].data != got.data) $fatal(1, "write data differs at block %h", got.block);
    void'(wr_exp.pop_front());
    writes_done++;
  endtask

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > max_cycles) $fatal(1, "watchdog at cycle %0d", cyc);
  end

  final $display("cycles %0d", cyc);

  // one block for both sides, so that their bookkeeping is ordered. Every
  // signal the unit sees is assigned with a nonblocking assignment, and the
  // blocking ones are bench state only.
  /* verilator lint_off BLKSEQ */
  logic core_open_q;
  logic b_valid;
  logic r_valid;

  always @(posedge clk) begin
    core_open_q <= core_open;

    // subordinate
    b_valid = b_valid_q;
    r_valid = r_valid_q;
    if (!l2_rst_n) begin
      sub_forget();
      b_valid = 1'b0;
      r_valid = 1'b0;
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      ar_ready_q <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        sub_aw.push_back(m_axi_awaddr);
        sub_writes++;
        if (sub_writes > SPW_WT_LIST) begin
          $fatal(1, "%0d writes outstanding, above the write-through list", sub_writes);
        end
        if (sub_writes > sub_writes_peak) sub_writes_peak = sub_writes;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        sub_w.push_back({m_axi_wdata, m_axi_wstrb});
      end
      while (sub_aw.size() != 0 && sub_w.size() != 0) begin
        bresp_t b;
        perform_write(sub_aw.pop_front(), sub_w.pop_front());
        b.due = cyc + longint'($urandom_range(lat_max, lat_min));
        b.err = err_rate != 0 && $urandom_range(err_rate - 1, 0) == 0;
        sub_b[0].push_back(b);
      end
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t r;
        r.due  = cyc + longint'($urandom_range(lat_max, lat_min));
        r.line = m_axi_araddr[39:7];
        sub_ar[m_axi_arid].push_back(r);
        sub_reads++;
      end

      // B, in order within one id
      if (m_axi_bvalid && m_axi_bready) begin
        if (!stale) b_errs.push_back(b_resp_q[1]);
        sub_writes--;
        b_valid = 1'b0;
      end
      if (!b_valid && !chance(pct_b_gap)) begin
        int i;
        i = pick_due_b();
        if (i >= 0) begin
          bresp_t b;
          b = sub_b[i].pop_front();
          b_valid = 1'b1;
          b_id_q   <= 4'(i);
          b_resp_q <= b.err ? 2'b10 : 2'b00;
        end
      end

      // R, two beats per burst, whole and in order within one id
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast) begin
          void'(sub_ar[r_id_q].pop_front());
          sub_beat[r_id_q] = 0;
          sub_reads--;
        end else begin
          sub_beat[r_id_q] = 1;
        end
        r_valid = 1'b0;
      end
      if (!r_valid && !chance(pct_r_gap)) begin
        int i;
        i = pick_due_r();
        if (i >= 0) begin
          r_valid = 1'b1;
          r_id_q   <= 4'(i);
          r_line_q <= sub_ar[i][0].line;
          r_last_q <= sub_beat[i] == 1;
        end
      end

      aw_ready_q <= chance(pct_aw_ready);
      w_ready_q  <= chance(pct_w_ready);
      ar_ready_q <= chance(pct_ar_ready);
    end
    b_valid_q <= b_valid;
    r_valid_q <= r_valid;

    // core side
    crsp_ready_q <= chance(pct_crsp_ready);
    if (!core_rst_n || (core_open_q && !core_open)) begin
      core_forget(1'b1, 1'b0);
      stale = 1'b1;
    end else if (!l2_open) begin
      // the mux answers what the adapter lost, so nothing more is expected
      core_forget(1'b0, 1'b1);
      if (!nx_valid) make_offer();
    end else begin
      if (crsp_valid && crsp_ready) begin
        if (first_rsp_cyc < 0) first_rsp_cyc = cyc;
        last_rsp_cyc = cyc;
        case (crsp_type)
          SPW_L2_READ_DATA: begin
            if (rd_exp.size() == 0) $fatal(1, "READ_DATA with no read outstanding");
            if (crsp_id != {2'd0, rd_exp[0].mshr}) begin
              $fatal(1, "READ_DATA id %h, expected mshr %0d", crsp_id, rd_exp[0].mshr);
            end
            if (crsp_data != read_pattern(rd_exp[0].line, rd_beat)) begin
              $fatal(1, "READ_DATA beat %0d of line %h differs", rd_beat, rd_exp[0].line);
            end
            if (crsp_err != read_resp(rd_exp[0].line, rd_beat) [1]) begin
              $fatal(1, "READ_DATA error flag %0d wrong for line %h", crsp_err, rd_exp[0].line);
            end
            if (crsp_err) read_errs_seen++;
            if (rd_beat == 1) begin
              rd_busy[rd_exp[0].mshr] = 1'b0;
              void'(rd_exp.pop_front());
              reads_done++;
              rd_beat = 0;
            end else begin
              rd_beat = 1;
            end
          end
          SPW_L2_WRITE_ACK: begin
            if (acks_owed == 0 || b_errs.size() == 0) $fatal(1, "WRITE_ACK not expected");
            if (crsp_err != b_errs.pop_front()) $fatal(1, "WRITE_ACK error flag wrong");
            if (crsp_err) write_errs_seen++;
            acks_owed--;
          end
          default: begin
            if (local_exp.size() == 0) $fatal(1, "ATOMIC_DATA or FENCE_ACK not expected");
            if (crsp_type != local_exp[0].kind || crsp_id != local_exp[0].id) begin
              $fatal(1, "refused request answered as type %0d id %h", crsp_type, crsp_id);
            end
            if (!crsp_err) $fatal(1, "refused request answered without error");
            void'(local_exp.pop_front());
            locals_done++;
          end
        endcase
      end

      if (creq_valid && creq_ready) begin
        if (stale) begin
          if (sub_reads != 0 || sub_writes != 0 || sub_aw.size() != 0 || sub_w.size() != 0 ||
              m_axi_arvalid || m_axi_awvalid || m_axi_wvalid) begin
            $fatal(1, "request taken after a core reset while %0d reads and %0d writes are owed",
                   sub_reads, sub_writes);
          end
          stale = 1'b0;
        end
        case (nx_type)
          SPW_L2_READ: begin
            read_t r;
            r.mshr = nx_id[4:0];
            r.line = nx_addr[39:7];
            rd_exp.push_back(r);
          end
          SPW_L2_WRITE: begin
            write_t w;
            w.block = nx_addr[39:6];
            w.mask  = nx_mask;
            w.data  = nx_data;
            w.early = 1'b0;
            wr_exp.push_back(w);
            acks_owed++;
          end
          default: begin
            local_t l;
            l.kind = nx_type;
            l.id   = nx_id;
            local_exp.push_back(l);
          end
        endcase
        make_offer();
      end else if (!nx_valid) begin
        make_offer();
      end else if (chance(pct_switch)) begin
        // the mux may offer another request in the next cycle
        drop_offer();
        make_offer();
      end
    end
    offer_valid <= nx_valid;
    offer_type  <= nx_type;
    offer_id    <= nx_id;
    offer_addr  <= nx_addr;
    offer_mask  <= nx_mask;
    offer_data  <= nx_data;
  end
  /* verilator lint_on BLKSEQ */

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_drained(string what);
    int n;
    traffic_on = 1'b0;
    n = 0;
    while (nx_valid || rd_exp.size() != 0 || acks_owed != 0 || local_exp.size() != 0 ||
           sub_reads != 0 || sub_writes != 0) begin
      @(posedge clk);
      n++;
      if (n > DRAIN_LIMIT) begin
        $fatal(1, "%s: not drained, %0d reads, %0d acks, %0d refusals owed", what, rd_exp.size(),
               acks_owed, local_exp.size());
      end
    end
    wait_cycles(4);
  endtask

  task automatic set_backpressure(int ready_pct);
    pct_crsp_ready = ready_pct;
    pct_aw_ready = ready_pct;
    pct_w_ready = ready_pct;
    pct_ar_ready = ready_pct;
    pct_r_gap = 100 - ready_pct;
    pct_b_gap = 100 - ready_pct;
  endtask

  task automatic run_traffic(string name, int cycles);
    int reads0;
    int writes0;
    int locals0;
    reads0 = reads_done;
    writes0 = writes_done;
    locals0 = locals_done;
    traffic_on = 1'b1;
    wait_cycles(cycles);
    wait_drained(name);
    $display("%s: %0d reads, %0d writes, %0d refused", name, reads_done - reads0,
             writes_done - writes0, locals_done - locals0);
    if (reads_done == reads0 && pct_write < 100) $fatal(1, "%s: no read completed", name);
    if (writes_done == writes0 && pct_write > 0) $fatal(1, "%s: no write completed", name);
  endtask

  // one stream without backpressure: two R beats or one W beat per cycle
  task automatic run_stream(bit writes, int count);
    longint start;
    longint span;
    int done0;
    set_backpressure(100);
    lat_min = 20;
    lat_max = 20;
    pct_creq = 100;
    pct_switch = 0;
    pct_local = 0;
    pct_write = writes ? 100 : 0;
    done0 = writes ? writes_done : reads_done;
    first_rsp_cyc = -1;
    start = cyc;
    traffic_on = 1'b1;
    while ((writes ? writes_done : reads_done) - done0 < count) @(posedge clk);
    traffic_on = 1'b0;
    span = last_rsp_cyc - first_rsp_cyc + 1;
    wait_drained(writes ? "write stream" : "read stream");
    $display("%s stream: %0d in %0d response cycles, first response after %0d",
             writes ? "write" : "read", count, span, first_rsp_cyc - start);
    if (!writes && span > 2 * count + 4) $fatal(1, "read stream below one beat per cycle");
  endtask

  // more writes offered than the write-through list holds, with slow B
  task automatic run_write_cap(int count);
    int done0;
    set_backpressure(100);
    lat_min = 200;
    lat_max = 200;
    pct_creq = 100;
    pct_switch = 0;
    pct_local = 0;
    pct_write = 100;
    done0 = writes_done;
    sub_writes_peak = 0;
    traffic_on = 1'b1;
    while (writes_done - done0 < count) @(posedge clk);
    wait_drained("write cap");
    $display("write cap: %0d writes, at most %0d outstanding", count, sub_writes_peak);
    if (sub_writes_peak != SPW_WT_LIST) begin
      $fatal(1, "write cap: peak of %0d outstanding writes, expected %0d", sub_writes_peak,
             SPW_WT_LIST);
    end
  endtask

  task automatic pulse_reset(bit l2_side, int low_cycles);
    @(posedge clk);
    if (l2_side) l2_rst_n <= 1'b0;
    else rst_n <= 1'b0;
    wait_cycles(low_cycles);
    if (l2_side) l2_rst_n <= 1'b1;
    else rst_n <= 1'b1;
  endtask

  // reset in mid-traffic, then a request offered in the first cycle after it
  task automatic reset_under_traffic(bit l2_side, int at);
    int reads0;
    int writes0;
    traffic_on = 1'b1;
    wait_cycles(at);
    pulse_reset(l2_side, 4 + $urandom_range(4, 0));
    traffic_on = 1'b1;
    reads0 = reads_done;
    writes0 = writes_done;
    @(posedge clk);
    wait_cycles(400);
    wait_drained(l2_side ? "l2 reset" : "core reset");
    if (reads_done == reads0 || writes_done == writes0) begin
      $fatal(1, "no traffic completed after the %s reset", l2_side ? "l2" : "core");
    end
    $display("%s reset at cycle %0d of traffic: recovered, %0d reads and %0d writes after it",
             l2_side ? "l2" : "core", at, reads_done - reads0, writes_done - writes0);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    cyc = 0;
    rst_n = 1'b0;
    l2_rst_n = 1'b0;
    traffic_on = 1'b0;
    stale = 1'b0;
    reads_done = 0;
    writes_done = 0;
    locals_done = 0;
    read_errs_seen = 0;
    write_errs_seen = 0;
    first_rsp_cyc = -1;
    set_backpressure(70);
    pct_creq = 70;
    pct_local = 0;
    pct_write = 40;
    pct_switch = 20;
    lat_min = 1;
    lat_max = 40;
    err_rate = 0;
    nx_valid = 1'b0;
    core_forget(1'b0, 1'b0);
    wait_cycles(6);
    rst_n = 1'b1;
    l2_rst_n = 1'b1;
    wait_cycles(4);

    run_stream(1'b0, 64);
    run_stream(1'b1, 64);
    run_write_cap(96);

    set_backpressure(40);
    pct_creq = 80;
    pct_switch = 20;
    lat_min = 1;
    lat_max = 60;
    pct_write = 0;
    run_traffic("reads, backpressure", 3000);
    pct_write = 100;
    run_traffic("writes, backpressure", 3000);
    pct_write = 50;
    pct_local = 5;
    err_rate  = 9;
    run_traffic("mixed with errors", 6000);
    set_backpressure(85);
    lat_min = 0;
    lat_max = 8;
    run_traffic("mixed, light backpressure", 4000);
    if (read_errs_seen == 0 || write_errs_seen == 0) $fatal(1, "no error response was checked");

    set_backpressure(50);
    lat_min = 5;
    lat_max = 80;
    for (int n = 0; n < 6; n++) begin
      reset_under_traffic(1'b0, $urandom_range(300, 20));
      reset_under_traffic(1'b1, $urandom_range(300, 20));
    end

    $display("%0d reads, %0d writes, %0d refused, %0d read and %0d write errors", reads_done,
             writes_done, locals_done, read_errs_seen, write_errs_seen);
    $display("PASS");
    $finish;
  end

endmodule
