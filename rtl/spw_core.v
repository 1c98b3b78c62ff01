module spw_core #(
    parameter TRAINING = 1,
    parameter WBB = 4,
    parameter WT_LIST = 32 + 2 * WBB
) (
    input wire clk,
    input wire rst_n,
    input wire pin_rst_n,
    input wire l2_open,

    // access port
    input  wire          req_valid,
    output wire          req_ready,
    input  wire [   5:0] req_id,
    input  wire [   1:0] req_op,
    input  wire [   3:0] req_amo_op,
    input  wire [   1:0] req_scope,
    input  wire [   1:0] req_fence_kind,
    input  wire [  31:0] req_lane_mask,
    input  wire [1279:0] req_addr,
    input  wire [1023:0] req_wdata,
    input  wire [ 127:0] req_wstrb,
    input  wire [1023:0] req_cmp,
    output wire          rsp_valid,
    output wire [   5:0] rsp_id,
    output wire [  31:0] rsp_lane_mask,
    output wire [  31:0] rsp_lane_err,
    output wire [1023:0] rsp_data,
    output wire          rsp_fence,
    output wire          rsp_fence_err,

    // apb
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,
    output wire        irq,

    // core side of the l2 adapter
    output wire         creq_valid,
    input  wire         creq_ready,
    output wire [  1:0] creq_type,
    output wire [  6:0] creq_id,
    output wire [ 39:0] creq_addr,
    output wire [  1:0] creq_scope,
    output wire [ 63:0] creq_mask,
    output wire [511:0] creq_data,
    output wire [  3:0] creq_amo_op,
    output wire [  1:0] creq_fence_kind,
    input  wire         crsp_valid,
    output wire         crsp_ready,
    input  wire [  1:0] crsp_type,
    input  wire [  6:0] crsp_id,
    input  wire         crsp_err,
    input  wire [511:0] crsp_data
);

  `include "spw_params.vh"
  `include "spw_ops.vh"

  localparam WB_PEND = (TRAINING != 0) ? 2 * WBB : WT_LIST;

  // configuration
  wire [SPW_WAY_W-1:0] cfg_ways;
  wire [SPW_SPAD_BASE_W-1:0] cfg_spad_base;
  wire carve_req;
  wire [SPW_WAY_W-1:0] carve_ways;
  wire carve_hold;
  wire carve_done;

  // front end bundle
  wire fe_store_wait;
  wire fe_d_new;
  wire fe_valid;
  wire [SPW_PK_W-1:0] fe_kind;
  wire [SPW_ID_W-1:0] fe_id;
  wire [SPW_LINE_ADDR_W-1:0] fe_line;
  wire [SPW_LANES-1:0] fe_c_lanes;
  wire [SPW_LANES-1:0] fe_s_lanes;
  wire [SPW_LANES-1:0] fe_e_lanes;
  wire [SPW_SELS_W-1:0] fe_sel;
  wire [SPW_LINE_W-1:0] fe_c_wdata;
  wire [SPW_LINE_BYTES-1:0] fe_c_wbe;
  wire [SPW_BANKS-1:0] fe_c_wr_banks;
  wire [SPW_BANKS-1:0] fe_s_rd_banks;
  wire [SPW_BANKS-1:0] fe_s_wr_banks;
  wire [SPW_BANKS*SPW_ROW_W-1:0] fe_s_rows;
  wire [SPW_BANKS*SPW_BANK_W-1:0] fe_s_wdata;
  wire [SPW_BANKS*SPW_BANK_BYTES-1:0] fe_s_wbe;
  wire fe_last;
  wire fe_tried;
  wire fe_try;
  wire t_try_return;
  wire fe_grant;
  wire fe_rel_valid;
  wire [SPW_FENCE_W-1:0] fe_rel_kind;
  wire [SPW_SCOPE_W-1:0] fe_rel_scope;
  wire [SPW_ID_W-1:0] fe_rel_id;
  wire fence_rel_accept;
  wire [SPW_SCOPE_W-1:0] fe_acq_scope;
  wire fe_err_valid;
  wire [3:0] fe_err_bits;
  wire [SPW_ADDR_W-1:0] fe_err_addr;
  wire fe_idle;

  // mshr file
  wire mshr_cr_avail;
  wire park_cr_avail;
  wire pay_cr_avail;
  wire d_mshr_take;
  wire d_park_take;
  wire d_pay_take;
  wire t_mshr_give;
  wire t_park_give;
  wire t_pay_give;
  wire [SPW_SET_W-1:0] t_set;
  wire [SPW_WAYS-1:0] mshr_way_pend;
  wire [SPW_WAYS*SPW_MSHR_W-1:0] mshr_way_idx;
  wire [SPW_WAYS-1:0] mshr_way_sent;
  wire [SPW_WAYS-1:0] mshr_way_filled;
  wire mshr_set_parked;
  wire [SPW_MSHR_W-1:0] mshr_alloc_idx;
  wire mshr_freeing;
  wire t_alloc_valid;
  wire [SPW_LINE_ADDR_W-1:0] t_alloc_line;
  wire [SPW_WAY_W-1:0] t_alloc_way;
  wire [SPW_EPOCH_W-1:0] t_alloc_epoch;
  wire t_alloc_old;
  wire t_park_valid;
  wire t_park_on_set;
  wire [SPW_MSHR_W-1:0] t_park_mshr;
  wire t_park_primary;
  wire t_park_store;
  wire [SPW_LINE_ADDR_W-1:0] t_park_line;
  wire [SPW_EPOCH_W-1:0] t_park_epoch;
  wire t_park_old;
  wire [SPW_INFO_W-1:0] t_park_info;
  wire [SPW_LINE_W-1:0] t_park_wdata;
  wire [SPW_LINE_BYTES-1:0] t_park_wbe;
  wire [SPW_HOLD_W-1:0] t_park_hold;
  wire t_claim_keep;
  wire [SPW_MSHR_W-1:0] t_claim_mshr;
  wire t_done_valid;
  wire [SPW_MSHR_W-1:0] t_done_mshr;
  wire t_done_fill;
  wire [SPW_MSHRS-1:0] mshr_more;
  wire [SPW_MSHRS-1:0] mshr_wb_flag;
  wire mshr_op_valid;
  wire [SPW_PK_W-1:0] mshr_op_kind;
  wire mshr_op_replay;
  wire mshr_op_setpark;
  wire [SPW_MSHR_W-1:0] mshr_op_mshr;
  wire [SPW_LINE_ADDR_W-1:0] mshr_op_line;
  wire [SPW_WAY_W-1:0] mshr_op_way;
  wire [SPW_EPOCH_W-1:0] mshr_op_epoch;
  wire mshr_op_old;
  wire mshr_op_err;
  wire [SPW_INFO_W-1:0] mshr_op_info;
  wire [SPW_LINE_W-1:0] mshr_op_wdata;
  wire [SPW_LINE_BYTES-1:0] mshr_op_wbe;
  wire [SPW_HOLD_W-1:0] mshr_op_hold;
  wire mshr_op_grant;
  wire rd_valid;
  wire rd_ready;
  wire [SPW_LINE_ADDR_W-1:0] rd_line;
  wire [SPW_MSHR_W-1:0] rd_mshr;
  wire l2r_valid;
  wire l2r_ready;
  wire [SPW_MSHR_W-1:0] l2r_mshr;
  wire [SPW_L2_DATA_W-1:0] l2r_data;
  wire l2r_err;
  wire [SPW_EPOCHS-1:0] mshr_unsent_ep;
  wire mshr_unsent_old;
  wire [SPW_EPOCHS-1:0] mshr_unans_ep;
  wire mshr_unans_old;
  wire [SPW_EPOCHS-1:0] mshr_old_unsent;
  // read by the write-through buffer of the inference build only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPW_EPOCHS-1:0] mshr_old_unans;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SPW_EPOCHS-1:0] mshr_old_store;
  wire [SPW_EPOCHS-1:0] amo_unans_ep;
  wire [SPW_EPOCHS-1:0] amo_old_unans;
  wire mshr_parked_store;
  wire mshr_idle;
  wire err_read;
  wire [SPW_ADDR_W-1:0] err_read_addr;

  // write-back engine
  wire fifo_cr_avail;
  wire wbb_cr_avail;
  wire d_fifo_take;
  wire d_wbb_take;
  wire t_fifo_give;
  wire t_wbb_give;
  wire wb_admit_ok;
  wire wb_op_valid;
  wire [SPW_SET_W-1:0] wb_op_set;
  wire [SPW_WAY_W-1:0] wb_op_way;
  wire [SPW_TAG_W-1:0] wb_op_tag;
  wire [SPW_FIFO_W-1:0] wb_op_slot;
  wire wb_op_grant;
  wire t_wb_enq_valid;
  wire [SPW_SET_W-1:0] t_wb_enq_set;
  wire [SPW_WAY_W-1:0] t_wb_enq_way;
  wire [SPW_TAG_W-1:0] t_wb_enq_tag;
  wire t_wb_cap_valid;
  wire [SPW_CAP_W-1:0] t_wb_cap_kind;
  wire [SPW_FIFO_W-1:0] t_wb_cap_slot;
  wire [SPW_SET_W-1:0] t_wb_cap_set;
  wire [SPW_WAY_W-1:0] t_wb_cap_way;
  wire [SPW_TAG_W-1:0] t_wb_cap_tag;
  wire [SPW_LINE_BYTES-1:0] t_wb_cap_mask;
  wire [SPW_EPOCH_W-1:0] t_wb_cap_epoch;
  wire t_wb_cap_old;
  wire t_wb_nack_valid;
  wire t_wb_nack_pending;
  wire [SPW_FIFO_W-1:0] t_wb_nack_slot;
  wire [SPW_LINE_W-1:0] b_wb_cap_data;
  wire wr_valid;
  wire wr_ready;
  wire [SPW_BLOCK_W-1:0] wr_block;
  wire [SPW_L2_MASK_W-1:0] wr_mask;
  wire [SPW_L2_DATA_W-1:0] wr_data;
  wire [SPW_SCOPE_W-1:0] wr_scope;
  wire l2w_ack;
  wire l2w_err;
  wire [WB_PEND-1:0] wb_pend_valid;
  wire [WB_PEND*SPW_BLOCK_W-1:0] wb_pend_block;
  wire [SPW_EPOCHS-1:0] wb_old_ep;
  wire wb_empty;
  wire [SPW_FIFO_W:0] wb_count;
  wire wb_write_err;
  wire err_write;
  wire [SPW_ADDR_W-1:0] err_write_addr;

  // fence unit
  wire [SPW_EPOCH_W-1:0] fence_e;
  wire [SPW_EPOCH_W-1:0] fence_f;
  wire epoch_adv;
  wire fence_acq_ok;
  wire d_acquire;
  wire [SPW_SCOPE_W-1:0] d_acquire_scope;
  wire d_acquire_wait;
  wire fence_busy;
  wire fence_drain;
  wire [SPW_SCOPE_W-1:0] fence_scope;
  wire fence_read_hold;
  wire fence_op_valid;
  wire [SPW_ID_W-1:0] fence_op_id;
  wire fence_op_err;
  wire fence_op_acq;
  wire fence_op_grant;
  wire swp_valid;
  wire swp_urgent;
  wire [SPW_SET_W-1:0] swp_set;
  wire [SPW_EPOCH_W-1:0] swp_epoch;
  wire swp_grant;
  wire swp_running;
  wire walk_valid;
  wire [SPW_SET_W-1:0] walk_set;
  wire [SPW_WAYS-1:0] walk_ways;
  wire walk_grant;
  wire fl_valid;
  wire fl_ready;
  wire [SPW_FENCE_W-1:0] fl_kind;
  wire [SPW_SCOPE_W-1:0] fl_scope;
  wire l2f_ack;
  wire l2f_err;
  wire err_fence;
  wire fence_err_clear;

  // banks and crossbar
  wire [SPW_BANKS-1:0] t_bk_rd;
  wire [SPW_BANKS*SPW_ROW_W-1:0] t_bk_row;
  wire [SPW_BANKS-1:0] t_bk_wr;
  wire [SPW_BANKS*SPW_BANK_W-1:0] t_bk_wdata;
  wire [SPW_BANKS*SPW_BANK_BYTES-1:0] t_bk_wbe;
  wire [SPW_BANKS*SPW_BANK_W-1:0] b_bk_rdata;
  wire [SPW_BANKS-1:0] bk_wq_avail;
  wire [SPW_BANKS-1:0] d_wq_take;
  wire [SPW_BANKS-1:0] t_wq_give;
  wire [SPW_BANKS-1:0] bk_hold;
  wire bk_wq_empty;
  wire b_xb_valid;
  wire [SPW_ID_W-1:0] b_xb_id;
  wire [SPW_LANES-1:0] b_xb_lanes;
  wire [SPW_LANES-1:0] b_xb_err;
  wire [SPW_SELS_W-1:0] b_xb_sel;
  wire [SPW_BANKS*SPW_BANK_W-1:0] b_xb_word;
  wire b_xb_fence;
  wire b_xb_fence_err;
  wire pipe_idle;
  wire pipe_rel_idle;

  // atomic unit
  localparam WADDR_W = SPW_ADDR_W - 2;
  wire fe_amo_valid;
  wire [SPW_AMO_W-1:0] fe_amo_op;
  wire [SPW_SCOPE_W-1:0] fe_amo_scope;
  wire [SPW_LANES-1:0] fe_amo_c_lanes;
  wire [SPW_LANES-1:0] fe_amo_s_lanes;
  wire [SPW_LANES*WADDR_W-1:0] fe_amo_addr;
  wire [SPW_LANES*SPW_WORD_W-1:0] fe_amo_wdata;
  wire [SPW_LANES*SPW_WORD_W-1:0] fe_amo_cmp;
  wire amo_done;
  wire amo_op_valid;
  wire [SPW_PK_W-1:0] amo_op_kind;
  wire amo_op_cache;
  wire [SPW_ID_W-1:0] amo_op_id;
  wire [SPW_LINE_ADDR_W-1:0] amo_op_line;
  wire [SPW_SEL_W-1:0] amo_op_sel;
  wire [SPW_ROW_W-1:0] amo_op_row;
  wire [SPW_LANES-1:0] amo_op_lanes;
  wire [SPW_LANES-1:0] amo_op_err;
  wire [SPW_WORD_W-1:0] amo_op_data;
  wire amo_op_grant;
  wire t_amo_valid;
  wire t_amo_ok;
  wire [SPW_ROW_W-1:0] t_amo_row;
  wire a1_valid;
  wire [SPW_AMO_W-1:0] a1_op;
  wire [SPW_WORD_W-1:0] a1_old;
  wire [SPW_WORD_W-1:0] a1_operand;
  wire [SPW_WORD_W-1:0] a1_cmp;
  wire a2_valid;
  wire [SPW_WORD_W-1:0] a2_new;
  wire [SPW_WORD_W-1:0] a2_old;
  wire [SPW_BANKS-1:0] a_bk_wr;
  wire [SPW_ROW_W-1:0] a_bk_row;
  wire [SPW_BANK_W-1:0] a_bk_wdata;
  wire [SPW_BANK_BYTES-1:0] a_bk_wbe;
  wire at_valid;
  wire at_ready;
  wire [3:0] at_slot;
  wire [SPW_ADDR_W-1:0] at_addr;
  wire [SPW_AMO_W-1:0] at_op;
  wire [SPW_WORD_W-1:0] at_operand;
  wire [SPW_WORD_W-1:0] at_cmp;
  wire [SPW_SCOPE_W-1:0] at_scope;
  wire l2a_valid;
  wire [3:0] l2a_slot;
  wire [31:0] l2a_data;
  wire l2a_err;
  wire err_atomic;
  wire [SPW_ADDR_W-1:0] err_atomic_addr;

  spw_fe #(
      .TRAINING(TRAINING)
  ) u_fe (
      .clk             (clk),
      .rst_n           (rst_n),
      .pin_rst_n       (pin_rst_n),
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
      // the fence unit raises carve_hold one cycle after the CARVE write
      .carve_hold      (carve_hold | carve_req),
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
      .fe_amo_valid    (fe_amo_valid),
      .fe_amo_op       (fe_amo_op),
      .fe_amo_scope    (fe_amo_scope),
      .fe_amo_c_lanes  (fe_amo_c_lanes),
      .fe_amo_s_lanes  (fe_amo_s_lanes),
      .fe_amo_addr     (fe_amo_addr),
      .fe_amo_wdata    (fe_amo_wdata),
      .fe_amo_cmp      (fe_amo_cmp),
      .amo_done        (amo_done),
      .fe_err_addr     (fe_err_addr),
      .fe_idle         (fe_idle)
  );

  spw_tag_pipe #(
      .TRAINING(TRAINING)
  ) u_tag_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_ways         (cfg_ways),
      .fe_d_new         (fe_d_new),
      .fe_valid         (fe_valid),
      .fe_kind          (fe_kind),
      .fe_id            (fe_id),
      .fe_line          (fe_line),
      .fe_c_lanes       (fe_c_lanes),
      .fe_s_lanes       (fe_s_lanes),
      .fe_e_lanes       (fe_e_lanes),
      .fe_sel           (fe_sel),
      .fe_c_wdata       (fe_c_wdata),
      .fe_c_wbe         (fe_c_wbe),
      .fe_c_wr_banks    (fe_c_wr_banks),
      .fe_s_rd_banks    (fe_s_rd_banks),
      .fe_s_wr_banks    (fe_s_wr_banks),
      .fe_s_rows        (fe_s_rows),
      .fe_s_wdata       (fe_s_wdata),
      .fe_s_wbe         (fe_s_wbe),
      .fe_last          (fe_last),
      .fe_acq_scope     (fe_acq_scope),
      .fe_tried         (fe_tried),
      .fe_grant         (fe_grant),
      .fe_try           (fe_try),
      .t_try_return     (t_try_return),
      .mshr_cr_avail    (mshr_cr_avail),
      .park_cr_avail    (park_cr_avail),
      .pay_cr_avail     (pay_cr_avail),
      .d_mshr_take      (d_mshr_take),
      .d_park_take      (d_park_take),
      .d_pay_take       (d_pay_take),
      .t_mshr_give      (t_mshr_give),
      .t_park_give      (t_park_give),
      .t_pay_give       (t_pay_give),
      .t_set            (t_set),
      .mshr_way_pend    (mshr_way_pend),
      .mshr_way_idx     (mshr_way_idx),
      .mshr_way_sent    (mshr_way_sent),
      .mshr_way_filled  (mshr_way_filled),
      .mshr_set_parked  (mshr_set_parked),
      .mshr_alloc_idx   (mshr_alloc_idx),
      .mshr_freeing     (mshr_freeing),
      .t_alloc_valid    (t_alloc_valid),
      .t_alloc_line     (t_alloc_line),
      .t_alloc_way      (t_alloc_way),
      .t_alloc_epoch    (t_alloc_epoch),
      .t_alloc_old      (t_alloc_old),
      .t_park_valid     (t_park_valid),
      .t_park_on_set    (t_park_on_set),
      .t_park_mshr      (t_park_mshr),
      .t_park_primary   (t_park_primary),
      .t_park_store     (t_park_store),
      .t_park_line      (t_park_line),
      .t_park_epoch     (t_park_epoch),
      .t_park_old       (t_park_old),
      .t_park_info      (t_park_info),
      .t_park_wdata     (t_park_wdata),
      .t_park_wbe       (t_park_wbe),
      .t_park_hold      (t_park_hold),
      .t_claim_keep     (t_claim_keep),
      .t_claim_mshr     (t_claim_mshr),
      .t_done_valid     (t_done_valid),
      .t_done_mshr      (t_done_mshr),
      .t_done_fill      (t_done_fill),
      .mshr_more        (mshr_more),
      .mshr_wb_flag     (mshr_wb_flag),
      .mshr_op_valid    (mshr_op_valid),
      .mshr_op_kind     (mshr_op_kind),
      .mshr_op_replay   (mshr_op_replay),
      .mshr_op_setpark  (mshr_op_setpark),
      .mshr_op_mshr     (mshr_op_mshr),
      .mshr_op_line     (mshr_op_line),
      .mshr_op_way      (mshr_op_way),
      .mshr_op_epoch    (mshr_op_epoch),
      .mshr_op_old      (mshr_op_old),
      .mshr_op_err      (mshr_op_err),
      .mshr_op_info     (mshr_op_info),
      .mshr_op_wdata    (mshr_op_wdata),
      .mshr_op_wbe      (mshr_op_wbe),
      .mshr_op_hold     (mshr_op_hold),
      .mshr_op_grant    (mshr_op_grant),
      .fifo_cr_avail    (fifo_cr_avail),
      .wbb_cr_avail     (wbb_cr_avail),
      .d_fifo_take      (d_fifo_take),
      .d_wbb_take       (d_wbb_take),
      .t_fifo_give      (t_fifo_give),
      .t_wbb_give       (t_wbb_give),
      .wb_op_valid      (wb_op_valid),
      .wb_op_set        (wb_op_set),
      .wb_op_way        (wb_op_way),
      .wb_op_tag        (wb_op_tag),
      .wb_op_slot       (wb_op_slot),
      .wb_op_grant      (wb_op_grant),
      .t_wb_enq_valid   (t_wb_enq_valid),
      .t_wb_enq_set     (t_wb_enq_set),
      .t_wb_enq_way     (t_wb_enq_way),
      .t_wb_enq_tag     (t_wb_enq_tag),
      .t_wb_cap_valid   (t_wb_cap_valid),
      .t_wb_cap_kind    (t_wb_cap_kind),
      .t_wb_cap_slot    (t_wb_cap_slot),
      .t_wb_cap_set     (t_wb_cap_set),
      .t_wb_cap_way     (t_wb_cap_way),
      .t_wb_cap_tag     (t_wb_cap_tag),
      .t_wb_cap_mask    (t_wb_cap_mask),
      .t_wb_cap_epoch   (t_wb_cap_epoch),
      .t_wb_cap_old     (t_wb_cap_old),
      .t_wb_nack_valid  (t_wb_nack_valid),
      .t_wb_nack_pending(t_wb_nack_pending),
      .t_wb_nack_slot   (t_wb_nack_slot),
      .b_wb_cap_data    (b_wb_cap_data),
      .fence_e          (fence_e),
      .fence_acq_ok     (fence_acq_ok),
      .d_acquire        (d_acquire),
      .d_acquire_scope  (d_acquire_scope),
      .d_acquire_wait   (d_acquire_wait),
      .fence_op_valid   (fence_op_valid),
      .fence_op_id      (fence_op_id),
      .fence_op_err     (fence_op_err),
      .fence_op_acq     (fence_op_acq),
      .fence_op_grant   (fence_op_grant),
      .swp_valid        (swp_valid),
      .swp_urgent       (swp_urgent),
      .swp_set          (swp_set),
      .swp_epoch        (swp_epoch),
      .swp_grant        (swp_grant),
      .walk_valid       (walk_valid),
      .walk_set         (walk_set),
      .walk_ways        (walk_ways),
      .amo_op_valid     (amo_op_valid),
      .amo_op_kind      (amo_op_kind),
      .amo_op_cache     (amo_op_cache),
      .amo_op_id        (amo_op_id),
      .amo_op_line      (amo_op_line),
      .amo_op_sel       (amo_op_sel),
      .amo_op_row       (amo_op_row),
      .amo_op_lanes     (amo_op_lanes),
      .amo_op_err       (amo_op_err),
      .amo_op_data      (amo_op_data),
      .amo_op_grant     (amo_op_grant),
      .t_amo_valid      (t_amo_valid),
      .t_amo_ok         (t_amo_ok),
      .t_amo_row        (t_amo_row),
      .walk_grant       (walk_grant),
      .fence_drain      (fence_drain),
      .t_bk_rd          (t_bk_rd),
      .t_bk_row         (t_bk_row),
      .t_bk_wr          (t_bk_wr),
      .t_bk_wdata       (t_bk_wdata),
      .t_bk_wbe         (t_bk_wbe),
      .b_bk_rdata       (b_bk_rdata),
      .bk_wq_avail      (bk_wq_avail),
      .d_wq_take        (d_wq_take),
      .t_wq_give        (t_wq_give),
      .bk_hold          (bk_hold),
      .b_xb_valid       (b_xb_valid),
      .b_xb_id          (b_xb_id),
      .b_xb_lanes       (b_xb_lanes),
      .b_xb_err         (b_xb_err),
      .b_xb_sel         (b_xb_sel),
      .b_xb_word        (b_xb_word),
      .b_xb_fence       (b_xb_fence),
      .b_xb_fence_err   (b_xb_fence_err),
      .pipe_idle        (pipe_idle),
      .pipe_rel_idle    (pipe_rel_idle)
  );

  spw_bank_array u_bank_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .t_bk_rd    (t_bk_rd),
      .t_bk_row   (t_bk_row),
      .t_bk_wr    (t_bk_wr),
      .t_bk_wdata (t_bk_wdata),
      .a_bk_wr    (a_bk_wr),
      .a_bk_row   (a_bk_row),
      .a_bk_wdata (a_bk_wdata),
      .a_bk_wbe   (a_bk_wbe),
      .t_bk_wbe   (t_bk_wbe),
      .b_bk_rdata (b_bk_rdata),
      .bk_wq_avail(bk_wq_avail),
      .d_wq_take  (d_wq_take),
      .t_wq_give  (t_wq_give),
      .bk_hold    (bk_hold),
      .bk_wq_empty(bk_wq_empty)
  );

  spw_xbar u_xbar (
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

  spw_mshr #(
      .WB_PEND(WB_PEND)
  ) u_mshr (
      .clk              (clk),
      .rst_n            (rst_n),
      .mshr_cr_avail    (mshr_cr_avail),
      .park_cr_avail    (park_cr_avail),
      .pay_cr_avail     (pay_cr_avail),
      .d_mshr_take      (d_mshr_take),
      .d_park_take      (d_park_take),
      .d_pay_take       (d_pay_take),
      .t_mshr_give      (t_mshr_give),
      .t_park_give      (t_park_give),
      .t_pay_give       (t_pay_give),
      .t_set            (t_set),
      .mshr_way_pend    (mshr_way_pend),
      .mshr_way_idx     (mshr_way_idx),
      .mshr_way_sent    (mshr_way_sent),
      .mshr_way_filled  (mshr_way_filled),
      .mshr_set_parked  (mshr_set_parked),
      .mshr_alloc_idx   (mshr_alloc_idx),
      .mshr_freeing     (mshr_freeing),
      .t_alloc_valid    (t_alloc_valid),
      .t_alloc_line     (t_alloc_line),
      .t_alloc_way      (t_alloc_way),
      .t_alloc_epoch    (t_alloc_epoch),
      .t_alloc_old      (t_alloc_old),
      .t_park_valid     (t_park_valid),
      .t_park_on_set    (t_park_on_set),
      .t_park_mshr      (t_park_mshr),
      .t_park_primary   (t_park_primary),
      .t_park_store     (t_park_store),
      .t_park_line      (t_park_line),
      .t_park_epoch     (t_park_epoch),
      .t_park_old       (t_park_old),
      .t_park_info      (t_park_info),
      .t_park_wdata     (t_park_wdata),
      .t_park_wbe       (t_park_wbe),
      .t_park_hold      (t_park_hold),
      .t_claim_keep     (t_claim_keep),
      .t_claim_mshr     (t_claim_mshr),
      .t_done_valid     (t_done_valid),
      .t_done_mshr      (t_done_mshr),
      .t_done_fill      (t_done_fill),
      .mshr_more        (mshr_more),
      .mshr_wb_flag     (mshr_wb_flag),
      .mshr_op_valid    (mshr_op_valid),
      .mshr_op_kind     (mshr_op_kind),
      .mshr_op_replay   (mshr_op_replay),
      .mshr_op_setpark  (mshr_op_setpark),
      .mshr_op_mshr     (mshr_op_mshr),
      .mshr_op_line     (mshr_op_line),
      .mshr_op_way      (mshr_op_way),
      .mshr_op_epoch    (mshr_op_epoch),
      .mshr_op_old      (mshr_op_old),
      .mshr_op_err      (mshr_op_err),
      .mshr_op_info     (mshr_op_info),
      .mshr_op_wdata    (mshr_op_wdata),
      .mshr_op_wbe      (mshr_op_wbe),
      .mshr_op_hold     (mshr_op_hold),
      .mshr_op_grant    (mshr_op_grant),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .rd_line          (rd_line),
      .rd_mshr          (rd_mshr),
      .l2r_valid        (l2r_valid),
      .l2r_ready        (l2r_ready),
      .l2r_mshr         (l2r_mshr),
      .l2r_data         (l2r_data),
      .l2r_err          (l2r_err),
      .wb_pend_valid    (wb_pend_valid),
      .wb_pend_block    (wb_pend_block),
      .fence_e          (fence_e),
      .epoch_adv        (epoch_adv),
      .fence_read_hold  (fence_read_hold),
      .amo_unans_ep     (amo_unans_ep),
      .amo_old_unans    (amo_old_unans),
      .mshr_unsent_ep   (mshr_unsent_ep),
      .mshr_unsent_old  (mshr_unsent_old),
      .mshr_unans_ep    (mshr_unans_ep),
      .mshr_unans_old   (mshr_unans_old),
      .mshr_old_unsent  (mshr_old_unsent),
      .mshr_old_unans   (mshr_old_unans),
      .mshr_old_store   (mshr_old_store),
      .mshr_parked_store(mshr_parked_store),
      .mshr_idle        (mshr_idle),
      .err_read         (err_read),
      .err_read_addr    (err_read_addr)
  );

  generate
    if (TRAINING != 0) begin : g_wb
      spw_wb #(
          .WBB(WBB)
      ) u_wb (
          .clk              (clk),
          .rst_n            (rst_n),
          .fifo_cr_avail    (fifo_cr_avail),
          .wbb_cr_avail     (wbb_cr_avail),
          .d_fifo_take      (d_fifo_take),
          .d_wbb_take       (d_wbb_take),
          .t_fifo_give      (t_fifo_give),
          .t_wbb_give       (t_wbb_give),
          .wb_admit_ok      (wb_admit_ok),
          .fe_store_wait    (fe_store_wait),
          .wb_op_valid      (wb_op_valid),
          .wb_op_set        (wb_op_set),
          .wb_op_way        (wb_op_way),
          .wb_op_tag        (wb_op_tag),
          .wb_op_slot       (wb_op_slot),
          .wb_op_grant      (wb_op_grant),
          .t_wb_enq_valid   (t_wb_enq_valid),
          .t_wb_enq_set     (t_wb_enq_set),
          .t_wb_enq_way     (t_wb_enq_way),
          .t_wb_enq_tag     (t_wb_enq_tag),
          .t_wb_cap_valid   (t_wb_cap_valid),
          .t_wb_cap_kind    (t_wb_cap_kind),
          .t_wb_cap_slot    (t_wb_cap_slot),
          .t_wb_cap_set     (t_wb_cap_set),
          .t_wb_cap_way     (t_wb_cap_way),
          .t_wb_cap_tag     (t_wb_cap_tag),
          .t_wb_cap_mask    (t_wb_cap_mask),
          .t_wb_cap_epoch   (t_wb_cap_epoch),
          .t_wb_cap_old     (t_wb_cap_old),
          .t_wb_nack_valid  (t_wb_nack_valid),
          .t_wb_nack_pending(t_wb_nack_pending),
          .t_wb_nack_slot   (t_wb_nack_slot),
          .b_wb_cap_data    (b_wb_cap_data),
          .fence_e          (fence_e),
          .mshr_unsent_ep   (mshr_unsent_ep),
          .mshr_old_unsent  (mshr_old_unsent),
          .fence_drain      (fence_drain),
          .fence_scope      (fence_scope),
          .epoch_adv        (epoch_adv),
          .fence_err_clear  (fence_err_clear),
          .wr_valid         (wr_valid),
          .wr_ready         (wr_ready),
          .wr_block         (wr_block),
          .wr_mask          (wr_mask),
          .wr_data          (wr_data),
          .wr_scope         (wr_scope),
          .l2w_ack          (l2w_ack),
          .l2w_err          (l2w_err),
          .wb_pend_valid    (wb_pend_valid),
          .wb_pend_block    (wb_pend_block),
          .wb_old_ep        (wb_old_ep),
          .wb_empty         (wb_empty),
          .wb_count         (wb_count),
          .wb_write_err     (wb_write_err),
          .err_write        (err_write),
          .err_write_addr   (err_write_addr)
      );
    end else begin : g_wt
      spw_wt #(
          .ENTRIES(WBB),
          .PEND   (WB_PEND)
      ) u_wt (
          .clk              (clk),
          .rst_n            (rst_n),
          .fifo_cr_avail    (fifo_cr_avail),
          .wbb_cr_avail     (wbb_cr_avail),
          .d_fifo_take      (d_fifo_take),
          .d_wbb_take       (d_wbb_take),
          .t_fifo_give      (t_fifo_give),
          .t_wbb_give       (t_wbb_give),
          .wb_admit_ok      (wb_admit_ok),
          .fe_store_wait    (fe_store_wait),
          .wb_op_valid      (wb_op_valid),
          .wb_op_set        (wb_op_set),
          .wb_op_way        (wb_op_way),
          .wb_op_tag        (wb_op_tag),
          .wb_op_slot       (wb_op_slot),
          .wb_op_grant      (wb_op_grant),
          .t_wb_enq_valid   (t_wb_enq_valid),
          .t_wb_enq_set     (t_wb_enq_set),
          .t_wb_enq_way     (t_wb_enq_way),
          .t_wb_enq_tag     (t_wb_enq_tag),
          .t_wb_cap_valid   (t_wb_cap_valid),
          .t_wb_cap_kind    (t_wb_cap_kind),
          .t_wb_cap_slot    (t_wb_cap_slot),
          .t_wb_cap_set     (t_wb_cap_set),
          .t_wb_cap_way     (t_wb_cap_way),
          .t_wb_cap_tag     (t_wb_cap_tag),
          .t_wb_cap_mask    (t_wb_cap_mask),
          .t_wb_cap_epoch   (t_wb_cap_epoch),
          .t_wb_cap_old     (t_wb_cap_old),
          .t_wb_nack_valid  (t_wb_nack_valid),
          .t_wb_nack_pending(t_wb_nack_pending),
          .t_wb_nack_slot   (t_wb_nack_slot),
          .b_wb_cap_data    (b_wb_cap_data),
          .fence_e          (fence_e),
          .mshr_unsent_ep   (mshr_unsent_ep),
          .mshr_old_unsent  (mshr_old_unsent),
          .mshr_unans_ep    (mshr_unans_ep),
          .mshr_old_unans   (mshr_old_unans),
          .fence_drain      (fence_drain),
          .fence_scope      (fence_scope),
          .epoch_adv        (epoch_adv),
          .fence_err_clear  (fence_err_clear),
          .wr_valid         (wr_valid),
          .wr_ready         (wr_ready),
          .wr_block         (wr_block),
          .wr_mask          (wr_mask),
          .wr_data          (wr_data),
          .wr_scope         (wr_scope),
          .l2w_ack          (l2w_ack),
          .l2w_err          (l2w_err),
          .wb_pend_valid    (wb_pend_valid),
          .wb_pend_block    (wb_pend_block),
          .wb_old_ep        (wb_old_ep),
          .wb_empty         (wb_empty),
          .wb_count         (wb_count),
          .wb_write_err     (wb_write_err),
          .err_write        (err_write),
          .err_write_addr   (err_write_addr)
      );
    end
  endgenerate

  spw_fence #(
      .TRAINING(TRAINING)
  ) u_fence (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_ways         (cfg_ways),
      .fence_e          (fence_e),
      .fence_f          (fence_f),
      .epoch_adv        (epoch_adv),
      .fence_acq_ok     (fence_acq_ok),
      .d_acquire        (d_acquire),
      .d_acquire_scope  (d_acquire_scope),
      .d_acquire_wait   (d_acquire_wait),
      .fe_rel_valid     (fe_rel_valid),
      .fe_rel_kind      (fe_rel_kind),
      .fe_rel_scope     (fe_rel_scope),
      .fe_rel_id        (fe_rel_id),
      .fence_rel_accept (fence_rel_accept),
      .fence_busy       (fence_busy),
      .fence_drain      (fence_drain),
      .fence_scope      (fence_scope),
      .fence_read_hold  (fence_read_hold),
      .fence_op_valid   (fence_op_valid),
      .fence_op_id      (fence_op_id),
      .fence_op_err     (fence_op_err),
      .fence_op_acq     (fence_op_acq),
      .fence_op_grant   (fence_op_grant),
      .swp_valid        (swp_valid),
      .swp_urgent       (swp_urgent),
      .swp_set          (swp_set),
      .swp_epoch        (swp_epoch),
      .swp_grant        (swp_grant),
      .swp_running      (swp_running),
      .walk_valid       (walk_valid),
      .walk_set         (walk_set),
      .walk_ways        (walk_ways),
      .walk_grant       (walk_grant),
      .carve_req        (carve_req),
      .carve_ways       (carve_ways),
      .carve_hold       (carve_hold),
      .carve_done       (carve_done),
      .pipe_idle        (pipe_idle),
      .pipe_rel_idle    (pipe_rel_idle),
      .bk_wq_empty      (bk_wq_empty),
      .mshr_parked_store(mshr_parked_store),
      .mshr_unsent_ep   (mshr_unsent_ep),
      .mshr_unsent_old  (mshr_unsent_old),
      .mshr_unans_ep    (mshr_unans_ep),
      .mshr_unans_old   (mshr_unans_old),
      .mshr_old_unans   (mshr_old_unans),
      .mshr_old_store   (mshr_old_store),
      .wb_old_ep        (wb_old_ep),
      .amo_unans_ep     (amo_unans_ep),
      .amo_old_unans    (amo_old_unans),
      .err_atomic       (err_atomic),
      .mshr_idle        (mshr_idle),
      .fe_idle          (fe_idle),
      .wb_empty         (wb_empty),
      .wb_write_err     (wb_write_err),
      .fence_err_clear  (fence_err_clear),
      .fl_valid         (fl_valid),
      .fl_ready         (fl_ready),
      .fl_kind          (fl_kind),
      .fl_scope         (fl_scope),
      .l2f_ack          (l2f_ack),
      .l2f_err          (l2f_err),
      .err_fence        (err_fence)
  );

  spw_amo #(
      .TRAINING(TRAINING),
      .WB_PEND (WB_PEND)
  ) u_amo (
      .clk              (clk),
      .rst_n            (rst_n),
      .fe_d_new         (fe_d_new),
      .fe_amo_valid     (fe_amo_valid),
      .fe_id            (fe_id),
      .fe_amo_op        (fe_amo_op),
      .fe_amo_scope     (fe_amo_scope),
      .fe_amo_c_lanes   (fe_amo_c_lanes),
      .fe_amo_s_lanes   (fe_amo_s_lanes),
      .fe_e_lanes       (fe_e_lanes),
      .fe_amo_addr      (fe_amo_addr),
      .fe_amo_wdata     (fe_amo_wdata),
      .fe_amo_cmp       (fe_amo_cmp),
      .amo_done         (amo_done),
      .amo_op_valid     (amo_op_valid),
      .amo_op_kind      (amo_op_kind),
      .amo_op_cache     (amo_op_cache),
      .amo_op_id        (amo_op_id),
      .amo_op_line      (amo_op_line),
      .amo_op_sel       (amo_op_sel),
      .amo_op_row       (amo_op_row),
      .amo_op_lanes     (amo_op_lanes),
      .amo_op_err       (amo_op_err),
      .amo_op_data      (amo_op_data),
      .amo_op_grant     (amo_op_grant),
      .t_amo_valid      (t_amo_valid),
      .t_amo_ok         (t_amo_ok),
      .t_amo_row        (t_amo_row),
      .b_bk_rdata       (b_bk_rdata),
      .a1_valid         (a1_valid),
      .a1_op            (a1_op),
      .a1_old           (a1_old),
      .a1_operand       (a1_operand),
      .a1_cmp           (a1_cmp),
      .a2_valid         (a2_valid),
      .a2_new           (a2_new),
      .a2_old           (a2_old),
      .a_bk_wr          (a_bk_wr),
      .a_bk_row         (a_bk_row),
      .a_bk_wdata       (a_bk_wdata),
      .a_bk_wbe         (a_bk_wbe),
      .fence_e          (fence_e),
      .epoch_adv        (epoch_adv),
      .mshr_unans_ep    (mshr_unans_ep),
      .mshr_unans_old   (mshr_unans_old),
      .amo_unans_ep     (amo_unans_ep),
      .amo_old_unans    (amo_old_unans),
      .fence_read_hold  (fence_read_hold),
      .mshr_parked_store(mshr_parked_store),
      .wb_pend_valid    (wb_pend_valid),
      .wb_pend_block    (wb_pend_block),
      .at_valid         (at_valid),
      .at_ready         (at_ready),
      .at_slot          (at_slot),
      .at_addr          (at_addr),
      .at_op            (at_op),
      .at_operand       (at_operand),
      .at_cmp           (at_cmp),
      .at_scope         (at_scope),
      .l2a_valid        (l2a_valid),
      .l2a_slot         (l2a_slot),
      .l2a_data         (l2a_data),
      .l2a_err          (l2a_err),
      .err_atomic       (err_atomic),
      .err_atomic_addr  (err_atomic_addr)
  );

  spw_amo_alu u_amo_alu (
      .clk       (clk),
      .rst_n     (rst_n),
      .a1_valid  (a1_valid),
      .a1_op     (a1_op),
      .a1_old    (a1_old),
      .a1_operand(a1_operand),
      .a1_cmp    (a1_cmp),
      .a2_valid  (a2_valid),
      .a2_new    (a2_new),
      .a2_old    (a2_old)
  );

  spw_l2_mux u_l2_mux (
      .clk            (clk),
      .rst_n          (rst_n),
      .l2_open        (l2_open),
      .fl_valid       (fl_valid),
      .fl_ready       (fl_ready),
      .fl_kind        (fl_kind),
      .fl_scope       (fl_scope),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr_block       (wr_block),
      .wr_mask        (wr_mask),
      .wr_data        (wr_data),
      .wr_scope       (wr_scope),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_line        (rd_line),
      .rd_mshr        (rd_mshr),
      .at_valid       (at_valid),
      .at_ready       (at_ready),
      .at_slot        (at_slot),
      .at_addr        (at_addr),
      .at_op          (at_op),
      .at_operand     (at_operand),
      .at_cmp         (at_cmp),
      .at_scope       (at_scope),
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
      .l2r_valid      (l2r_valid),
      .l2r_ready      (l2r_ready),
      .l2r_mshr       (l2r_mshr),
      .l2r_data       (l2r_data),
      .l2r_err        (l2r_err),
      .l2w_ack        (l2w_ack),
      .l2w_err        (l2w_err),
      .l2f_ack        (l2f_ack),
      .l2f_err        (l2f_err),
      .l2a_valid      (l2a_valid),
      .l2a_slot       (l2a_slot),
      .l2a_data       (l2a_data),
      .l2a_err        (l2a_err)
  );

  spw_regs #(
      .TRAINING(TRAINING)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq),
      .cfg_ways       (cfg_ways),
      .cfg_spad_base  (cfg_spad_base),
      .carve_req      (carve_req),
      .carve_ways     (carve_ways),
      .carve_done     (carve_done),
      .fe_err_valid   (fe_err_valid),
      .fe_err_bits    (fe_err_bits),
      .fe_err_addr    (fe_err_addr),
      .err_read       (err_read),
      .err_read_addr  (err_read_addr),
      .err_write      (err_write),
      .err_write_addr (err_write_addr),
      .err_fence      (err_fence),
      .err_atomic     (err_atomic),
      .err_atomic_addr(err_atomic_addr),
      .fence_e        (fence_e),
      .fence_f        (fence_f),
      .swp_running    (swp_running),
      .wb_count       (wb_count)
  );

endmodule
