module tb_tag_mshr;

  // the shared includes also hold the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  `include "spw_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  longint max_cycles = 200000;
  initial void'($value$plusargs("max_cycles=%d", max_cycles));
  localparam int SEEDS[3] = '{3, 17, 99};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic mshr_cr_avail, park_cr_avail, pay_cr_avail;
  logic d_mshr_take, d_park_take, d_pay_take;
  logic t_mshr_give, t_park_give, t_pay_give;
  logic [7:0] t_set;
  logic [5:0] mshr_way_pend;
  logic [29:0] mshr_way_idx;
  logic [5:0] mshr_way_sent;
  logic [5:0] mshr_way_filled;
  logic mshr_set_parked;
  logic [4:0] mshr_alloc_idx;
  logic mshr_freeing;
  logic t_alloc_valid;
  logic [32:0] t_alloc_line;
  logic [2:0] t_alloc_way;
  logic [SPW_EPOCH_W-1:0] t_alloc_epoch;
  logic t_alloc_old;
  logic t_park_valid, t_park_on_set, t_park_primary, t_park_store, t_park_old;
  logic [4:0] t_park_mshr;
  logic [32:0] t_park_line;
  logic [SPW_EPOCH_W-1:0] t_park_epoch;
  logic [197:0] t_park_info;
  logic [1023:0] t_park_wdata;
  logic [127:0] t_park_wbe;
  logic [2:0] t_park_hold;
  logic t_done_valid, t_done_fill;
  logic [4:0] t_done_mshr;
  logic [31:0] mshr_more;
  logic [31:0] mshr_wb_flag;
  logic t_claim_keep;
  logic [4:0] t_claim_mshr;
  logic mshr_op_valid, mshr_op_replay, mshr_op_setpark, mshr_op_old, mshr_op_err, mshr_op_grant;
  logic [3:0] mshr_op_kind;
  logic [4:0] mshr_op_mshr;
  logic [32:0] mshr_op_line;
  logic [2:0] mshr_op_way, mshr_op_hold;
  logic [SPW_EPOCH_W-1:0] mshr_op_epoch;
  logic [197:0] mshr_op_info;
  logic [1023:0] mshr_op_wdata;
  logic [127:0] mshr_op_wbe;
  logic rd_valid, rd_ready;
  logic [32:0] rd_line;
  logic [4:0] rd_mshr;
  logic l2r_valid, l2r_ready, l2r_err;
  logic [4:0] l2r_mshr;
  logic [511:0] l2r_data;
  logic [7:0] wb_pend_valid;
  logic [271:0] wb_pend_block;
  logic [SPW_EPOCH_W-1:0] fence_e;
  logic epoch_adv, fence_read_hold;
  // no far atomics in this bench
  wire [SPW_EPOCHS-1:0] amo_unans_ep = '0;
  wire [SPW_EPOCHS-1:0] amo_old_unans = '0;
  logic [SPW_EPOCHS-1:0] mshr_unsent_ep, mshr_unans_ep, mshr_old_unsent, mshr_old_unans,
      mshr_old_store;
  logic mshr_unsent_old, mshr_unans_old, mshr_parked_store, mshr_idle, err_read;
  logic [39:0] err_read_addr;

  spw_mshr u_dut (.*);

  // expected ops
  typedef struct {
    logic [3:0] kind;
    logic [5:0] id;
    logic [SPW_EPOCH_W-1:0] epoch;
    logic err;
  } exp_t;

  exp_t exp_q[32][$];
  exp_t sp_q[$];
  int sp_action[$];
  logic [32:0] sp_alloc_line;
  int errors = 0;
  int cycle = 0;
  int ops_seen = 0;
  logic hold_grant = 1'b0;
  logic fills_only = 1'b0;
  int grant_pct = 70;
  int rd_pct = 80;
  logic [32:0] err_line = '1;
  int rd_log[$];
  int fill_grant_cycle[32];

  task automatic fail(string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  function automatic logic [511:0] line_data(logic [32:0] line, int half);
    logic [511:0] data;
    for (int w = 0; w < 16; w++) data[w*32+:32] = {line[23:0], 4'(half), 4'(w)};
    return data;
  endfunction

  function automatic logic [197:0] info_of(logic [5:0] id);
    logic [197:0] info = '0;
    info[SPW_INFO_ID_LSB+:6] = id;
    info[SPW_INFO_MASK_LSB+:32] = 32'h1 << id[4:0];
    return info;
  endfunction

  // l2 read model with random latency
  typedef struct {
    logic [4:0] mshr;
    logic [32:0] line;
    int due;
  } rd_t;
  rd_t rd_q[$];
  int beat = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog");
    if (rst_n && rd_valid && rd_ready) begin
      rd_q.push_back('{rd_mshr, rd_line, cycle + 8 + $urandom_range(0, 24)});
      rd_log.push_back(int'(rd_mshr));
    end
    if (rst_n && l2r_valid && l2r_ready) begin
      if (beat == 1) begin
        void'(rd_q.pop_front());
        beat = 0;
      end else beat = 1;
    end
  end

  final $display("cycles %0d", cycle);

  always @(negedge clk) begin
    rd_ready <= ($urandom_range(0, 99) < rd_pct);
    l2r_valid <= 1'b0;
    if (rd_q.size() > 0 && (beat == 1 || rd_q[0].due <= cycle)) begin
      l2r_valid <= 1'b1;
      l2r_mshr <= rd_q[0].mshr;
      l2r_data <= line_data(rd_q[0].line, beat);
      l2r_err <= rd_q[0].line == err_line;
    end
  end

  // op consumer acting as the tag pipeline
  logic [3:0] t_kind;
  logic t_fill_q, t_replay_q, t_setpark_q;
  logic [4:0] t_mshr_q;
  logic [32:0] t_line_q;
  logic [197:0] t_info_q;
  logic [2:0] t_hold_q;
  logic [SPW_EPOCH_W-1:0] t_epoch_q;
  logic t_old_q;
  logic [1023:0] t_wdata_q;
  logic [127:0] t_wbe_q;
  logic t_store_q;
  logic granted_q;

  always @(negedge clk) begin
    mshr_op_grant <= mshr_op_valid && !hold_grant && ($urandom_range(0, 99) < grant_pct)
        && (!fills_only || mshr_op_kind == SPW_PK_FILL);
  end

  always @(posedge clk) begin
    granted_q <= 1'b0;
    if (rst_n && mshr_op_valid && mshr_op_grant) begin
      exp_t e;
      ops_seen++;
      granted_q <= 1'b1;
      t_fill_q <= mshr_op_kind == SPW_PK_FILL;
      t_replay_q <= mshr_op_replay;
      t_setpark_q <= mshr_op_setpark;
      t_mshr_q <= mshr_op_mshr;
      t_line_q <= mshr_op_line;
      t_info_q <= mshr_op_info;
      t_hold_q <= mshr_op_hold;
      t_epoch_q <= mshr_op_epoch;
      t_old_q <= mshr_op_old;
      t_wdata_q <= mshr_op_wdata;
      t_wbe_q <= mshr_op_wbe;
      t_store_q <= mshr_op_kind == SPW_PK_STORE;
      if (mshr_op_setpark) begin
        if (sp_q.size() == 0) fail("unexpected set-park replay");
        else begin
          e = sp_q.pop_front();
          if (mshr_op_info[SPW_INFO_ID_LSB+:6] != e.id || mshr_op_kind != e.kind)
            fail($sformatf("set-park replay id %0d, expected %0d", mshr_op_info[SPW_INFO_ID_LSB+:6], e.id));
        end
      end else begin
        if (exp_q[mshr_op_mshr].size() == 0) fail($sformatf("unexpected op on mshr %0d", mshr_op_mshr));
        else begin
          e = exp_q[mshr_op_mshr].pop_front();
          if (mshr_op_kind != e.kind || mshr_op_info[SPW_INFO_ID_LSB+:6] != e.id
              || mshr_op_epoch != e.epoch || mshr_op_err != e.err)
            fail($sformatf("mshr %0d op kind %0d id %0d ep %0d err %0d, expected %0d %0d %0d %0d",
                           mshr_op_mshr, mshr_op_kind, mshr_op_info[SPW_INFO_ID_LSB+:6],
                           mshr_op_epoch, mshr_op_err, e.kind, e.id, e.epoch, e.err));
          if (mshr_op_kind == SPW_PK_FILL) begin
            fill_grant_cycle[mshr_op_mshr] = cycle;
            if (!mshr_op_err && mshr_op_wdata[511:0] != line_data(mshr_op_line, 0))
              fail("fill data lower half");
            if (!mshr_op_err && mshr_op_wdata[1023:512] != line_data(mshr_op_line, 1))
              fail("fill data upper half");
          end
          if (mshr_op_kind == SPW_PK_STORE && mshr_op_wdata[31:0] != {26'd0, e.id})
            fail("store payload");
        end
      end
    end
  end

  // t stage: done for fills and replays, bench-chosen action for set-park replays
  always @(negedge clk) begin
    t_done_valid <= 1'b0;
    t_done_fill <= 1'b0;
    if (!hold_grant) begin
      t_alloc_valid <= 1'b0;
      t_park_valid  <= 1'b0;
      t_park_give   <= 1'b0;
      t_pay_give    <= 1'b0;
      t_mshr_give   <= 1'b0;
    end
    if (granted_q && !t_setpark_q) begin
      t_done_valid <= 1'b1;
      t_done_fill <= t_fill_q;
      t_done_mshr <= t_mshr_q;
      if (mshr_more[t_mshr_q] != (exp_q[t_mshr_q].size() > 0))
        fail($sformatf("mshr_more[%0d] %0d", t_mshr_q, mshr_more[t_mshr_q]));
    end
    if (granted_q && t_setpark_q) begin
      automatic int action = sp_action.size() > 0 ? sp_action.pop_front() : 0;
      if (action == 1) begin
        t_park_valid <= 1'b1;
        t_park_on_set <= 1'b1;
        t_park_primary <= 1'b0;
        t_park_store <= t_store_q;
        t_park_line <= t_line_q;
        t_park_epoch <= t_epoch_q;
        t_park_old <= t_old_q;
        t_park_info <= t_info_q;
        t_park_wdata <= t_wdata_q;
        t_park_wbe <= t_wbe_q;
        t_park_hold <= t_hold_q;
        sp_q.push_front('{t_store_q ? SPW_PK_STORE : SPW_PK_LOAD, t_info_q[SPW_INFO_ID_LSB+:6], t_epoch_q, 1'b0});
      end else if (action == 2) begin
        t_alloc_valid <= 1'b1;
        t_alloc_line <= t_line_q;
        t_alloc_way <= 3'd0;
        t_alloc_epoch <= t_epoch_q;
        t_alloc_old <= t_old_q;
        t_park_valid <= 1'b1;
        t_park_on_set <= 1'b0;
        t_park_primary <= 1'b1;
        t_park_mshr <= mshr_alloc_idx;
        t_park_store <= 1'b0;
        t_park_line <= t_line_q;
        t_park_epoch <= t_epoch_q;
        t_park_old <= t_old_q;
        t_park_info <= t_info_q;
        t_park_hold <= 3'd0;
        exp_q[mshr_alloc_idx].push_back('{SPW_PK_FILL, t_info_q[SPW_INFO_ID_LSB+:6], t_epoch_q, 1'b0});
        sp_alloc_line <= t_line_q;
      end
    end
  end

  // an mshr is about to free while its staged fill or its fill in T is the
  // last op it owes
  logic [31:0] staged_q;
  logic [31:0] fill_t_q;
  logic second_beat_q;
  int freeing_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      staged_q <= '0;
      fill_t_q <= '0;
      second_beat_q <= 1'b0;
    end else begin
      if (l2r_valid && l2r_ready) begin
        second_beat_q <= !second_beat_q;
        if (second_beat_q) staged_q[l2r_mshr] <= 1'b1;
      end
      if (mshr_op_valid && mshr_op_grant && mshr_op_kind == SPW_PK_FILL) begin
        staged_q[mshr_op_mshr] <= 1'b0;
        fill_t_q[mshr_op_mshr] <= 1'b1;
      end
      if (t_done_valid && t_done_fill) fill_t_q[t_done_mshr] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      automatic logic want = 1'b0;
      for (int i = 0; i < 32; i++) begin
        if ((staged_q[i] && exp_q[i].size() == 1) || (fill_t_q[i] && exp_q[i].size() == 0))
          want = 1'b1;
      end
      if (mshr_freeing != want) fail($sformatf("mshr_freeing %0d, expected %0d", mshr_freeing, want));
      if (want) freeing_cycles++;
    end
  end

  // scenario helpers, each drives one T cycle with no op in T
  task automatic t_slot();
    hold_grant = 1'b1;
    @(negedge clk);
    @(negedge clk);
  endtask

  task automatic t_end();
    @(negedge clk);
    t_alloc_valid <= 1'b0;
    t_park_valid <= 1'b0;
    hold_grant = 1'b0;
  endtask

  task automatic take(logic mshr, logic park, logic pay);
    @(negedge clk);
    d_mshr_take <= mshr;
    d_park_take <= park;
    d_pay_take <= pay;
    @(negedge clk);
    d_mshr_take <= 1'b0;
    d_park_take <= 1'b0;
    d_pay_take <= 1'b0;
  endtask

  task automatic miss(input logic [32:0] line, input logic [2:0] way,
                      input logic [SPW_EPOCH_W-1:0] epoch, input logic [5:0] id,
                      output logic [4:0] idx);
    take(1'b1, 1'b1, 1'b0);
    t_slot();
    idx = mshr_alloc_idx;
    t_alloc_valid <= 1'b1;
    t_alloc_line <= line;
    t_alloc_way <= way;
    t_alloc_epoch <= epoch;
    t_alloc_old <= 1'b0;
    t_park_valid <= 1'b1;
    t_park_on_set <= 1'b0;
    t_park_primary <= 1'b1;
    t_park_mshr <= idx;
    t_park_store <= 1'b0;
    t_park_line <= line;
    t_park_epoch <= epoch;
    t_park_old <= 1'b0;
    t_park_info <= info_of(id);
    t_park_hold <= 3'd0;
    exp_q[idx].push_back('{SPW_PK_FILL, id, epoch, line == err_line});
    t_end();
  endtask

  task automatic park(input logic [4:0] idx, input logic store, input logic [SPW_EPOCH_W-1:0] epoch,
                      input logic [5:0] id, input logic err);
    take(1'b0, 1'b1, store);
    t_slot();
    t_park_valid <= 1'b1;
    t_park_on_set <= 1'b0;
    t_park_primary <= 1'b0;
    t_park_mshr <= idx;
    t_park_store <= store;
    t_park_line <= u_dut.m_line[idx];
    t_park_epoch <= epoch;
    t_park_old <= 1'b0;
    t_park_info <= info_of(id);
    t_park_wdata <= {992'd0, 26'd0, id};
    t_park_wbe <= {124'd0, 4'hf};
    t_park_hold <= {2'b00, store};
    exp_q[idx].push_back('{store ? SPW_PK_STORE : SPW_PK_LOAD, id, epoch, err && !store});
    t_end();
  endtask

  task automatic park_set(input logic [32:0] line, input logic store,
                          input logic [SPW_EPOCH_W-1:0] epoch, input logic [5:0] id);
    take(!store, 1'b1, store);
    t_slot();
    t_set <= line[7:0];
    t_park_valid <= 1'b1;
    t_park_on_set <= 1'b1;
    t_park_primary <= 1'b0;
    t_park_store <= store;
    t_park_line <= line;
    t_park_epoch <= epoch;
    t_park_old <= 1'b0;
    t_park_info <= info_of(id);
    t_park_wdata <= {992'd0, 26'd0, id};
    t_park_wbe <= {124'd0, 4'hf};
    t_park_hold <= {1'b1, !store, store};
    sp_q.push_back('{store ? SPW_PK_STORE : SPW_PK_LOAD, id, epoch, 1'b0});
    t_end();
  endtask

  task automatic drain(int limit = 3000);
    int n = 0;
    while (!mshr_idle || rd_q.size() > 0) begin
      @(negedge clk);
      n++;
      if (n > limit) begin
        fail("drain timeout");
        return;
      end
    end
    for (int m = 0; m < 32; m++) if (exp_q[m].size() != 0) fail($sformatf("mshr %0d ops missing", m));
    if (sp_q.size() != 0) fail("set-park replays missing");
  endtask

  task automatic reset();
    rst_n <= 1'b0;
    d_mshr_take <= 0;
    d_park_take <= 0;
    d_pay_take <= 0;
    t_mshr_give <= 0;
    t_park_give <= 0;
    t_pay_give <= 0;
    t_alloc_valid <= 0;
    t_park_valid <= 0;
    t_claim_keep <= 0;
    t_claim_mshr <= 0;
    t_set <= 0;
    wb_pend_valid <= 0;
    wb_pend_block <= 0;
    fence_e <= 0;
    epoch_adv <= 0;
    fence_read_hold <= 0;
    rd_q.delete();
    beat = 0;
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
  endtask

  // scenarios
  task automatic secondary_misses();
    logic [4:0] m;
    miss(33'h1_0000_0105, 3'd1, 3'd0, 6'd1, m);
    park(m, 1'b0, 3'd0, 6'd2, 1'b0);
    park(m, 1'b1, 3'd0, 6'd3, 1'b0);
    park(m, 1'b0, 3'd0, 6'd4, 1'b0);
    t_set = 8'h05;
    #1;
    if (!mshr_way_pend[1] || mshr_way_idx[5+:5] != m) fail("way pend lookup");
    drain();
  endtask

  task automatic epoch_change();
    logic [4:0] m;
    rd_pct = 0;
    miss(33'h0_0000_0207, 3'd0, 3'd1, 6'd10, m);
    park(m, 1'b0, 3'd1, 6'd11, 1'b0);
    fence_e <= 3'd2;
    park(m, 1'b1, 3'd2, 6'd12, 1'b0);
    park(m, 1'b0, 3'd2, 6'd13, 1'b0);
    park(m, 1'b0, 3'd2, 6'd14, 1'b0);
    // the group of epoch 2 is answered by its own fill
    exp_q[m].delete();
    exp_q[m].push_back('{SPW_PK_FILL, 6'd10, 3'd1, 1'b0});
    exp_q[m].push_back('{SPW_PK_LOAD, 6'd11, 3'd1, 1'b0});
    exp_q[m].push_back('{SPW_PK_STORE, 6'd12, 3'd2, 1'b0});
    exp_q[m].push_back('{SPW_PK_FILL, 6'd13, 3'd2, 1'b0});
    exp_q[m].push_back('{SPW_PK_LOAD, 6'd14, 3'd2, 1'b0});
    if (!mshr_unsent_ep[1] || !mshr_unsent_ep[2]) fail("unsent epochs");
    rd_pct = 80;
    drain();
    if (rd_log.size() < 2) fail("no second read");
  endtask

  task automatic read_order();
    logic [4:0] a;
    logic [4:0] b;
    rd_pct = 0;
    fence_e <= 3'd3;
    miss(33'h0_0000_0310, 3'd0, 3'd3, 6'd20, a);
    fence_e <= 3'd4;
    miss(33'h0_0000_0311, 3'd0, 3'd4, 6'd21, b);
    rd_log.delete();
    rd_pct = 100;
    repeat (3) @(negedge clk);
    if (rd_log.size() != 1 || rd_log[0] != int'(a)) fail("rule 3: newer read sent before older answered");
    drain();
    if (rd_log.size() != 2) fail("rule 3: reads");
  endtask

  task automatic write_order();
    logic [4:0] a;
    rd_pct = 100;
    wb_pend_valid <= 8'h04;
    wb_pend_block <= 272'(34'h0_0000_0825) << 68;
    miss(33'h0_0000_0412, 3'd2, 3'd4, 6'd30, a);
    rd_log.delete();
    repeat (20) @(negedge clk);
    if (rd_log.size() != 0) fail("rule 2: read sent under a pending write");
    wb_pend_valid <= 8'h00;
    drain();
  endtask

  task automatic read_error();
    logic [4:0] a;
    err_line = 33'h0_0000_0513;
    miss(33'h0_0000_0513, 3'd3, 3'd4, 6'd40, a);
    park(a, 1'b0, 3'd4, 6'd41, 1'b1);
    park(a, 1'b1, 3'd4, 6'd42, 1'b1);
    fork
      begin
        @(posedge err_read);
        if (err_read_addr != {33'h0_0000_0513, 7'd0}) fail("err_read_addr");
      end
      drain();
    join
    err_line = '1;
  endtask

  // loads parked after a failed fill passed T are served by a new read
  task automatic park_after_error(logic second_fails);
    logic [4:0] a;
    int reads;
    err_line = 33'h0_0000_0b14;
    fills_only = 1'b1;
    miss(33'h0_0000_0b14, 3'd1, 3'd4, 6'd1, a);
    park(a, 1'b0, 3'd4, 6'd2, 1'b1);
    while (u_dut.m_state[a] != 3'd5) @(negedge clk);
    if (!second_fails) err_line = '1;
    rd_log.delete();
    park(a, 1'b0, 3'd4, 6'd3, 1'b0);
    park(a, 1'b1, 3'd4, 6'd4, 1'b0);
    park(a, 1'b0, 3'd4, 6'd5, 1'b0);
    if (!mshr_unsent_ep[4]) fail("late group counted as sent");
    exp_q[a].delete();
    exp_q[a].push_back('{SPW_PK_LOAD, 6'd2, 3'd4, 1'b1});
    exp_q[a].push_back('{SPW_PK_FILL, 6'd3, 3'd4, second_fails});
    exp_q[a].push_back('{SPW_PK_STORE, 6'd4, 3'd4, 1'b0});
    exp_q[a].push_back('{SPW_PK_LOAD, 6'd5, 3'd4, second_fails});
    fills_only = 1'b0;
    drain();
    reads = 0;
    foreach (rd_log[r]) if (rd_log[r] == int'(a)) reads++;
    if (reads != 1) fail($sformatf("%0d reads after the failed fill, expected 1", reads));
    err_line = '1;
  endtask

  task automatic set_parking();
    logic [4:0] a;
    miss(33'h0_0000_0620, 3'd0, 3'd4, 6'd50, a);
    park_set(33'h0_0000_0720, 1'b0, 3'd4, 6'd51);
    park_set(33'h0_0000_0820, 1'b1, 3'd4, 6'd52);
    t_set = 8'h20;
    #1;
    if (!mshr_set_parked) fail("set-parked lookup");
    // first replay finds the set full again, the second allocates
    sp_action.push_back(1);
    sp_action.push_back(2);
    sp_action.push_back(0);
    repeat (400) @(negedge clk);
    miss(33'h0_0000_0920, 3'd1, 3'd4, 6'd53, a);
    drain();
  endtask

  task automatic old_mark();
    logic [4:0] a;
    rd_pct = 0;
    miss(33'h0_0000_0a30, 3'd0, 3'd5, 6'd60, a);
    @(negedge clk);
    fence_e <= 3'd5;
    epoch_adv <= 1'b1;
    @(negedge clk);
    epoch_adv <= 1'b0;
    @(negedge clk);
    if (!u_dut.m_old[a] || !mshr_unans_old) fail("old mark");
    rd_pct = 80;
    drain();
  endtask

  // what a claim of the pending frame may do, and the written-back flag
  task automatic claim_state();
    logic [4:0] a;
    logic [4:0] b;
    rd_pct = 0;
    fills_only = 1'b1;
    miss(33'h0_0000_0c28, 3'd2, 3'd4, 6'd1, a);
    park(a, 1'b0, 3'd4, 6'd2, 1'b0);
    t_set = 8'h28;
    #1;
    if (!mshr_way_pend[2] || mshr_way_sent[2] || mshr_way_filled[2])
      fail("claim state before the read");
    hold_grant = 1'b1;
    rd_pct = 100;
    while (u_dut.m_state[a] < 3'd2) @(negedge clk);
    @(negedge clk);
    if (!mshr_way_sent[2] || mshr_way_filled[2]) fail("claim state with the read out");
    t_claim_keep <= 1'b1;
    t_claim_mshr <= a;
    @(negedge clk);
    t_claim_keep <= 1'b0;
    @(negedge clk);
    if (!mshr_wb_flag[a]) fail("written-back flag not set");
    hold_grant = 1'b0;
    while (u_dut.m_state[a] != 3'd5) @(negedge clk);
    @(negedge clk);
    if (mshr_wb_flag[a]) fail("written-back flag kept after the fill");
    if (mshr_way_sent[2] || !mshr_way_filled[2]) fail("claim state after the fill");
    fills_only = 1'b0;
    drain();

    // a group that waits for a read of its own keeps the claim out
    rd_pct = 0;
    fills_only = 1'b1;
    miss(33'h0_0000_0d29, 3'd3, 3'd1, 6'd10, b);
    park(b, 1'b0, 3'd2, 6'd11, 1'b0);
    exp_q[b].delete();
    exp_q[b].push_back('{SPW_PK_FILL, 6'd10, 3'd1, 1'b0});
    exp_q[b].push_back('{SPW_PK_FILL, 6'd11, 3'd2, 1'b0});
    t_set = 8'h29;
    rd_pct = 100;
    while (u_dut.m_state[b] < 3'd2) @(negedge clk);
    repeat (2) @(negedge clk);
    #1;
    if (mshr_way_sent[3] || mshr_way_filled[3]) fail("claim allowed with an unsent group");
    while (u_dut.m_epoch[b] != 3'd2 || u_dut.m_state[b] < 3'd2) begin
      @(negedge clk);
      #1;
      if (mshr_way_sent[3] || mshr_way_filled[3]) fail("claim allowed before the second read");
    end
    repeat (2) @(negedge clk);
    if (u_dut.m_state[b] < 3'd5 && !mshr_way_sent[3]) fail("claim refused after the second read");
    fills_only = 1'b0;
    drain();
  endtask

  task automatic random_traffic(int seed);
    logic [4:0] m;
    int live[$];
    void'($urandom(seed));
    for (int n = 0; n < 400; n++) begin
      while (!mshr_cr_avail || !park_cr_avail || !pay_cr_avail) @(negedge clk);
      live.delete();
      for (int i = 0; i < 32; i++)
        if (u_dut.m_valid[i] && u_dut.m_state[i] < 2 && exp_q[i].size() > 0) live.push_back(i);
      if (live.size() == 0 || $urandom_range(0, 2) == 0) begin
        miss({1'b0, 16'($urandom), 8'(n)}, 3'($urandom_range(0, 5)), fence_e, 6'(n), m);
      end else begin
        m = 5'(live[$urandom_range(0, live.size() - 1)]);
        park(m, 1'($urandom_range(0, 3) == 0), u_dut.m_epoch[m], 6'(n), 1'b0);
      end
    end
    drain(20000);
  endtask

  initial begin
    reset();
    secondary_misses();
    epoch_change();
    read_order();
    write_order();
    read_error();
    park_after_error(1'b0);
    park_after_error(1'b1);
    set_parking();
    old_mark();
    claim_state();
    foreach (SEEDS[s]) begin
      reset();
      grant_pct = 30 + 20 * s;
      random_traffic(SEEDS[s]);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (freeing_cycles < 100) fail("too few cycles with an mshr about to free");
    $display("ops checked: %0d in %0d cycles, %0d with an mshr about to free", ops_seen, cycle,
             freeing_cycles);
    $display("PASS");
    $finish;
  end

endmodule
