module spw_tag_arb #(
    parameter TRAINING = 1,
    parameter LANES = 32
) (
    clk,
    rst_n,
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
    fe_acq_scope,
    fe_tried,
    fe_grant,
    fe_try,
    mshr_cr_avail,
    park_cr_avail,
    pay_cr_avail,
    fifo_cr_avail,
    wbb_cr_avail,
    mshr_freeing,
    bk_wq_avail,
    bk_hold,
    d_mshr_take,
    d_park_take,
    d_pay_take,
    d_fifo_take,
    d_wbb_take,
    d_wq_take,
    mshr_op_valid,
    mshr_op_kind,
    mshr_op_replay,
    mshr_op_setpark,
    mshr_op_mshr,
    mshr_op_line,
    mshr_op_way,
    mshr_op_epoch,
    mshr_op_old,
    mshr_op_err,
    mshr_op_info,
    mshr_op_wdata,
    mshr_op_wbe,
    mshr_op_hold,
    mshr_op_grant,
    wb_op_valid,
    wb_op_set,
    wb_op_way,
    wb_op_tag,
    wb_op_slot,
    wb_op_grant,
    fence_e,
    fence_acq_ok,
    d_acquire,
    d_acquire_scope,
    d_acquire_wait,
    fence_op_valid,
    fence_op_id,
    fence_op_err,
    fence_op_acq,
    fence_op_grant,
    swp_valid,
    swp_urgent,
    swp_set,
    swp_epoch,
    swp_grant,
    walk_valid,
    walk_set,
    walk_ways,
    walk_grant,
    amo_op_valid,
    amo_op_kind,
    amo_op_cache,
    amo_op_id,
    amo_op_line,
    amo_op_sel,
    amo_op_row,
    amo_op_lanes,
    amo_op_err,
    amo_op_data,
    amo_op_grant,
    fence_drain,
    d_tag_rd,
    d_set,
    d_busy,
    t_valid,
    t_busy,
    t_kind,
    t_fe,
    t_try,
    t_replay,
    t_tags,
    t_cache,
    t_mshr,
    t_line,
    t_set,
    t_way,
    t_epoch,
    t_old,
    t_err,
    t_id,
    t_c_lanes,
    t_s_lanes,
    t_e_lanes,
    t_sel,
    t_info,
    t_need,
    t_push,
    t_wbe_any,
    t_bank_wdata,
    t_bank_wbe,
    t_s_rd,
    t_s_wr,
    t_s_rows,
    t_slot,
    t_ways,
    t_res_mshr,
    t_res_park,
    t_res_pay,
    t_res_fifo,
    t_res_wbb,
    t_res_wq,
    t_amo_banks
);

  // the shared includes also hold the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  `include "spw_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  // lane fields, sized by LANES
  localparam SELS_W = LANES * SPW_SEL_W;
  localparam INFO_MASK_LSB = LANES * SPW_WIDX_W;
  localparam INFO_ID_LSB = INFO_MASK_LSB + LANES;
  localparam INFO_W = INFO_ID_LSB + SPW_ID_W;

  localparam SRC_MSHR = 0;
  localparam SRC_WB = 1;
  localparam SRC_FENCE = 2;
  localparam SRC_AMO = 3;
  localparam SRCS = 4;

  // request vector, highest priority first
  // A fence response op goes first in its class, so that a stream of fills
  // and replays cannot hold a release whose wait is over. During a drain,
  // claims go ahead of fills and replays of their class. A claim is offered
  // at most every other cycle, so a fill waits one cycle at most, while a
  // claim that loses its slot delays the rest of the drain.
  localparam REQ_SWP_URGENT = 0;
  localparam REQ_FE_ACQUIRED = 1;
  localparam REQ_FENCE_EARLY = 2;
  localparam REQ_DRAIN_EARLY = 3;
  localparam REQ_MSHR_EARLY = 4;
  localparam REQ_WB_EARLY = 5;
  localparam REQ_AMO_EARLY = 6;
  localparam REQ_FE = 7;
  localparam REQ_FENCE_LATE = 8;
  localparam REQ_DRAIN_LATE = 9;
  localparam REQ_MSHR_LATE = 10;
  localparam REQ_WB_LATE = 11;
  localparam REQ_AMO_LATE = 12;
  localparam REQ_SWP = 13;
  localparam REQ_WALK = 14;
  localparam REQS = 15;

  localparam HALF_BANKS = SPW_BANKS / 2;

  input wire clk;
  input wire rst_n;

  input wire fe_d_new;
  input wire fe_valid;
  input wire [SPW_PK_W-1:0] fe_kind;
  input wire [SPW_ID_W-1:0] fe_id;
  input wire [SPW_LINE_ADDR_W-1:0] fe_line;
  input wire [LANES-1:0] fe_c_lanes;
  input wire [LANES-1:0] fe_s_lanes;
  input wire [LANES-1:0] fe_e_lanes;
  input wire [SELS_W-1:0] fe_sel;
  input wire [SPW_LINE_W-1:0] fe_c_wdata;
  input wire [SPW_LINE_BYTES-1:0] fe_c_wbe;
  input wire [SPW_BANKS-1:0] fe_c_wr_banks;
  input wire [SPW_BANKS-1:0] fe_s_rd_banks;
  input wire [SPW_BANKS-1:0] fe_s_wr_banks;
  input wire [SPW_BANKS*SPW_ROW_W-1:0] fe_s_rows;
  input wire [SPW_BANKS*SPW_BANK_W-1:0] fe_s_wdata;
  input wire [SPW_BANKS*SPW_BANK_BYTES-1:0] fe_s_wbe;
  input wire [SPW_SCOPE_W-1:0] fe_acq_scope;
  input wire fe_tried;
  output wire fe_grant;
  output wire fe_try;

  input wire mshr_cr_avail;
  input wire park_cr_avail;
  input wire pay_cr_avail;
  input wire fifo_cr_avail;
  input wire wbb_cr_avail;
  input wire mshr_freeing;
  input wire [SPW_BANKS-1:0] bk_wq_avail;
  input wire [SPW_BANKS-1:0] bk_hold;
  output wire d_mshr_take;
  output wire d_park_take;
  output wire d_pay_take;
  output wire d_fifo_take;
  output wire d_wbb_take;
  output wire [SPW_BANKS-1:0] d_wq_take;

  input wire mshr_op_valid;
  input wire [SPW_PK_W-1:0] mshr_op_kind;
  input wire mshr_op_replay;
  input wire mshr_op_setpark;
  input wire [SPW_MSHR_W-1:0] mshr_op_mshr;
  input wire [SPW_LINE_ADDR_W-1:0] mshr_op_line;
  input wire [SPW_WAY_W-1:0] mshr_op_way;
  input wire [SPW_EPOCH_W-1:0] mshr_op_epoch;
  input wire mshr_op_old;
  input wire mshr_op_err;
  input wire [INFO_W-1:0] mshr_op_info;
  input wire [SPW_LINE_W-1:0] mshr_op_wdata;
  input wire [SPW_LINE_BYTES-1:0] mshr_op_wbe;
  input wire [SPW_HOLD_W-1:0] mshr_op_hold;
  output wire mshr_op_grant;

  input wire wb_op_valid;
  input wire [SPW_SET_W-1:0] wb_op_set;
  input wire [SPW_WAY_W-1:0] wb_op_way;
  input wire [SPW_TAG_W-1:0] wb_op_tag;
  input wire [SPW_FIFO_W-1:0] wb_op_slot;
  output wire wb_op_grant;

  input wire [SPW_EPOCH_W-1:0] fence_e;
  input wire fence_acq_ok;
  output wire d_acquire;
  output wire [SPW_SCOPE_W-1:0] d_acquire_scope;
  output wire d_acquire_wait;
  input wire fence_op_valid;
  input wire [SPW_ID_W-1:0] fence_op_id;
  input wire fence_op_err;
  input wire fence_op_acq;
  output wire fence_op_grant;
  input wire swp_valid;
  input wire swp_urgent;
  input wire [SPW_SET_W-1:0] swp_set;
  input wire [SPW_EPOCH_W-1:0] swp_epoch;
  output wire swp_grant;
  input wire walk_valid;
  input wire [SPW_SET_W-1:0] walk_set;
  input wire [SPW_WAYS-1:0] walk_ways;
  output wire walk_grant;
  input wire amo_op_valid;
  input wire [SPW_PK_W-1:0] amo_op_kind;
  input wire amo_op_cache;
  input wire [SPW_ID_W-1:0] amo_op_id;
  input wire [SPW_LINE_ADDR_W-1:0] amo_op_line;
  input wire [SPW_SEL_W-1:0] amo_op_sel;
  input wire [SPW_ROW_W-1:0] amo_op_row;
  input wire [LANES-1:0] amo_op_lanes;
  input wire [LANES-1:0] amo_op_err;
  input wire [SPW_WORD_W-1:0] amo_op_data;
  output wire amo_op_grant;

  input wire fence_drain;

  output wire d_tag_rd;
  output reg [SPW_SET_W-1:0] d_set;
  output wire d_busy;

  output reg t_valid;
  output reg t_busy;
  output reg [SPW_PK_W-1:0] t_kind;
  output reg t_fe;
  output reg t_try;
  output reg t_replay;
  output reg t_tags;
  output reg t_cache;
  output reg [SPW_MSHR_W-1:0] t_mshr;
  output reg [SPW_LINE_ADDR_W-1:0] t_line;
  output reg [SPW_SET_W-1:0] t_set;
  output reg [SPW_WAY_W-1:0] t_way;
  output reg [SPW_EPOCH_W-1:0] t_epoch;
  output reg t_old;
  output reg t_err;
  output reg [SPW_ID_W-1:0] t_id;
  output reg [LANES-1:0] t_c_lanes;
  output reg [LANES-1:0] t_s_lanes;
  output reg [LANES-1:0] t_e_lanes;
  output reg [SELS_W-1:0] t_sel;
  output reg [INFO_W-1:0] t_info;
  output reg [SPW_WORDS_PER_LINE-1:0] t_need;
  output reg [SPW_LINE_BANKS-1:0] t_push;
  output reg t_wbe_any;
  output reg [SPW_BANKS*SPW_BANK_W-1:0] t_bank_wdata;
  output reg [SPW_BANKS*SPW_BANK_BYTES-1:0] t_bank_wbe;
  output reg [SPW_BANKS-1:0] t_s_rd;
  output reg [SPW_BANKS-1:0] t_s_wr;
  output reg [SPW_BANKS*SPW_ROW_W-1:0] t_s_rows;
  output reg [SPW_FIFO_W-1:0] t_slot;
  output reg [SPW_WAYS-1:0] t_ways;
  output reg t_res_mshr;
  output reg t_res_park;
  output reg t_res_pay;
  output reg t_res_fifo;
  output reg t_res_wbb;
  output reg [SPW_BANKS-1:0] t_res_wq;
  output reg [SPW_BANKS-1:0] t_amo_banks;


  localparam [0:0] WRITE_BACK = (TRAINING != 0);

  integer lane;
  integer bank;
  integer word;

  // front-end requirements
  wire fe_load = fe_kind == SPW_PK_LOAD;
  wire fe_store = fe_kind == SPW_PK_STORE;
  wire fe_acq = fe_kind == SPW_PK_ACQUIRE;
  wire fe_cache = fe_load || fe_store;
  wire [SPW_BANKS-1:0] fe_half = fe_line[0] ? {{HALF_BANKS{1'b1}}, {HALF_BANKS{1'b0}}}
                                            : {{HALF_BANKS{1'b0}}, {HALF_BANKS{1'b1}}};
  wire [SPW_BANKS-1:0] fe_reads = (fe_cache ? fe_half : {SPW_BANKS{1'b0}}) | fe_s_rd_banks;
  wire [SPW_BANKS-1:0] fe_pushes = (fe_store ? fe_c_wr_banks : {SPW_BANKS{1'b0}}) | fe_s_wr_banks;
  wire fe_need_mshr = fe_load;
  wire fe_need_park = fe_cache;
  wire fe_need_pay = fe_store;
  wire fe_need_fifo = fe_store && WRITE_BACK;
  wire fe_need_wbb = WRITE_BACK ? fe_cache : fe_store;
  wire fe_acq_wait = fe_acq && (fe_acq_scope != SPW_SCOPE_TILE) && !fence_acq_ok;

  // mshr op requirements
  wire m_fill = mshr_op_kind == SPW_PK_FILL;
  wire m_load = mshr_op_kind == SPW_PK_LOAD;
  wire m_store = mshr_op_kind == SPW_PK_STORE;
  wire m_new = mshr_op_setpark;
  wire [SPW_BANKS-1:0] m_half = mshr_op_line[0] ? {{HALF_BANKS{1'b1}}, {HALF_BANKS{1'b0}}}
                                                : {{HALF_BANKS{1'b0}}, {HALF_BANKS{1'b1}}};
  reg [SPW_LINE_BANKS-1:0] m_store_banks;
  wire [SPW_LINE_BANKS-1:0] m_push_words = m_fill ? {SPW_LINE_BANKS{1'b1}}
                                         : (m_store ? m_store_banks : {SPW_LINE_BANKS{1'b0}});
  wire [SPW_BANKS-1:0] m_pushes = m_half & {2{m_push_words}};
  wire [SPW_BANKS-1:0] m_reads = (m_fill || m_load || (m_store && m_new)) ? m_half
                                                                           : {SPW_BANKS{1'b0}};
  wire m_need_mshr = m_new && m_load && !mshr_op_hold[SPW_HOLD_MSHR];
  // a set-park replay keeps its own park entry and payload slot until T and
  // reuses them if it parks again, so it takes neither credit here.
  wire m_need_fifo = m_store && !mshr_op_hold[SPW_HOLD_FIFO] && WRITE_BACK;
  // the write-through build gives every store its own entry, and a parked
  // store keeps the one it took at D.
  wire m_wbb_op = WRITE_BACK ? m_new : m_store;
  wire m_need_wbb = m_wbb_op && !mshr_op_hold[SPW_HOLD_WBB];

  always @* begin
    for (word = 0; word < SPW_LINE_BANKS; word = word + 1) begin
      m_store_banks[word] = |mshr_op_wbe[word*SPW_BANK_BYTES+:SPW_BANK_BYTES];
    end
  end

  // claim requirements
  wire [SPW_BANKS-1:0] w_reads = wb_op_set[0] ? {{HALF_BANKS{1'b1}}, {HALF_BANKS{1'b0}}}
                                              : {{HALF_BANKS{1'b0}}, {HALF_BANKS{1'b1}}};

  // atomic op requirements
  wire a_rmw = amo_op_kind == SPW_PK_AMO;
  wire a_flush = amo_op_kind == SPW_PK_FLUSH;
  wire a_ret = amo_op_kind == SPW_PK_AMO_RET;
  wire a_cache = (a_rmw && amo_op_cache) || a_flush;
  wire [SPW_BANKS-1:0] a_bank = {{(SPW_BANKS - 1) {1'b0}}, 1'b1}
      << amo_op_sel[SPW_SEL_W-1:SPW_WORD_SEL_W];
  wire [SPW_BANKS-1:0] a_half = amo_op_line[0] ? {{HALF_BANKS{1'b1}}, {HALF_BANKS{1'b0}}}
                                               : {{HALF_BANKS{1'b0}}, {HALF_BANKS{1'b1}}};
  wire [SPW_BANKS-1:0] a_reads = a_cache ? a_half : (a_rmw ? a_bank : {SPW_BANKS{1'b0}});
  wire [SPW_BANKS-1:0] a_pushes = a_rmw ? a_bank : {SPW_BANKS{1'b0}};
  wire a_need_mshr = a_rmw && amo_op_cache;
  wire a_need_fifo = a_rmw && amo_op_cache && WRITE_BACK;
  wire a_need_wbb = a_cache && WRITE_BACK;

  // A read-modify-write op pushes its result from the second alu stage, three
  // cycles after its own B. Its bank is withheld from every op granted in
  // those three cycles so that no later op reads or overwrites the word first.
  reg [SPW_BANKS-1:0] amo_hold_1;
  reg [SPW_BANKS-1:0] amo_hold_2;
  reg [SPW_BANKS-1:0] amo_hold_3;
  wire [SPW_BANKS-1:0] amo_hold = amo_hold_1 | amo_hold_2 | amo_hold_3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_hold_1 <= {SPW_BANKS{1'b0}};
      amo_hold_2 <= {SPW_BANKS{1'b0}};
      amo_hold_3 <= {SPW_BANKS{1'b0}};
    end else begin
      amo_hold_1 <= amo_op_grant ? a_pushes : {SPW_BANKS{1'b0}};
      amo_hold_2 <= amo_hold_1;
      amo_hold_3 <= amo_hold_2;
    end
  end

  // acquire and the first request after it
  // An ACQUIRE bundle and the first group of the next request go ahead of
  // the early ops, and that request's load groups try without waiting for a
  // freeing MSHR, so the next load reaches T within the acquire bound
  // whatever the MSHR file holds. The front end takes no fence while D holds
  // either of them, and the empty D cycle this leaves goes to an early op they
  // passed.
  wire acquire_step = (fe_grant && fe_acq) || (fence_op_grant && fence_op_acq);
  reg acquire_armed_q;
  reg fe_acquired_q;
  reg fe_first_q;
  wire fe_acquired = fe_d_new ? acquire_armed_q : fe_acquired_q;
  wire fe_first = fe_d_new || fe_first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acquire_armed_q <= 1'b0;
      fe_acquired_q <= 1'b0;
      fe_first_q <= 1'b0;
    end else begin
      acquire_armed_q <= acquire_step || (acquire_armed_q && !fe_d_new);
      fe_acquired_q <= fe_acquired;
      fe_first_q <= fe_first && !fe_grant;
    end
  end

  // slack of the request in D
  // A load bundle waits for a freeing MSHR only while its request has spent
  // fewer cycles in D than it has shown lanes. Every later bundle but a
  // returned group carries a lane not shown yet, so after such a wait the
  // request still issues its other lanes within 32 cycles of entering D and
  // keeps the one-bank bound. The flag is registered to keep the lane count
  // off the grant path. A bundle loaded at the edge adds at least one lane,
  // and only that one is counted in its first cycle.
  localparam COUNT_W = $clog2(LANES + 1);
  localparam [COUNT_W-1:0] CYCLES_MAX = LANES[COUNT_W-1:0];
  localparam LEAVES = 1 << $clog2(LANES);

  reg [LANES-1:0] fe_shown_q;
  reg [COUNT_W-1:0] fe_cycles_q;
  reg fe_slack_q;
  reg [COUNT_W*2*LEAVES-1:0] shown_tree;
  integer node;

  wire [LANES-1:0] fe_shown = (fe_d_new ? {LANES{1'b0}} : fe_shown_q) | fe_c_lanes
      | fe_s_lanes | fe_e_lanes;
  wire [COUNT_W-1:0] fe_cycles = fe_d_new ? {COUNT_W{1'b0}} : fe_cycles_q;
  wire [COUNT_W-1:0] fe_cycles_next = (fe_cycles == CYCLES_MAX) ? fe_cycles : fe_cycles + 1'b1;

  // lanes shown, counted by an adder tree
  // Node n adds nodes 2n and 2n+1, and the leaves from LEAVES up hold one lane
  // each, so every lane passes the same number of adders.
  always @* begin
    shown_tree = {(COUNT_W * 2 * LEAVES) {1'b0}};
    for (node = 0; node < LANES; node = node + 1) begin
      shown_tree[(LEAVES+node)*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, fe_shown[node]};
    end
    for (node = LEAVES - 1; node > 0; node = node - 1) begin
      shown_tree[node*COUNT_W+:COUNT_W] = shown_tree[2*node*COUNT_W+:COUNT_W]
          + shown_tree[(2*node+1)*COUNT_W+:COUNT_W];
    end
  end

  wire [COUNT_W-1:0] fe_shown_count = shown_tree[COUNT_W+:COUNT_W];

  // a new request shows at least one lane in its first cycle
  wire fe_slack = fe_d_new || fe_slack_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_shown_q  <= {LANES{1'b0}};
      fe_cycles_q <= {COUNT_W{1'b0}};
      fe_slack_q  <= 1'b0;
    end else begin
      fe_shown_q  <= fe_shown;
      fe_cycles_q <= fe_cycles_next;
      fe_slack_q  <= fe_shown_count > (fe_grant ? fe_cycles : fe_cycles_next);
    end
  end

  // eligibility

  // A full queue holds back a read only while the op in T may read that bank
  // too. Otherwise the queue drains at this edge, before the new read, so the
  // load after an acquire does not wait for a queue that a fill filled in the
  // empty D cycle.
  wire [SPW_BANKS-1:0] t_half = t_line[0] ? {{HALF_BANKS{1'b1}}, {HALF_BANKS{1'b0}}}
                                          : {{HALF_BANKS{1'b0}}, {HALF_BANKS{1'b1}}};
  wire [SPW_BANKS-1:0] t_reads = (t_cache ? t_half : {SPW_BANKS{1'b0}}) | t_s_rd;
  wire [SPW_BANKS-1:0] bk_held = bk_hold & t_reads;

  wire fe_credits = (!fe_need_mshr || mshr_cr_avail) && (!fe_need_park || park_cr_avail)
      && (!fe_need_wbb || wbb_cr_avail);
  wire fe_may_try = fe_load && !fe_tried && (fe_acquired || !mshr_freeing || !fe_slack);
  wire fe_ok = fe_valid && !fe_acq_wait && (fe_credits || fe_may_try)
      && (!fe_need_pay || pay_cr_avail) && (!fe_need_fifo || fifo_cr_avail)
      && ((fe_pushes & ~bk_wq_avail) == {SPW_BANKS{1'b0}})
      && ((fe_reads & bk_held) == {SPW_BANKS{1'b0}})
      && (((fe_reads | fe_pushes) & amo_hold) == {SPW_BANKS{1'b0}});
  wire m_ok = mshr_op_valid
      && (!m_need_mshr || mshr_cr_avail) && (!m_need_fifo || fifo_cr_avail)
      && (!m_need_wbb || wbb_cr_avail)
      && ((m_pushes & ~bk_wq_avail) == {SPW_BANKS{1'b0}})
      && ((m_reads & bk_held) == {SPW_BANKS{1'b0}})
      && (((m_reads | m_pushes) & amo_hold) == {SPW_BANKS{1'b0}});
  wire w_ok = wb_op_valid && ((w_reads & (bk_held | amo_hold)) == {SPW_BANKS{1'b0}});
  wire a_ok = amo_op_valid
      && (!a_need_mshr || mshr_cr_avail) && (!a_need_fifo || fifo_cr_avail)
      && (!a_need_wbb || wbb_cr_avail)
      && ((a_pushes & ~bk_wq_avail) == {SPW_BANKS{1'b0}})
      && ((a_reads & bk_held) == {SPW_BANKS{1'b0}})
      && (((a_reads | a_pushes) & amo_hold) == {SPW_BANKS{1'b0}});
  wire f_wait = fence_op_valid && fence_op_acq && !fence_acq_ok;
  wire f_ok = fence_op_valid && !f_wait;

  // early marks
  reg [SRCS-1:0] early_q;
  wire [SRCS-1:0] src_valid = {amo_op_valid, fence_op_valid, wb_op_valid, mshr_op_valid};
  wire [SRCS-1:0] src_early = fe_d_new ? src_valid : early_q;
  wire [SRCS-1:0] src_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_q <= {SRCS{1'b0}};
    end else begin
      early_q <= src_valid & src_early & ~src_grant;
    end
  end

  // priority select
  wire [REQS-1:0] req;
  wire [REQS-1:0] win;

  assign req[REQ_SWP_URGENT] = swp_valid && swp_urgent;
  assign req[REQ_FE_ACQUIRED] = fe_ok && (fe_acq || (fe_acquired && fe_first));
  assign req[REQ_DRAIN_EARLY] = w_ok && src_early[SRC_WB] && fence_drain;
  assign req[REQ_MSHR_EARLY] = m_ok && src_early[SRC_MSHR];
  assign req[REQ_WB_EARLY] = w_ok && src_early[SRC_WB] && !fence_drain;
  assign req[REQ_FENCE_EARLY] = f_ok && src_early[SRC_FENCE];
  assign req[REQ_AMO_EARLY] = a_ok && src_early[SRC_AMO];

  assign req[REQ_FE] = fe_ok;
  assign req[REQ_DRAIN_LATE] = w_ok && !src_early[SRC_WB] && fence_drain;
  assign req[REQ_MSHR_LATE] = m_ok && !src_early[SRC_MSHR];
  assign req[REQ_WB_LATE] = w_ok && !src_early[SRC_WB] && !fence_drain;
  assign req[REQ_FENCE_LATE] = f_ok && !src_early[SRC_FENCE];
  assign req[REQ_AMO_LATE] = a_ok && !src_early[SRC_AMO];

  assign req[REQ_SWP] = swp_valid && !swp_urgent;
  assign req[REQ_WALK] = walk_valid;
  assign win = req & ~(req - 1'b1);

  assign fe_grant = win[REQ_FE_ACQUIRED] || win[REQ_FE];
  assign fe_try = fe_grant && !fe_credits;
  assign mshr_op_grant = win[REQ_MSHR_EARLY] || win[REQ_MSHR_LATE];
  assign wb_op_grant = win[REQ_DRAIN_EARLY] || win[REQ_WB_EARLY] || win[REQ_DRAIN_LATE]
      || win[REQ_WB_LATE];
  assign fence_op_grant = win[REQ_FENCE_EARLY] || win[REQ_FENCE_LATE];
  assign swp_grant = win[REQ_SWP_URGENT] || win[REQ_SWP];
  assign walk_grant = win[REQ_WALK];
  assign amo_op_grant = win[REQ_AMO_EARLY] || win[REQ_AMO_LATE];
  assign src_grant = {amo_op_grant, fence_op_grant, wb_op_grant, mshr_op_grant};

  assign d_acquire = fe_grant && fe_acq;
  assign d_acquire_scope = fe_acq_scope;
  assign d_acquire_wait = fe_acq_wait || f_wait;

  // credit takes
  assign d_mshr_take = (fe_grant && fe_need_mshr && mshr_cr_avail)
      || (mshr_op_grant && m_need_mshr) || (amo_op_grant && a_need_mshr);
  assign d_park_take = fe_grant && fe_need_park && park_cr_avail;
  assign d_pay_take = fe_grant && fe_need_pay;
  assign d_fifo_take = (fe_grant && fe_need_fifo) || (mshr_op_grant && m_need_fifo)
      || (amo_op_grant && a_need_fifo);
  assign d_wbb_take = (fe_grant && fe_need_wbb && wbb_cr_avail)
      || (mshr_op_grant && m_need_wbb) || (amo_op_grant && a_need_wbb);
  assign d_wq_take = (fe_grant ? fe_pushes : {SPW_BANKS{1'b0}})
      | (mshr_op_grant ? m_pushes : {SPW_BANKS{1'b0}})
      | (amo_op_grant ? a_pushes : {SPW_BANKS{1'b0}});

  // tag read
  assign d_tag_rd = (fe_grant && fe_cache) || mshr_op_grant || wb_op_grant || swp_grant
      || walk_grant || (amo_op_grant && a_cache);
  assign d_busy = fe_grant || mshr_op_grant || wb_op_grant || fence_op_grant || amo_op_grant;

  always @* begin
    if (mshr_op_grant) begin
      d_set = mshr_op_line[SPW_SET_W-1:0];
    end else if (wb_op_grant) begin
      d_set = wb_op_set;
    end else if (swp_grant) begin
      d_set = swp_set;
    end else if (walk_grant) begin
      d_set = walk_set;
    end else if (amo_op_grant) begin
      d_set = amo_op_line[SPW_SET_W-1:0];
    end else begin
      d_set = fe_line[SPW_SET_W-1:0];
    end
  end

  // op fields
  wire [LANES-1:0] m_lanes = mshr_op_info[INFO_MASK_LSB+:LANES];
  reg [LANES*SPW_WIDX_W-1:0] fe_info_widx;
  reg [SELS_W-1:0] m_sel;
  reg [SPW_WORDS_PER_LINE-1:0] fe_need;
  reg [SPW_WORDS_PER_LINE-1:0] m_need;
  reg [SPW_WIDX_W-1:0] widx;

  always @* begin
    fe_info_widx = {(LANES * SPW_WIDX_W) {1'b0}};
    m_sel = {SELS_W{1'b0}};
    fe_need = {SPW_WORDS_PER_LINE{1'b0}};
    m_need = {SPW_WORDS_PER_LINE{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      widx = fe_sel[lane*SPW_SEL_W+:SPW_WIDX_W];
      fe_info_widx[lane*SPW_WIDX_W+:SPW_WIDX_W] = widx;
      if (fe_c_lanes[lane]) begin
        fe_need[widx] = 1'b1;
      end
      widx = mshr_op_info[lane*SPW_WIDX_W+:SPW_WIDX_W];
      m_sel[lane*SPW_SEL_W+:SPW_SEL_W] = {mshr_op_line[0], widx};
      if (m_lanes[lane]) begin
        m_need[widx] = 1'b1;
      end
    end
  end

  // a cache op owns the 8 banks of its set parity, so its line words are
  // packed into those bank slots and the other banks carry scratchpad data.
  wire line_parity = mshr_op_grant ? mshr_op_line[0] : fe_line[0];
  wire line_cache = mshr_op_grant || fe_cache;
  wire [SPW_LINE_W-1:0] line_wdata = mshr_op_grant ? mshr_op_wdata : fe_c_wdata;
  wire [SPW_LINE_BYTES-1:0] line_wbe = mshr_op_grant ? mshr_op_wbe
                                     : (fe_store ? fe_c_wbe : {SPW_LINE_BYTES{1'b0}});
  wire [SPW_BANKS*SPW_BANK_W-1:0] spad_wdata = fe_grant ? fe_s_wdata
                                             : {(SPW_BANKS * SPW_BANK_W) {1'b0}};
  wire [SPW_BANKS*SPW_BANK_BYTES-1:0] spad_wbe = fe_grant ? fe_s_wbe
                                               : {(SPW_BANKS * SPW_BANK_BYTES) {1'b0}};
  wire [SPW_BANKS-1:0] line_half = line_cache ? (line_parity ? {{HALF_BANKS{1'b1}},
                                                                {HALF_BANKS{1'b0}}}
                                                             : {{HALF_BANKS{1'b0}},
                                                                {HALF_BANKS{1'b1}}})
                                              : {SPW_BANKS{1'b0}};
  reg [SPW_BANKS*SPW_BANK_W-1:0] d_bank_wdata;
  reg [SPW_BANKS*SPW_BANK_BYTES-1:0] d_bank_wbe;
  reg [SPW_LINE_BANKS-1:0] d_push;

  always @* begin
    for (bank = 0; bank < SPW_BANKS; bank = bank + 1) begin
      if (line_half[bank]) begin
        d_bank_wdata[bank*SPW_BANK_W+:SPW_BANK_W] =
            line_wdata[(bank%SPW_LINE_BANKS)*SPW_BANK_W+:SPW_BANK_W];
        d_bank_wbe[bank*SPW_BANK_BYTES+:SPW_BANK_BYTES] =
            line_wbe[(bank%SPW_LINE_BANKS)*SPW_BANK_BYTES+:SPW_BANK_BYTES];
      end else begin
        d_bank_wdata[bank*SPW_BANK_W+:SPW_BANK_W] = spad_wdata[bank*SPW_BANK_W+:SPW_BANK_W];
        d_bank_wbe[bank*SPW_BANK_BYTES+:SPW_BANK_BYTES] =
            spad_wbe[bank*SPW_BANK_BYTES+:SPW_BANK_BYTES];
      end
    end
    for (word = 0; word < SPW_LINE_BANKS; word = word + 1) begin
      d_push[word] = |line_wbe[word*SPW_BANK_BYTES+:SPW_BANK_BYTES];
    end
  end

  // d to t register
  wire d_any = |win;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid <= 1'b0;
      t_busy <= 1'b0;
      t_kind <= SPW_PK_NONE;
      t_fe <= 1'b0;
      t_try <= 1'b0;
      t_replay <= 1'b0;
      t_tags <= 1'b0;
      t_cache <= 1'b0;
      t_old <= 1'b0;
      t_err <= 1'b0;
      t_c_lanes <= {LANES{1'b0}};
      t_s_lanes <= {LANES{1'b0}};
      t_e_lanes <= {LANES{1'b0}};
      t_s_rd <= {SPW_BANKS{1'b0}};
      t_s_wr <= {SPW_BANKS{1'b0}};
      t_ways <= {SPW_WAYS{1'b0}};
      t_wbe_any <= 1'b0;
      t_push <= {SPW_LINE_BANKS{1'b0}};
      t_res_mshr <= 1'b0;
      t_res_park <= 1'b0;
      t_res_pay <= 1'b0;
      t_res_fifo <= 1'b0;
      t_res_wbb <= 1'b0;
      t_res_wq <= {SPW_BANKS{1'b0}};
      t_amo_banks <= {SPW_BANKS{1'b0}};
    end else begin
      t_valid <= d_any;
      t_busy <= d_busy;
      t_fe <= fe_grant;
      t_try <= fe_try;
      t_replay <= mshr_op_grant && !m_fill && mshr_op_replay && !m_new;
      t_tags <= d_tag_rd;
      t_cache <= (fe_grant && fe_cache) || mshr_op_grant || wb_op_grant || (amo_op_grant && a_cache);
      t_old <= mshr_op_grant && mshr_op_old;
      t_err <= (mshr_op_grant && mshr_op_err) || (fence_op_grant && fence_op_err);
      t_c_lanes <= fe_grant ? fe_c_lanes : (mshr_op_grant ? m_lanes
          : ((amo_op_grant && a_rmw && amo_op_cache) ? amo_op_lanes : {LANES{1'b0}}));
      t_s_lanes <= fe_grant ? fe_s_lanes
          : ((amo_op_grant && !a_cache) ? amo_op_lanes : {LANES{1'b0}});
      t_e_lanes <= fe_grant ? fe_e_lanes : ((amo_op_grant && a_ret) ? amo_op_err : {LANES{1'b0}});
      t_s_rd <= fe_grant ? fe_s_rd_banks
          : ((amo_op_grant && a_rmw && !amo_op_cache) ? a_bank : {SPW_BANKS{1'b0}});
      t_amo_banks <= amo_op_grant ? a_pushes : {SPW_BANKS{1'b0}};
      t_s_wr <= fe_grant ? fe_s_wr_banks : {SPW_BANKS{1'b0}};
      t_ways <= walk_grant ? walk_ways : {SPW_WAYS{1'b0}};
      t_wbe_any <= |d_push;
      t_push <= d_push;
      t_res_mshr <= d_mshr_take || (mshr_op_grant && m_new && mshr_op_hold[SPW_HOLD_MSHR]);
      t_res_park <= d_park_take;
      t_res_pay <= d_pay_take;
      t_res_fifo <= d_fifo_take || (mshr_op_grant && mshr_op_hold[SPW_HOLD_FIFO]);
      t_res_wbb <= d_wbb_take || (mshr_op_grant && m_wbb_op && mshr_op_hold[SPW_HOLD_WBB]);
      t_res_wq <= d_wq_take;
      if (mshr_op_grant) begin
        t_kind <= mshr_op_kind;
      end else if (wb_op_grant) begin
        t_kind <= SPW_PK_CLAIM;
      end else if (fence_op_grant) begin
        t_kind <= SPW_PK_FENCE_RSP;
      end else if (swp_grant) begin
        t_kind <= SPW_PK_SWEEP;
      end else if (walk_grant) begin
        t_kind <= SPW_PK_INVAL;
      end else if (amo_op_grant) begin
        t_kind <= amo_op_kind;
      end else if (fe_grant) begin
        t_kind <= fe_kind;
      end else begin
        t_kind <= SPW_PK_NONE;
      end
    end
  end

  // datapath fields, meaningful only with t_valid
  always @(posedge clk) begin
    if (d_any) begin
      t_mshr <= mshr_op_mshr;
      t_bank_wdata <= amo_op_grant ? {{(SPW_BANKS * SPW_BANK_W - SPW_WORD_W) {1'b0}}, amo_op_data}
                                   : d_bank_wdata;
      t_bank_wbe <= d_bank_wbe;
      t_s_rows <= amo_op_grant ? {SPW_BANKS{amo_op_row}} : fe_s_rows;
      t_slot <= wb_op_slot;
      // The MSHR file looks t_set up in its 32 MSHRs and 64 park entries, a
      // load that slowed t_line. This copy equals t_line[7:0] because d_set
      // follows the same grant, and it is loaded from d_set so that synthesis
      // does not merge it back into t_line.
      t_set <= d_set;
      if (mshr_op_grant) begin
        t_line <= mshr_op_line;
        t_way <= mshr_op_way;
        t_epoch <= mshr_op_epoch;
        t_id <= mshr_op_info[INFO_ID_LSB+:SPW_ID_W];
        t_sel <= m_sel;
        t_info <= mshr_op_info;
        t_need <= m_need;
      end else begin
        if (fe_grant) begin
          t_line <= fe_line;
        end else if (amo_op_grant) begin
          t_line <= amo_op_line;
        end else if (wb_op_grant) begin
          t_line <= {wb_op_tag, wb_op_set};
        end else begin
          t_line <= {{SPW_TAG_W{1'b0}}, d_set};
        end
        t_way <= wb_op_way;
        t_epoch <= swp_grant ? swp_epoch : fence_e;
        t_id <= fence_op_grant ? fence_op_id : (amo_op_grant ? amo_op_id : fe_id);
        t_sel <= amo_op_grant ? {LANES{amo_op_sel}} : fe_sel;
        t_info <= {fe_id, fe_c_lanes, fe_info_widx};
        t_need <= amo_op_grant ? ({{(SPW_WORDS_PER_LINE - 1) {1'b0}}, a_rmw && amo_op_cache}
            << amo_op_sel[SPW_WIDX_W-1:0]) : fe_need;
      end
    end
  end

endmodule
