module spw_tag_pipe #(
    parameter TRAINING = 1,
    parameter LANES = 32
) (
    clk,
    rst_n,
    cfg_ways,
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
    fe_acq_scope,
    fe_tried,
    fe_grant,
    fe_try,
    t_try_return,
    mshr_cr_avail,
    park_cr_avail,
    pay_cr_avail,
    d_mshr_take,
    d_park_take,
    d_pay_take,
    t_mshr_give,
    t_park_give,
    t_pay_give,
    t_set,
    mshr_way_pend,
    mshr_way_idx,
    mshr_way_sent,
    mshr_way_filled,
    mshr_set_parked,
    mshr_alloc_idx,
    mshr_freeing,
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
    t_done_valid,
    t_done_mshr,
    t_done_fill,
    mshr_more,
    mshr_wb_flag,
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
    fifo_cr_avail,
    wbb_cr_avail,
    d_fifo_take,
    d_wbb_take,
    t_fifo_give,
    t_wbb_give,
    wb_op_valid,
    wb_op_set,
    wb_op_way,
    wb_op_tag,
    wb_op_slot,
    wb_op_grant,
    t_wb_enq_valid,
    t_wb_enq_set,
    t_wb_enq_way,
    t_wb_enq_tag,
    t_wb_cap_valid,
    t_wb_cap_kind,
    t_wb_cap_slot,
    t_wb_cap_set,
    t_wb_cap_way,
    t_wb_cap_tag,
    t_wb_cap_mask,
    t_wb_cap_epoch,
    t_wb_cap_old,
    t_wb_nack_valid,
    t_wb_nack_pending,
    t_wb_nack_slot,
    b_wb_cap_data,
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
    t_amo_valid,
    t_amo_ok,
    t_amo_row,
    fence_drain,
    t_bk_rd,
    t_bk_row,
    t_bk_wr,
    t_bk_wdata,
    t_bk_wbe,
    b_bk_rdata,
    bk_wq_avail,
    d_wq_take,
    t_wq_give,
    bk_hold,
    b_xb_valid,
    b_xb_id,
    b_xb_lanes,
    b_xb_err,
    b_xb_sel,
    b_xb_word,
    b_xb_fence,
    b_xb_fence_err,
    pipe_idle,
    pipe_rel_idle
);

  // the shared includes also hold the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  `include "spw_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  // lane fields, sized by LANES
  localparam SELS_W = LANES * SPW_SEL_W;
  localparam INFO_W = SPW_ID_W + LANES * (1 + SPW_WIDX_W);

  // tag-state word: six frames {pend, cv, valid, epoch, tag} then the plru bits
  localparam FR_TAG_LSB = 0;
  localparam FR_EPOCH_LSB = SPW_TAG_W;
  localparam FR_VALID = FR_EPOCH_LSB + SPW_EPOCH_W;
  localparam FR_CV = FR_VALID + 1;
  localparam FR_PEND = FR_CV + 1;
  localparam FRAME_W = FR_PEND + 1;
  localparam PLRU_LSB = SPW_WAYS * FRAME_W;
  localparam TAG_WORD_W = PLRU_LSB + SPW_WAYS;

  localparam HALF_BANKS = SPW_BANKS / 2;
  localparam integer BLOCKS = SPW_BANK_ROWS / SPW_WAY_ROWS;
  localparam [SPW_WAY_W-1:0] TOP_BLOCK = BLOCKS[SPW_WAY_W-1:0] - 1'b1;
  localparam [0:0] WRITE_BACK = (TRAINING != 0);

  input wire clk;
  input wire rst_n;
  input wire [SPW_WAY_W-1:0] cfg_ways;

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
  // the bundle is connected whole, but the tag slot does not need the last flag
  /* verilator lint_off UNUSEDSIGNAL */
  input wire fe_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SPW_SCOPE_W-1:0] fe_acq_scope;
  input wire fe_tried;
  output wire fe_grant;
  output wire fe_try;
  output wire t_try_return;

  input wire mshr_cr_avail;
  input wire park_cr_avail;
  input wire pay_cr_avail;
  output wire d_mshr_take;
  output wire d_park_take;
  output wire d_pay_take;
  output wire t_mshr_give;
  output wire t_park_give;
  output wire t_pay_give;
  output wire [SPW_SET_W-1:0] t_set;
  // pending is decided from the tag state, and the bound checker compares the two
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SPW_WAYS-1:0] mshr_way_pend;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SPW_WAYS*SPW_MSHR_W-1:0] mshr_way_idx;
  input wire [SPW_WAYS-1:0] mshr_way_sent;
  input wire [SPW_WAYS-1:0] mshr_way_filled;
  input wire mshr_set_parked;
  input wire [SPW_MSHR_W-1:0] mshr_alloc_idx;
  input wire mshr_freeing;
  output wire t_alloc_valid;
  output wire [SPW_LINE_ADDR_W-1:0] t_alloc_line;
  output wire [SPW_WAY_W-1:0] t_alloc_way;
  output wire [SPW_EPOCH_W-1:0] t_alloc_epoch;
  output wire t_alloc_old;
  output wire t_park_valid;
  output wire t_park_on_set;
  output wire [SPW_MSHR_W-1:0] t_park_mshr;
  output wire t_park_primary;
  output wire t_park_store;
  output wire [SPW_LINE_ADDR_W-1:0] t_park_line;
  output wire [SPW_EPOCH_W-1:0] t_park_epoch;
  output wire t_park_old;
  output wire [INFO_W-1:0] t_park_info;
  output wire [SPW_LINE_W-1:0] t_park_wdata;
  output wire [SPW_LINE_BYTES-1:0] t_park_wbe;
  output wire [SPW_HOLD_W-1:0] t_park_hold;
  output wire t_claim_keep;
  output wire [SPW_MSHR_W-1:0] t_claim_mshr;
  output wire t_done_valid;
  output wire [SPW_MSHR_W-1:0] t_done_mshr;
  output wire t_done_fill;
  input wire [SPW_MSHRS-1:0] mshr_more;
  input wire [SPW_MSHRS-1:0] mshr_wb_flag;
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

  input wire fifo_cr_avail;
  input wire wbb_cr_avail;
  output wire d_fifo_take;
  output wire d_wbb_take;
  output wire t_fifo_give;
  output wire t_wbb_give;
  input wire wb_op_valid;
  input wire [SPW_SET_W-1:0] wb_op_set;
  input wire [SPW_WAY_W-1:0] wb_op_way;
  input wire [SPW_TAG_W-1:0] wb_op_tag;
  input wire [SPW_FIFO_W-1:0] wb_op_slot;
  output wire wb_op_grant;
  output wire t_wb_enq_valid;
  output wire [SPW_SET_W-1:0] t_wb_enq_set;
  output wire [SPW_WAY_W-1:0] t_wb_enq_way;
  output wire [SPW_TAG_W-1:0] t_wb_enq_tag;
  output wire t_wb_cap_valid;
  output wire [SPW_CAP_W-1:0] t_wb_cap_kind;
  output wire [SPW_FIFO_W-1:0] t_wb_cap_slot;
  output wire [SPW_SET_W-1:0] t_wb_cap_set;
  output wire [SPW_WAY_W-1:0] t_wb_cap_way;
  output wire [SPW_TAG_W-1:0] t_wb_cap_tag;
  output wire [SPW_LINE_BYTES-1:0] t_wb_cap_mask;
  output wire [SPW_EPOCH_W-1:0] t_wb_cap_epoch;
  output wire t_wb_cap_old;
  output wire t_wb_nack_valid;
  output wire t_wb_nack_pending;
  output wire [SPW_FIFO_W-1:0] t_wb_nack_slot;
  output wire [SPW_LINE_W-1:0] b_wb_cap_data;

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
  output wire t_amo_valid;
  output wire t_amo_ok;
  output wire [SPW_ROW_W-1:0] t_amo_row;
  input wire fence_drain;

  output reg [SPW_BANKS-1:0] t_bk_rd;
  output reg [SPW_BANKS*SPW_ROW_W-1:0] t_bk_row;
  output reg [SPW_BANKS-1:0] t_bk_wr;
  output wire [SPW_BANKS*SPW_BANK_W-1:0] t_bk_wdata;
  output reg [SPW_BANKS*SPW_BANK_BYTES-1:0] t_bk_wbe;
  input wire [SPW_BANKS*SPW_BANK_W-1:0] b_bk_rdata;
  input wire [SPW_BANKS-1:0] bk_wq_avail;
  output wire [SPW_BANKS-1:0] d_wq_take;
  output wire [SPW_BANKS-1:0] t_wq_give;
  input wire [SPW_BANKS-1:0] bk_hold;

  output wire b_xb_valid;
  output wire [SPW_ID_W-1:0] b_xb_id;
  output wire [LANES-1:0] b_xb_lanes;
  output wire [LANES-1:0] b_xb_err;
  output wire [SELS_W-1:0] b_xb_sel;
  output reg [SPW_BANKS*SPW_BANK_W-1:0] b_xb_word;
  output wire b_xb_fence;
  output wire b_xb_fence_err;
  output wire pipe_idle;
  output wire pipe_rel_idle;

  integer way;
  integer word;
  integer bank;
  integer byte_index;

  // d stage
  wire d_tag_rd;
  wire [SPW_SET_W-1:0] d_set;
  wire d_busy;
  wire t_valid;
  wire t_busy;
  wire [SPW_PK_W-1:0] t_kind;
  wire t_fe;
  wire t_try;
  wire t_replay;
  wire t_tags;
  wire t_cache;
  wire [SPW_MSHR_W-1:0] t_mshr;
  wire [SPW_LINE_ADDR_W-1:0] t_line;
  wire [SPW_WAY_W-1:0] t_way;
  wire [SPW_EPOCH_W-1:0] t_epoch;
  wire t_old;
  wire t_err;
  wire [SPW_ID_W-1:0] t_id;
  wire [LANES-1:0] t_c_lanes;
  wire [LANES-1:0] t_s_lanes;
  wire [LANES-1:0] t_e_lanes;
  wire [SELS_W-1:0] t_sel;
  wire [INFO_W-1:0] t_info;
  wire [SPW_WORDS_PER_LINE-1:0] t_need;
  wire [SPW_LINE_BANKS-1:0] t_push;
  wire t_wbe_any;
  wire [SPW_BANKS*SPW_BANK_W-1:0] t_bank_wdata;
  wire [SPW_BANKS*SPW_BANK_BYTES-1:0] t_bank_wbe;
  wire [SPW_BANKS-1:0] t_s_rd;
  wire [SPW_BANKS-1:0] t_s_wr;
  wire [SPW_BANKS*SPW_ROW_W-1:0] t_s_rows;
  wire [SPW_FIFO_W-1:0] t_slot;
  wire [SPW_WAYS-1:0] t_ways;
  wire t_res_mshr;
  wire t_res_park;
  wire t_res_pay;
  wire t_res_fifo;
  wire t_res_wbb;
  wire [SPW_BANKS-1:0] t_res_wq;
  wire [SPW_BANKS-1:0] t_amo_banks;


  spw_tag_arb #(
      .TRAINING(TRAINING),
      .LANES   (LANES)
  ) u_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .fe_d_new       (fe_d_new),
      .fe_valid       (fe_valid),
      .fe_kind        (fe_kind),
      .fe_id          (fe_id),
      .fe_line        (fe_line),
      .fe_c_lanes     (fe_c_lanes),
      .fe_s_lanes     (fe_s_lanes),
      .fe_e_lanes     (fe_e_lanes),
      .fe_sel         (fe_sel),
      .fe_c_wdata     (fe_c_wdata),
      .fe_c_wbe       (fe_c_wbe),
      .fe_c_wr_banks  (fe_c_wr_banks),
      .fe_s_rd_banks  (fe_s_rd_banks),
      .fe_s_wr_banks  (fe_s_wr_banks),
      .fe_s_rows      (fe_s_rows),
      .fe_s_wdata     (fe_s_wdata),
      .fe_s_wbe       (fe_s_wbe),
      .fe_acq_scope   (fe_acq_scope),
      .fe_tried       (fe_tried),
      .fe_grant       (fe_grant),
      .fe_try         (fe_try),
      .mshr_cr_avail  (mshr_cr_avail),
      .park_cr_avail  (park_cr_avail),
      .pay_cr_avail   (pay_cr_avail),
      .fifo_cr_avail  (fifo_cr_avail),
      .wbb_cr_avail   (wbb_cr_avail),
      .mshr_freeing   (mshr_freeing),
      .bk_wq_avail    (bk_wq_avail),
      .bk_hold        (bk_hold),
      .d_mshr_take    (d_mshr_take),
      .d_park_take    (d_park_take),
      .d_pay_take     (d_pay_take),
      .d_fifo_take    (d_fifo_take),
      .d_wbb_take     (d_wbb_take),
      .d_wq_take      (d_wq_take),
      .mshr_op_valid  (mshr_op_valid),
      .mshr_op_kind   (mshr_op_kind),
      .mshr_op_replay (mshr_op_replay),
      .mshr_op_setpark(mshr_op_setpark),
      .mshr_op_mshr   (mshr_op_mshr),
      .mshr_op_line   (mshr_op_line),
      .mshr_op_way    (mshr_op_way),
      .mshr_op_epoch  (mshr_op_epoch),
      .mshr_op_old    (mshr_op_old),
      .mshr_op_err    (mshr_op_err),
      .mshr_op_info   (mshr_op_info),
      .mshr_op_wdata  (mshr_op_wdata),
      .mshr_op_wbe    (mshr_op_wbe),
      .mshr_op_hold   (mshr_op_hold),
      .mshr_op_grant  (mshr_op_grant),
      .wb_op_valid    (wb_op_valid),
      .wb_op_set      (wb_op_set),
      .wb_op_way      (wb_op_way),
      .wb_op_tag      (wb_op_tag),
      .wb_op_slot     (wb_op_slot),
      .wb_op_grant    (wb_op_grant),
      .fence_e        (fence_e),
      .fence_acq_ok   (fence_acq_ok),
      .d_acquire      (d_acquire),
      .d_acquire_scope(d_acquire_scope),
      .d_acquire_wait (d_acquire_wait),
      .fence_op_valid (fence_op_valid),
      .fence_op_id    (fence_op_id),
      .fence_op_err   (fence_op_err),
      .fence_op_acq   (fence_op_acq),
      .fence_op_grant (fence_op_grant),
      .swp_valid      (swp_valid),
      .swp_urgent     (swp_urgent),
      .swp_set        (swp_set),
      .swp_epoch      (swp_epoch),
      .swp_grant      (swp_grant),
      .walk_valid     (walk_valid),
      .walk_set       (walk_set),
      .walk_ways      (walk_ways),
      .walk_grant     (walk_grant),
      .amo_op_valid   (amo_op_valid),
      .amo_op_kind    (amo_op_kind),
      .amo_op_cache   (amo_op_cache),
      .amo_op_id      (amo_op_id),
      .amo_op_line    (amo_op_line),
      .amo_op_sel     (amo_op_sel),
      .amo_op_row     (amo_op_row),
      .amo_op_lanes   (amo_op_lanes),
      .amo_op_err     (amo_op_err),
      .amo_op_data    (amo_op_data),
      .amo_op_grant   (amo_op_grant),
      .fence_drain    (fence_drain),
      .d_tag_rd       (d_tag_rd),
      .d_set          (d_set),
      .d_busy         (d_busy),
      .t_valid        (t_valid),
      .t_busy         (t_busy),
      .t_kind         (t_kind),
      .t_fe           (t_fe),
      .t_try          (t_try),
      .t_replay       (t_replay),
      .t_tags         (t_tags),
      .t_cache        (t_cache),
      .t_mshr         (t_mshr),
      .t_line         (t_line),
      .t_set          (t_set),
      .t_way          (t_way),
      .t_epoch        (t_epoch),
      .t_old          (t_old),
      .t_err          (t_err),
      .t_id           (t_id),
      .t_c_lanes      (t_c_lanes),
      .t_s_lanes      (t_s_lanes),
      .t_e_lanes      (t_e_lanes),
      .t_sel          (t_sel),
      .t_info         (t_info),
      .t_need         (t_need),
      .t_push         (t_push),
      .t_wbe_any      (t_wbe_any),
      .t_bank_wdata   (t_bank_wdata),
      .t_bank_wbe     (t_bank_wbe),
      .t_s_rd         (t_s_rd),
      .t_s_wr         (t_s_wr),
      .t_s_rows       (t_s_rows),
      .t_slot         (t_slot),
      .t_ways         (t_ways),
      .t_res_mshr     (t_res_mshr),
      .t_res_park     (t_res_park),
      .t_res_pay      (t_res_pay),
      .t_res_fifo     (t_res_fifo),
      .t_res_wbb      (t_res_wbb),
      .t_res_wq       (t_res_wq),
      .t_amo_banks    (t_amo_banks)
  );

  // tag and dirty state
  wire [SPW_SET_W-1:0] t_line_set = t_line[SPW_SET_W-1:0];
  wire [SPW_WAYS-1:0] carved;
  wire tag_we;
  reg [TAG_WORD_W-1:0] tag_next;
  wire [TAG_WORD_W-1:0] tag_word;
  reg [SPW_WAYS-1:0] dirty_we;
  reg [SPW_LINE_BYTES-1:0] dirty_next;
  wire [SPW_WAYS*SPW_LINE_BYTES-1:0] dirty_word;

  spw_tag_store #(
      .TRAINING  (TRAINING),
      .TAG_WORD_W(TAG_WORD_W)
  ) u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_ways  (cfg_ways),
      .carved    (carved),
      .d_tag_rd  (d_tag_rd),
      .d_set     (d_set),
      .t_set     (t_line_set),
      .tag_we    (tag_we),
      .tag_next  (tag_next),
      .tag_word  (tag_word),
      .dirty_we  (dirty_we),
      .dirty_next(dirty_next),
      .dirty_word(dirty_word)
  );

  // frame state
  wire [SPW_TAG_W-1:0] t_tag = t_line[SPW_LINE_ADDR_W-1:SPW_SET_W];
  wire [SPW_WAYS-1:0] plru_bits = tag_word[PLRU_LSB+:SPW_WAYS] & carved;
  reg [SPW_WAYS*FRAME_W-1:0] frame;
  reg [SPW_WAYS*SPW_LINE_BYTES-1:0] dirty;
  reg [SPW_WAYS-1:0] f_valid;
  reg [SPW_WAYS-1:0] f_cv;
  reg [SPW_WAYS-1:0] f_pend;
  reg [SPW_WAYS-1:0] match;
  reg [SPW_WAYS-1:0] dirty_any;
  reg [SPW_WAYS-1:0] covered;
  reg [SPW_WAYS-1:0] cv_ok;
  reg [SPW_WAYS-1:0] stale;
  reg [SPW_LINE_BYTES-1:0] need_bytes;

  always @* begin
    for (byte_index = 0; byte_index < SPW_LINE_BYTES; byte_index = byte_index + 1) begin
      need_bytes[byte_index] = t_need[byte_index/SPW_STRB_W];
    end
    for (way = 0; way < SPW_WAYS; way = way + 1) begin
      frame[way*FRAME_W+:FRAME_W] = tag_word[way*FRAME_W+:FRAME_W] & {FRAME_W{carved[way]}};
      dirty[way*SPW_LINE_BYTES+:SPW_LINE_BYTES] =
          dirty_word[way*SPW_LINE_BYTES+:SPW_LINE_BYTES] & {SPW_LINE_BYTES{carved[way]}};
      f_valid[way] = frame[way*FRAME_W+FR_VALID];
      f_cv[way] = frame[way*FRAME_W+FR_CV];
      f_pend[way] = frame[way*FRAME_W+FR_PEND];
      match[way] = f_valid[way] && (frame[way*FRAME_W+FR_TAG_LSB+:SPW_TAG_W] == t_tag);
      dirty_any[way] = |dirty[way*SPW_LINE_BYTES+:SPW_LINE_BYTES];
      covered[way] = &(~need_bytes | dirty[way*SPW_LINE_BYTES+:SPW_LINE_BYTES]);
      cv_ok[way] = f_cv[way] && (t_replay || ((frame[way*FRAME_W+FR_EPOCH_LSB+:SPW_EPOCH_W]
          == t_epoch) && !t_old));
      stale[way] = !f_pend[way] && (frame[way*FRAME_W+FR_EPOCH_LSB+:SPW_EPOCH_W] != t_epoch);
    end
  end

  // victim and plru
  wire [SPW_WAYS-1:0] victim;
  wire victim_found;
  wire [SPW_WAYS-1:0] plru_touch;
  wire [SPW_WAYS-1:0] plru_next;

  spw_plru u_plru (
      .plru_bits  (plru_bits),
      .plru_carved(carved),
      .plru_valid (f_valid),
      .plru_pend  (f_pend),
      .plru_touch (plru_touch),
      .plru_victim(victim),
      .plru_found (victim_found),
      .plru_next  (plru_next)
  );

  // op kinds
  wire k_load = t_kind == SPW_PK_LOAD;
  wire k_store = t_kind == SPW_PK_STORE;
  wire k_fill = t_kind == SPW_PK_FILL;
  wire k_claim = t_kind == SPW_PK_CLAIM;
  wire k_sweep = t_kind == SPW_PK_SWEEP;
  wire k_inval = t_kind == SPW_PK_INVAL;
  wire k_fence = (t_kind == SPW_PK_FENCE_RSP) || (t_kind == SPW_PK_ACQUIRE);
  wire k_amo = t_kind == SPW_PK_AMO;
  wire k_flush = t_kind == SPW_PK_FLUSH;
  wire k_ret = t_kind == SPW_PK_AMO_RET;
  wire k_spad = t_kind == SPW_PK_SPAD;
  wire [SPW_WAYS-1:0] t_way_oh = {{(SPW_WAYS - 1) {1'b0}}, 1'b1} << t_way;

  // hit
  wire hit = |match;
  wire hit_pend = |(match & f_pend);
  wire all_hit = |(match & (cv_ok | covered));

  // decisions for loads and stores acting as new ops
  wire new_op = t_valid && (k_load || k_store) && !t_replay;
  wire st_empty = new_op && k_store && !t_wbe_any;
  wire behind = t_fe && mshr_set_parked;
  wire may_alloc = k_load || WRITE_BACK;

  // load try
  // A try that would take an MSHR, a park entry or a write-back buffer entry
  // it did not reserve at D acts as no op at all and goes back to D.
  wire victim_dirty = |(victim & f_valid & dirty_any);
  wire try_on_set = behind || !(hit || victim_found);
  wire try_on_line = !behind && hit && hit_pend;
  wire try_miss = !behind && hit && !hit_pend && !all_hit;
  wire try_alloc = !behind && !hit && victim_found;
  wire try_short = (try_on_set && !(t_res_mshr && t_res_park && (t_res_wbb || !WRITE_BACK)))
      || (try_on_line && !t_res_park) || (try_miss && !(t_res_mshr && t_res_park))
      || (try_alloc && !(t_res_mshr && t_res_park && (t_res_wbb || !victim_dirty)));
  assign t_try_return = t_valid && t_try && try_short;

  wire acts = new_op && !st_empty && !t_try_return;
  wire park_set = acts && (behind || (!hit && !victim_found && may_alloc));
  wire park_line = acts && !behind && hit && hit_pend;
  wire free_hit = acts && !behind && hit && !hit_pend;
  // atomic read-modify-write on a cache word: performed on a valid word of a
  // frame that is not pending, otherwise the word is fetched by an MSHR with
  // no parked group and the atomic unit retries
  wire amo_c = t_valid && k_amo && t_cache;
  wire amo_free = amo_c && !mshr_set_parked;
  wire amo_hit = amo_free && hit && !hit_pend && all_hit;
  wire amo_refetch = amo_free && hit && !hit_pend && !all_hit;
  wire amo_alloc = amo_free && !hit && victim_found && WRITE_BACK;
  wire amo_fetch = amo_refetch || amo_alloc;
  wire amo_s = t_valid && k_amo && !t_cache;

  // flush for a far atomic: pending frames are retried, and a frame that
  // holds the line is captured if dirty and invalidated
  wire flush = t_valid && k_flush;
  wire flush_ok = flush && !hit_pend && !mshr_set_parked;
  wire flush_hit = flush_ok && hit;
  wire alloc_frame = (acts && !behind && !hit && victim_found && may_alloc) || amo_alloc;
  wire st_through = acts && k_store && !behind && !hit && !WRITE_BACK;
  wire ld_answer = free_hit && k_load && all_hit;
  wire ld_miss = free_hit && k_load && !all_hit;
  wire mshr_alloc = ld_miss || (alloc_frame && k_load) || amo_fetch;
  wire st_write_new = k_store && (free_hit || alloc_frame);

  // replays, fills, claims
  wire rp_load = t_valid && t_replay && k_load;
  wire rp_store = t_valid && t_replay && k_store;
  wire rp_answer = rp_load && !t_err;
  wire fill = t_valid && k_fill;
  wire fill_ok = fill && !t_err;
  wire claim = t_valid && k_claim && WRITE_BACK;
  wire claim_match = |(match & t_way_oh);
  wire claim_pend = |(match & t_way_oh & f_pend);
  wire claim_sent = |(t_way_oh & mshr_way_sent);
  wire claim_filled = |(t_way_oh & mshr_way_filled);
  // A claim on a set with set-parked groups is refused and retried. Its WRITE
  // would be held behind an older parked load that may then need the line back.
  // A pending frame is taken once its READ is accepted. Until its fill has
  // passed T the mask stays for the fill to merge under, and the MSHR is
  // flagged so that the fill clears it.
  wire claim_ok = claim && claim_match && !mshr_set_parked
      && (!claim_pend || claim_sent || claim_filled);
  wire claim_keep = claim_ok && claim_pend && !claim_filled;
  wire fill_clear = fill && mshr_wb_flag[t_mshr];
  wire st_do = st_write_new || rp_store;
  wire done = (t_valid && t_replay) || fill;
  wire leave = done && !mshr_more[t_mshr];

  // selected frame
  wire [SPW_WAYS-1:0] sel_oh = alloc_frame ? victim
                                            : ((fill || t_replay || claim) ? t_way_oh : match);
  reg [SPW_LINE_BYTES-1:0] sel_dirty;
  reg [SPW_TAG_W-1:0] sel_tag;
  reg [SPW_WAY_W-1:0] sel_way;
  reg [SPW_ROW_W-1:0] cache_row;
  reg [SPW_MSHR_W-1:0] hit_mshr;

  always @* begin
    sel_dirty = {SPW_LINE_BYTES{1'b0}};
    sel_tag   = {SPW_TAG_W{1'b0}};
    sel_way   = {SPW_WAY_W{1'b0}};
    cache_row = {SPW_ROW_W{1'b0}};
    hit_mshr  = {SPW_MSHR_W{1'b0}};
    for (way = 0; way < SPW_WAYS; way = way + 1) begin
      if (sel_oh[way]) begin
        sel_dirty = sel_dirty | dirty[way*SPW_LINE_BYTES+:SPW_LINE_BYTES];
        sel_tag   = sel_tag | frame[way*FRAME_W+FR_TAG_LSB+:SPW_TAG_W];
        sel_way   = sel_way | way[SPW_WAY_W-1:0];
        cache_row = cache_row | {TOP_BLOCK - way[SPW_WAY_W-1:0], t_line[SPW_SET_W-1:1]};
      end
      if (match[way]) begin
        hit_mshr = hit_mshr | mshr_way_idx[way*SPW_MSHR_W+:SPW_MSHR_W];
      end
    end
  end

  reg [SPW_MSHR_W-1:0] claim_mshr;

  always @* begin
    claim_mshr = {SPW_MSHR_W{1'b0}};
    for (way = 0; way < SPW_WAYS; way = way + 1) begin
      if (t_way_oh[way]) begin
        claim_mshr = claim_mshr | mshr_way_idx[way*SPW_MSHR_W+:SPW_MSHR_W];
      end
    end
  end

  // The per-way flags keep the 128-bit OR of the selected mask off the path
  // from mshr_set_parked to the FIFO removal and append in the engine.
  wire sel_dirty_any = |(sel_oh & dirty_any);
  wire evict = alloc_frame && victim_dirty && WRITE_BACK;
  wire flush_cap = flush_hit && sel_dirty_any && WRITE_BACK;
  wire enqueue = (st_do && WRITE_BACK && t_wbe_any && (alloc_frame || !sel_dirty_any))
      || (amo_hit && WRITE_BACK && !sel_dirty_any);

  // write-through capture of every store group that is performed
  wire wt_capture = !WRITE_BACK && t_wbe_any && (st_write_new || st_through || rp_store);

  // tag and dirty update
  reg [FRAME_W-1:0] next_frame;

  assign plru_touch = (ld_answer || st_write_new || mshr_alloc || amo_hit) ? sel_oh
                                                                          : {SPW_WAYS{1'b0}};
  assign tag_we = t_valid && t_tags && !t_try_return;

  always @* begin
    tag_next = {TAG_WORD_W{1'b0}};
    tag_next[PLRU_LSB+:SPW_WAYS] = plru_next;
    for (way = 0; way < SPW_WAYS; way = way + 1) begin
      next_frame = frame[way*FRAME_W+:FRAME_W];
      if (sel_oh[way]) begin
        if (alloc_frame) begin
          next_frame[FR_TAG_LSB+:SPW_TAG_W] = t_tag;
          next_frame[FR_EPOCH_LSB+:SPW_EPOCH_W] = t_epoch;
          next_frame[FR_VALID] = 1'b1;
          next_frame[FR_CV] = 1'b0;
          next_frame[FR_PEND] = k_load || k_amo;
        end
        if (ld_miss || amo_refetch) begin
          next_frame[FR_CV]   = 1'b0;
          next_frame[FR_PEND] = 1'b1;
        end
        if (fill) begin
          next_frame[FR_EPOCH_LSB+:SPW_EPOCH_W] = t_epoch;
          next_frame[FR_CV] = !t_err;
        end
        if (leave) begin
          next_frame[FR_PEND] = 1'b0;
          // a store replay carries its own old mark, not that of the MSHR,
          // so a frame that a store takes out of pending drops its clean data.
          next_frame[FR_CV] = next_frame[FR_CV] && !t_old && !k_store
              && (next_frame[FR_EPOCH_LSB+:SPW_EPOCH_W] == fence_e);
        end
      end
      if (flush_hit && sel_oh[way]) begin
        next_frame = {FRAME_W{1'b0}};
      end
      if (k_sweep && stale[way]) begin
        next_frame[FR_CV] = 1'b0;
      end
      if (k_inval && t_ways[way]) begin
        next_frame = {FRAME_W{1'b0}};
      end
      tag_next[way*FRAME_W+:FRAME_W] = next_frame;
    end
  end

  always @* begin
    if (st_do) begin
      dirty_next = (alloc_frame ? {SPW_LINE_BYTES{1'b0}} : sel_dirty) | t_park_wbe;
    end else if (amo_hit) begin
      dirty_next = sel_dirty | need_bytes;
    end else begin
      dirty_next = {SPW_LINE_BYTES{1'b0}};
    end
    for (way = 0; way < SPW_WAYS; way = way + 1) begin
      dirty_we[way] = WRITE_BACK && ((sel_oh[way] && (st_do || alloc_frame
          || (claim_ok && !claim_keep) || fill_clear || amo_hit || flush_hit))
          || (t_valid && k_inval && t_ways[way]));
    end
  end

  // mshr file
  assign t_alloc_valid = mshr_alloc;
  assign t_alloc_line = t_line;
  assign t_alloc_way = sel_way;
  assign t_alloc_epoch = t_epoch;
  assign t_alloc_old = t_old;
  assign t_park_valid = park_set || park_line || (mshr_alloc && !k_amo);
  assign t_park_on_set = park_set;
  assign t_park_mshr = mshr_alloc ? mshr_alloc_idx : hit_mshr;
  assign t_park_primary = mshr_alloc && !k_amo;
  assign t_park_store = k_store;
  assign t_park_line = t_line;
  assign t_park_epoch = t_epoch;
  assign t_park_old = t_old;
  assign t_park_info = t_info;
  assign t_park_wdata = t_line[0] ? t_bank_wdata[SPW_BANKS*SPW_BANK_W-1:HALF_BANKS*SPW_BANK_W]
                                  : t_bank_wdata[HALF_BANKS*SPW_BANK_W-1:0];
  assign t_park_wbe = t_line[0] ? t_bank_wbe[SPW_BANKS*SPW_BANK_BYTES-1:HALF_BANKS*SPW_BANK_BYTES]
                                : t_bank_wbe[HALF_BANKS*SPW_BANK_BYTES-1:0];
  assign t_park_hold[SPW_HOLD_FIFO] = WRITE_BACK && k_store && (park_set || park_line);
  assign t_park_hold[SPW_HOLD_MSHR] = k_load && park_set;
  assign t_park_hold[SPW_HOLD_WBB] = WRITE_BACK ? park_set : (k_store && t_park_valid);
  assign t_claim_keep = claim_keep;
  assign t_claim_mshr = claim_mshr;
  assign t_done_valid = done;
  assign t_done_mshr = t_mshr;
  assign t_done_fill = fill;

  // write-back engine
  assign t_wb_enq_valid = enqueue;
  assign t_wb_enq_set = t_line_set;
  assign t_wb_enq_way = sel_way;
  assign t_wb_enq_tag = t_tag;
  assign t_wb_cap_valid = evict || claim_ok || wt_capture || flush_cap;
  assign t_wb_cap_kind = !WRITE_BACK ? SPW_CAP_WT
      : (claim ? SPW_CAP_CLAIM : (flush ? SPW_CAP_FLUSH : SPW_CAP_EVICT));
  assign t_wb_cap_slot = t_slot;
  assign t_wb_cap_set = t_line_set;
  assign t_wb_cap_way = sel_way;
  assign t_wb_cap_tag = WRITE_BACK ? sel_tag : t_tag;
  assign t_wb_cap_mask = WRITE_BACK ? sel_dirty : t_park_wbe;
  assign t_wb_cap_epoch = t_epoch;
  assign t_wb_cap_old = t_old;
  assign t_wb_nack_valid = claim && !claim_ok;
  assign t_wb_nack_pending = claim_match;
  assign t_wb_nack_slot = t_slot;

  // credit returns
  assign t_mshr_give = t_valid && t_res_mshr && !mshr_alloc && !t_park_hold[SPW_HOLD_MSHR];
  assign t_park_give = t_valid && t_res_park && !t_park_valid;
  assign t_pay_give = t_valid && t_res_pay && !(t_park_valid && k_store);
  assign t_fifo_give = t_valid && t_res_fifo && !enqueue && !t_park_hold[SPW_HOLD_FIFO];
  assign t_wbb_give = t_valid && t_res_wbb && !evict && !wt_capture && !flush_cap
      && !t_park_hold[SPW_HOLD_WBB];
  assign t_wq_give = t_res_wq & ~t_bk_wr & ~(t_amo_ok ? t_amo_banks : {SPW_BANKS{1'b0}});

  // atomic results
  assign t_amo_valid = t_valid && (k_amo || k_flush);
  assign t_amo_ok = amo_hit || amo_s || flush_ok;

  // bank commands
  wire [SPW_BANKS-1:0] half = t_cache ? (t_line[0] ? {{HALF_BANKS{1'b1}}, {HALF_BANKS{1'b0}}}
                                                   : {{HALF_BANKS{1'b0}}, {HALF_BANKS{1'b1}}})
                                      : {SPW_BANKS{1'b0}};
  reg [SPW_LINE_BANKS-1:0] need_words;
  reg [SPW_LINE_BANKS-1:0] rd_words;
  reg [SPW_LINE_BANKS-1:0] wr_words;
  reg [SPW_LINE_BANKS-1:0] ans_words;
  reg [SPW_LINE_BANKS-1:0] part_dirty;
  reg [SPW_LINE_BANKS-1:0] full_dirty;

  always @* begin
    for (word = 0; word < SPW_LINE_BANKS; word = word + 1) begin
      need_words[word] = |t_need[word*SPW_STRB_W+:SPW_STRB_W];
      part_dirty[word] = |sel_dirty[word*SPW_BANK_BYTES+:SPW_BANK_BYTES];
      full_dirty[word] = &sel_dirty[word*SPW_BANK_BYTES+:SPW_BANK_BYTES];
    end
    ans_words = ((ld_answer || rp_answer || amo_hit) ? need_words : {SPW_LINE_BANKS{1'b0}})
        | (fill ? {SPW_LINE_BANKS{1'b1}} : {SPW_LINE_BANKS{1'b0}});
    rd_words = ((ld_answer || rp_answer || amo_hit) ? need_words : {SPW_LINE_BANKS{1'b0}})
        | (fill_ok ? part_dirty : {SPW_LINE_BANKS{1'b0}})
        | ((evict || claim_ok || flush_cap) ? {SPW_LINE_BANKS{1'b1}} : {SPW_LINE_BANKS{1'b0}});
    wr_words = (st_do ? t_push : {SPW_LINE_BANKS{1'b0}})
        | (fill_ok ? ~full_dirty : {SPW_LINE_BANKS{1'b0}});
    for (bank = 0; bank < SPW_BANKS; bank = bank + 1) begin
      if (half[bank]) begin
        t_bk_rd[bank] = rd_words[bank%SPW_LINE_BANKS];
        t_bk_wr[bank] = wr_words[bank%SPW_LINE_BANKS];
        t_bk_row[bank*SPW_ROW_W+:SPW_ROW_W] = cache_row;
        t_bk_wbe[bank*SPW_BANK_BYTES+:SPW_BANK_BYTES] = fill
            ? ~sel_dirty[(bank%SPW_LINE_BANKS)*SPW_BANK_BYTES+:SPW_BANK_BYTES]
            : t_bank_wbe[bank*SPW_BANK_BYTES+:SPW_BANK_BYTES];
      end else begin
        t_bk_rd[bank] = t_s_rd[bank];
        t_bk_wr[bank] = t_s_wr[bank];
        t_bk_row[bank*SPW_ROW_W+:SPW_ROW_W] = t_s_rows[bank*SPW_ROW_W+:SPW_ROW_W];
        t_bk_wbe[bank*SPW_BANK_BYTES+:SPW_BANK_BYTES] =
            t_bank_wbe[bank*SPW_BANK_BYTES+:SPW_BANK_BYTES];
      end
    end
  end

  assign t_bk_wdata = t_bank_wdata;
  assign t_amo_row  = cache_row;

  // response lanes
  wire c_answered = ld_answer || st_write_new || st_empty || st_through || t_replay || fill
      || amo_hit;
  wire [LANES-1:0] beat_lanes = (c_answered ? t_c_lanes : {LANES{1'b0}}) | t_s_lanes | t_e_lanes;
  wire [LANES-1:0] beat_err = t_e_lanes
      | ((t_err && (t_replay || fill)) ? t_c_lanes : {LANES{1'b0}});
  wire beat_fence = t_valid && k_fence;
  // a load or store with no lanes gets one empty beat
  wire beat_empty = t_fe && k_spad;

  // t to b register
  reg b_valid;
  reg b_busy;
  reg b_fence;
  reg b_fence_err;
  reg b_fill;
  reg b_ret;
  reg [SPW_WORD_W-1:0] b_ret_data;

  reg b_parity;
  reg [SPW_BANKS-1:0] b_half;
  reg [SPW_ID_W-1:0] b_id;
  reg [LANES-1:0] b_lanes;
  reg [LANES-1:0] b_err;
  reg [SELS_W-1:0] b_sel;
  reg [SPW_BANKS-1:0] b_ans;
  reg [SPW_LINE_BYTES-1:0] b_mask;
  reg [SPW_LINE_W-1:0] b_fill_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_busy <= 1'b0;
      b_fence <= 1'b0;
      b_fence_err <= 1'b0;
      b_fill <= 1'b0;
      b_ret <= 1'b0;

      b_lanes <= {LANES{1'b0}};
      b_err <= {LANES{1'b0}};
      b_ans <= {SPW_BANKS{1'b0}};
    end else begin
      b_valid <= t_valid && ((|beat_lanes) || beat_fence || beat_empty);
      b_busy <= t_busy;
      b_fence <= beat_fence;
      b_fence_err <= beat_fence && t_err;
      b_fill <= fill;
      b_ret <= t_valid && k_ret;

      b_lanes <= t_valid ? beat_lanes : {LANES{1'b0}};
      b_err <= t_valid ? beat_err : {LANES{1'b0}};
      b_ans <= t_valid ? (t_s_rd | (half & {2{ans_words}})) : {SPW_BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (t_valid) begin
      b_id <= t_id;
      b_sel <= t_sel;
      b_parity <= t_line[0];
      b_half <= half;
      b_mask <= sel_dirty;
      b_fill_line <= t_park_wdata;
      b_ret_data <= t_bank_wdata[SPW_WORD_W-1:0];

    end
  end

  // b stage
  wire [SPW_LINE_W-1:0] b_line_rdata = b_parity ? b_bk_rdata[SPW_BANKS*SPW_BANK_W-1:HALF_BANKS*SPW_BANK_W]
                                                : b_bk_rdata[HALF_BANKS*SPW_BANK_W-1:0];
  reg [SPW_LINE_W-1:0] merged;

  always @* begin
    for (byte_index = 0; byte_index < SPW_LINE_BYTES; byte_index = byte_index + 1) begin
      merged[byte_index*8+:8] = b_mask[byte_index] ? b_line_rdata[byte_index*8+:8]
                                                   : b_fill_line[byte_index*8+:8];
    end
    for (bank = 0; bank < SPW_BANKS; bank = bank + 1) begin
      if (b_ret) begin
        b_xb_word[bank*SPW_BANK_W+:SPW_BANK_W] = {(SPW_BANK_W / SPW_WORD_W) {b_ret_data}};
      end else if (!b_ans[bank]) begin
        b_xb_word[bank*SPW_BANK_W+:SPW_BANK_W] = {SPW_BANK_W{1'b0}};
      end else if (b_fill && b_half[bank]) begin
        b_xb_word[bank*SPW_BANK_W+:SPW_BANK_W] =
            merged[(bank%SPW_LINE_BANKS)*SPW_BANK_W+:SPW_BANK_W];
      end else begin
        b_xb_word[bank*SPW_BANK_W+:SPW_BANK_W] = b_bk_rdata[bank*SPW_BANK_W+:SPW_BANK_W];
      end
    end
  end

  assign b_xb_valid = b_valid;
  assign b_xb_id = b_id;
  assign b_xb_lanes = b_lanes;
  assign b_xb_err = b_err;
  assign b_xb_sel = b_sel;
  assign b_xb_fence = b_fence;
  assign b_xb_fence_err = b_fence_err;
  assign b_wb_cap_data = WRITE_BACK ? b_line_rdata : b_fill_line;

  // ops a release waits for
  // Fills and load replays from an MSHR are left out, because neither can
  // park, miss, dirty a line, enqueue or start a write.
  wire d_busy_rel = d_busy && !(mshr_op_grant && (mshr_op_kind == SPW_PK_FILL
      || (mshr_op_replay && mshr_op_kind == SPW_PK_LOAD)));
  reg t_busy_rel;
  reg b_busy_rel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_busy_rel <= 1'b0;
      b_busy_rel <= 1'b0;
    end else begin
      t_busy_rel <= d_busy_rel;
      b_busy_rel <= t_busy_rel;
    end
  end

  assign pipe_idle = !d_busy && !t_busy && !b_busy;
  assign pipe_rel_idle = !d_busy_rel && !t_busy_rel && !b_busy_rel;

endmodule
