module spw_fe_chk #(
    parameter int LANES = 32
) (
    input logic clk,
    input logic rst_n,
    input logic pin_rst_n,

    input logic                req_valid,
    input logic                req_ready,
    input logic [         5:0] req_id,
    input logic [         1:0] req_op,
    input logic [         3:0] req_amo_op,
    input logic [         1:0] req_scope,
    input logic [         1:0] req_fence_kind,
    input logic [   LANES-1:0] req_lane_mask,
    input logic [LANES*40-1:0] req_addr,
    input logic [LANES*32-1:0] req_wdata,
    input logic [ LANES*4-1:0] req_wstrb,
    input logic [LANES*32-1:0] req_cmp,

    input logic [ 2:0] cfg_ways,
    input logic [21:0] cfg_spad_base,
    input logic        carve_hold,
    input logic        fence_busy,
    input logic        wb_admit_ok,
    input logic        fe_store_wait,

    input logic               fe_d_new,
    input logic               fe_valid,
    input logic [        3:0] fe_kind,
    input logic [        5:0] fe_id,
    input logic [       32:0] fe_line,
    input logic [  LANES-1:0] fe_c_lanes,
    input logic [  LANES-1:0] fe_s_lanes,
    input logic [  LANES-1:0] fe_e_lanes,
    input logic [LANES*6-1:0] fe_sel,
    input logic [     1023:0] fe_c_wdata,
    input logic [      127:0] fe_c_wbe,
    input logic [       15:0] fe_c_wr_banks,
    input logic [       15:0] fe_s_rd_banks,
    input logic [       15:0] fe_s_wr_banks,
    input logic [      159:0] fe_s_rows,
    input logic [     2047:0] fe_s_wdata,
    input logic [      255:0] fe_s_wbe,
    input logic               fe_last,
    input logic               fe_tried,
    input logic               fe_grant,
    input logic               fe_try,
    input logic               t_try_return,
    input logic               d_valid,
    input logic               d_release,
    input logic               d_amo,
    input logic               d_leave,
    input logic               skid_valid,
    input logic [        1:0] skid_op,

    input logic       fe_rel_valid,
    input logic [1:0] fe_rel_kind,
    input logic [1:0] fe_rel_scope,
    input logic [5:0] fe_rel_id,
    input logic       fence_rel_accept,
    input logic [1:0] fe_acq_scope,

    input logic        fe_err_valid,
    input logic [ 3:0] fe_err_bits,
    input logic [39:0] fe_err_addr,
    input logic        fe_idle,

    input logic             fe_amo_valid,
    input logic [LANES-1:0] fe_amo_c_lanes,
    input logic [LANES-1:0] fe_amo_s_lanes,
    input logic             amo_done
);

  localparam logic [3:0] PK_LOAD = 4'd1;
  localparam logic [3:0] PK_STORE = 4'd2;
  localparam logic [3:0] PK_SPAD = 4'd11;
  localparam logic [3:0] PK_ACQUIRE = 4'd12;
  localparam logic [1:0] OP_STORE = 2'd1;
  localparam logic [1:0] OP_FENCE = 2'd3;

  wire take = req_valid && req_ready;
  wire grant = fe_valid && fe_grant;
  wire [LANES-1:0] bundle = fe_c_lanes | fe_s_lanes | fe_e_lanes;
  wire has_cache = fe_c_lanes != '0;

  // shadow of accepted requests, head is the one in d
  logic [LANES*40-1:0] shadow_addr[2];
  logic [LANES-1:0] shadow_mask[2];
  logic [1:0] shadow_op[2];
  logic [5:0] shadow_id[2];
  logic shadow_head;
  wire [LANES*40-1:0] head_addr = shadow_addr[shadow_head];
  wire [LANES-1:0] head_mask = shadow_mask[shadow_head];

  // tries, tracked from the grant and the return at T
  logic try_flight;
  logic [LANES-1:0] flight_lanes;
  logic [LANES-1:0] returned_once;
  wire returned = try_flight && t_try_return;
  wire [LANES-1:0] back_lanes = returned ? flight_lanes : '0;
  wire try_open = (grant && fe_try) || returned;

  // a load or acquire request leaves once every lane has issued and no try
  // can still come back
  logic [LANES-1:0] issued;
  wire load_leave = d_valid && !d_release && !d_amo && (grant || !fe_valid)
      && ((issued | (grant ? bundle : '0)) == head_mask) && !try_open;
  wire leave = load_leave || (fe_rel_valid && fence_rel_accept) || (fe_amo_valid && amo_done);

  // the unit comes up with random state, so nothing is checked before its
  // reset has been seen at a clock edge
  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  logic [1:0] shadow_count;
  logic shadow_tail;
  logic first;

  // A request is decoded with the window and ways of the cycle in which it
  // enters D and keeps that decode while it stays there. A SPAD_BASE write
  // in the meantime applies only to later requests.
  logic [21:0] base_last;
  logic [ 2:0] ways_last;
  logic [21:0] held_base;
  logic [ 2:0] held_ways;
  logic        d_valid_last;
  logic        leave_last;
  wire  [21:0] decode_base = fe_d_new ? base_last : held_base;
  wire  [ 2:0] decode_ways = fe_d_new ? ways_last : held_ways;

  always @(posedge clk) begin
    base_last <= cfg_spad_base;
    ways_last <= cfg_ways;
    held_base <= decode_base;
    held_ways <= decode_ways;
    d_valid_last <= d_valid;
    leave_last <= leave;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count <= 2'd0;
      shadow_head <= 1'b0;
      shadow_tail <= 1'b0;
      issued <= '0;
      first <= 1'b1;
      try_flight <= 1'b0;
      flight_lanes <= '0;
      returned_once <= '0;
    end else begin
      shadow_count <= shadow_count + 2'(take) - 2'(leave);
      if (leave) shadow_head <= !shadow_head;
      if (take) begin
        shadow_tail <= !shadow_tail;
        shadow_addr[shadow_tail] <= req_addr;
        shadow_mask[shadow_tail] <= req_op == OP_FENCE ? '0 : req_lane_mask;
        shadow_op[shadow_tail] <= req_op;
        shadow_id[shadow_tail] <= req_id;
      end
      if (leave) begin
        issued <= '0;
        first  <= 1'b1;
        returned_once <= '0;
      end else begin
        issued <= (issued | (grant ? bundle : '0)) & ~back_lanes;
        if (grant) first <= 1'b0;
        returned_once <= returned_once | back_lanes;
      end
      try_flight <= grant && fe_try;
      if (grant) flight_lanes <= fe_c_lanes;
    end
  end


  // request channel
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !pin_rst_n || !armed)
      req_valid && !req_ready |=> req_valid && $stable(
      {req_id, req_op, req_amo_op, req_scope, req_fence_kind, req_lane_mask}
  ) && $stable(
      {req_addr, req_wdata, req_wstrb, req_cmp}
  ));

  a_fence_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      req_valid && req_op == OP_FENCE |-> req_fence_kind != 2'd3);

  a_hold_closes_port :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) carve_hold || fence_busy |-> !req_ready);

  a_release_closes_port :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) fe_rel_valid |-> !req_ready);

  // fences go straight into d, never through the skid
  a_fence_not_in_skid :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) skid_valid |-> skid_op != OP_FENCE);

  a_fence_into_d :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      take && req_op == OP_FENCE |=> fe_d_new && (fe_valid && fe_kind == PK_ACQUIRE || fe_rel_valid)
      && fe_id == $past(req_id));

  a_shadow_depth :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) shadow_count <= 2'd2);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) fe_idle == (shadow_count == 2'd0));

  a_store_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) fe_store_wait |-> !wb_admit_ok);

  // d occupancy
  a_d_new :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)fe_d_new |-> fe_valid || fe_rel_valid || fe_amo_valid);

  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      $onehot0({fe_valid, fe_rel_valid, fe_amo_valid}));

  a_d_new_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_d_new == (d_valid && (!d_valid_last || leave_last)));

  a_d_id :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_valid || fe_rel_valid || fe_amo_valid |-> shadow_count != 2'd0
      && fe_id == shadow_id[shadow_head]);

  // an atomic request waits in D whole, every lane in exactly one class
  a_amo_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_amo_valid |-> (fe_amo_c_lanes | fe_amo_s_lanes | fe_e_lanes) == head_mask
      && (fe_amo_c_lanes & fe_amo_s_lanes) == '0 && (fe_amo_c_lanes & fe_e_lanes) == '0
      && (fe_amo_s_lanes & fe_e_lanes) == '0);
  a_amo_done :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) amo_done && fe_amo_valid |=> !fe_amo_valid
      || fe_d_new);

  a_release_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_rel_valid && !fence_rel_accept |=> fe_rel_valid && $stable(
      {fe_rel_kind, fe_rel_scope, fe_rel_id}
  ));

  // bundle handshake
  a_bundle_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_valid && !fe_grant |=> fe_valid && $stable(
      {fe_kind, fe_id, fe_line, fe_c_lanes, fe_s_lanes, fe_e_lanes, fe_acq_scope}
  ) && $stable(
      {fe_sel, fe_c_wbe, fe_c_wr_banks, fe_s_rd_banks, fe_s_wr_banks, fe_s_rows, fe_s_wbe}
  ) && $stable(
      {fe_c_wdata, fe_s_wdata}
  ));

  a_last_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_valid && !fe_grant && !returned |=> $stable(fe_last));

  // tries
  a_leave_agrees :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) d_leave == leave);

  a_leave_no_try :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(d_leave && try_open));

  a_try_load :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !(grant && fe_try) || fe_kind == PK_LOAD);

  a_try_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !(grant && fe_try) || (fe_c_lanes & returned_once) == '0);

  a_return_once :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !returned || (flight_lanes & returned_once) == '0);

  a_return_only_try :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !t_try_return || try_flight);

  a_tried_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !fe_valid || fe_tried == ((fe_c_lanes & returned_once) != '0));

  a_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_valid |-> fe_kind inside {PK_LOAD, PK_STORE, PK_SPAD, PK_ACQUIRE});

  a_kind_cache :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_valid && fe_kind inside {PK_LOAD, PK_STORE} |-> has_cache);

  a_kind_spad :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) fe_valid && fe_kind == PK_SPAD |-> !has_cache);

  a_kind_store :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_valid && has_cache |-> (fe_kind == PK_STORE) == (shadow_op[shadow_head] == OP_STORE));

  a_acquire :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_valid && fe_kind == PK_ACQUIRE |-> bundle == '0 && fe_last
      && fe_c_wr_banks == 16'd0 && fe_s_rd_banks == 16'd0 && fe_s_wr_banks == 16'd0);

  // lane coverage
  a_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_valid |-> (fe_c_lanes & fe_s_lanes) == '0 && (fe_c_lanes & fe_e_lanes) == '0
      && (fe_s_lanes & fe_e_lanes) == '0);

  a_once :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) fe_valid |-> (bundle & issued) == '0);

  a_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) fe_valid |-> (bundle & ~head_mask) == '0);

  a_covered :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      grant && fe_last |-> (issued | bundle) == head_mask);

  a_errors_first :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) fe_valid && !first |-> fe_e_lanes == '0);

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_valid && !first |-> fe_c_lanes != '0 || fe_s_lanes != '0);

  a_err_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_err_valid == ((grant || (fe_d_new && fe_amo_valid)) && fe_e_lanes != '0));

  a_err_bits :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) fe_err_valid |-> fe_err_bits != 4'd0);

  logic [39:0] err_address;

  always_comb begin
    err_address = 40'd0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (fe_e_lanes[lane]) err_address = head_addr[lane*40+:40];
    end
  end

  a_err_addr :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) fe_err_valid |-> fe_err_addr == err_address);

  // banks
  wire [15:0] cache_half = fe_line[0] ? 16'hff00 : 16'h00ff;
  wire [15:0] spad_banks = fe_s_rd_banks | fe_s_wr_banks;

  a_cache_banks :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_valid |-> (fe_c_wr_banks & ~(has_cache ? cache_half : 16'h0000)) == 16'd0);

  a_spad_banks :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_valid && has_cache |-> (spad_banks & cache_half) == 16'd0);

  a_spad_rd_wr :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) fe_valid |-> (fe_s_rd_banks & fe_s_wr_banks) == 16'd0);

  a_cache_wbe :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fe_valid && fe_kind != PK_STORE |-> fe_c_wbe == 128'd0 && fe_c_wr_banks == 16'd0);

  // per-lane group and select consistency
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    wire [39:0] address = head_addr[lane*40+:40];
    wire [ 3:0] lane_bank = address[7:4];
    wire [ 5:0] lane_sel = fe_sel[lane*6+:6];

    a_sel :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        fe_valid && (fe_c_lanes[lane] || fe_s_lanes[lane]) |-> lane_sel == address[7:2]);

    a_sel_idle :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        fe_valid && !fe_c_lanes[lane] && !fe_s_lanes[lane] |-> lane_sel == 6'd0);

    a_cache_line :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        fe_valid && fe_c_lanes[lane] |-> address[39:7] == fe_line && address[1:0] == 2'd0
        && address[39:18] != decode_base && decode_ways != 3'd0);

    a_spad_row :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        fe_valid && fe_s_lanes[lane] |-> address[17:8] == fe_s_rows[lane_bank*10+:10]
        && address[39:18] == decode_base && address[1:0] == 2'd0);

    a_spad_bank :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        fe_valid && fe_s_lanes[lane] && fe_kind != PK_STORE && shadow_op[shadow_head] != OP_STORE
        |-> fe_s_rd_banks[lane_bank]);
  end

endmodule

// the skid select copies must track skid_valid
/* verilator lint_off DECLFILENAME */
module spw_fe_skid_chk #(
    parameter int LANES = 32
) (
    input logic        clk,
    input logic        rst_n,
    input logic        skid_valid,
    input logic        skid_head_sel,
    input logic [LANES-1:0] skid_lane_sel
);

  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  a_skid_copies :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      skid_head_sel == skid_valid && skid_lane_sel == {LANES{skid_valid}});

endmodule
/* verilator lint_on DECLFILENAME */
