interface spw_l1d_if (
    input logic clk
);
  `include "spw_params.vh"

  logic rst_n;
  logic l2_rst_n;

  // access port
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
  logic rsp_valid;
  logic [SPW_ID_W-1:0] rsp_id;
  logic [SPW_LANES-1:0] rsp_lane_mask;
  logic [SPW_LANES-1:0] rsp_lane_err;
  logic [SPW_LANES*SPW_WORD_W-1:0] rsp_data;
  logic rsp_fence;
  logic rsp_fence_err;

  // apb
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [SPW_APB_ADDR_W-1:0] apb_paddr;
  logic [SPW_APB_DATA_W-1:0] apb_pwdata;
  logic [SPW_APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // l2 port
  logic l2_req_valid;
  logic l2_req_ready;
  logic [SPW_L2_TYPE_W-1:0] l2_req_type;
  logic [SPW_L2_ID_W-1:0] l2_req_id;
  logic [SPW_ADDR_W-1:0] l2_req_addr;
  logic [SPW_SCOPE_W-1:0] l2_req_scope;
  logic [SPW_L2_MASK_W-1:0] l2_req_mask;
  logic [SPW_L2_DATA_W-1:0] l2_req_data;
  logic [SPW_AMO_W-1:0] l2_req_amo_op;
  logic [SPW_FENCE_W-1:0] l2_req_fence_kind;
  logic l2_rsp_valid;
  logic l2_rsp_ready;
  logic [SPW_L2_TYPE_W-1:0] l2_rsp_type;
  logic [SPW_L2_ID_W-1:0] l2_rsp_id;
  logic l2_rsp_err;
  logic [SPW_L2_DATA_W-1:0] l2_rsp_data;
endinterface
