module tb_fe;

  // the shared includes also hold the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  `include "spw_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SEEDS[4] = '{1, 7, 42, 1234};
  localparam int REQUESTS_PER_SEED = 1500;
  localparam int STALL_LIMIT = 2000;
  localparam int CYCLE_LIMIT = 400000;
  localparam longint WINDOW_BYTES = 64'd262144;
  localparam longint WAY_BYTES = 64'd32768;

  localparam int ERR_MISALIGNED = 0;
  localparam int ERR_SPAD_RANGE = 1;
  localparam int ERR_NO_WAYS = 2;
  localparam int ERR_BAD_ATOMIC = 3;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  logic req_valid;
  logic req_ready;
  logic [SPW_ID_W-1:0] req_id;
  logic [SPW_OP_W-1:0] req_op;
  logic [SPW_AMO_W-1:0] req_amo_op;
  logic [SPW_SCOPE_W-1:0] req_scope;
  logic [SPW_FENCE_W-1:0] req_fence_kind;
  logic [SPW_LANES-1:0] req_lane_mask;
  logic [SPW_LANES*SPW_ADDR_W-1:0] req_addr;
  logic [SPW_LANES*SPW_WORD_W-1:0] req_wdata;
  logic [SPW_LANES*SPW_STRB_W-1:0] req_wstrb;
  logic [SPW_LANES*SPW_WORD_W-1:0] req_cmp;
  logic [SPW_WAY_W-1:0] cfg_ways;
  logic [SPW_SPAD_BASE_W-1:0] cfg_spad_base;
  logic carve_hold;
  logic fence_busy;
  logic wb_admit_ok;
  logic fe_store_wait;
  logic fe_d_new;
  logic fe_valid;
  logic [SPW_PK_W-1:0] fe_kind;
  logic [SPW_ID_W-1:0] fe_id;
  logic [SPW_LINE_ADDR_W-1:0] fe_line;
  logic [SPW_LANES-1:0] fe_c_lanes;
  logic [SPW_LANES-1:0] fe_s_lanes;
  logic [SPW_LANES-1:0] fe_e_lanes;
  logic [SPW_SELS_W-1:0] fe_sel;
  logic [SPW_LINE_W-1:0] fe_c_wdata;
  logic [SPW_LINE_BYTES-1:0] fe_c_wbe;
  logic [SPW_BANKS-1:0] fe_c_wr_banks;
  logic [SPW_BANKS-1:0] fe_s_rd_banks;
  logic [SPW_BANKS-1:0] fe_s_wr_banks;
  logic [SPW_BANKS*SPW_ROW_W-1:0] fe_s_rows;
  logic [SPW_BANKS*SPW_BANK_W-1:0] fe_s_wdata;
  logic [SPW_BANKS*SPW_BANK_BYTES-1:0] fe_s_wbe;
  logic fe_last;
  logic fe_tried;
  logic fe_grant;
  logic fe_try;
  logic t_try_return;
  logic fe_rel_valid;
  logic [SPW_FENCE_W-1:0] fe_rel_kind;
  logic [SPW_SCOPE_W-1:0] fe_rel_scope;
  logic [SPW_ID_W-1:0] fe_rel_id;
  logic fence_rel_accept;
  logic [SPW_SCOPE_W-1:0] fe_acq_scope;
  logic fe_err_valid;
  logic [3:0] fe_err_bits;
  logic [SPW_ADDR_W-1:0] fe_err_addr;
  logic fe_idle;
  logic fe_amo_valid;
  logic [SPW_AMO_W-1:0] fe_amo_op;
  logic [SPW_SCOPE_W-1:0] fe_amo_scope;
  logic [31:0] fe_amo_c_lanes;
  logic [31:0] fe_amo_s_lanes;
  logic [32*38-1:0] fe_amo_addr;
  logic [1023:0] fe_amo_wdata;
  logic [1023:0] fe_amo_cmp;
  logic amo_done;

  spw_fe dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .pin_rst_n       (rst_n),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req_id          (req_id),
      .req_op          (req_op),
      .req_amo_op      (req_amo_op),
      .req_scope       (req_scope),
      .req_fence_kind  (req_fence_kind),
      .req_lane_mask   (req_lane_mask),
      .req_addr        (req_addr),
      .req_wdata       (req_wdata),
      .req_wstrb       (req_wstrb),
      .req_cmp         (req_cmp),
      .cfg_ways        (cfg_ways),
      .cfg_spad_base   (cfg_spad_base),
      .carve_hold      (carve_hold),
      .fence_busy      (fence_busy),
      .wb_admit_ok     (wb_admit_ok),
      .fe_store_wait   (fe_store_wait),
      .fe_d_new        (fe_d_new),
      .fe_valid        (fe_valid),
      .fe_kind         (fe_kind),
      .fe_id           (fe_id),
      .fe_line         (fe_line),
      .fe_c_lanes      (fe_c_lanes),
      .fe_s_lanes      (fe_s_lanes),
      .fe_e_lanes      (fe_e_lanes),
      .fe_sel          (fe_sel),
      .fe_c_wdata      (fe_c_wdata),
      .fe_c_wbe        (fe_c_wbe),
      .fe_c_wr_banks   (fe_c_wr_banks),
      .fe_s_rd_banks   (fe_s_rd_banks),
      .fe_s_wr_banks   (fe_s_wr_banks),
      .fe_s_rows       (fe_s_rows),
      .fe_s_wdata      (fe_s_wdata),
      .fe_s_wbe        (fe_s_wbe),
      .fe_last         (fe_last),
      .fe_tried        (fe_tried),
      .fe_grant        (fe_grant),
      .fe_try          (fe_try),
      .t_try_return    (t_try_return),
      .fe_rel_valid    (fe_rel_valid),
      .fe_rel_kind     (fe_rel_kind),
      .fe_rel_scope    (fe_rel_scope),
      .fe_rel_id       (fe_rel_id),
      .fence_rel_accept(fence_rel_accept),
      .fe_acq_scope    (fe_acq_scope),
      .fe_err_valid    (fe_err_valid),
      .fe_err_bits     (fe_err_bits),
      .fe_err_addr     (fe_err_addr),
      .fe_amo_valid    (fe_amo_valid),
      .fe_amo_op       (fe_amo_op),
      .fe_amo_scope    (fe_amo_scope),
      .fe_amo_c_lanes  (fe_amo_c_lanes),
      .fe_amo_s_lanes  (fe_amo_s_lanes),
      .fe_amo_addr     (fe_amo_addr),
      .fe_amo_wdata    (fe_amo_wdata),
      .fe_amo_cmp      (fe_amo_cmp),
      .amo_done        (amo_done),
      .fe_idle         (fe_idle)
  );

  class Bundle;
    bit [3:0] kind;
    bit [31:0] c;
    bit [31:0] s;
    bit [31:0] e;
    bit [32:0] line;
    bit [9:0] rows[16];
    bit [15:0] rd_banks;
    bit [15:0] s_wr_banks;
    bit [15:0] c_wr_banks;
    bit [31:0] rest;
    bit [127:0] c_be;
    bit [7:0] c_data[128];
    bit [255:0] s_be;
    bit [7:0] s_data[256];
  endclass

  class Request;
    bit [SPW_ID_W-1:0] id;
    bit [SPW_OP_W-1:0] op;
    bit [SPW_AMO_W-1:0] amo_op;
    bit [SPW_SCOPE_W-1:0] scope;
    bit [SPW_FENCE_W-1:0] fence_kind;
    bit [31:0] mask;
    bit [39:0] addr[32];
    bit [31:0] wdata[32];
    bit [3:0] wstrb[32];
    bit [31:0] cache;
    bit [31:0] spad;
    bit [31:0] err;
    bit [3:0] err_bits;
    bit [39:0] err_addr;
    bit [31:0] pending;
    bit [31:0] issued;
    bit [31:0] rest;
    bit [31:0] tried;
    Bundle shown;
    bit first;
    int bundles;
    int want_bundles;
    int accept_cycle;
    bit d_free_at_accept;

    function new();
      want_bundles = -1;
      first = 1'b1;
    endfunction

    function bit is_release();
      return op == SPW_OP_FENCE && fence_kind != SPW_FENCE_ACQUIRE;
    endfunction
  endclass


  // model state
  Request wait_q[$];
  Request current;
  Request port_req;
  bit expect_d_new;
  int cycle = 0;
  int stall = 0;
  int next_id = 0;
  int accepted = 0;
  int completed = 0;
  int bundles_seen = 0;
  int multi_bundle_requests = 0;
  int error_lanes_seen = 0;
  int store_waits = 0;
  int fence_waits = 0;
  int tries_seen = 0;
  int returns_seen = 0;
  bit flight = 1'b0;
  bit [31:0] flight_lanes;

  // stimulus knobs
  int grant_pct = 70;
  int try_pct = 30;
  int accept_pct = 60;
  int request_pct = 80;
  int admit_low = 0;
  int busy_left = 0;
  int hold_left = 0;
  bit hold_change = 1'b0;
  bit directed = 1'b0;
  bit [32:0] hot_lines[4];
  bit [9:0] hot_rows[4];
  bit [3:0] hot_banks[4];

  function automatic bit pct(int p);
    return $urandom_range(99) < 32'(p);
  endfunction

  // region decode, written from the address map
  function automatic void decode(Request r);
    longint unsigned base = longint'(cfg_spad_base) << 18;
    longint unsigned size = WINDOW_BYTES - WAY_BYTES * longint'(cfg_ways);
    longint unsigned a;
    bit seen = 1'b0;
    r.cache = 0;
    r.spad = 0;
    r.err = 0;
    r.err_bits = 0;
    r.err_addr = 0;
    if (r.op == SPW_OP_FENCE) return;
    for (int i = 0; i < 32; i++) begin
      int cause = -1;
      if (!r.mask[i]) continue;
      a = longint'(r.addr[i]);
      if (a % 4 != 0) cause = ERR_MISALIGNED;
      else if (a >= base && a < base + WINDOW_BYTES) begin
        if (a - base >= size) cause = ERR_SPAD_RANGE;
        else r.spad[i] = 1'b1;
      end else if (cfg_ways == 0) cause = ERR_NO_WAYS;
      else r.cache[i] = 1'b1;
      if (cause < 0 && r.op == SPW_OP_ATOMIC && r.amo_op > SPW_AMO_FADD) begin
        cause = ERR_BAD_ATOMIC;
        r.spad[i] = 1'b0;
        r.cache[i] = 1'b0;
      end
      if (cause >= 0) begin
        r.err[i] = 1'b1;
        r.err_bits[cause] = 1'b1;
        if (!seen) r.err_addr = r.addr[i];
        seen = 1'b1;
      end
    end
    r.pending = r.cache | r.spad;
  endfunction

  // expected bundle, written from the grouping rule
  function automatic Bundle expect_bundle(Request r);
    Bundle b = new;
    int low_cache = -1;
    bit store = r.op == SPW_OP_STORE;
    for (int i = 0; i < 32; i++) begin
      if (r.pending[i] && r.cache[i]) begin
        low_cache = i;
        break;
      end
    end
    if (low_cache >= 0) begin
      b.line = r.addr[low_cache][39:7];
      for (int i = 0; i < 32; i++) begin
        if (r.pending[i] && r.cache[i] && r.addr[i][39:7] == b.line) b.c[i] = 1'b1;
      end
    end
    for (int bank = 0; bank < 16; bank++) begin
      int low_spad = -1;
      if (low_cache >= 0 && (bank / 8) == int'(b.line[0])) continue;
      for (int i = 0; i < 32; i++) begin
        if (r.pending[i] && r.spad[i] && int'(r.addr[i][7:4]) == bank) begin
          low_spad = i;
          break;
        end
      end
      if (low_spad < 0) continue;
      b.rows[bank] = r.addr[low_spad][17:8];
      for (int i = 0; i < 32; i++) begin
        if (r.pending[i] && r.spad[i] && int'(r.addr[i][7:4]) == bank && r.addr[i][17:8] == b.rows[bank]) begin
          b.s[i] = 1'b1;
          if (!store) b.rd_banks[bank] = 1'b1;
        end
      end
    end
    b.e = r.first ? r.err : 32'd0;
    if (r.op == SPW_OP_FENCE) b.kind = SPW_PK_ACQUIRE;
    else if (low_cache < 0) b.kind = SPW_PK_SPAD;
    else b.kind = store ? SPW_PK_STORE : SPW_PK_LOAD;
    b.rest = r.pending & ~(b.c | b.s);

    // lane order, so a later lane overwrites an earlier one
    if (store) begin
      for (int i = 0; i < 32; i++) begin
        for (int j = 0; j < 4; j++) begin
          if (!r.wstrb[i][j]) continue;
          if (b.c[i]) begin
            int k = int'(r.addr[i][6:2]) * 4 + j;
            b.c_be[k] = 1'b1;
            b.c_data[k] = r.wdata[i][8*j+:8];
            b.c_wr_banks[int'(b.line[0])*8+k/16] = 1'b1;
          end else if (b.s[i]) begin
            int k = int'(r.addr[i][7:4]) * 16 + int'(r.addr[i][3:2]) * 4 + j;
            b.s_be[k] = 1'b1;
            b.s_data[k] = r.wdata[i][8*j+:8];
            b.s_wr_banks[k/16] = 1'b1;
          end
        end
      end
    end
    return b;
  endfunction

  task automatic fail(string what);
    $display("cycle %0d: %s", cycle, what);
    $fatal(1, "FAIL");
  endtask

  // compare the presented bundle with the model
  task automatic check_bundle(Request r);
    Bundle b = r.shown;
    bit [15:0] spad_banks = 16'd0;
    if (b == null) begin
      if (fe_valid) fail("bundle presented while D waits for a try");
      return;
    end
    if (!fe_valid) fail("no bundle presented for the request in D");
    if (fe_tried != ((fe_c_lanes & r.tried) != 0)) fail("tried flag wrong");
    if (fe_id != r.id) fail($sformatf("bundle id %0d, expected %0d", fe_id, r.id));
    if (fe_kind != b.kind) fail($sformatf("kind %0d, expected %0d", fe_kind, b.kind));
    if (fe_c_lanes != b.c) fail($sformatf("cache lanes %h, expected %h", fe_c_lanes, b.c));
    if (fe_s_lanes != b.s) fail($sformatf("scratchpad lanes %h, expected %h", fe_s_lanes, b.s));
    if (fe_e_lanes != b.e) fail($sformatf("error lanes %h, expected %h", fe_e_lanes, b.e));
    if (fe_last != (r.rest == 0)) fail("last flag wrong");
    if (b.c != 0 && fe_line != b.line) fail("line wrong");
    if (fe_s_rd_banks != b.rd_banks) fail($sformatf("read banks %h, expected %h", fe_s_rd_banks, b.rd_banks));
    if (fe_s_wr_banks != b.s_wr_banks) fail($sformatf("spad write banks %h, expected %h", fe_s_wr_banks, b.s_wr_banks));
    if (fe_c_wr_banks != b.c_wr_banks) fail($sformatf("cache write banks %h, expected %h", fe_c_wr_banks, b.c_wr_banks));
    if (b.kind == SPW_PK_ACQUIRE && fe_acq_scope != r.scope) fail("acquire scope wrong");
    for (int i = 0; i < 32; i++) begin
      bit [5:0] want = (b.c[i] || b.s[i]) ? r.addr[i][7:2] : 6'd0;
      if (b.s[i]) spad_banks[r.addr[i][7:4]] = 1'b1;
      if (fe_sel[i*6+:6] != want) fail($sformatf("lane %0d select %h, expected %h", i, fe_sel[i*6+:6], want));
    end
    for (int bank = 0; bank < 16; bank++) begin
      if (spad_banks[bank] && fe_s_rows[bank*10+:10] != b.rows[bank]) fail($sformatf("bank %0d row wrong", bank));
    end
    if (fe_c_wbe != b.c_be) fail($sformatf("cache byte enables %h, expected %h", fe_c_wbe, b.c_be));
    if (fe_s_wbe != b.s_be) fail($sformatf("spad byte enables %h, expected %h", fe_s_wbe, b.s_be));
    for (int k = 0; k < 128; k++) begin
      if (b.c_be[k] && fe_c_wdata[k*8+:8] != b.c_data[k]) fail($sformatf("cache image byte %0d wrong", k));
    end
    for (int k = 0; k < 256; k++) begin
      if (b.s_be[k] && fe_s_wdata[k*8+:8] != b.s_data[k]) fail($sformatf("spad image byte %0d wrong", k));
    end

    // the rule itself, independent of the model above
    for (int bank = 0; bank < 16; bank++) begin
      if (fe_c_lanes != 0 && (bank / 8) == int'(fe_line[0]) && spad_banks[bank]) fail("scratchpad group on a cache bank");
    end
    for (int i = 0; i < 32; i++) begin
      if ((fe_c_lanes[i] || fe_s_lanes[i] || fe_e_lanes[i]) && r.issued[i]) fail($sformatf("lane %0d issued twice", i));
    end
  endtask

  // address generation, concentrated on a few lines, rows and banks
  function automatic bit [39:0] cache_address();
    bit [39:0] a;
    if (pct(80)) a = {hot_lines[$urandom_range(3)], 5'($urandom_range(31)), 2'b00};
    else a = {8'($urandom()), $urandom()} & 40'hff_ffff_fffc;
    if (a[39:18] == cfg_spad_base) a[39] = !a[39];
    return a;
  endfunction

  function automatic bit [39:0] spad_address(bit beyond);
    bit [17:0] offset;
    int top = 8 - int'(cfg_ways);
    if (beyond) offset = {3'(top + $urandom_range(cfg_ways - 1)), 15'($urandom())} & 18'h3fffc;
    else if (pct(85)) offset = {hot_rows[$urandom_range(3)], hot_banks[$urandom_range(3)], 2'($urandom()), 2'b00};
    else offset = 18'($urandom()) & 18'h3fffc;
    if (!beyond && int'(offset[17:15]) >= top) offset[17:15] = 3'($urandom_range(top - 1));
    return {cfg_spad_base, offset};
  endfunction

  function automatic Request random_request();
    Request r = new;
    int kind = $urandom_range(99);
    int shape = $urandom_range(99);
    r.id = 6'(next_id);
    next_id++;
    r.amo_op = 4'($urandom());
    r.scope = 2'($urandom());
    r.fence_kind = 2'($urandom_range(2));
    if (kind < 42) r.op = SPW_OP_LOAD;
    else if (kind < 84) r.op = SPW_OP_STORE;
    else if (kind < 89) r.op = SPW_OP_ATOMIC;
    else r.op = SPW_OP_FENCE;
    if (shape < 45) r.mask = 32'hffff_ffff;
    else if (shape < 80) r.mask = $urandom();
    else if (shape < 95) r.mask = 32'd1 << $urandom_range(31);
    else r.mask = 32'd0;
    if (pct(30)) begin
      for (int i = 0; i < 4; i++) hot_lines[i] = {$urandom(), 1'($urandom())};
      for (int i = 0; i < 4; i++) hot_rows[i] = 10'($urandom());
      for (int i = 0; i < 4; i++) hot_banks[i] = 4'($urandom());
    end
    for (int i = 0; i < 32; i++) begin
      int where = $urandom_range(99);
      if (where < 45) r.addr[i] = cache_address();
      else if (where < 90 || cfg_ways == 0) r.addr[i] = spad_address(1'b0);
      else if (where < 94) r.addr[i] = spad_address(1'b1);
      else if (where < 97) r.addr[i] = cache_address() | 40'($urandom_range(1, 3));
      else r.addr[i] = {8'($urandom()), $urandom()};
      r.wdata[i] = $urandom();
      r.wstrb[i] = pct(60) ? 4'hf : 4'($urandom());
    end
    return r;
  endfunction

  task automatic drive_request(Request r);
    req_valid = 1'b1;
    req_id = r.id;
    req_op = r.op;
    req_amo_op = r.amo_op;
    req_scope = r.scope;
    req_fence_kind = r.fence_kind;
    req_lane_mask = r.mask;
    for (int i = 0; i < 32; i++) begin
      req_addr[i*40+:40] = r.addr[i];
      req_wdata[i*32+:32] = r.wdata[i];
      req_wstrb[i*4+:4] = r.wstrb[i];
      req_cmp[i*32+:32] = ~r.wdata[i];
    end
  endtask

  // inputs for this cycle, driven after the falling edge
  task automatic drive_cycle(bit allow_new);
    if (port_req == null && allow_new && pct(request_pct) && hold_left == 0) port_req = random_request();
    if (port_req != null) begin
      drive_request(port_req);
    end else begin
      req_valid = 1'b0;
      req_op = 2'($urandom());
      req_lane_mask = $urandom();
    end
    fe_grant = fe_valid && pct(grant_pct);
    fe_try = fe_grant && fe_kind == SPW_PK_LOAD && !fe_tried && pct(try_pct);
    t_try_return = flight && pct(50);
    fence_rel_accept = fe_rel_valid && pct(accept_pct);
    amo_done = fe_amo_valid && !fe_d_new && pct(grant_pct);
    fence_busy = fence_rel_accept || busy_left != 0;
    if (admit_low != 0) admit_low--;
    else if (!directed && pct(3)) admit_low = $urandom_range(1, 20);
    wb_admit_ok = admit_low == 0;
  endtask

  // carve-out: hold the port, wait for idle, change the map
  task automatic step_carve();
    if (hold_left != 0) begin
      if (fe_idle && !hold_change) begin
        cfg_ways = 3'($urandom_range(6));
        cfg_spad_base = pct(50) ? 22'($urandom_range(3)) : 22'($urandom());
        hold_change = 1'b1;
      end
      if (hold_change) hold_left--;
      carve_hold = hold_left != 0;
    end else if (!directed && pct(1)) begin
      hold_left = $urandom_range(1, 6);
      hold_change = 1'b0;
      carve_hold = 1'b1;
    end else begin
      carve_hold = 1'b0;
    end
  endtask

  // model step for the cycle just evaluated
  task automatic check_cycle();
    bit ready_want;
    bit wait_want;
    bit grant;
    bit leave = 1'b0;

    if (!rst_n) begin
      if (req_ready) fail("req_ready high in reset");
      return;
    end

    ready_want = wait_q.size() == 0 && !(current != null && current.is_release()) && !carve_hold && !fence_busy &&
                 (req_op != SPW_OP_STORE || wb_admit_ok) && (req_op != SPW_OP_FENCE || current == null);
    if (req_ready != ready_want) fail($sformatf("req_ready %0d, expected %0d", req_ready, ready_want));
    wait_want = !wb_admit_ok && (wait_q.size() != 0 ? wait_q[0].op == SPW_OP_STORE : req_valid && req_op == SPW_OP_STORE);
    if (fe_store_wait != wait_want) fail("fe_store_wait wrong");
    if (wait_want) store_waits++;
    if (req_valid && req_op == SPW_OP_FENCE && !req_ready && current != null && !current.is_release()) fence_waits++;
    if (fe_d_new != expect_d_new) fail($sformatf("fe_d_new %0d, expected %0d", fe_d_new, expect_d_new));
    if (fe_idle != (current == null && wait_q.size() == 0)) fail("fe_idle wrong");

    // request in d
    grant = fe_valid && fe_grant;
    if (current == null) begin
      if (fe_valid || fe_rel_valid || fe_amo_valid) fail("bundle presented with D empty");
    end else if (current.op == SPW_OP_ATOMIC) begin
      // an atomic request is handed to the atomic unit whole
      if (fe_valid || fe_rel_valid || !fe_amo_valid) fail("atomic request not presented");
      if (fe_id != current.id || fe_amo_op != current.amo_op || fe_amo_scope != current.scope)
        fail("atomic fields wrong");
      if (fe_amo_c_lanes != current.cache || fe_amo_s_lanes != current.spad || fe_e_lanes != current.err)
        fail($sformatf("atomic lanes %h %h %h, expected %h %h %h", fe_amo_c_lanes, fe_amo_s_lanes,
                       fe_e_lanes, current.cache, current.spad, current.err));
      for (int i = 0; i < 32; i++) begin
        if (!current.mask[i]) continue;
        if (fe_amo_addr[i*38+:38] != current.addr[i][39:2] || fe_amo_wdata[i*32+:32] != current.wdata[i]
            || fe_amo_cmp[i*32+:32] != ~current.wdata[i])
          fail($sformatf("atomic lane %0d payload wrong", i));
      end
      if (fe_err_valid != (fe_d_new && current.err != 0)) fail("fe_err_valid wrong for an atomic");
      if (fe_err_valid && (fe_err_bits != current.err_bits || fe_err_addr != current.err_addr))
        fail("atomic error report wrong");
      if (amo_done) begin
        leave = 1'b1;
        error_lanes_seen += $countones(current.err);
      end
    end else if (current.is_release()) begin
      if (fe_valid || !fe_rel_valid) fail("release not presented");
      if (fe_rel_id != current.id || fe_rel_kind != current.fence_kind || fe_rel_scope != current.scope) fail("release fields wrong");
      leave = fence_rel_accept;
    end else begin
      bit [31:0] back = flight && t_try_return ? flight_lanes : 32'd0;
      bit try_now = grant && fe_try;
      bit was_shown = current.shown != null;
      if (fe_rel_valid) fail("release flag on a bundle");
      check_bundle(current);
      if (fe_err_valid != (grant && fe_e_lanes != 0)) fail("fe_err_valid wrong");
      if (fe_err_valid && (fe_err_bits != current.err_bits || fe_err_addr != current.err_addr))
        fail($sformatf("error report %h %h, expected %h %h", fe_err_bits, fe_err_addr, current.err_bits, current.err_addr));
      if (back != 0) begin
        if ((back & current.tried) != 0) fail("lanes returned twice");
        current.issued &= ~back;
        current.tried |= back;
        returns_seen++;
      end
      if (try_now) tries_seen++;
      if (grant) begin
        bundles_seen++;
        current.issued |= fe_c_lanes | fe_s_lanes | fe_e_lanes;
        current.first = 1'b0;
        current.bundles++;
        error_lanes_seen += $countones(fe_e_lanes);
        if (current.bundles > 64) fail("more than 64 bundles");
      end

      // next bundle, grouped from the lanes pending before this cycle's return
      // returned lanes wait while any other lane is pending
      if ((grant || !was_shown) && current.rest != 0) begin
        bit [31:0] hidden = (current.rest & ~current.tried) != 0 ? current.rest & current.tried : 32'd0;
        current.pending = current.rest & ~hidden;
        current.shown = expect_bundle(current);
        current.rest = current.shown.rest | hidden | back;
      end else begin
        if (grant) current.shown = null;
        current.rest |= back;
      end

      if ((grant || !was_shown) && current.shown == null && current.rest == 0 && !try_now) begin
        leave = 1'b1;
        if (current.op != SPW_OP_FENCE && current.issued != current.mask) fail("lanes not covered exactly once");
        if (current.want_bundles >= 0 && current.bundles != current.want_bundles)
          fail($sformatf("request took %0d bundles, the rule needs %0d", current.bundles, current.want_bundles));
        if (current.want_bundles >= 0 && current.d_free_at_accept && grant_pct == 100
            && cycle - current.accept_cycle != current.want_bundles)
          fail($sformatf("request finished %0d cycles after acceptance", cycle - current.accept_cycle));
        if (current.bundles > 1) multi_bundle_requests++;
      end
    end
    flight = fe_valid && fe_grant && fe_try;
    flight_lanes = fe_c_lanes;
    if (leave) begin
      current = null;
      completed++;
      stall = 0;
    end

    // port
    if (req_valid && req_ready) begin
      if (port_req == null) fail("accepted without a request");
      port_req.accept_cycle = cycle;
      port_req.d_free_at_accept = current == null && wait_q.size() == 0;
      decode(port_req);
      wait_q.push_back(port_req);
      port_req = null;
      accepted++;
      stall = 0;
    end

    // entry into d
    expect_d_new = 1'b0;
    if (current == null && wait_q.size() != 0 && (wait_q[0].op != SPW_OP_STORE || wb_admit_ok)) begin
      current = wait_q.pop_front();
      expect_d_new = 1'b1;
      if (current.op != SPW_OP_ATOMIC && !current.is_release()) begin
        current.shown = expect_bundle(current);
        current.rest  = current.shown.rest;
      end
    end
    if (wait_q.size() > 1) fail("more than one request waiting");
    if (wait_q.size() != 0 && wait_q[0].op == SPW_OP_FENCE) fail("fence left waiting for D");

    if (busy_left != 0) busy_left--;
    if (fence_rel_accept) busy_left = $urandom_range(0, 8);
  endtask

  task automatic reset_model();
    wait_q.delete();
    current = null;
    expect_d_new = 1'b0;
    busy_left = 0;
    flight = 1'b0;
  endtask

  // one process drives and checks every cycle
  bit allow_new = 1'b1;

  always @(negedge clk) begin
    step_carve();
    drive_cycle(allow_new);
    #1;
    check_cycle();
    cycle++;
    stall++;
    if (stall > STALL_LIMIT) begin
      $display("req_valid %0d req_ready %0d carve_hold %0d fence_busy %0d fe_idle %0d fe_valid %0d fe_rel_valid %0d accepted %0d",
               req_valid, req_ready, carve_hold, fence_busy, fe_idle, fe_valid, fe_rel_valid, accepted);
      fail("watchdog: no progress");
    end
    if (cycle > CYCLE_LIMIT) fail("watchdog: cycle limit");
  end

  // one directed request, D empty, every bundle granted at once
  task automatic run_directed(Request r, int want);
    allow_new = 1'b0;
    while (!fe_idle || port_req != null) @(posedge clk);
    @(posedge clk);
    r.want_bundles = want;
    port_req = r;
    while (port_req != null || !fe_idle) @(posedge clk);
  endtask

  task automatic directed_tests();
    Request r;
    directed = 1'b1;
    grant_pct = 100;
    try_pct = 0;
    allow_new = 1'b0;
    while (carve_hold || hold_left != 0 || !fe_idle || port_req != null) @(posedge clk);
    admit_low = 0;
    cfg_ways = 3'd2;
    cfg_spad_base = 22'h000005;

    // 32 lanes on one scratchpad bank, 32 rows
    r = new;
    r.id = 6'd60;
    r.op = SPW_OP_LOAD;
    r.mask = 32'hffff_ffff;
    for (int i = 0; i < 32; i++) r.addr[i] = {cfg_spad_base, 10'(i * 5), 4'd9, 2'(i), 2'b00};
    run_directed(r, 32);

    // 32 lanes on one scratchpad bank, 4 rows
    r = new;
    r.id = 6'd61;
    r.op = SPW_OP_STORE;
    r.mask = 32'hffff_ffff;
    for (int i = 0; i < 32; i++) begin
      r.addr[i] = {cfg_spad_base, 10'(100 + i % 4), 4'd3, 2'(i / 8), 2'b00};
      r.wdata[i] = $urandom();
      r.wstrb[i] = 4'($urandom());
    end
    run_directed(r, 4);

    // 32 lanes on one cache bank, 32 lines of one parity
    r = new;
    r.id = 6'd62;
    r.op = SPW_OP_STORE;
    r.mask = 32'hffff_ffff;
    for (int i = 0; i < 32; i++) begin
      r.addr[i] = {25'(1000 + i), 7'(2 * i), 1'b1, 3'd2, 2'(i), 2'b00};
      r.wdata[i] = $urandom();
      r.wstrb[i] = 4'hf;
    end
    run_directed(r, 32);

    // 32 lanes on one cache line, colliding words
    r = new;
    r.id = 6'd63;
    r.op = SPW_OP_STORE;
    r.mask = 32'hffff_ffff;
    for (int i = 0; i < 32; i++) begin
      r.addr[i] = {33'h1_2345_6789, 5'($urandom_range(3)), 2'b00};
      r.wdata[i] = $urandom();
      r.wstrb[i] = 4'($urandom());
    end
    run_directed(r, 1);

    // cache line on banks 0-7 holds back scratchpad lanes of bank 3
    r = new;
    r.id = 6'd59;
    r.op = SPW_OP_LOAD;
    r.mask = 32'hffff_ffff;
    for (int i = 0; i < 16; i++) r.addr[i] = {33'h0_0abc_de00, 5'(i), 2'b00};
    for (int i = 16; i < 32; i++) r.addr[i] = {cfg_spad_base, 10'(i), 4'd3, 2'd0, 2'b00};
    run_directed(r, 17);

    // scratchpad lanes on banks 8-15 issue with the cache group
    r = new;
    r.id = 6'd58;
    r.op = SPW_OP_LOAD;
    r.mask = 32'hffff_ffff;
    for (int i = 0; i < 16; i++) r.addr[i] = {33'h0_0abc_de00, 5'(i), 2'b00};
    for (int i = 16; i < 32; i++) r.addr[i] = {cfg_spad_base, 10'd7, 4'(8 + i % 8), 2'(i / 8), 2'b00};
    run_directed(r, 1);

    // empty load and an all-error request
    r = new;
    r.id = 6'd57;
    r.op = SPW_OP_LOAD;
    r.mask = 32'd0;
    run_directed(r, 1);
    r = new;
    r.id = 6'd56;
    r.op = SPW_OP_LOAD;
    r.mask = 32'hffff_ffff;
    for (int i = 0; i < 32; i++) r.addr[i] = {cfg_spad_base, 3'd7, 15'(i * 4)};
    run_directed(r, 1);

    directed = 1'b0;
  endtask

  initial begin
    automatic int seed;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    req_valid = 1'b0;
    req_id = '0;
    req_op = '0;
    req_amo_op = '0;
    req_scope = '0;
    req_fence_kind = '0;
    req_lane_mask = '0;
    req_addr = '0;
    req_wdata = '0;
    req_wstrb = '0;
    req_cmp = '0;
    fe_grant = 1'b0;
    fe_try = 1'b0;
    t_try_return = 1'b0;
    fence_rel_accept = 1'b0;
    amo_done = 1'b0;
    fence_busy = 1'b0;
    carve_hold = 1'b0;
    wb_admit_ok = 1'b1;
    cfg_ways = 3'd3;
    cfg_spad_base = 22'd1;

    foreach (SEEDS[n]) begin
      automatic int start = accepted;
      void'($urandom(SEEDS[n] + seed));
      grant_pct = 30 + 35 * (n % 3);
      accept_pct = 20 + 30 * n;
      request_pct = 50 + 15 * n;

      // reset, mid-traffic after the first seed
      @(posedge clk);
      #2;
      rst_n = 1'b0;
      reset_model();
      repeat (4) @(posedge clk);
      #2;
      rst_n = 1'b1;
      allow_new = 1'b1;
      while (accepted - start < REQUESTS_PER_SEED) @(posedge clk);
      $display("seed %0d: %0d requests, %0d bundles, %0d multi-bundle, %0d error lanes, %0d store-wait cycles", SEEDS[n],
               accepted - start, bundles_seen, multi_bundle_requests, error_lanes_seen, store_waits);
    end

    directed_tests();
    repeat (5) @(posedge clk);
    if (multi_bundle_requests < 100 || error_lanes_seen < 100 || store_waits < 20 || returns_seen < 100
        || fence_waits < 20)
      fail("stimulus too thin");
    $display("%0d tries, %0d returned, %0d cycles of fences held at the port", tries_seen, returns_seen,
             fence_waits);
    $display("%0d requests accepted, %0d completed, %0d bundles", accepted, completed, bundles_seen);
    $display("PASS");
    $finish;
  end

endmodule
