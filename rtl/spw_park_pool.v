module spw_park_pool #(
    parameter MSHRS = 32,
    parameter MSHR_W = 5,
    parameter PARK = 64,
    parameter PARK_W = 6,
    parameter PAYLOADS = 4,
    parameter PAYLOAD_W = 2
) (
    input wire clk,
    input wire rst_n,

    // credits
    output wire park_cr_avail,
    output wire pay_cr_avail,
    input  wire d_park_take,
    input  wire d_pay_take,
    input  wire t_park_give,
    input  wire t_pay_give,
    input  wire d_sp_grant,

    // park at T
    input wire              park_valid,
    input wire              park_on_set,
    input wire [MSHR_W-1:0] park_mshr,
    input wire              park_store,
    input wire              park_sent,
    input wire              park_late,
    input wire [      32:0] park_line,
    input wire [       2:0] park_epoch,
    input wire              park_old,
    input wire [     197:0] park_info,
    input wire [    1023:0] park_wdata,
    input wire [     127:0] park_wbe,
    input wire [       2:0] park_hold,

    // list heads leave
    input wire              pop_valid,
    input wire [MSHR_W-1:0] pop_mshr,
    input wire              sp_pop,

    // read sent for an mshr epoch
    input wire              sent_valid,
    input wire [MSHR_W-1:0] sent_mshr,
    input wire [       2:0] sent_epoch,
    input wire              sent_old,

    // mshrs that read again for their list head
    input wire [MSHRS-1:0] reread,

    // a frame of this set left pending
    input wire       wake_valid,
    input wire [7:0] wake_set,

    input wire [2:0] fence_e,
    input wire       epoch_adv,

    input  wire [7:0] t_set,
    output wire       set_parked,

    // mshr list heads
    output wire [       MSHRS-1:0] lst_nonempty,
    output wire [       MSHRS-1:0] lst_single,
    output reg  [       MSHRS-1:0] lst_unsent,
    output wire [MSHRS*PARK_W-1:0] lst_head,
    output wire [       MSHRS-1:0] hd_store,
    output wire [     MSHRS*3-1:0] hd_epoch,
    output wire [       MSHRS-1:0] hd_old,
    output wire [       MSHRS-1:0] hd_late,

    // set list head
    output wire              sl_ready,
    output wire [PARK_W-1:0] sl_head,

    // lane info and tag
    input  wire              info_rd_en,
    input  wire [PARK_W-1:0] info_rd_addr,
    output wire [     222:0] info_rd_data,

    // fields of one entry
    input  wire [PARK_W-1:0] fld_entry,
    output wire              fld_store,
    output wire [       2:0] fld_epoch,
    output wire              fld_old,
    output wire [       2:0] fld_hold,
    output wire [       7:0] fld_set,
    output wire [    1023:0] fld_wdata,
    output wire [     127:0] fld_wbe,

    // bookkeeping
    output reg  [        7:0] unans_new,
    output reg  [        7:0] unans_old,
    output reg  [        7:0] unsent_new,
    output reg  [        7:0] unsent_old,
    output reg  [        7:0] store_old,
    output wire               parked_store,
    output wire               pool_busy,
    output wire [   PARK_W:0] park_used,
    output wire [   PARK_W:0] park_res,
    output wire [PAYLOAD_W:0] pay_used,
    output wire [PAYLOAD_W:0] pay_res
);

  integer i;

  // entries
  reg [PARK-1:0] ent_valid;
  reg [PARK-1:0] ent_store;
  reg [PARK-1:0] ent_on_set;
  reg [PARK-1:0] ent_sent;
  reg [PARK-1:0] ent_ready;
  reg [PARK-1:0] ent_old;
  reg [PARK-1:0] ent_late;
  reg [2:0] ent_epoch[0:PARK-1];
  reg [MSHR_W-1:0] ent_mshr[0:PARK-1];
  reg [7:0] ent_set[0:PARK-1];
  reg [2:0] ent_hold[0:PARK-1];
  reg [PAYLOAD_W-1:0] ent_pay[0:PARK-1];
  reg [PARK_W-1:0] ent_next[0:PARK-1];

  // mshr lists
  reg [MSHRS-1:0] lst_ne_q;
  reg [PARK_W-1:0] lst_head_q[0:MSHRS-1];
  reg [PARK_W-1:0] lst_tail_q[0:MSHRS-1];
  reg [MSHRS-1:0] hd_store_q;
  reg [2:0] hd_epoch_q[0:MSHRS-1];
  reg [MSHRS-1:0] hd_old_q;
  reg [MSHRS-1:0] hd_late_q;

  // set list
  reg sl_ne_q;
  reg [PARK_W-1:0] sl_head_q;
  reg [PARK_W-1:0] sl_tail_q;
  reg sp_fly_q;
  reg [PARK_W-1:0] sp_entry_q;

  // payload slots
  reg [PAYLOADS-1:0] pay_valid;
  reg [1023:0] pay_data[0:PAYLOADS-1];
  reg [127:0] pay_wbe[0:PAYLOADS-1];

  // credits
  reg [PARK_W:0] park_used_q;
  reg [PARK_W:0] park_res_q;
  reg [PAYLOAD_W:0] pay_used_q;
  reg [PAYLOAD_W:0] pay_res_q;
  reg sp_took_park_q;
  reg sp_took_pay_q;

  // free entry and payload slot
  reg [PARK_W-1:0] free_entry;
  reg [PAYLOAD_W-1:0] free_pay;

  always @* begin
    free_entry = {PARK_W{1'b0}};
    for (i = PARK - 1; i >= 0; i = i - 1) begin
      if (!ent_valid[i]) begin
        free_entry = i[PARK_W-1:0];
      end
    end
    free_pay = {PAYLOAD_W{1'b0}};
    for (i = PAYLOADS - 1; i >= 0; i = i - 1) begin
      if (!pay_valid[i]) begin
        free_pay = i[PAYLOAD_W-1:0];
      end
    end
  end

  // park placement
  wire reuse = park_valid && sp_fly_q;
  wire alloc = park_valid && !sp_fly_q;
  wire [PARK_W-1:0] park_entry = reuse ? sp_entry_q : free_entry;
  wire [PAYLOAD_W-1:0] park_pay = reuse ? ent_pay[sp_entry_q] : free_pay;
  wire park_old_now = park_old || (epoch_adv && park_epoch == fence_e);

  // a set-park replay that did not park again leaves here
  wire sp_leave = sp_fly_q && !park_valid;
  wire [PARK_W-1:0] pop_entry = lst_head_q[pop_mshr];
  wire pop_last = lst_head_q[pop_mshr] == lst_tail_q[pop_mshr];
  wire [PARK_W-1:0] pop_next = ent_next[pop_entry];
  wire pop_next_old = ent_old[pop_next] || (epoch_adv && ent_epoch[pop_next] == fence_e);
  wire pop_pay_free = pop_valid && ent_store[pop_entry];
  wire sp_pay_free = sp_leave && ent_store[sp_entry_q];

  // the set list replay keeps its entry, so its own takes and gives are not counted
  wire park_take_n = d_park_take && !d_sp_grant;
  wire pay_take_n = d_pay_take && !d_sp_grant;
  wire park_give_n = t_park_give && !(sp_fly_q && sp_took_park_q);
  wire pay_give_n = t_pay_give && !(sp_fly_q && sp_took_pay_q);
  wire park_use_n = alloc;
  wire pay_use_n = alloc && park_store;

  assign park_cr_avail = ({1'b0, park_used_q} + {1'b0, park_res_q}) < PARK[PARK_W+1:0];
  assign pay_cr_avail = ({1'b0, pay_used_q} + {1'b0, pay_res_q}) < PAYLOADS[PAYLOAD_W+1:0];
  assign park_used = park_used_q;
  assign park_res = park_res_q;
  assign pay_used = pay_used_q;
  assign pay_res = pay_res_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_used_q <= {(PARK_W + 1) {1'b0}};
      park_res_q <= {(PARK_W + 1) {1'b0}};
      pay_used_q <= {(PAYLOAD_W + 1) {1'b0}};
      pay_res_q <= {(PAYLOAD_W + 1) {1'b0}};
      sp_took_park_q <= 1'b0;
      sp_took_pay_q <= 1'b0;
    end else begin
      park_used_q <= park_used_q + {{PARK_W{1'b0}}, park_use_n}
          - {{PARK_W{1'b0}}, pop_valid} - {{PARK_W{1'b0}}, sp_leave};
      park_res_q <= park_res_q + {{PARK_W{1'b0}}, park_take_n}
          - {{PARK_W{1'b0}}, park_give_n} - {{PARK_W{1'b0}}, park_use_n};
      pay_used_q <= pay_used_q + {{PAYLOAD_W{1'b0}}, pay_use_n}
          - {{PAYLOAD_W{1'b0}}, pop_pay_free} - {{PAYLOAD_W{1'b0}}, sp_pay_free};
      pay_res_q <= pay_res_q + {{PAYLOAD_W{1'b0}}, pay_take_n}
          - {{PAYLOAD_W{1'b0}}, pay_give_n} - {{PAYLOAD_W{1'b0}}, pay_use_n};
      sp_took_park_q <= d_sp_grant && d_park_take;
      sp_took_pay_q <= d_sp_grant && d_pay_take;
    end
  end

  // entry state
  wire sp_wake = sp_leave;
  wire [7:0] sp_wake_set = ent_set[sp_entry_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= {PARK{1'b0}};
      ent_store <= {PARK{1'b0}};
      ent_on_set <= {PARK{1'b0}};
      ent_sent <= {PARK{1'b0}};
      ent_ready <= {PARK{1'b0}};
      ent_old <= {PARK{1'b0}};
      ent_late <= {PARK{1'b0}};
      for (i = 0; i < PARK; i = i + 1) begin
        ent_epoch[i] <= 3'd0;
        ent_mshr[i]  <= {MSHR_W{1'b0}};
        ent_set[i]   <= 8'd0;
        ent_hold[i]  <= 3'd0;
        ent_pay[i]   <= {PAYLOAD_W{1'b0}};
        ent_next[i]  <= {PARK_W{1'b0}};
      end
    end else begin
      for (i = 0; i < PARK; i = i + 1) begin
        if (epoch_adv && ent_valid[i] && ent_epoch[i] == fence_e) begin
          ent_old[i] <= 1'b1;
        end
        if (sent_valid && ent_valid[i] && !ent_on_set[i] && !ent_store[i]
            && ent_mshr[i] == sent_mshr && ent_epoch[i] == sent_epoch && ent_old[i] == sent_old) begin
          ent_sent[i] <= 1'b1;
        end
        if (ent_valid[i] && !ent_on_set[i] && reread[ent_mshr[i]]) begin
          ent_late[i] <= 1'b0;
        end
        if (ent_valid[i] && ent_on_set[i]
            && ((wake_valid && ent_set[i] == wake_set) || (sp_wake && ent_set[i] == sp_wake_set))) begin
          ent_ready[i] <= 1'b1;
        end
      end

      if (pop_valid) begin
        ent_valid[pop_entry] <= 1'b0;
      end
      if (sp_leave) begin
        ent_valid[sp_entry_q] <= 1'b0;
      end

      if (park_valid) begin
        ent_valid[park_entry] <= 1'b1;
        ent_store[park_entry] <= park_store;
        ent_on_set[park_entry] <= park_on_set;
        ent_sent[park_entry] <= park_sent && !park_on_set;
        ent_ready[park_entry] <= 1'b0;
        ent_old[park_entry] <= park_old_now;
        ent_late[park_entry] <= park_late;
        ent_epoch[park_entry] <= park_epoch;
        ent_mshr[park_entry] <= park_mshr;
        ent_set[park_entry] <= park_line[7:0];
        ent_hold[park_entry] <= park_hold;
        ent_pay[park_entry] <= park_pay;
      end

      // links
      if (park_valid && park_on_set) begin
        if (reuse) begin
          ent_next[park_entry] <= sl_head_q;
        end else if (sl_ne_q && !(sp_pop && sl_head_q == sl_tail_q)) begin
          ent_next[sl_tail_q] <= park_entry;
        end
      end else if (park_valid) begin
        if (lst_ne_q[park_mshr] && !(pop_valid && pop_mshr == park_mshr && pop_last)) begin
          ent_next[lst_tail_q[park_mshr]] <= park_entry;
        end
      end
    end
  end

  // mshr lists
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lst_ne_q   <= {MSHRS{1'b0}};
      hd_store_q <= {MSHRS{1'b0}};
      hd_old_q   <= {MSHRS{1'b0}};
      hd_late_q  <= {MSHRS{1'b0}};
      for (i = 0; i < MSHRS; i = i + 1) begin
        lst_head_q[i] <= {PARK_W{1'b0}};
        lst_tail_q[i] <= {PARK_W{1'b0}};
        hd_epoch_q[i] <= 3'd0;
      end
    end else begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (epoch_adv && lst_ne_q[i] && hd_epoch_q[i] == fence_e) begin
          hd_old_q[i] <= 1'b1;
        end
      end

      if (pop_valid) begin
        if (pop_last) begin
          lst_ne_q[pop_mshr] <= 1'b0;
        end else begin
          lst_head_q[pop_mshr] <= pop_next;
          hd_store_q[pop_mshr] <= ent_store[pop_next];
          hd_epoch_q[pop_mshr] <= ent_epoch[pop_next];
          hd_old_q[pop_mshr]   <= pop_next_old;
          hd_late_q[pop_mshr]  <= ent_late[pop_next];
        end
      end

      if (park_valid && !park_on_set) begin
        lst_ne_q[park_mshr]   <= 1'b1;
        lst_tail_q[park_mshr] <= park_entry;
        if (!lst_ne_q[park_mshr] || (pop_valid && pop_mshr == park_mshr && pop_last)) begin
          lst_head_q[park_mshr] <= park_entry;
          hd_store_q[park_mshr] <= park_store;
          hd_epoch_q[park_mshr] <= park_epoch;
          hd_old_q[park_mshr]   <= park_old_now;
          hd_late_q[park_mshr]  <= park_late;
        end
      end

      // a new read serves every group on the list
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (reread[i]) begin
          hd_late_q[i] <= 1'b0;
        end
      end
    end
  end

  // set list
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_ne_q <= 1'b0;
      sl_head_q <= {PARK_W{1'b0}};
      sl_tail_q <= {PARK_W{1'b0}};
      sp_fly_q <= 1'b0;
      sp_entry_q <= {PARK_W{1'b0}};
    end else begin
      sp_fly_q <= sp_pop;
      if (sp_pop) begin
        sp_entry_q <= sl_head_q;
        if (sl_head_q == sl_tail_q) begin
          sl_ne_q <= 1'b0;
        end else begin
          sl_head_q <= ent_next[sl_head_q];
        end
      end

      // a set-park replay that parks again goes back to the head
      if (park_valid && park_on_set) begin
        sl_ne_q <= 1'b1;
        if (reuse) begin
          sl_head_q <= park_entry;
          if (!sl_ne_q) begin
            sl_tail_q <= park_entry;
          end
        end else begin
          sl_tail_q <= park_entry;
          if (!sl_ne_q || (sp_pop && sl_head_q == sl_tail_q)) begin
            sl_head_q <= park_entry;
          end
        end
      end
    end
  end

  // payload slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pay_valid <= {PAYLOADS{1'b0}};
    end else begin
      if (pop_pay_free) begin
        pay_valid[ent_pay[pop_entry]] <= 1'b0;
      end
      if (sp_pay_free) begin
        pay_valid[ent_pay[sp_entry_q]] <= 1'b0;
      end
      if (park_valid && park_store) begin
        pay_valid[park_pay] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (park_valid && park_store) begin
      pay_data[park_pay] <= park_wdata;
      pay_wbe[park_pay]  <= park_wbe;
    end
  end

  // lane info and tag
  spw_sram_1r1w #(
      .DEPTH (PARK),
      .WIDTH (223),
      .ADDR_W(PARK_W)
  ) u_info (
      .clk    (clk),
      .rd_en  (info_rd_en),
      .rd_addr(info_rd_addr),
      .rd_data(info_rd_data),
      .wr_en  (park_valid),
      .wr_addr(park_entry),
      .wr_data({park_line[32:8], park_info})
  );

  // outputs
  genvar m;
  generate
    for (m = 0; m < MSHRS; m = m + 1) begin : g_head
      assign lst_head[m*PARK_W+:PARK_W] = lst_head_q[m];
      assign lst_single[m] = lst_head_q[m] == lst_tail_q[m];
      assign hd_epoch[m*3+:3] = hd_epoch_q[m];
    end
  endgenerate

  assign lst_nonempty = lst_ne_q;
  assign hd_store = hd_store_q;
  assign hd_old = hd_old_q;
  assign hd_late = hd_late_q;
  assign sl_ready = sl_ne_q && ent_ready[sl_head_q] && !sp_fly_q;
  assign sl_head = sl_head_q;

  assign fld_store = ent_store[fld_entry];
  assign fld_epoch = ent_epoch[fld_entry];
  assign fld_old = ent_old[fld_entry];
  assign fld_hold = ent_hold[fld_entry];
  assign fld_set = ent_set[fld_entry];
  assign fld_wdata = pay_data[ent_pay[fld_entry]];
  assign fld_wbe = pay_wbe[ent_pay[fld_entry]];

  // set lookup and epoch summaries
  reg set_hit;

  always @* begin
    set_hit = 1'b0;
    unans_new = 8'd0;
    unans_old = 8'd0;
    unsent_new = 8'd0;
    unsent_old = 8'd0;
    store_old = 8'd0;
    for (i = 0; i < PARK; i = i + 1) begin
      if (ent_valid[i] && ent_on_set[i] && ent_set[i] == t_set) begin
        set_hit = 1'b1;
      end
      if (ent_valid[i] && !ent_store[i]) begin
        if (ent_old[i]) begin
          unans_old[ent_epoch[i]] = 1'b1;
          if (!ent_sent[i]) begin
            unsent_old[ent_epoch[i]] = 1'b1;
          end
        end else begin
          unans_new[ent_epoch[i]] = 1'b1;
          if (!ent_sent[i]) begin
            unsent_new[ent_epoch[i]] = 1'b1;
          end
        end
      end
      if (ent_valid[i] && ent_store[i] && ent_old[i]) begin
        store_old[ent_epoch[i]] = 1'b1;
      end
    end
  end

  // mshrs with an unsent load group on their list
  // The flags are registered and include a park at the same edge, so they
  // may stay set one cycle after the group is sent but never miss one.
  reg [MSHRS-1:0] unsent_next;

  always @* begin
    unsent_next = {MSHRS{1'b0}};
    for (i = 0; i < PARK; i = i + 1) begin
      if (ent_valid[i] && !ent_on_set[i] && !ent_store[i] && !ent_sent[i]) begin
        unsent_next[ent_mshr[i]] = 1'b1;
      end
    end
    if (park_valid && !park_on_set && !park_store && !park_sent) begin
      unsent_next[park_mshr] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lst_unsent <= {MSHRS{1'b0}};
    end else begin
      lst_unsent <= unsent_next;
    end
  end

  // the set-park replay in T is the head of its set
  assign set_parked = set_hit && !sp_fly_q;
  assign parked_store = |(ent_valid & ent_store);
  assign pool_busy = |ent_valid;

endmodule
