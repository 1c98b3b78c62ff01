module spw_fe (
    clk,
    rst_n,
    pin_rst_n,
    req_valid,
    req_ready,
    req_id,
    req_op,
    req_amo_op,
    req_scope,
    req_fence_kind,
    req_lane_mask,
    req_addr,
    req_wdata,
    req_wstrb,
    req_cmp,
    cfg_ways,
    cfg_spad_base,
    carve_hold,
    fence_busy,
    wb_admit_ok,
    fe_store_wait,
    fe_d_new,
    fe_valid,
    fe_kind,
    fe_id,
    fe_line,
    fe_c_lanes,
    fe_s_lanes,
    fe_e_lanes,
    fe_sel,
    fe_c_wdata,
    fe_c_wbe,
    fe_c_wr_banks,
    fe_s_rd_banks,
    fe_s_wr_banks,
    fe_s_rows,
    fe_s_wdata,
    fe_s_wbe,
    fe_last,
    fe_tried,
    fe_grant,
    fe_try,
    t_try_return,
    fe_rel_valid,
    fe_rel_kind,
    fe_rel_scope,
    fe_rel_id,
    fence_rel_accept,
    fe_acq_scope,
    fe_err_valid,
    fe_err_bits,
    fe_err_addr,
    fe_amo_valid,
    fe_amo_op,
    fe_amo_scope,
    fe_amo_c_lanes,
    fe_amo_s_lanes,
    fe_amo_addr,
    fe_amo_wdata,
    fe_amo_cmp,
    amo_done,
    fe_idle
);

  // the shared includes also hold the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  `include "spw_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter TRAINING = 1;
  // reduced only for unit layout
  parameter LANES = SPW_LANES;

  localparam SELS_W = LANES * SPW_SEL_W;
  localparam WADDR_W = SPW_ADDR_W - 2;
  localparam ERR_W = 4;
  localparam ERR_MISALIGNED = 0;
  localparam ERR_SPAD_RANGE = 1;
  localparam ERR_NO_WAYS = 2;
  localparam ERR_BAD_ATOMIC = 3;

  input wire clk;
  input wire rst_n;
  input wire pin_rst_n;
  input wire req_valid;
  output wire req_ready;
  input wire [SPW_ID_W-1:0] req_id;
  input wire [SPW_OP_W-1:0] req_op;
  input wire [SPW_AMO_W-1:0] req_amo_op;
  input wire [LANES*SPW_WORD_W-1:0] req_cmp;
  input wire [SPW_SCOPE_W-1:0] req_scope;
  input wire [SPW_FENCE_W-1:0] req_fence_kind;
  input wire [LANES-1:0] req_lane_mask;
  input wire [LANES*SPW_ADDR_W-1:0] req_addr;
  input wire [LANES*SPW_WORD_W-1:0] req_wdata;
  input wire [LANES*SPW_STRB_W-1:0] req_wstrb;
  input wire [SPW_WAY_W-1:0] cfg_ways;
  input wire [SPW_SPAD_BASE_W-1:0] cfg_spad_base;
  input wire carve_hold;
  input wire fence_busy;
  input wire wb_admit_ok;
  output wire fe_store_wait;
  output reg fe_d_new;
  output wire fe_valid;
  output reg [SPW_PK_W-1:0] fe_kind;
  output wire [SPW_ID_W-1:0] fe_id;
  output reg [SPW_LINE_ADDR_W-1:0] fe_line;
  output reg [LANES-1:0] fe_c_lanes;
  output reg [LANES-1:0] fe_s_lanes;
  output reg [LANES-1:0] fe_e_lanes;
  output reg [SELS_W-1:0] fe_sel;
  output wire [SPW_LINE_W-1:0] fe_c_wdata;
  output wire [SPW_LINE_BYTES-1:0] fe_c_wbe;
  output reg [SPW_BANKS-1:0] fe_c_wr_banks;
  output reg [SPW_BANKS-1:0] fe_s_rd_banks;
  output reg [SPW_BANKS-1:0] fe_s_wr_banks;
  output reg [SPW_BANKS*SPW_ROW_W-1:0] fe_s_rows;
  output wire [SPW_BANKS*SPW_BANK_W-1:0] fe_s_wdata;
  output wire [SPW_BANKS*SPW_BANK_BYTES-1:0] fe_s_wbe;
  output reg fe_last;
  output wire fe_tried;
  input wire fe_grant;
  input wire fe_try;
  input wire t_try_return;
  output wire fe_rel_valid;
  output wire [SPW_FENCE_W-1:0] fe_rel_kind;
  output wire [SPW_SCOPE_W-1:0] fe_rel_scope;
  output wire [SPW_ID_W-1:0] fe_rel_id;
  input wire fence_rel_accept;
  output wire [SPW_SCOPE_W-1:0] fe_acq_scope;
  output wire fe_err_valid;
  output reg [ERR_W-1:0] fe_err_bits;
  output reg [SPW_ADDR_W-1:0] fe_err_addr;
  output wire fe_amo_valid;
  output wire [SPW_AMO_W-1:0] fe_amo_op;
  output wire [SPW_SCOPE_W-1:0] fe_amo_scope;
  output wire [LANES-1:0] fe_amo_c_lanes;
  output wire [LANES-1:0] fe_amo_s_lanes;
  output wire [LANES*WADDR_W-1:0] fe_amo_addr;
  output wire [LANES*SPW_WORD_W-1:0] fe_amo_wdata;
  output wire [LANES*SPW_WORD_W-1:0] fe_amo_cmp;
  input wire amo_done;

  output wire fe_idle;

  integer lane;
  integer bank;
  integer slot;
  integer position;

  // skid entry
  reg skid_valid;
  reg [SPW_ID_W-1:0] skid_id;
  reg [SPW_OP_W-1:0] skid_op;
  reg [SPW_SCOPE_W-1:0] skid_scope;
  reg [LANES-1:0] skid_lane_mask;
  reg [LANES*SPW_ADDR_W-1:0] skid_addr;
  reg [LANES*SPW_WORD_W-1:0] skid_wdata;
  reg [LANES*SPW_STRB_W-1:0] skid_wstrb;
  reg [SPW_AMO_W-1:0] skid_amo_op;
  reg [LANES*SPW_WORD_W-1:0] skid_cmp;

  // skid select copies
  // At 32 lanes skid_valid would select about 3,500 source bits. The header
  // and each lane take their own copy, and every copy is updated from its own
  // output so that synthesis cannot merge the equal flops.
  reg skid_head_sel;
  reg [LANES-1:0] skid_lane_sel;

  // request in d
  reg d_valid;
  reg [SPW_ID_W-1:0] d_id;
  reg [SPW_OP_W-1:0] d_op;
  reg [SPW_SCOPE_W-1:0] d_scope;
  reg [SPW_FENCE_W-1:0] d_fence_kind;
  reg d_release;
  reg d_amo;
  reg [SPW_AMO_W-1:0] d_amo_op;
  reg [LANES*SPW_WORD_W-1:0] d_cmp;

  reg [LANES-1:0] d_cache;
  reg [LANES-1:0] d_spad;
  reg [LANES-1:0] d_rest;
  reg [LANES-1:0] d_tried;
  reg d_bundle;
  reg try_in_t;
  reg [LANES-1:0] try_lanes;
  reg [LANES*WADDR_W-1:0] d_addr;
  reg [LANES*SPW_WORD_W-1:0] d_wdata;
  reg [LANES*SPW_STRB_W-1:0] d_wstrb;
  reg ready_q;

  // port and source selection
  // a store is refused at the port, not in the skid, while admission is not
  // met, so its one-bank bound counts from a point where the FIFO has room
  wire port_admit = req_op != SPW_OP_STORE || wb_admit_ok;
  // A fence is taken only while D is empty, so that it enters D in the next
  // cycle instead of waiting in the skid behind a request that still issues
  // groups, has a try in T or returned lanes, or is an atomic. Its bounds
  // count from acceptance. Behind an acquire, and behind the request that
  // followed one, the empty D cycle goes to an older op that they passed.
  wire port_fence_ok = req_op != SPW_OP_FENCE || !d_valid;
  // the unit's own reset lags the reset pin by three edges, so the pin
  // closes the port at once
  wire port_open = pin_rst_n && ready_q && !carve_hold && !fence_busy && port_admit && port_fence_ok;
  wire port_take = req_valid && port_open;
  wire src_valid = skid_valid || port_take;
  wire [SPW_ID_W-1:0] src_id = skid_head_sel ? skid_id : req_id;
  wire [SPW_OP_W-1:0] src_op = skid_head_sel ? skid_op : req_op;
  wire [SPW_SCOPE_W-1:0] src_scope = skid_head_sel ? skid_scope : req_scope;
  // the skid never holds a fence, so the fence kind is taken from the port
  wire [SPW_FENCE_W-1:0] src_fence_kind = req_fence_kind;
  wire [SPW_AMO_W-1:0] src_amo_op = skid_head_sel ? skid_amo_op : req_amo_op;

  reg [LANES-1:0] src_lane_mask;
  reg [LANES*SPW_ADDR_W-1:0] src_addr;
  reg [LANES*SPW_WORD_W-1:0] src_wdata;
  reg [LANES*SPW_STRB_W-1:0] src_wstrb;
  reg [LANES*SPW_WORD_W-1:0] src_cmp;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (skid_lane_sel[lane]) begin
        src_lane_mask[lane] = skid_lane_mask[lane];
        src_addr[lane*SPW_ADDR_W+:SPW_ADDR_W] = skid_addr[lane*SPW_ADDR_W+:SPW_ADDR_W];
        src_wdata[lane*SPW_WORD_W+:SPW_WORD_W] = skid_wdata[lane*SPW_WORD_W+:SPW_WORD_W];
        src_wstrb[lane*SPW_STRB_W+:SPW_STRB_W] = skid_wstrb[lane*SPW_STRB_W+:SPW_STRB_W];
        src_cmp[lane*SPW_WORD_W+:SPW_WORD_W] = skid_cmp[lane*SPW_WORD_W+:SPW_WORD_W];
      end else begin
        src_lane_mask[lane] = req_lane_mask[lane];
        src_addr[lane*SPW_ADDR_W+:SPW_ADDR_W] = req_addr[lane*SPW_ADDR_W+:SPW_ADDR_W];
        src_wdata[lane*SPW_WORD_W+:SPW_WORD_W] = req_wdata[lane*SPW_WORD_W+:SPW_WORD_W];
        src_wstrb[lane*SPW_STRB_W+:SPW_STRB_W] = req_wstrb[lane*SPW_STRB_W+:SPW_STRB_W];
        src_cmp[lane*SPW_WORD_W+:SPW_WORD_W] = req_cmp[lane*SPW_WORD_W+:SPW_WORD_W];
      end
    end
  end


  wire src_store = src_op == SPW_OP_STORE;
  wire src_atomic = src_op == SPW_OP_ATOMIC;
  wire src_fence = src_op == SPW_OP_FENCE;
  wire src_release = src_fence && src_fence_kind != SPW_FENCE_ACQUIRE;
  wire src_amo_bad = src_amo_op > SPW_AMO_FADD;

  wire src_admit = !src_store || wb_admit_ok;

  // d hand-off
  // A request stays in D until its last try has passed T, so that a
  // returned group is issued again before any younger request.
  wire grant = fe_grant && fe_valid;
  wire returned = try_in_t && t_try_return;
  wire try_open = (grant && fe_try) || returned;
  wire groups_done = fe_last && (grant || !d_bundle) && !try_open;
  wire d_leave = d_valid && (d_release ? fence_rel_accept : (d_amo ? amo_done : groups_done));
  wire d_free = !d_valid || d_leave;
  wire enter = d_free && src_valid && src_admit;
  wire d_more = d_valid && !d_release && !fe_last;
  wire load_next = d_more && (grant || !d_bundle);
  wire [LANES-1:0] back_lanes = returned ? try_lanes : {LANES{1'b0}};

  // returned lanes
  // Lanes that came back from a try are left out of grouping while any other
  // lane is pending. A returned group waits for an MSHR, and it would hold
  // every later group of its request behind it.
  wire [LANES-1:0] d_untried = d_rest & ~d_tried;
  wire [LANES-1:0] d_hidden = (d_untried != {LANES{1'b0}}) ? d_rest & d_tried : {LANES{1'b0}};
  wire skid_valid_next = skid_valid ? !enter : port_take && !enter;
  wire d_valid_next = enter || (d_valid && !d_leave);
  wire d_release_next = enter ? src_release : d_valid && d_release && !d_leave;

  // region decode of the incoming request
  reg [7:0] spad_fit;
  reg [LANES-1:0] src_cache;
  reg [LANES-1:0] src_spad;
  reg [LANES-1:0] src_err;
  reg [ERR_W-1:0] src_err_bits;
  reg [SPW_ADDR_W-1:0] src_err_addr;
  reg [LANES*WADDR_W-1:0] src_waddr;
  reg [SPW_ADDR_W-1:0] address;
  reg active;
  reg misaligned;
  reg in_window;
  reg [LANES-1:0] err_first;
  reg [LANES-1:0] address_column;

  always @* begin
    for (slot = 0; slot < 8; slot = slot + 1) begin
      spad_fit[slot] = {1'b0, slot[2:0]} + {1'b0, cfg_ways} < 4'd8;
    end
    src_cache = {LANES{1'b0}};
    src_spad = {LANES{1'b0}};
    src_err = {LANES{1'b0}};
    src_err_bits = {ERR_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      address = src_addr[lane*SPW_ADDR_W+:SPW_ADDR_W];
      src_waddr[lane*WADDR_W+:WADDR_W] = address[SPW_ADDR_W-1:2];
      active = src_lane_mask[lane] && !src_fence;
      misaligned = address[1:0] != 2'b00;
      in_window = address[SPW_ADDR_W-1:SPW_SPAD_OFF_W] == cfg_spad_base;

      if (active && misaligned) begin
        src_err[lane] = 1'b1;
        src_err_bits[ERR_MISALIGNED] = 1'b1;
      end else if (active && in_window && !spad_fit[address[SPW_SPAD_OFF_W-1:SPW_WAY_BYTES_LOG2]]) begin
        src_err[lane] = 1'b1;
        src_err_bits[ERR_SPAD_RANGE] = 1'b1;
      end else if (active && !in_window && cfg_ways == {SPW_WAY_W{1'b0}}) begin
        src_err[lane] = 1'b1;
        src_err_bits[ERR_NO_WAYS] = 1'b1;
      end else if (active && src_atomic && (src_amo_bad || (TRAINING == 0 && !in_window))) begin
        src_err[lane] = 1'b1;
        src_err_bits[ERR_BAD_ATOMIC] = 1'b1;
      end else if (active) begin
        src_spad[lane]  = in_window;
        src_cache[lane] = !in_window;
      end
    end

    // lowest lane in error
    err_first = src_err & -src_err;
    for (position = 0; position < SPW_ADDR_W; position = position + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        address_column[lane] = src_addr[lane*SPW_ADDR_W+position];
      end
      src_err_addr[position] = |(err_first & address_column);
    end
  end

  // grouping
  // One grouping block serves both the next bundle of the request in D and
  // the first bundle of the request entering D. The choice depends only on
  // flops, so fe_grant reaches nothing but the register enables.
  wire [LANES*WADDR_W-1:0] g_addr = d_more ? d_addr : src_waddr;
  wire [LANES*SPW_STRB_W-1:0] g_strb = d_more ? d_wstrb : src_wstrb;
  wire [LANES-1:0] g_cache = d_more ? d_cache : src_cache;
  wire [LANES-1:0] g_spad = d_more ? d_spad : src_spad;
  wire [LANES-1:0] g_pending = d_more ? d_rest & ~d_hidden : src_cache | src_spad;
  wire g_store = d_more ? d_op == SPW_OP_STORE : src_store;

  reg [LANES-1:0] g_cache_pend;
  reg [LANES-1:0] g_spad_pend;
  reg [LANES-1:0] g_c_lanes;
  reg [LANES-1:0] g_s_lanes;
  reg [SPW_LINE_ADDR_W-1:0] g_line;
  reg g_has_cache;
  reg [SPW_BANKS*SPW_ROW_W-1:0] g_rows;
  reg [SPW_BANKS*LANES-1:0] g_bank_lanes;
  reg [LANES-1:0] g_writes;
  reg [SPW_BANKS-1:0] g_s_rd_banks;
  reg [SPW_BANKS-1:0] g_s_wr_banks;
  reg [SPW_BANKS-1:0] g_c_wr_banks;
  reg [LANES-1:0] line_first;
  reg [LANES-1:0] bank_pend;
  reg [LANES-1:0] bank_first;
  reg [LANES-1:0] lane_column;
  reg [SPW_ROW_W*LANES-1:0] row_columns;
  reg [WADDR_W-1:2] lane_addr;
  reg [SPW_BANK_SEL_W-1:0] lane_bank;
  reg [SPW_ROW_W-1:0] lane_row;

  // The lowest set lane of a mask is taken as mask & -mask. The negation maps
  // onto the flow's prefix adder, which keeps the searches below out of a
  // ripple chain across the lanes on the port-to-bundle path.
  always @* begin
    g_cache_pend = g_cache & g_pending;
    g_spad_pend  = g_spad & g_pending;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_addr = g_addr[lane*WADDR_W+2+:WADDR_W-2];
      for (bank = 0; bank < SPW_BANKS; bank = bank + 1) begin
        g_bank_lanes[bank*LANES+lane] = lane_addr[5:2] == bank[SPW_BANK_SEL_W-1:0];
      end
      g_writes[lane] = g_store && g_strb[lane*SPW_STRB_W+:SPW_STRB_W] != {SPW_STRB_W{1'b0}};
      for (position = 0; position < SPW_ROW_W; position = position + 1) begin
        row_columns[position*LANES+lane] = lane_addr[6+position];
      end
    end

    // lowest pending cacheable lane names the line
    g_has_cache = |g_cache_pend;
    line_first  = g_cache_pend & -g_cache_pend;
    for (position = 0; position < SPW_LINE_ADDR_W; position = position + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_column[lane] = g_addr[lane*WADDR_W+5+position];
      end
      g_line[position] = |(line_first & lane_column);
    end

    // lowest pending scratchpad lane of each bank names its row
    for (bank = 0; bank < SPW_BANKS; bank = bank + 1) begin
      bank_pend  = g_spad_pend & g_bank_lanes[bank*LANES+:LANES];
      bank_first = bank_pend & -bank_pend;
      for (position = 0; position < SPW_ROW_W; position = position + 1) begin
        g_rows[bank*SPW_ROW_W+position] = |(bank_first & row_columns[position*LANES+:LANES]);
      end
    end

    // members, banks of the cache line's parity are left to the cache group
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_addr = g_addr[lane*WADDR_W+2+:WADDR_W-2];
      lane_bank = lane_addr[5:2];
      lane_row = lane_addr[15:6];
      g_c_lanes[lane] = g_cache_pend[lane] && lane_addr[WADDR_W-1:5] == g_line;
      g_s_lanes[lane] = g_spad_pend[lane] && lane_row == g_rows[lane_bank*SPW_ROW_W+:SPW_ROW_W]
          && !(g_has_cache && lane_bank[SPW_BANK_SEL_W-1] == g_line[0]);
    end
    for (bank = 0; bank < SPW_BANKS; bank = bank + 1) begin
      g_s_rd_banks[bank] = !g_store && |(g_s_lanes & g_bank_lanes[bank*LANES+:LANES]);
      g_s_wr_banks[bank] = |(g_s_lanes & g_writes & g_bank_lanes[bank*LANES+:LANES]);
      g_c_wr_banks[bank] = |(g_c_lanes & g_writes & g_bank_lanes[bank*LANES+:LANES]);
    end
  end

  wire [LANES-1:0] g_rest = g_pending & ~(g_c_lanes | g_s_lanes);
  wire [SPW_PK_W-1:0] g_kind = !g_has_cache ? SPW_PK_SPAD : g_store ? SPW_PK_STORE : SPW_PK_LOAD;

  // port
  // rst_n gates req_ready so that the port is closed while the unit is in
  // reset and open in the first cycle after it.
  assign req_ready = rst_n && port_open;
  assign fe_store_wait = !wb_admit_ok && (skid_valid ? skid_op == SPW_OP_STORE : req_valid && req_op == SPW_OP_STORE);
  assign fe_idle = !d_valid && !skid_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
      skid_head_sel <= 1'b0;
      skid_lane_sel <= {LANES{1'b0}};
      ready_q <= 1'b1;
    end else begin
      skid_valid <= skid_valid_next;
      skid_head_sel <= (skid_head_sel || port_take) && !enter;
      skid_lane_sel <= (skid_lane_sel | {LANES{port_take}}) & {LANES{!enter}};
      // Hold the port closed behind a release until spw_fence takes it;
      // fence_busy closes it from then on.
      ready_q <= !skid_valid_next && !d_release_next;
    end
  end

  always @(posedge clk) begin
    if (port_take && !enter) begin
      skid_id <= req_id;
      skid_op <= req_op;
      skid_scope <= req_scope;
      skid_lane_mask <= req_lane_mask;
      skid_addr <= req_addr;
      skid_wdata <= req_wdata;
      skid_wstrb <= req_wstrb;
      skid_amo_op <= req_amo_op;
      skid_cmp <= req_cmp;

    end
  end

  // d control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
      d_release <= 1'b0;
      d_amo <= 1'b0;
      d_op <= SPW_OP_LOAD;
      d_cache <= {LANES{1'b0}};
      d_spad <= {LANES{1'b0}};
      d_rest <= {LANES{1'b0}};
      d_tried <= {LANES{1'b0}};
      d_bundle <= 1'b0;
      try_in_t <= 1'b0;
      try_lanes <= {LANES{1'b0}};
      fe_d_new <= 1'b0;
      fe_kind <= SPW_PK_NONE;
      fe_c_lanes <= {LANES{1'b0}};
      fe_s_lanes <= {LANES{1'b0}};
      fe_e_lanes <= {LANES{1'b0}};
      fe_c_wr_banks <= {SPW_BANKS{1'b0}};
      fe_s_rd_banks <= {SPW_BANKS{1'b0}};
      fe_s_wr_banks <= {SPW_BANKS{1'b0}};
      fe_last <= 1'b0;
      fe_err_bits <= {ERR_W{1'b0}};
    end else begin
      d_valid   <= d_valid_next;
      d_release <= d_release_next;
      if (enter) begin
        d_amo <= src_atomic;
      end

      fe_d_new <= enter;

      if (enter) begin
        d_op <= src_op;
        d_cache <= src_cache;
        d_spad <= src_spad;
        fe_e_lanes <= src_err;
        fe_err_bits <= src_err_bits;
      end else if (grant) begin
        fe_e_lanes <= {LANES{1'b0}};
      end

      if (enter && (src_fence || src_atomic)) begin
        fe_kind <= (src_release || src_atomic) ? SPW_PK_NONE : SPW_PK_ACQUIRE;
        fe_c_lanes <= {LANES{1'b0}};
        fe_s_lanes <= {LANES{1'b0}};
        fe_c_wr_banks <= {SPW_BANKS{1'b0}};
        fe_s_rd_banks <= {SPW_BANKS{1'b0}};
        fe_s_wr_banks <= {SPW_BANKS{1'b0}};
        d_rest <= {LANES{1'b0}};
        fe_last <= 1'b1;
      end else if (enter || load_next) begin
        fe_kind <= g_kind;
        fe_c_lanes <= g_c_lanes;
        fe_s_lanes <= g_s_lanes;
        fe_c_wr_banks <= g_c_wr_banks;
        fe_s_rd_banks <= g_s_rd_banks;
        fe_s_wr_banks <= g_s_wr_banks;
        d_rest <= g_rest | (d_more ? d_hidden : {LANES{1'b0}}) | back_lanes;
        fe_last <= (g_rest | (d_more ? d_hidden : {LANES{1'b0}}) | back_lanes) == {LANES{1'b0}};
      end else if (returned) begin
        d_rest  <= d_rest | try_lanes;
        fe_last <= 1'b0;
      end

      // tries in flight and lanes returned once
      if (enter) begin
        d_bundle <= !(src_release || src_atomic);
      end else if (load_next) begin
        d_bundle <= 1'b1;
      end else if (grant) begin
        d_bundle <= 1'b0;
      end
      try_in_t <= grant && fe_try;
      if (grant && fe_try) begin
        try_lanes <= fe_c_lanes;
      end
      if (enter) begin
        d_tried <= {LANES{1'b0}};
      end else begin
        d_tried <= d_tried | back_lanes;
      end
    end
  end

  // d payload
  always @(posedge clk) begin
    if (enter) begin
      d_id <= src_id;
      d_scope <= src_scope;
      d_fence_kind <= src_fence_kind;
      d_addr <= src_waddr;
      d_wdata <= src_wdata;
      d_wstrb <= src_wstrb;
      d_amo_op <= src_amo_op;
      d_cmp <= src_cmp;

      fe_err_addr <= src_err_addr;
    end
    if (enter || load_next) begin
      fe_line   <= g_line;
      fe_s_rows <= g_rows;
    end
  end

  // bundle outputs
  assign fe_valid = d_valid && d_bundle;
  assign fe_tried = |(fe_c_lanes & d_tried);
  assign fe_id = d_id;
  assign fe_acq_scope = d_scope;
  assign fe_rel_valid = d_valid && d_release;
  assign fe_rel_kind = d_fence_kind;
  assign fe_rel_scope = d_scope;
  assign fe_rel_id = d_id;
  assign fe_err_valid = (grant || (fe_d_new && d_amo)) && fe_e_lanes != {LANES{1'b0}};

  // atomic request, held in D until spw_amo has performed or sent every lane
  assign fe_amo_valid = d_valid && d_amo;
  assign fe_amo_op = d_amo_op;
  assign fe_amo_scope = d_scope;
  assign fe_amo_c_lanes = d_cache;
  assign fe_amo_s_lanes = d_spad;
  assign fe_amo_addr = d_addr;
  assign fe_amo_wdata = d_wdata;
  assign fe_amo_cmp = d_cmp;

  wire [LANES-1:0] bundle_lanes = fe_c_lanes | fe_s_lanes;
  wire bundle_parity = fe_line[0];
  wire bundle_has_cache = fe_c_lanes != {LANES{1'b0}};

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      fe_sel[lane*SPW_SEL_W+:SPW_SEL_W] = {SPW_SEL_W{bundle_lanes[lane]}}
          & d_addr[lane*WADDR_W+:SPW_SEL_W];
    end
  end

  // store image over all 16 banks
  // Cache lanes sit on the line's parity half and scratchpad lanes on the
  // other half, so one image serves both groups. Per byte the highest lane
  // with its strobe set wins.
  localparam IMAGE_WORDS = SPW_BANKS * SPW_BANK_BYTES / SPW_STRB_W;

  wire image_store = d_op == SPW_OP_STORE;
  wire [LANES-1:0] image_lanes = bundle_lanes & {LANES{image_store}};

  // winning bytes of each lane
  // A lane byte wins when no higher lane of the bundle writes that byte of
  // the same word, so at most one lane wins each image byte and the image
  // needs no priority chain per byte.
  localparam BANK_WORDS = 1 << SPW_WORD_SEL_W;

  reg [LANES*IMAGE_WORDS-1:0] lane_word;
  reg [LANES*SPW_STRB_W-1:0] lane_wins;
  reg [SPW_BANKS-1:0] bank_hot;
  reg [BANK_WORDS-1:0] word_hot;
  reg [SPW_STRB_W-1:0] overwritten;
  integer word;
  integer other;
  integer column;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (bank = 0; bank < SPW_BANKS; bank = bank + 1) begin
        bank_hot[bank] = d_addr[lane*WADDR_W+SPW_WORD_SEL_W+:SPW_BANK_SEL_W]
            == bank[SPW_BANK_SEL_W-1:0];
      end
      for (word = 0; word < BANK_WORDS; word = word + 1) begin
        word_hot[word] = image_lanes[lane]
            && d_addr[lane*WADDR_W+:SPW_WORD_SEL_W] == word[SPW_WORD_SEL_W-1:0];
      end
      for (bank = 0; bank < SPW_BANKS; bank = bank + 1) begin
        lane_word[lane*IMAGE_WORDS+bank*BANK_WORDS+:BANK_WORDS] = word_hot & {BANK_WORDS{bank_hot[bank]}};
      end

      overwritten = {SPW_STRB_W{1'b0}};
      for (other = lane + 1; other < LANES; other = other + 1) begin
        if (image_lanes[other]
            && d_addr[other*WADDR_W+:SPW_SEL_W] == d_addr[lane*WADDR_W+:SPW_SEL_W]) begin
          overwritten = overwritten | d_wstrb[other*SPW_STRB_W+:SPW_STRB_W];
        end
      end
      lane_wins[lane*SPW_STRB_W+:SPW_STRB_W] = d_wstrb[lane*SPW_STRB_W+:SPW_STRB_W] & ~overwritten;
    end
  end

  // lane data by bit position
  reg [SPW_WORD_W*LANES-1:0] wdata_columns;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (column = 0; column < SPW_WORD_W; column = column + 1) begin
        wdata_columns[column*LANES+lane] = d_wdata[lane*SPW_WORD_W+column];
      end
    end
  end

  // one-hot byte select per image slot
  wire [SPW_BANKS*SPW_BANK_BYTES-1:0] image_be;
  wire [SPW_BANKS*SPW_BANK_W-1:0] image_data;

  genvar byte_slot;
  genvar bit_slot;
  generate
    for (
        byte_slot = 0; byte_slot < SPW_BANKS * SPW_BANK_BYTES; byte_slot = byte_slot + 1
    ) begin : g_image
      localparam integer WORD = byte_slot / SPW_STRB_W;
      localparam integer BYTE = byte_slot % SPW_STRB_W;
      reg [LANES-1:0] pick;
      integer pick_lane;

      always @* begin
        for (pick_lane = 0; pick_lane < LANES; pick_lane = pick_lane + 1) begin
          pick[pick_lane] = lane_word[pick_lane*IMAGE_WORDS+WORD]
              && lane_wins[pick_lane*SPW_STRB_W+BYTE];
        end
      end

      assign image_be[byte_slot] = |pick;

      for (bit_slot = 0; bit_slot < 8; bit_slot = bit_slot + 1) begin : g_bit
        assign image_data[byte_slot*8+bit_slot] =
            |(pick & wdata_columns[(BYTE*8+bit_slot)*LANES+:LANES]);
      end
    end
  endgenerate

  localparam HALF_BYTES = SPW_BANKS * SPW_BANK_BYTES / 2;
  localparam HALF_W = SPW_BANKS * SPW_BANK_W / 2;

  wire [HALF_BYTES-1:0] cache_be = bundle_parity ? image_be[2*HALF_BYTES-1:HALF_BYTES] : image_be[HALF_BYTES-1:0];
  wire [2*HALF_BYTES-1:0] cache_half = bundle_parity ? {{HALF_BYTES{1'b1}}, {HALF_BYTES{1'b0}}} : {{HALF_BYTES{1'b0}}, {HALF_BYTES{1'b1}}};

  assign fe_c_wdata = bundle_parity ? image_data[2*HALF_W-1:HALF_W] : image_data[HALF_W-1:0];
  assign fe_c_wbe   = cache_be & {HALF_BYTES{bundle_has_cache}};
  assign fe_s_wdata = image_data;
  assign fe_s_wbe   = image_be & ~(cache_half &{2 * HALF_BYTES{bundle_has_cache}});

endmodule
