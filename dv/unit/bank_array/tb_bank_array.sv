module tb_bank_array;

  // the reference model is updated in place inside the clocked process
  /* verilator lint_off BLKSEQ */

  // the shared includes also hold the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  `include "spw_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter int WQ_DEPTH = SPW_WQ_DEPTH;

  localparam int CYCLES = 60000;
  localparam int RESET_AT = 30000;
  localparam int PHASE_LEN = 600;
  localparam int WATCHDOG = CYCLES + 2000;
  localparam int MIN_EVENTS = 50;
  localparam int QUIET = 20;

  logic clk;
  // the bench samples the reset that the design sees as asynchronous
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  int cycle;
  int seed;

  // bank array ports
  logic [SPW_BANKS-1:0] t_bk_rd;
  logic [SPW_BANKS*SPW_ROW_W-1:0] t_bk_row;
  logic [SPW_BANKS-1:0] t_bk_wr;
  logic [SPW_BANKS*SPW_BANK_W-1:0] t_bk_wdata;
  logic [SPW_BANKS*SPW_BANK_BYTES-1:0] t_bk_wbe;
  logic [SPW_BANKS*SPW_BANK_W-1:0] b_bk_rdata;
  logic [SPW_BANKS-1:0] bk_wq_avail;
  logic [SPW_BANKS-1:0] d_wq_take;
  logic [SPW_BANKS-1:0] t_wq_give;
  logic [SPW_BANKS-1:0] bk_hold;
  logic bk_wq_empty;
  logic [SPW_BANKS-1:0] a_bk_wr;
  logic [SPW_ROW_W-1:0] a_bk_row;
  logic [SPW_BANK_W-1:0] a_bk_wdata;
  logic [SPW_BANK_BYTES-1:0] a_bk_wbe;

  // crossbar ports
  logic b_xb_valid;
  logic [SPW_ID_W-1:0] b_xb_id;
  logic [SPW_LANES-1:0] b_xb_lanes;
  logic [SPW_LANES-1:0] b_xb_err;
  logic [SPW_SELS_W-1:0] b_xb_sel;
  logic [SPW_BANKS*SPW_BANK_W-1:0] b_xb_word;
  logic b_xb_fence;
  logic b_xb_fence_err;
  logic rsp_valid;
  logic [SPW_ID_W-1:0] rsp_id;
  logic [SPW_LANES-1:0] rsp_lane_mask;
  logic [SPW_LANES-1:0] rsp_lane_err;
  logic [SPW_LANES*SPW_WORD_W-1:0] rsp_data;
  logic rsp_fence;
  logic rsp_fence_err;

  spw_bank_array #(
      .WQ_DEPTH(WQ_DEPTH)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .t_bk_rd    (t_bk_rd),
      .t_bk_row   (t_bk_row),
      .t_bk_wr    (t_bk_wr),
      .t_bk_wdata (t_bk_wdata),
      .t_bk_wbe   (t_bk_wbe),
      .a_bk_wr    (a_bk_wr),
      .a_bk_row   (a_bk_row),
      .a_bk_wdata (a_bk_wdata),
      .a_bk_wbe   (a_bk_wbe),
      .b_bk_rdata (b_bk_rdata),
      .bk_wq_avail(bk_wq_avail),
      .d_wq_take  (d_wq_take),
      .t_wq_give  (t_wq_give),
      .bk_hold    (bk_hold),
      .bk_wq_empty(bk_wq_empty)
  );

  spw_xbar xbar (
      .clk           (clk),
      .rst_n         (rst_n),
      .b_xb_valid    (b_xb_valid),
      .b_xb_id       (b_xb_id),
      .b_xb_lanes    (b_xb_lanes),
      .b_xb_err      (b_xb_err),
      .b_xb_sel      (b_xb_sel),
      .b_xb_word     (b_xb_word),
      .b_xb_fence    (b_xb_fence),
      .b_xb_fence_err(b_xb_fence_err),
      .rsp_valid     (rsp_valid),
      .rsp_id        (rsp_id),
      .rsp_lane_mask (rsp_lane_mask),
      .rsp_lane_err  (rsp_lane_err),
      .rsp_data      (rsp_data),
      .rsp_fence     (rsp_fence),
      .rsp_fence_err (rsp_fence_err)
  );

  // 1r1w wrapper, in the shapes of the tag state and the park pool
  int sram_checks_tag;
  int sram_checks_park;
  int sram_checks_park_reduced;
  int sram_checks_narrow;

  sram_1r1w_check #(
      .DEPTH (SPW_SETS),
      .WIDTH (192),
      .ADDR_W(SPW_SET_W)
  ) u_tag_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .checks(sram_checks_tag)
  );

  sram_1r1w_check #(
      .DEPTH (SPW_PARK),
      .WIDTH (SPW_INFO_W),
      .ADDR_W(SPW_PARK_W)
  ) u_park_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .checks(sram_checks_park)
  );

  // reduced park pool of the spw_mshr layout and one whole 32x46 tile
  sram_1r1w_check #(
      .DEPTH (16),
      .WIDTH (223),
      .ADDR_W(4)
  ) u_park_reduced_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .checks(sram_checks_park_reduced)
  );

  sram_1r1w_check #(
      .DEPTH (32),
      .WIDTH (46),
      .ADDR_W(5)
  ) u_narrow_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .checks(sram_checks_narrow)
  );

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #1 clk = ~clk;
  end

  // reset, once at the start and once under traffic
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (cycle == RESET_AT);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  longint max_cycles = WATCHDOG;

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    #(2 * max_cycles);
    $fatal(1, "watchdog: %0d cycles", cycle);
  end

  final $display("cycles %0d", cycle);

  // reference array, per byte with a known flag
  logic [SPW_BANK_W-1:0] model_data[SPW_BANKS][SPW_BANK_ROWS];
  logic [SPW_BANK_BYTES-1:0] model_known[SPW_BANKS][SPW_BANK_ROWS];

  // op in D
  logic [SPW_BANKS-1:0] d_want_rd;
  logic [SPW_BANKS-1:0] d_want_take;
  logic [SPW_BANKS-1:0] d_push;
  logic [SPW_BANKS*SPW_ROW_W-1:0] d_row;
  logic [SPW_BANKS*SPW_BANK_W-1:0] d_wdata;
  logic [SPW_BANKS*SPW_BANK_BYTES-1:0] d_wbe;
  logic [SPW_BANKS-1:0] d_rd;

  assign d_wq_take = d_want_take & bk_wq_avail;

  // op in T
  logic [SPW_BANKS-1:0] t_rd_q;

  // a full queue holds back a read only behind a read of the same bank
  assign d_rd = d_want_rd & ~(bk_hold & t_rd_q);
  logic [SPW_BANKS-1:0] t_take_q;
  logic [SPW_BANKS-1:0] t_push_q;
  logic [SPW_BANKS-1:0] t_alu_q;
  logic [SPW_BANKS-1:0] t_alu_pick;

  // One reservation per cycle may be kept for a late alu push, which lands
  // ALU_DELAY edges after T as the atomic result does.
  localparam int ALU_DELAY = 4;
  logic alu_valid[ALU_DELAY];
  logic [SPW_BANK_SEL_W-1:0] alu_bank[ALU_DELAY];
  logic [SPW_ROW_W-1:0] alu_row[ALU_DELAY];
  logic [SPW_WORD_SEL_W-1:0] alu_word[ALU_DELAY];
  logic [SPW_WORD_W-1:0] alu_data[ALU_DELAY];
  int cover_alu;
  int cover_alu_with_t;

  logic [SPW_BANKS-1:0] t_alu_cand;

  assign t_alu_cand = t_take_q & t_alu_q;
  assign t_alu_pick = t_alu_cand & ~(t_alu_cand - 1'b1);
  assign t_bk_rd   = t_rd_q;
  assign t_bk_wr   = t_take_q & t_push_q & ~t_alu_pick;
  assign t_wq_give = t_take_q & ~t_push_q & ~t_alu_pick;
  assign a_bk_wr = alu_valid[ALU_DELAY-1] ? (SPW_BANKS'(1) << alu_bank[ALU_DELAY-1]) : '0;
  assign a_bk_row = alu_row[ALU_DELAY-1];
  assign a_bk_wdata = {(SPW_BANK_W / SPW_WORD_W) {alu_data[ALU_DELAY-1]}};
  assign a_bk_wbe = SPW_BANK_BYTES'(4'hf) << (4 * alu_word[ALU_DELAY-1]);

  // expected read data in B
  logic [SPW_BANKS-1:0] b_exp_rd;
  logic [SPW_BANK_W-1:0] b_exp_data[SPW_BANKS];
  logic [SPW_BANK_BYTES-1:0] b_exp_known[SPW_BANKS];

  // crossbar beat in B and its expected response in R
  logic xb_use_bank;
  logic [SPW_BANKS*SPW_BANK_W-1:0] xb_random_word;
  logic r_exp_valid;
  logic [SPW_ID_W-1:0] r_exp_id;
  logic [SPW_LANES-1:0] r_exp_mask;
  logic [SPW_LANES-1:0] r_exp_err;
  logic [SPW_LANES*SPW_WORD_W-1:0] r_exp_data;
  logic r_exp_fence;
  logic r_exp_fence_err;

  assign b_xb_word = xb_use_bank ? b_bk_rdata : xb_random_word;

  // coverage of the forwarding cases
  int reads_checked;
  int bytes_checked;
  int cover_same_op;
  int cover_forward;
  int cover_newest;
  int cover_drain_forward;
  int cover_read_full;
  int cover_hold;
  int cover_read_held;
  int beats_checked;

  logic [SPW_BANKS-1:0] forward_any;
  logic [SPW_BANKS-1:0] multi_hit;
  logic [SPW_BANKS-1:0] head_hit;
  logic [SPW_BANKS-1:0] drain;

  for (genvar bank = 0; bank < SPW_BANKS; bank++) begin : g_probe
    assign forward_any[bank] = |dut.g_bank[bank].u_bank.forward;
    assign multi_hit[bank] = $countones(dut.g_bank[bank].u_bank.hit) > 1;
    assign head_hit[bank] = dut.g_bank[bank].u_bank.hit[dut.g_bank[bank].u_bank.head];
    assign drain[bank] = dut.g_bank[bank].u_bank.wq_drain;
  end

  function automatic logic [SPW_ROW_W-1:0] pick_row();
    int unsigned draw;
    draw = $urandom_range(99);
    if (draw < 40) return 10'd0;
    if (draw < 65) return 10'd1;
    if (draw < 80) return 10'd1023;
    if (draw < 90) return 10'd512;
    return SPW_ROW_W'($urandom_range(SPW_BANK_ROWS - 1));
  endfunction

  function automatic logic [SPW_BANK_BYTES-1:0] pick_be();
    int unsigned draw;
    draw = $urandom_range(99);
    if (draw < 25) return '1;
    if (draw < 30) return '0;
    return SPW_BANK_BYTES'($urandom());
  endfunction

  task automatic draw_d(input int phase);
    int rd_pct;
    int take_pct;
    case (phase)
      0: begin
        rd_pct   = 50;
        take_pct = 50;
      end
      1: begin
        rd_pct   = 92;
        take_pct = 80;
      end
      2: begin
        rd_pct   = 10;
        take_pct = 90;
      end
      default: begin
        rd_pct   = 30;
        take_pct = 15;
      end
    endcase
    if (cycle >= CYCLES - QUIET) begin
      rd_pct   = 0;
      take_pct = 0;
    end
    for (int bank = 0; bank < SPW_BANKS; bank++) begin
      d_want_rd[bank] <= $urandom_range(99) < rd_pct;
      d_want_take[bank] <= $urandom_range(99) < take_pct;
      d_push[bank] <= $urandom_range(99) < 85;
      d_row[bank*SPW_ROW_W+:SPW_ROW_W] <= pick_row();
      d_wbe[bank*SPW_BANK_BYTES+:SPW_BANK_BYTES] <= pick_be();
      for (int word = 0; word < SPW_BANK_W / 32; word++) begin
        d_wdata[bank*SPW_BANK_W+word*32+:32] <= $urandom();
      end
    end
  endtask

  task automatic draw_xbar();
    logic [SPW_LANES-1:0] lanes;
    b_xb_valid <= $urandom_range(99) < 70;
    b_xb_id <= SPW_ID_W'($urandom());
    b_xb_fence <= 1'b0;
    b_xb_fence_err <= 1'b0;
    lanes = $urandom();
    if ($urandom_range(99) < 10) begin
      lanes = '0;
      b_xb_fence <= 1'b1;
      b_xb_fence_err <= 1'($urandom());
    end
    b_xb_lanes <= lanes;
    b_xb_err   <= lanes & $urandom() & $urandom();
    for (int lane = 0; lane < SPW_LANES; lane++) begin
      b_xb_sel[lane*SPW_SEL_W+:SPW_SEL_W] <= SPW_SEL_W'($urandom());
    end
    xb_use_bank <= 1'($urandom());
    for (int word = 0; word < SPW_BANKS * SPW_BANK_W / 32; word++) begin
      xb_random_word[word*32+:32] <= $urandom();
    end
  endtask

  task automatic fail(input string what);
    $display("FAIL cycle %0d seed %0d: %s", cycle, seed, what);
    $fatal(1, "tb_bank_array failed");
  endtask

  // check B and R, then advance the model one edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      d_want_rd <= '0;
      d_want_take <= '0;
      t_rd_q <= '0;
      t_take_q <= '0;
      t_push_q <= '0;
      t_alu_q <= '0;
      for (int stage = 0; stage < ALU_DELAY; stage++) alu_valid[stage] <= 1'b0;
      b_exp_rd <= '0;
      b_xb_valid <= 1'b0;
      b_xb_fence <= 1'b0;
      b_xb_lanes <= '0;
      b_xb_err <= '0;
      r_exp_valid <= 1'b0;
      for (int bank = 0; bank < SPW_BANKS; bank++) begin
        for (int row = 0; row < SPW_BANK_ROWS; row++) model_known[bank][row] = '0;
      end
    end else begin

      // bank read data in B
      for (int bank = 0; bank < SPW_BANKS; bank++) begin
        if (b_exp_rd[bank]) begin
          reads_checked++;
          if (forward_any[bank]) cover_forward++;
          if (multi_hit[bank]) cover_newest++;
          if (head_hit[bank] && drain[bank]) cover_drain_forward++;
          if (bk_hold[bank]) cover_read_full++;
          for (int byte_index = 0; byte_index < SPW_BANK_BYTES; byte_index++) begin
            if (b_exp_known[bank][byte_index]) begin
              bytes_checked++;
              if (b_bk_rdata[bank*SPW_BANK_W+byte_index*8+:8]
                  != b_exp_data[bank][byte_index*8+:8]) begin
                fail($sformatf(
                     "bank %0d byte %0d read %02x expected %02x",
                     bank,
                     byte_index,
                     b_bk_rdata[bank*SPW_BANK_W+byte_index*8+:8],
                     b_exp_data[bank][byte_index*8+:8]
                     ));
              end
            end
          end
        end
        if (bk_hold[bank]) cover_hold++;
        if (bk_hold[bank] && d_rd[bank]) cover_read_held++;
      end

      // response beat in R
      if (rsp_valid != r_exp_valid) fail("rsp_valid");
      if (r_exp_valid) begin
        beats_checked++;
        if (rsp_id != r_exp_id) fail("rsp_id");
        if (rsp_lane_mask != r_exp_mask) fail("rsp_lane_mask");
        if (rsp_lane_err != r_exp_err) fail("rsp_lane_err");
        if (rsp_fence != r_exp_fence) fail("rsp_fence");
        if (rsp_fence_err != r_exp_fence_err) fail("rsp_fence_err");
        for (int lane = 0; lane < SPW_LANES; lane++) begin
          if (r_exp_mask[lane]
              && rsp_data[lane*SPW_WORD_W+:SPW_WORD_W]
                 != r_exp_data[lane*SPW_WORD_W+:SPW_WORD_W]) begin
            fail($sformatf(
                 "lane %0d data %08x expected %08x",
                 lane,
                 rsp_data[lane*SPW_WORD_W+:SPW_WORD_W],
                 r_exp_data[lane*SPW_WORD_W+:SPW_WORD_W]
                 ));
          end
        end
      end

      // the alu push enters ahead of the push from T
      if (a_bk_wr != '0) begin
        cover_alu++;
        if ((t_bk_wr & a_bk_wr) != '0) cover_alu_with_t++;
        for (int byte_index = 0; byte_index < SPW_BANK_BYTES; byte_index++) begin
          if (a_bk_wbe[byte_index]) begin
            model_data[alu_bank[ALU_DELAY-1]][a_bk_row][byte_index*8+:8] =
                a_bk_wdata[byte_index*8+:8];
            model_known[alu_bank[ALU_DELAY-1]][a_bk_row][byte_index] = 1'b1;
          end
        end
      end
      for (int stage = ALU_DELAY - 1; stage > 0; stage--) begin
        alu_valid[stage] <= alu_valid[stage-1];
        alu_bank[stage] <= alu_bank[stage-1];
        alu_row[stage] <= alu_row[stage-1];
        alu_word[stage] <= alu_word[stage-1];
        alu_data[stage] <= alu_data[stage-1];
      end
      alu_valid[0] <= t_alu_pick != '0;
      for (int bank = 0; bank < SPW_BANKS; bank++) begin
        if (t_alu_pick[bank]) begin
          alu_bank[0] <= SPW_BANK_SEL_W'(bank);
          alu_row[0]  <= t_bk_row[bank*SPW_ROW_W+:SPW_ROW_W];
        end
      end
      alu_word[0] <= SPW_WORD_SEL_W'($urandom());
      alu_data[0] <= $urandom();

      // T to B: expected data before this op's own push
      for (int bank = 0; bank < SPW_BANKS; bank++) begin
        logic [SPW_ROW_W-1:0] row;
        row = t_bk_row[bank*SPW_ROW_W+:SPW_ROW_W];
        b_exp_rd[bank] <= t_bk_rd[bank];
        b_exp_data[bank] <= model_data[bank][row];
        b_exp_known[bank] <= model_known[bank][row];
        if (t_bk_rd[bank] && t_bk_wr[bank]) cover_same_op++;
        if (t_bk_wr[bank]) begin
          for (int byte_index = 0; byte_index < SPW_BANK_BYTES; byte_index++) begin
            if (t_bk_wbe[bank*SPW_BANK_BYTES+byte_index]) begin
              model_data[bank][row][byte_index*8+:8] = t_bk_wdata[bank*SPW_BANK_W+byte_index*8+:8];
              model_known[bank][row][byte_index] = 1'b1;
            end
          end
        end
      end

      // B to R: expected beat
      r_exp_valid <= b_xb_valid;
      r_exp_id <= b_xb_id;
      r_exp_mask <= b_xb_lanes;
      r_exp_err <= b_xb_err;
      r_exp_fence <= b_xb_fence;
      r_exp_fence_err <= b_xb_fence_err;
      for (int lane = 0; lane < SPW_LANES; lane++) begin
        int bank;
        int word;
        bank = int'(b_xb_sel[lane*SPW_SEL_W+SPW_WORD_SEL_W+:SPW_BANK_SEL_W]);
        word = int'(b_xb_sel[lane*SPW_SEL_W+:SPW_WORD_SEL_W]);
        r_exp_data[lane*SPW_WORD_W+:SPW_WORD_W] <= b_xb_err[lane] ? '0
            : b_xb_word[bank*SPW_BANK_W+word*SPW_WORD_W+:SPW_WORD_W];
      end

      // D to T
      t_rd_q <= d_rd;
      t_take_q <= d_wq_take;
      t_push_q <= d_push;
      for (int bank = 0; bank < SPW_BANKS; bank++) begin
        t_alu_q[bank] <= $urandom_range(99) < 10;
      end
      t_bk_row <= d_row;
      t_bk_wdata <= d_wdata;
      t_bk_wbe <= d_wbe;

      draw_d((cycle / PHASE_LEN) % 4);
      draw_xbar();
    end
  end

  // summary
  initial begin
    wait (cycle == CYCLES);
    @(negedge clk);
    $display("seed %0d: %0d reads, %0d bytes, %0d beats", seed, reads_checked, bytes_checked,
             beats_checked);
    $display("1r1w reads %0d tag, %0d park, %0d reduced park, %0d narrow", sram_checks_tag,
             sram_checks_park, sram_checks_park_reduced, sram_checks_narrow);
    $display("same-op read and push %0d, forwarded %0d, several hits %0d", cover_same_op,
             cover_forward, cover_newest);
    $display("forward from draining entry %0d, read of full queue %0d, hold cycles %0d",
             cover_drain_forward, cover_read_full, cover_hold);
    $display("reads granted during a hold %0d", cover_read_held);
    $display("alu pushes %0d, with a push from T in the same bank %0d", cover_alu,
             cover_alu_with_t);
    if (cover_same_op < MIN_EVENTS || cover_forward < MIN_EVENTS || cover_newest < MIN_EVENTS
        || cover_drain_forward < MIN_EVENTS || cover_read_full < MIN_EVENTS
        || cover_hold < MIN_EVENTS || cover_read_held < MIN_EVENTS
        || cover_alu < MIN_EVENTS || cover_alu_with_t < MIN_EVENTS
        || bytes_checked < 100000 || beats_checked < 1000
        || sram_checks_tag < 1000 || sram_checks_park < 1000
        || sram_checks_park_reduced < 1000 || sram_checks_narrow < 1000) begin
      $fatal(1, "coverage goal missed");
    end
    if (!bk_wq_empty) $fatal(1, "write queues not empty after %0d idle cycles", QUIET);
    $display("PASS");
    $finish(0);
  end

endmodule
