module spw_axi_port_chk #(
    // every port of the unit is taken, and not every one is checked
    /* verilator lint_off UNUSEDSIGNAL */
    parameter OUTSTANDING_W = 8
) (
    input logic clk,
    input logic l2_rst_n,
    input logic l2_rst_in_n,
    input logic core_open,
    input logic l2_open,

    input logic         creq_valid,
    input logic         creq_ready,
    input logic [  1:0] creq_type,
    input logic [  6:0] creq_id,
    input logic [ 39:0] creq_addr,
    input logic [  1:0] creq_scope,
    input logic [ 63:0] creq_mask,
    input logic [511:0] creq_data,
    input logic [  3:0] creq_amo_op,
    input logic [  1:0] creq_fence_kind,

    input logic         crsp_valid,
    input logic         crsp_ready,
    input logic [  1:0] crsp_type,
    input logic [  6:0] crsp_id,
    input logic         crsp_err,
    input logic [511:0] crsp_data,

    input logic [  3:0] m_axi_awid,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [511:0] m_axi_wdata,
    input logic [ 63:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic [511:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,

    input logic                     absorb,
    input logic                     r_mid,
    input logic                     local_valid,
    input logic [              5:0] idq_head,
    input logic [              5:0] idq_tail,
    input logic [OUTSTANDING_W-1:0] wr_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "spw_params.vh"

  localparam int WQ_DEPTH = 4;

  // the domain comes up with random state, so nothing is checked before its
  // reset has been seen at a clock edge
  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!l2_rst_n) armed <= 1'b1;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire creq_fire = creq_valid && creq_ready;
  wire crsp_fire = crsp_valid && crsp_ready;

  // AW accepted ahead of W
  int  aw_ahead;

  always @(posedge clk) begin
    if (!l2_rst_n) aw_ahead <= 0;
    else aw_ahead <= aw_ahead + int'(aw_fire) - int'(w_fire);
  end

  // first READ_DATA beat delivered, second owed
  logic rd_half;
  logic [6:0] rd_half_id;

  always @(posedge clk) begin
    if (!l2_rst_n || !core_open || !l2_open) begin
      rd_half <= 1'b0;
    end else if (crsp_fire && crsp_type == SPW_L2_READ_DATA) begin
      rd_half <= !rd_half;
      rd_half_id <= crsp_id;
    end
  end

  wire [40+8+3+2+4-1:0] aw_fields = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst
  };
  wire [40+8+3+2+4-1:0] ar_fields = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst
  };
  wire [512+64:0] w_fields = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  wire [2+7+1+512-1:0] crsp_fields = {crsp_type, crsp_id, crsp_err, crsp_data};

  default clocking cb @(posedge clk);
  endclocking

  // valid held and payload stable until ready
  a_aw_hold :
  assert property (disable iff (!l2_rst_in_n || !armed)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      aw_fields
  ));
  a_w_hold :
  assert property (disable iff (!l2_rst_in_n || !armed)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      w_fields
  ));
  a_ar_hold :
  assert property (disable iff (!l2_rst_in_n || !armed)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      ar_fields
  ));

  // burst fields
  a_aw_burst :
  assert property (disable iff (!l2_rst_in_n || !armed)
    m_axi_awvalid |-> m_axi_awid == 4'd0 && m_axi_awlen == 8'd0 && m_axi_awsize == 3'd6 &&
        m_axi_awburst == 2'b01 && m_axi_awaddr[5:0] == 6'd0);
  a_ar_burst :
  assert property (disable iff (!l2_rst_in_n || !armed)
    m_axi_arvalid |-> m_axi_arid == 4'd0 && m_axi_arlen == 8'd1 && m_axi_arsize == 3'd6 &&
        m_axi_arburst == 2'b01 && m_axi_araddr[6:0] == 7'd0);
  a_wlast :
  assert property (disable iff (!l2_rst_in_n || !armed) m_axi_wvalid |-> m_axi_wlast);

  // a W beat only after its AW was accepted, and AW at most the write queue ahead
  a_w_after_aw :
  assert property (disable iff (!l2_rst_in_n || !armed) m_axi_wvalid |-> aw_ahead > 0);
  a_aw_ahead :
  assert property (disable iff (!l2_rst_n || !armed) aw_ahead >= 0 && aw_ahead <= WQ_DEPTH);

  a_quiet_in_reset :
  assert property (!l2_rst_in_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid &&
      !m_axi_rready && !m_axi_bready);

  // outstanding reads and writes
  a_idq_over :
  assert property (disable iff (!l2_rst_n || !armed)
    ar_fire |-> 6'(idq_tail - idq_head) < 6'(SPW_MSHRS));
  a_wr_over :
  assert property (disable iff (!l2_rst_n || !armed) aw_fire |-> wr_count < SPW_WT_LIST);
  a_r_expected :
  assert property (disable iff (!l2_rst_n || !armed) r_fire |-> idq_head != idq_tail);
  a_b_expected :
  assert property (disable iff (!l2_rst_n || !armed) b_fire |-> wr_count != 0 || aw_fire);

  // core channel isolation
  a_creq_open :
  assert property (disable iff (!armed) creq_fire |-> core_open && l2_open && l2_rst_n);
  a_crsp_open :
  assert property (disable iff (!armed) crsp_fire |-> core_open && l2_open && l2_rst_n);
  a_absorb_quiet :
  assert property (disable iff (!l2_rst_n || !armed) absorb |-> !crsp_valid && !creq_ready);
  a_crsp_hold :
  assert property (disable iff (!l2_rst_n || !armed)
    crsp_valid && !crsp_ready |=> !core_open || !l2_open || (crsp_valid && $stable(
      crsp_fields
  )));

  // responses to the core
  a_read_pair :
  assert property (disable iff (!l2_rst_n || !armed)
    rd_half && crsp_valid && core_open && l2_open |->
        crsp_type == SPW_L2_READ_DATA && crsp_id == rd_half_id);
  a_read_id :
  assert property (disable iff (!l2_rst_n || !armed)
    crsp_valid && crsp_type == SPW_L2_READ_DATA |-> crsp_id[6:5] == SPW_L2_ID_CLASS_READ);
  a_refused :
  assert property (disable iff (!l2_rst_n || !armed)
    crsp_valid && (crsp_type == SPW_L2_ATOMIC_DATA || crsp_type == SPW_L2_FENCE_ACK) |-> crsp_err);

  c_aw_ahead_full :
  cover property (disable iff (!l2_rst_n || !armed) aw_ahead == WQ_DEPTH);
  c_w_owed_in_absorb :
  cover property (disable iff (!l2_rst_n || !armed) absorb && m_axi_wvalid);
  c_aw_cap :
  cover property (disable iff (!l2_rst_n || !armed) wr_count == SPW_WT_LIST);
  c_read_pair_stall :
  cover property (disable iff (!l2_rst_n || !armed) r_mid && !m_axi_rvalid);

endmodule
