module spw_mshr_formal (
    clk,
    rst_n,
    d_mshr_take,
    d_park_take,
    d_pay_take,
    t_mshr_give,
    t_park_give,
    t_pay_give,
    t_set,
    t_alloc_valid,
    t_alloc_line,
    t_alloc_way,
    t_alloc_epoch,
    t_alloc_old,
    t_park_valid,
    t_park_on_set,
    t_park_mshr,
    t_park_primary,
    t_park_store,
    t_park_line,
    t_park_epoch,
    t_park_old,
    t_park_info,
    t_park_wdata,
    t_park_wbe,
    t_park_hold,
    t_claim_keep,
    t_claim_mshr,
    claim_way,
    t_done_valid,
    t_done_mshr,
    t_done_fill,
    mshr_op_grant,
    rd_ready,
    l2r_valid,
    l2r_mshr,
    l2r_data,
    l2r_err,
    wb_pend_valid,
    wb_pend_block,
    fence_read_hold,
    amo_unans_ep,
    amo_old_unans,
    advance,
    watch_pick
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

`ifdef TWO_MSHRS
  localparam MSHRS = 2;
  localparam PARK = 4;
  localparam MSHR_W = 1;
  localparam PARK_W = 2;
`else
  localparam MSHRS = 4;
  localparam PARK = 8;
  localparam MSHR_W = 2;
  localparam PARK_W = 3;
`endif
  localparam PAYLOADS = 2;
  localparam WB_PEND = 8;
  localparam PAYLOAD_W = 1;

  input wire clk;
  input wire rst_n;
  input wire d_mshr_take;
  input wire d_park_take;
  input wire d_pay_take;
  input wire t_mshr_give;
  input wire t_park_give;
  input wire t_pay_give;
  input wire [7:0] t_set;
  input wire t_alloc_valid;
  input wire [32:0] t_alloc_line;
  input wire [2:0] t_alloc_way;
  input wire [2:0] t_alloc_epoch;
  input wire t_alloc_old;
  input wire t_park_valid;
  input wire t_park_on_set;
  input wire [MSHR_W-1:0] t_park_mshr;
  input wire t_park_primary;
  input wire t_park_store;
  input wire [32:0] t_park_line;
  input wire [2:0] t_park_epoch;
  input wire t_park_old;
  input wire [197:0] t_park_info;
  input wire [1023:0] t_park_wdata;
  input wire [127:0] t_park_wbe;
  input wire [2:0] t_park_hold;
  input wire t_claim_keep;
  input wire [MSHR_W-1:0] t_claim_mshr;
  input wire [2:0] claim_way;
  input wire t_done_valid;
  input wire [MSHR_W-1:0] t_done_mshr;
  input wire t_done_fill;
  input wire mshr_op_grant;
  input wire rd_ready;
  input wire l2r_valid;
  input wire [MSHR_W-1:0] l2r_mshr;
  input wire [511:0] l2r_data;
  input wire l2r_err;
  input wire [WB_PEND-1:0] wb_pend_valid;
  input wire [34*WB_PEND-1:0] wb_pend_block;
  input wire fence_read_hold;
  input wire [7:0] amo_unans_ep;
  input wire [7:0] amo_old_unans;
  input wire advance;
  input wire watch_pick;

  reg [SPW_EPOCH_W-1:0] fence_e;
  reg epoch_adv;

  wire mshr_cr_avail;
  wire park_cr_avail;
  wire pay_cr_avail;
  wire [5:0] mshr_way_pend;
  wire [6*MSHR_W-1:0] mshr_way_idx;
  wire [5:0] mshr_way_sent;
  wire [5:0] mshr_way_filled;
  wire mshr_set_parked;
  wire [MSHR_W-1:0] mshr_alloc_idx;
  wire [MSHRS-1:0] mshr_more;
  wire [MSHRS-1:0] mshr_wb_flag;
  wire mshr_op_valid;
  wire [3:0] mshr_op_kind;
  wire mshr_op_replay;
  wire mshr_op_setpark;
  wire [MSHR_W-1:0] mshr_op_mshr;
  wire [32:0] mshr_op_line;
  wire [2:0] mshr_op_way;
  wire [2:0] mshr_op_epoch;
  wire mshr_op_old;
  wire mshr_op_err;
  wire [197:0] mshr_op_info;
  wire [1023:0] mshr_op_wdata;
  wire [127:0] mshr_op_wbe;
  wire [2:0] mshr_op_hold;
  wire rd_valid;
  wire [32:0] rd_line;
  wire [MSHR_W-1:0] rd_mshr;
  wire l2r_ready;
  wire [7:0] mshr_unsent_ep;
  wire mshr_unsent_old;
  wire [7:0] mshr_unans_ep;
  wire mshr_unans_old;
  wire [7:0] mshr_old_unans;
  wire [7:0] mshr_old_store;
  wire mshr_parked_store;
  wire mshr_idle;
  wire err_read;
  wire [39:0] err_read_addr;

  spw_mshr #(
      .MSHRS(MSHRS),
      .PARK(PARK),
      .PAYLOADS(PAYLOADS),
      .WB_PEND(WB_PEND)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .mshr_cr_avail(mshr_cr_avail),
      .park_cr_avail(park_cr_avail),
      .pay_cr_avail(pay_cr_avail),
      .d_mshr_take(d_mshr_take),
      .d_park_take(d_park_take),
      .d_pay_take(d_pay_take),
      .t_mshr_give(t_mshr_give),
      .t_park_give(t_park_give),
      .t_pay_give(t_pay_give),
      .t_set(t_set),
      .mshr_way_pend(mshr_way_pend),
      .mshr_way_idx(mshr_way_idx),
      .mshr_way_sent(mshr_way_sent),
      .mshr_way_filled(mshr_way_filled),
      .mshr_set_parked(mshr_set_parked),
      .mshr_alloc_idx(mshr_alloc_idx),
      .mshr_freeing(),
      .t_alloc_valid(t_alloc_valid),
      .t_alloc_line(t_alloc_line),
      .t_alloc_way(t_alloc_way),
      .t_alloc_epoch(t_alloc_epoch),
      .t_alloc_old(t_alloc_old),
      .t_park_valid(t_park_valid),
      .t_park_on_set(t_park_on_set),
      .t_park_mshr(t_park_mshr),
      .t_park_primary(t_park_primary),
      .t_park_store(t_park_store),
      .t_park_line(t_park_line),
      .t_park_epoch(t_park_epoch),
      .t_park_old(t_park_old),
      .t_park_info(t_park_info),
      .t_park_wdata(t_park_wdata),
      .t_park_wbe(t_park_wbe),
      .t_park_hold(t_park_hold),
      .t_claim_keep(t_claim_keep),
      .t_claim_mshr(t_claim_mshr),
      .t_done_valid(t_done_valid),
      .t_done_mshr(t_done_mshr),
      .t_done_fill(t_done_fill),
      .mshr_more(mshr_more),
      .mshr_wb_flag(mshr_wb_flag),
      .mshr_op_valid(mshr_op_valid),
      .mshr_op_kind(mshr_op_kind),
      .mshr_op_replay(mshr_op_replay),
      .mshr_op_setpark(mshr_op_setpark),
      .mshr_op_mshr(mshr_op_mshr),
      .mshr_op_line(mshr_op_line),
      .mshr_op_way(mshr_op_way),
      .mshr_op_epoch(mshr_op_epoch),
      .mshr_op_old(mshr_op_old),
      .mshr_op_err(mshr_op_err),
      .mshr_op_info(mshr_op_info),
      .mshr_op_wdata(mshr_op_wdata),
      .mshr_op_wbe(mshr_op_wbe),
      .mshr_op_hold(mshr_op_hold),
      .mshr_op_grant(mshr_op_grant),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_line(rd_line),
      .rd_mshr(rd_mshr),
      .l2r_valid(l2r_valid),
      .l2r_ready(l2r_ready),
      .l2r_mshr(l2r_mshr),
      .l2r_data(l2r_data),
      .l2r_err(l2r_err),
      .wb_pend_valid(wb_pend_valid),
      .wb_pend_block(wb_pend_block),
      .fence_e(fence_e),
      .epoch_adv(epoch_adv),
      .fence_read_hold(fence_read_hold),
      .amo_unans_ep(amo_unans_ep),
      .amo_old_unans(amo_old_unans),
      .mshr_unsent_ep(mshr_unsent_ep),
      .mshr_unsent_old(mshr_unsent_old),
      .mshr_unans_ep(mshr_unans_ep),
      .mshr_unans_old(mshr_unans_old),
      .mshr_old_unsent(),
      .mshr_old_unans(mshr_old_unans),
      .mshr_old_store(mshr_old_store),
      .mshr_parked_store(mshr_parked_store),
      .mshr_idle(mshr_idle),
      .err_read(err_read),
      .err_read_addr(err_read_addr)
  );

  integer i;
  integer j;
  integer k;

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // E advances by one, and epoch_adv follows in the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      fence_e   <= {SPW_EPOCH_W{1'b0}};
      epoch_adv <= 1'b0;
    end else begin
      fence_e   <= fence_e + advance;
      epoch_adv <= advance;
    end
  end

  // E of the previous cycle, which front-end ops in t took at d
  wire [SPW_EPOCH_W-1:0] last_e = fence_e - epoch_adv;

  // E never steps onto an epoch that the fence unit saw held by an old entry in the cycle before
  reg [7:0] old_held;
  always @(posedge clk) begin
    if (!rst_n) old_held <= 8'd0;
    else old_held <= mshr_old_unans | mshr_old_store | amo_old_unans;
  end

  always @(*) begin
    if (advance) assume (rst_n && !old_held[fence_e+1'b1]);
  end

  // spw_amo loads a far atomic with E and reports it old from the epoch_adv
  // cycle that comes round to its epoch
  reg [7:0] amo_new_last;
  reg [7:0] amo_old_last;
  always @(posedge clk) begin
    if (!rst_n) begin
      amo_new_last <= 8'd0;
      amo_old_last <= 8'd0;
    end else begin
      amo_new_last <= amo_unans_ep;
      amo_old_last <= amo_old_unans;
    end
  end

  always @(*) begin
    if (epoch_adv) assume (!amo_unans_ep[fence_e]);
    for (i = 0; i < 8; i = i + 1) begin
      if (amo_unans_ep[i] && !amo_new_last[i]) assume (i == last_e);
      if (amo_old_unans[i] && !amo_old_last[i]) begin
        assume (epoch_adv && i == fence_e && amo_new_last[i]);
      end
    end
  end

  // symbolic line and the tag pipeline's view of its frame
  reg [SPW_LINE_ADDR_W-1:0] watch_line;
  always @(posedge clk) watch_line <= watch_line;

  // ops granted at d reach t in the next cycle
  wire grant_now = mshr_op_valid && mshr_op_grant;
  reg granted;
  reg granted_sp;
  reg granted_fill;
  reg granted_replay;
  reg granted_store;
  reg [2:0] granted_epoch;
  reg granted_old;
  reg [MSHR_W-1:0] granted_mshr;
  reg [SPW_LINE_ADDR_W-1:0] granted_line;
  always @(posedge clk) begin
    if (!rst_n) begin
      granted <= 1'b0;
      granted_sp <= 1'b0;
    end else begin
      granted <= grant_now && !mshr_op_setpark;
      granted_sp <= grant_now && mshr_op_setpark;
    end
    granted_fill   <= mshr_op_kind == SPW_PK_FILL;
    granted_replay <= mshr_op_replay;
    granted_store  <= mshr_op_kind == SPW_PK_STORE;
    granted_epoch  <= mshr_op_epoch;
    granted_old    <= mshr_op_old;
    granted_mshr   <= mshr_op_mshr;
    granted_line   <= mshr_op_line;
  end

  always @(*) begin
    assume (t_done_valid == granted);
    if (t_done_valid) begin
      assume (t_done_mshr == granted_mshr);
      assume (t_done_fill == granted_fill);
    end
  end

  // a frame leaves pending when its last group has passed t
  wire leave = t_done_valid && !mshr_more[t_done_mshr];
  reg line_pending;
  always @(posedge clk) begin
    if (!rst_n) line_pending <= 1'b0;
    else if (t_alloc_valid && t_alloc_line == watch_line) line_pending <= 1'b1;
    else if (leave && granted_line == watch_line) line_pending <= 1'b0;
  end

  // tag pipeline rules at t
  reg line_held;
  reg frame_held;
  always @(*) begin
    line_held  = 1'b0;
    frame_held = 1'b0;
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (dut.m_valid[i] && dut.m_line[i] == t_alloc_line) line_held = 1'b1;
      if (dut.m_valid[i] && dut.m_line[i][SPW_SET_W-1:0] == t_alloc_line[SPW_SET_W-1:0]
          && dut.m_way[i] == t_alloc_way) begin
        frame_held = 1'b1;
      end
    end
  end

  always @(*) begin
    // one op in t
    if (t_done_valid) assume (!t_alloc_valid && !t_park_valid && !t_claim_keep);
    if (granted_sp) assume (!t_claim_keep);
    if (t_claim_keep) assume (!t_alloc_valid && !t_park_valid);

    // a victim is a carved-out frame that is not pending
    if (t_alloc_valid) begin
      assume (t_alloc_way < SPW_WAYS && !frame_held);
      if (t_alloc_line == watch_line) assume (!line_pending);
      else assume (!line_held);
    end

    // A set-park replay acts with its own epoch, old mark and kind, and allocates
    // only as a load that parks as primary. Other ops carry the E of their d cycle.
    if (t_alloc_valid) begin
      if (granted_sp) begin
        assume (t_alloc_epoch == granted_epoch && t_alloc_old == granted_old);
        assume (t_park_valid && t_park_primary);
      end
      else assume (t_alloc_epoch == last_e && !t_alloc_old);
    end
    if (t_park_valid) begin
      if (granted_sp) begin
        assume (t_park_epoch == granted_epoch && t_park_old == granted_old);
        assume (t_park_store == granted_store);
      end else begin
        assume (t_park_epoch == last_e && !t_park_old);
      end
    end

    if (t_park_valid) begin
      if (t_park_on_set) begin
        assume (!t_park_primary && !t_alloc_valid);
      end else if (t_park_primary) begin
        assume (t_alloc_valid && t_park_mshr == mshr_alloc_idx && t_park_line == t_alloc_line);
        assume (t_park_epoch == t_alloc_epoch && t_park_old == t_alloc_old);
        assume (!t_park_store);
      end else begin
        assume (!t_alloc_valid);
        assume (dut.m_valid[t_park_mshr] && dut.m_line[t_park_mshr] == t_park_line);
      end
    end

    // a claim keeps the mask only of a frame whose way reads as sent and not filled
    if (t_claim_keep) begin
      assume (claim_way < SPW_WAYS && !mshr_set_parked);
      assume (mshr_way_pend[claim_way] && mshr_way_sent[claim_way] && !mshr_way_filled[claim_way]);
      assume (t_claim_mshr == mshr_way_idx[claim_way*MSHR_W+:MSHR_W]);
    end
  end

  // credits held between d and t
  // A set-park replay keeps its entry and slot. Credits taken for it at d are
  // not counted, and their return at t is ignored.
  reg [MSHR_W+1:0] mshr_held;
  reg [PARK_W+1:0] park_held;
  reg [PAYLOAD_W+1:0] pay_held;
  reg took_park;
  reg took_pay;
  wire sp_grant = grant_now && mshr_op_setpark;
  wire park_take = d_park_take && !sp_grant;
  wire pay_take = d_pay_take && !sp_grant;
  wire park_give = t_park_give && !(granted_sp && took_park);
  wire pay_give = t_pay_give && !(granted_sp && took_pay);
  wire park_use = t_park_valid && !granted_sp;
  wire pay_use = t_park_valid && t_park_store && !granted_sp;

  always @(posedge clk) begin
    if (!rst_n) begin
      mshr_held <= 0;
      park_held <= 0;
      pay_held  <= 0;
      took_park <= 1'b0;
      took_pay  <= 1'b0;
    end else begin
      mshr_held <= mshr_held + d_mshr_take - t_mshr_give - t_alloc_valid;
      park_held <= park_held + park_take - park_give - park_use;
      pay_held  <= pay_held + pay_take - pay_give - pay_use;
      took_park <= sp_grant && d_park_take;
      took_pay  <= sp_grant && d_pay_take;
    end
  end

  always @(*) begin
    if (d_mshr_take) assume (mshr_cr_avail);
    if (d_park_take) assume (park_cr_avail);
    if (d_pay_take) assume (pay_cr_avail);
    if (t_mshr_give || t_alloc_valid) assume (mshr_held != 0);
    if (park_give || park_use) assume (park_held != 0);
    if (pay_give || pay_use) assume (pay_held != 0);
    assume (!(t_mshr_give && t_alloc_valid));
    assume (!(park_give && park_use));
    assume (!(pay_give && pay_use));
  end

  // L2 answers each READ once with two beats back to back
  reg [MSHRS-1:0] reading;
  reg second_beat;
  reg [MSHR_W-1:0] beat_mshr;
  wire beat = l2r_valid && l2r_ready;
  always @(posedge clk) begin
    if (!rst_n) begin
      reading <= {MSHRS{1'b0}};
      second_beat <= 1'b0;
    end else begin
      if (rd_valid && rd_ready) reading[rd_mshr] <= 1'b1;
      if (beat) begin
        second_beat <= !second_beat;
        beat_mshr   <= l2r_mshr;
        if (second_beat) reading[l2r_mshr] <= 1'b0;
      end
    end
  end

  always @(*) begin
    if (l2r_valid) begin
      assume (reading[l2r_mshr]);
      if (second_beat) assume (l2r_mshr == beat_mshr);
    end
    if (second_beat) assume (l2r_valid);
  end

  // the set-park replay in t and its entry
  wire sp_fly = dut.u_pool.sp_fly_q;
  wire [PARK_W-1:0] sp_entry = dut.u_pool.sp_entry_q;
  wire reuse = t_park_valid && sp_fly;

`ifdef COVER_FREE
  // the watched line is allocated, freed, allocated again and freed again
  wire free_watch = dut.free_valid && dut.m_line[t_done_mshr] == watch_line;
  reg [1:0] watch_frees;
  always @(posedge clk) begin
    if (!rst_n) watch_frees <= 2'd0;
    else if (free_watch && watch_frees != 2'd3) watch_frees <= watch_frees + 2'd1;
  end

  always @(*) begin
    if (rst_n) begin
      cover (free_watch);
      cover (watch_frees == 2'd1 && t_alloc_valid && t_alloc_line == watch_line);
      cover (watch_frees == 2'd1 && free_watch);
    end
  end
`endif

`ifdef COVER_NEW
  // triggers of the claim, order and set-park proofs
  reg flagged_fill;
  always @(posedge clk) begin
    if (!rst_n) flagged_fill <= 1'b0;
    else if (t_done_valid && t_done_fill && mshr_wb_flag[t_done_mshr]) flagged_fill <= 1'b1;
  end

  // a READ waits only for far atomics
  reg amo_wait;
  always @(*) begin
    amo_wait = 1'b0;
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (dut.m_valid[i] && dut.m_state[i] == dut.ST_RD_WAIT && !dut.rd_cand[i]
          && dut.mshr_used_q == 1 && !dut.u_pool.pool_busy) begin
        amo_wait = 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      cover (amo_wait && wb_pend_valid == 0 && !fence_read_hold);
      cover (t_claim_keep);
      cover (flagged_fill);
      cover (rd_valid && rd_ready && amo_unans_ep != 8'd0);
      cover (rd_valid && rd_ready && dut.m_old[rd_mshr]);
      cover (dut.grant_setpark);
      cover (reuse && !t_park_on_set);
      cover (dut.u_pool.sp_leave);
    end
  end
`endif

`ifdef CHECK_LINE
  // the mshrs holding the watched line agree with its pending frame
  reg [MSHR_W:0] line_count;
  always @(*) begin
    line_count = 0;
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (dut.m_valid[i] && dut.m_line[i] == watch_line) line_count = line_count + 1'b1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (line_count == {{MSHR_W{1'b0}}, line_pending});
      if (t_alloc_valid) assert (!dut.m_valid[mshr_alloc_idx]);
    end
  end
`endif

`ifdef MSHR_LEMMAS
  // lemmas for the induction
  reg [MSHR_W:0] valid_count;
  always @(*) begin
    valid_count = 0;
    for (i = 0; i < MSHRS; i = i + 1) valid_count = valid_count + dut.m_valid[i];
  end

  always @(*) begin
    if (rst_n) begin
      assert (dut.mshr_res_q == mshr_held);
      assert (dut.mshr_used_q == valid_count);
      assert ({1'b0, dut.mshr_used_q} + dut.mshr_res_q <= MSHRS);
      if (dut.op_valid_q) assert (dut.op_kind_q <= dut.OP_SETPARK);
      if (dut.op_valid_q && dut.op_kind_q != dut.OP_SETPARK) begin
        assert (dut.m_valid[dut.op_mshr_q]);
      end
      if (dut.op_valid_q && dut.op_kind_q == dut.OP_REPLAY) begin
        assert (dut.lst_nonempty[dut.op_mshr_q]);
      end
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (dut.lst_nonempty[i]) assert (dut.m_valid[i]);
      end
      if (dut.op_valid_q && dut.op_kind_q == dut.OP_FILL) begin
        assert (dut.m_state[dut.op_mshr_q] == dut.ST_STAGED);
      end
      if (dut.op_valid_q && dut.op_kind_q == dut.OP_REPLAY) begin
        assert (dut.m_state[dut.op_mshr_q] == dut.ST_FILL_GO
                || dut.m_state[dut.op_mshr_q] == dut.ST_REPLAY);
      end
      if (dut.rq_valid_q) begin
        assert (dut.m_valid[dut.rq_mshr_q] && dut.m_state[dut.rq_mshr_q] == dut.ST_RD_ISSUE);
      end
      for (i = 0; i < MSHRS; i = i + 1) begin
        assert (reading[i] == (dut.m_valid[i] && dut.m_state[i] == dut.ST_RD_SENT));
        if (dut.m_valid[i]) assert (!dut.m_older[i][i]);
        for (j = 0; j < MSHRS; j = j + 1) begin
          if (i != j && dut.m_valid[i] && dut.m_valid[j]) begin
            assert (dut.m_older[i][j] != dut.m_older[j][i]);
            for (k = 0; k < MSHRS; k = k + 1) begin
              if (dut.m_valid[k] && dut.m_older[i][j] && dut.m_older[j][k]) begin
                assert (dut.m_older[i][k]);
              end
            end
          end
        end
        if (dut.m_valid[i] && dut.m_state[i] == dut.ST_FILL_GO) begin
          assert (granted && granted_fill && granted_mshr == i);
        end
        if (dut.m_valid[i] && dut.m_state[i] == dut.ST_RD_ISSUE) begin
          assert (dut.rq_valid_q && dut.rq_mshr_q == i);
        end
      end
      assert (!(dut.u_stage.half_q[0] && dut.u_stage.half_q[1]));
      assert ((dut.u_stage.half_q != 2'b00) == second_beat);
      for (i = 0; i < 2; i = i + 1) begin
        assert (!(dut.u_stage.full_q[i] && dut.u_stage.half_q[i]));
        if (dut.u_stage.half_q[i]) assert (dut.u_stage.mshr_q[i] == beat_mshr);
        if (dut.u_stage.full_q[i]) begin
          assert (dut.m_valid[dut.u_stage.mshr_q[i]]);
          assert (dut.m_state[dut.u_stage.mshr_q[i]] == dut.ST_STAGED);
        end
      end
      if (dut.u_stage.full_q == 2'b11) assert (dut.u_stage.mshr_q[0] != dut.u_stage.mshr_q[1]);
      if (dut.op_valid_q && dut.op_kind_q == dut.OP_FILL) begin
        assert (dut.u_stage.full_q[dut.op_slot_q]);
        assert (dut.u_stage.mshr_q[dut.op_slot_q] == dut.op_mshr_q);
      end
      if (granted) begin
        assert (dut.m_state[granted_mshr] == (granted_fill ? dut.ST_FILL_GO : dut.ST_REPLAY));
        assert (dut.m_valid[granted_mshr]);
        assert (granted_line == dut.m_line[granted_mshr]);
      end
      assert (!(granted && granted_sp));
    end
  end
`endif

`ifdef POOL_LEMMAS
  // place of each parked group in its mshr list or in the set list
  reg [PARK_W-1:0] rank[0:PARK-1];
  reg [PARK_W:0] list_len[0:MSHRS-1];
  reg [PARK_W:0] set_len;
  reg [PARK-1:0] on_list;
  reg [PARK-1:0] on_set;
  wire pop_any = dut.pop_valid;
  wire [MSHR_W-1:0] pop_mshr = dut.op_mshr_q;
  wire sp_pop = dut.grant_setpark;

  always @(*) begin
    set_len = 0;
    for (j = 0; j < PARK; j = j + 1) begin
      on_list[j] = dut.u_pool.ent_valid[j] && !dut.u_pool.ent_on_set[j];
      on_set[j] = dut.u_pool.ent_valid[j] && dut.u_pool.ent_on_set[j] && !(sp_fly && sp_entry == j);
      set_len = set_len + on_set[j];
    end
    for (i = 0; i < MSHRS; i = i + 1) begin
      list_len[i] = 0;
      for (j = 0; j < PARK; j = j + 1) begin
        if (on_list[j] && dut.u_pool.ent_mshr[j] == i) list_len[i] = list_len[i] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < PARK; i = i + 1) begin
      if (on_list[i] && pop_any && dut.u_pool.ent_mshr[i] == pop_mshr) rank[i] <= rank[i] - 1'b1;
      if (on_set[i] && sp_pop) rank[i] <= rank[i] - 1'b1;
      if (on_set[i] && reuse && t_park_on_set) rank[i] <= rank[i] + 1'b1;
    end
    if (t_park_valid && t_park_on_set) begin
      rank[dut.u_pool.park_entry] <= reuse ? {PARK_W{1'b0}} : set_len - {{PARK_W{1'b0}}, sp_pop};
    end else if (t_park_valid) begin
      rank[dut.u_pool.park_entry] <= list_len[t_park_mshr]
          - {{PARK_W{1'b0}}, pop_any && pop_mshr == t_park_mshr};
    end
  end

  // lemmas on the lists, the payload slots and the pool credits
  reg [PARK_W:0] parks_used;
  reg [PAYLOAD_W:0] slots_used;
  reg [PAYLOAD_W:0] stores_parked;
  reg [PARK_W-1:0] head;
  reg [PARK_W-1:0] tail;
  reg [PARK_W-1:0] next;
  reg [MSHR_W-1:0] owner;
  reg served;

  always @(*) begin
    parks_used = 0;
    slots_used = 0;
    stores_parked = 0;
    for (i = 0; i < PARK; i = i + 1) begin
      parks_used = parks_used + dut.u_pool.ent_valid[i];
      stores_parked = stores_parked + (dut.u_pool.ent_valid[i] && dut.u_pool.ent_store[i]);
    end
    for (i = 0; i < PAYLOADS; i = i + 1) slots_used = slots_used + dut.u_pool.pay_valid[i];
  end

  always @(*) begin
    if (rst_n) begin
      assert (dut.u_pool.park_res_q == park_held);
      assert (dut.u_pool.park_used_q == parks_used);
      assert ({1'b0, dut.u_pool.park_used_q} + dut.u_pool.park_res_q <= PARK);
      assert (dut.u_pool.pay_res_q == pay_held);
      assert (dut.u_pool.pay_used_q == slots_used);
      assert (slots_used == stores_parked);
      assert ({1'b0, dut.u_pool.pay_used_q} + dut.u_pool.pay_res_q <= PAYLOADS);
      if (dut.op_valid_q && dut.op_kind_q == dut.OP_FILL) begin
        assert (dut.op_has_entry_q == dut.m_prim[dut.op_mshr_q]);
      end
      if (dut.op_valid_q && dut.op_kind_q == dut.OP_REPLAY) begin
        owner = dut.op_mshr_q;
        served = dut.u_pool.hd_store_q[owner] || (dut.m_err[owner] ? !dut.u_pool.hd_late_q[owner]
            : dut.u_pool.hd_epoch_q[owner] == dut.m_epoch[owner]
              && dut.u_pool.hd_old_q[owner] == dut.m_old[owner]);
        assert (served);
      end

      // the set list and its replay in flight
      assert (sp_fly == granted_sp);
      assert (dut.u_pool.sp_took_park_q == (granted_sp && took_park));
      assert (dut.u_pool.sp_took_pay_q == (granted_sp && took_pay));
      if (sp_fly) assert (dut.u_pool.ent_valid[sp_entry] && dut.u_pool.ent_on_set[sp_entry]);
      if (sp_fly) begin
        assert (granted_store == dut.u_pool.ent_store[sp_entry]);
        assert (granted_epoch == dut.u_pool.ent_epoch[sp_entry]);
        assert (granted_old == dut.u_pool.ent_old[sp_entry]);
      end
      if (dut.op_valid_q && dut.op_kind_q == dut.OP_SETPARK) begin
        assert (!sp_fly && dut.u_pool.sl_ne_q && dut.op_entry_q == dut.u_pool.sl_head_q);
      end
      assert (dut.u_pool.sl_ne_q == (set_len != 0));
      if (dut.u_pool.sl_ne_q) begin
        head = dut.u_pool.sl_head_q;
        tail = dut.u_pool.sl_tail_q;
        assert (on_set[head] && on_set[tail]);
      end

      // each list runs from its head to its tail through every group it holds
      for (i = 0; i < MSHRS; i = i + 1) begin
        head = dut.u_pool.lst_head_q[i];
        tail = dut.u_pool.lst_tail_q[i];
        assert (dut.u_pool.lst_ne_q[i] == (list_len[i] != 0));
        if (dut.m_valid[i] && dut.m_prim[i]) begin
          assert (dut.u_pool.lst_ne_q[i]);
          assert (dut.m_state[i] <= dut.ST_STAGED);
        end
        if (dut.u_pool.lst_ne_q[i]) begin
          assert (on_list[head] && dut.u_pool.ent_mshr[head] == i);
          assert (on_list[tail] && dut.u_pool.ent_mshr[tail] == i);
          assert (dut.u_pool.hd_store_q[i] == dut.u_pool.ent_store[head]);
          assert (dut.u_pool.hd_epoch_q[i] == dut.u_pool.ent_epoch[head]);
          assert (dut.u_pool.hd_old_q[i] == dut.u_pool.ent_old[head]);
          assert (dut.u_pool.hd_late_q[i] == dut.u_pool.ent_late[head]);
        end
      end
      for (i = 0; i < PARK; i = i + 1) begin
        if (on_list[i]) begin
          owner = dut.u_pool.ent_mshr[i];
          next = dut.u_pool.ent_next[i];
          assert (rank[i] < list_len[owner]);
          assert ((rank[i] == 0) == (dut.u_pool.lst_head_q[owner] == i));
          assert ((rank[i] == list_len[owner] - 1'b1) == (dut.u_pool.lst_tail_q[owner] == i));
          if (dut.u_pool.lst_tail_q[owner] != i) begin
            assert (on_list[next] && dut.u_pool.ent_mshr[next] == owner);
            assert (rank[next] == rank[i] + 1'b1);
          end
        end
        if (on_set[i]) begin
          next = dut.u_pool.ent_next[i];
          assert (rank[i] < set_len);
          assert ((rank[i] == 0) == (dut.u_pool.sl_head_q == i));
          assert ((rank[i] == set_len - 1'b1) == (dut.u_pool.sl_tail_q == i));
          if (dut.u_pool.sl_tail_q != i) begin
            assert (on_set[next] && rank[next] == rank[i] + 1'b1);
          end
        end
        if (dut.u_pool.ent_valid[i]) begin
          if (dut.u_pool.ent_store[i]) assert (dut.u_pool.pay_valid[dut.u_pool.ent_pay[i]]);
          for (j = 0; j < PARK; j = j + 1) begin
            if (i != j && dut.u_pool.ent_valid[j]) begin
              if (on_list[i] && on_list[j] && dut.u_pool.ent_mshr[j] == dut.u_pool.ent_mshr[i]) begin
                assert (rank[i] != rank[j]);
              end
              if (on_set[i] && on_set[j]) assert (rank[i] != rank[j]);
              if (dut.u_pool.ent_store[i] && dut.u_pool.ent_store[j]) begin
                assert (dut.u_pool.ent_pay[i] != dut.u_pool.ent_pay[j]);
              end
            end
          end
        end
      end
    end
  end
`endif

`ifdef CHECK_PARK
  // one group parked on an mshr is followed until it leaves its list
  reg watching;
  reg [PARK_W-1:0] watch_entry;
  reg [MSHR_W-1:0] watch_mshr;
  wire watch_start = t_park_valid && !t_park_on_set && watch_pick && !watching;
  wire watch_pop = watching && dut.pop_valid && dut.op_mshr_q == watch_mshr
      && dut.u_pool.pop_entry == watch_entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
    end else if (watch_start) begin
      watching    <= 1'b1;
      watch_entry <= dut.u_pool.park_entry;
      watch_mshr  <= t_park_mshr;
    end else if (watch_pop) begin
      watching <= 1'b0;
    end
  end

  always @(*) begin
    if (rst_n && watching) begin
      assert (dut.u_pool.ent_mshr[watch_entry] == watch_mshr);
      assert (dut.m_valid[watch_mshr]);
      assert (dut.u_pool.ent_valid[watch_entry] && !dut.u_pool.ent_on_set[watch_entry]);
      if (t_park_valid) assert (dut.u_pool.park_entry != watch_entry);
      if (dut.pop_valid && dut.u_pool.pop_entry == watch_entry) assert (dut.op_mshr_q == watch_mshr);
    end
  end
`endif

`ifdef CHECK_SET_PARK
  // one set-parked group is followed until its replay passes t without parking
  // on the set again
  reg following;
  reg [PARK_W-1:0] follow_entry;
  reg follow_store;
  reg [PAYLOAD_W-1:0] follow_pay;
  wire follow_start = t_park_valid && t_park_on_set && watch_pick && !following;
  wire follow_own = reuse && sp_entry == follow_entry;
  wire follow_end = following && sp_fly && sp_entry == follow_entry && !(t_park_valid && t_park_on_set);

  always @(posedge clk) begin
    if (!rst_n) begin
      following <= 1'b0;
    end else if (follow_start) begin
      following    <= 1'b1;
      follow_entry <= dut.u_pool.park_entry;
      follow_store <= t_park_store;
      follow_pay   <= dut.u_pool.park_pay;
    end else if (follow_end) begin
      following <= 1'b0;
    end
  end

  always @(*) begin
    if (rst_n && following) begin
      assert (dut.u_pool.ent_valid[follow_entry] && dut.u_pool.ent_on_set[follow_entry]);
      assert (dut.u_pool.ent_store[follow_entry] == follow_store);
      if (follow_store) begin
        assert (dut.u_pool.ent_pay[follow_entry] == follow_pay && dut.u_pool.pay_valid[follow_pay]);
        if (t_park_valid && t_park_store && !follow_own) assert (dut.u_pool.park_pay != follow_pay);
      end
      if (t_park_valid && !follow_own) assert (dut.u_pool.park_entry != follow_entry);
      if (dut.pop_valid) assert (dut.u_pool.pop_entry != follow_entry);
    end
  end
`endif

`ifdef CHECK_CLAIM
  // READ accepted, fill passed t and mask kept by a claim, since each mshr was
  // last allocated or re-requested
  reg [MSHRS-1:0] read_done;
  reg [MSHRS-1:0] fill_done;
  reg [MSHRS-1:0] kept;
  always @(posedge clk) begin
    if (!rst_n) begin
      read_done <= {MSHRS{1'b0}};
      fill_done <= {MSHRS{1'b0}};
      kept <= {MSHRS{1'b0}};
    end else begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        if ((t_alloc_valid && mshr_alloc_idx == i) || dut.mm_switch[i]) begin
          read_done[i] <= 1'b0;
          fill_done[i] <= 1'b0;
        end else begin
          if (rd_valid && rd_ready && rd_mshr == i) read_done[i] <= 1'b1;
          if (t_done_valid && t_done_fill && t_done_mshr == i) fill_done[i] <= 1'b1;
        end
        if ((t_alloc_valid && mshr_alloc_idx == i) || (t_done_valid && t_done_fill && t_done_mshr == i)) begin
          kept[i] <= 1'b0;
        end else if (t_claim_keep && t_claim_mshr == i) begin
          kept[i] <= 1'b1;
        end
      end
    end
  end

  // load groups parked on each mshr that have not sent their READ
  reg [MSHRS-1:0] unsent_on;
  always @(*) begin
    unsent_on = {MSHRS{1'b0}};
    for (j = 0; j < PARK; j = j + 1) begin
      if (dut.u_pool.ent_valid[j] && !dut.u_pool.ent_on_set[j] && !dut.u_pool.ent_store[j]
          && !dut.u_pool.ent_sent[j]) begin
        unsent_on[dut.u_pool.ent_mshr[j]] = 1'b1;
      end
    end
  end

  reg [MSHR_W-1:0] way_mshr;
  always @(*) begin
    if (rst_n) begin
      for (i = 0; i < SPW_WAYS; i = i + 1) begin
        way_mshr = mshr_way_idx[i*MSHR_W+:MSHR_W];
        if (mshr_way_sent[i] || mshr_way_filled[i]) begin
          assert (mshr_way_pend[i] && dut.m_valid[way_mshr] && read_done[way_mshr]);
          assert (!unsent_on[way_mshr]);
        end
        if (mshr_way_sent[i]) assert (!fill_done[way_mshr] && !mshr_way_filled[i]);
      end
      for (i = 0; i < MSHRS; i = i + 1) begin
        assert (mshr_wb_flag[i] == kept[i]);
        if (kept[i]) assert (dut.m_valid[i] && read_done[i] && !fill_done[i]);
      end
      if (t_done_valid && t_done_fill) assert (mshr_wb_flag[t_done_mshr] == kept[t_done_mshr]);

      // lemmas
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (dut.m_valid[i]) begin
          assert (dut.m_way[i] < SPW_WAYS);
          assert (read_done[i] == (dut.m_state[i] >= dut.ST_RD_SENT));
          assert (fill_done[i] == (dut.m_state[i] == dut.ST_REPLAY));
          for (j = 0; j < MSHRS; j = j + 1) begin
            if (i != j && dut.m_valid[j]) begin
              assert (dut.m_line[i][SPW_SET_W-1:0] != dut.m_line[j][SPW_SET_W-1:0]
                      || dut.m_way[i] != dut.m_way[j]);
            end
          end
        end
        if (unsent_on[i]) assert (dut.lst_unsent[i]);
      end
    end
  end
`endif

`ifdef CHECK_ORDER
  // An epoch is older than another when E has advanced further past it, and
  // an old group is older than every group that is not old.
  function automatic older;
    input [2:0] epoch_a;
    input old_a;
    input [2:0] epoch_b;
    input old_b;
    begin
      older = (old_a && !old_b) || (old_a == old_b && fence_e - epoch_a > fence_e - epoch_b);
    end
  endfunction

  // unanswered load groups and far atomics, with the marks due at this edge applied
  reg [MSHRS-1:0] m_unans;
  reg [MSHRS-1:0] m_old_now;
  reg [PARK-1:0] p_unans;
  reg [PARK-1:0] p_old_now;
  always @(*) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      m_unans[i] = dut.m_valid[i] && dut.m_state[i] <= dut.ST_RD_SENT;
      m_old_now[i] = dut.m_old[i] || (epoch_adv && dut.m_epoch[i] == fence_e);
    end
    for (j = 0; j < PARK; j = j + 1) begin
      p_unans[j] = dut.u_pool.ent_valid[j] && !dut.u_pool.ent_store[j];
      p_old_now[j] = dut.u_pool.ent_old[j] || (epoch_adv && dut.u_pool.ent_epoch[j] == fence_e);
    end
  end

  // rule 3 for the READ presented, whether or not L2 takes it in this cycle
  reg [MSHR_W-1:0] read_mshr;
  reg [2:0] read_epoch;
  reg read_old;
  always @(*) begin
    read_mshr  = dut.rq_mshr_q;
    read_epoch = dut.m_epoch[read_mshr];
    read_old   = m_old_now[read_mshr];
    if (rst_n && rd_valid) begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (m_unans[i]) assert (!older(dut.m_epoch[i], m_old_now[i], read_epoch, read_old));
      end
      for (j = 0; j < PARK; j = j + 1) begin
        if (p_unans[j]) assert (!older(dut.u_pool.ent_epoch[j], p_old_now[j], read_epoch, read_old));
      end
      for (i = 0; i < 8; i = i + 1) begin
        if (amo_unans_ep[i]) assert (!older(i, 1'b0, read_epoch, read_old));
        if (amo_old_unans[i]) assert (!older(i, 1'b1, read_epoch, read_old));
      end
    end
  end

  // every unanswered group already marked old was counted by the fence in the
  // cycle before
  always @(*) begin
    if (rst_n) begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (m_unans[i] && dut.m_old[i]) assert (old_held[dut.m_epoch[i]]);
      end
      for (j = 0; j < PARK; j = j + 1) begin
        if (p_unans[j] && dut.u_pool.ent_old[j]) assert (old_held[dut.u_pool.ent_epoch[j]]);
      end
    end
  end
`endif

`ifdef CHECK_CREDIT
  // taken = consumed + returned, and used counts match the entries
  reg [MSHR_W:0] mshrs_valid;
  reg [PARK_W:0] parks_valid;
  reg [PAYLOAD_W:0] pays_valid;
  always @(*) begin
    mshrs_valid = 0;
    parks_valid = 0;
    pays_valid  = 0;
    for (i = 0; i < MSHRS; i = i + 1) mshrs_valid = mshrs_valid + dut.m_valid[i];
    for (i = 0; i < PARK; i = i + 1) parks_valid = parks_valid + dut.u_pool.ent_valid[i];
    for (i = 0; i < PAYLOADS; i = i + 1) pays_valid = pays_valid + dut.u_pool.pay_valid[i];
  end

  always @(*) begin
    if (rst_n) begin
      assert (dut.mshr_res_q == mshr_held);
      assert (dut.mshr_used_q == mshrs_valid);
      assert (dut.u_pool.park_res_q == park_held);
      assert (dut.u_pool.park_used_q == parks_valid);
      assert (dut.u_pool.pay_res_q == pay_held);
      assert (dut.u_pool.pay_used_q == pays_valid);
    end
  end
`endif

endmodule
