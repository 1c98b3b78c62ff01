module spw_l2_port_chk #(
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

    input logic         l2_req_valid,
    input logic         l2_req_ready,
    input logic [  1:0] l2_req_type,
    input logic [  6:0] l2_req_id,
    input logic [ 39:0] l2_req_addr,
    input logic [  1:0] l2_req_scope,
    input logic [ 63:0] l2_req_mask,
    input logic [511:0] l2_req_data,
    input logic [  3:0] l2_req_amo_op,
    input logic [  1:0] l2_req_fence_kind,

    input logic         l2_rsp_valid,
    input logic         l2_rsp_ready,
    input logic [  1:0] l2_rsp_type,
    input logic [  6:0] l2_rsp_id,
    input logic         l2_rsp_err,
    input logic [511:0] l2_rsp_data,

    input logic                     absorb,
    input logic                     sent_rd,
    input logic                     sent_wr,
    input logic                     sent_at,
    input logic                     sent_fl,
    input logic                     done_rd,
    input logic                     done_wr,
    input logic                     done_at,
    input logic                     done_fl,
    input logic [              5:0] rd_count,
    input logic [OUTSTANDING_W-1:0] wr_count,
    input logic [              4:0] at_count,
    input logic [OUTSTANDING_W-1:0] fl_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  // the domain comes up with random state, so nothing is checked before its
  // reset has been seen at a clock edge
  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!l2_rst_n) armed <= 1'b1;

  wire creq_fire = creq_valid && creq_ready;
  wire crsp_fire = crsp_valid && crsp_ready;

  // l2 request channel
  wire [632:0] l2_req_fields = {
    l2_req_type,
    l2_req_id,
    l2_req_addr,
    l2_req_scope,
    l2_req_mask,
    l2_req_data,
    l2_req_amo_op,
    l2_req_fence_kind
  };

  logic [632:0] l2_req_last;

  always @(posedge clk) l2_req_last <= l2_req_fields;

  a_req_hold :
  assert property (@(posedge clk) disable iff (!l2_rst_in_n || !armed)
    l2_req_valid && !l2_req_ready |=> l2_req_valid && l2_req_fields == l2_req_last);

  a_quiet_in_reset :
  assert property (@(posedge clk) !l2_rst_in_n |-> !l2_req_valid && !l2_rsp_ready);

  // core channel isolation
  a_creq_open :
  assert property (@(posedge clk) disable iff (!armed) creq_fire |-> core_open && l2_open && l2_rst_n);

  a_crsp_open :
  assert property (@(posedge clk) disable iff (!armed) crsp_fire |-> core_open && l2_open && l2_rst_n);

  a_absorb_quiet :
  assert property (@(posedge clk) disable iff (!l2_rst_n || !armed) absorb |-> !crsp_valid && !creq_ready);

  // outstanding counts
  a_rd_under :
  assert property (@(posedge clk) disable iff (!l2_rst_n || !armed) done_rd |-> rd_count != 0);

  a_wr_under :
  assert property (@(posedge clk) disable iff (!l2_rst_n || !armed) done_wr |-> wr_count != 0);

  a_at_under :
  assert property (@(posedge clk) disable iff (!l2_rst_n || !armed) done_at |-> at_count != 0);

  a_fl_under :
  assert property (@(posedge clk) disable iff (!l2_rst_n || !armed) done_fl |-> fl_count != 0);

  a_rd_over :
  assert property (@(posedge clk) disable iff (!l2_rst_n || !armed) sent_rd |-> rd_count != 6'd32);

  a_at_over :
  assert property (@(posedge clk) disable iff (!l2_rst_n || !armed) sent_at |-> at_count != 5'd16);

  a_wr_over :
  assert property (@(posedge clk) disable iff (!l2_rst_n || !armed) sent_wr |-> ~&wr_count);

  a_fl_over :
  assert property (@(posedge clk) disable iff (!l2_rst_n || !armed) sent_fl |-> ~&fl_count);

endmodule
