module spw_l2_mux_chk #(
    // every port of the unit is taken, and not every one is checked
    /* verilator lint_off UNUSEDSIGNAL */
    parameter OUTSTANDING_W = 8,
    parameter DATA_W = 512
) (
    input logic clk,
    input logic rst_n,
    input logic l2_open,

    input logic       fl_valid,
    input logic       fl_ready,
    input logic [1:0] fl_kind,
    input logic [1:0] fl_scope,

    input logic                wr_valid,
    input logic                wr_ready,
    input logic [        33:0] wr_block,
    input logic [DATA_W/8-1:0] wr_mask,
    input logic [  DATA_W-1:0] wr_data,
    input logic [         1:0] wr_scope,

    input logic        rd_valid,
    input logic        rd_ready,
    input logic [32:0] rd_line,
    input logic [ 4:0] rd_mshr,

    input logic        at_valid,
    input logic        at_ready,
    input logic [ 3:0] at_slot,
    input logic [39:0] at_addr,
    input logic [ 3:0] at_op,
    input logic [31:0] at_operand,
    input logic [31:0] at_cmp,
    input logic [ 1:0] at_scope,

    input logic                creq_valid,
    input logic                creq_ready,
    input logic [         1:0] creq_type,
    input logic [         6:0] creq_id,
    input logic [        39:0] creq_addr,
    input logic [         1:0] creq_scope,
    input logic [DATA_W/8-1:0] creq_mask,
    input logic [  DATA_W-1:0] creq_data,
    input logic [         3:0] creq_amo_op,
    input logic [         1:0] creq_fence_kind,

    input logic              crsp_valid,
    input logic              crsp_ready,
    input logic [       1:0] crsp_type,
    input logic [       6:0] crsp_id,
    input logic              crsp_err,
    input logic [DATA_W-1:0] crsp_data,

    input logic              l2r_valid,
    input logic              l2r_ready,
    input logic [       4:0] l2r_mshr,
    input logic [DATA_W-1:0] l2r_data,
    input logic              l2r_err,

    input logic l2w_ack,
    input logic l2w_err,

    input logic l2f_ack,
    input logic l2f_err,

    input logic        l2a_valid,
    input logic [ 3:0] l2a_slot,
    input logic [31:0] l2a_data,
    input logic        l2a_err,

    input logic                     flush,
    input logic [             31:0] rd_out,
    input logic                     rd_half,
    input logic [              4:0] rd_half_mshr,
    input logic [OUTSTANDING_W-1:0] wr_out,
    input logic [OUTSTANDING_W-1:0] fl_out,
    input logic [             15:0] at_out
    /* verilator lint_on UNUSEDSIGNAL */
);

  // the domain comes up with random state, so nothing is checked before its
  // reset has been seen at a clock edge
  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  wire creq_fire = creq_valid && creq_ready;
  wire crsp_fire = crsp_valid && crsp_ready;

  // request arbitration
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(
      {fl_ready, wr_ready, rd_ready, at_ready}
  ));

  a_source_fire :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    (fl_ready || wr_ready || rd_ready || at_ready) == creq_fire);

  a_fence_first :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) creq_fire && fl_valid && fl_out != '1 |-> fl_ready);

  a_read_class :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rd_ready |-> creq_id[6:5] == 2'd0 && creq_id[4:0] == rd_mshr);

  a_no_send_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) creq_fire |-> l2_open && !flush);

  // response routing
  a_route_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) crsp_fire |-> $onehot(
      {l2r_valid && l2r_ready, l2w_ack, l2f_ack, l2a_valid}
  ));

  a_route_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    !flush && !crsp_fire |-> !(l2r_valid && l2r_ready) && !l2w_ack && !l2f_ack && !l2a_valid);

  a_no_take_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) flush |-> !crsp_ready);

  a_read_hold_only :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    crsp_valid && !crsp_ready && !flush |-> crsp_type == 2'd0);

  a_beat_pair :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rd_half && l2r_valid |-> l2r_mshr == rd_half_mshr);

  // outstanding records
  a_rd_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rd_ready |-> !rd_out[rd_mshr]);

  a_at_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) at_ready |-> !at_out[at_slot]);

  a_rd_known :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) l2r_valid && l2r_ready |-> rd_out[l2r_mshr]);

  a_at_known :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) l2a_valid |-> at_out[l2a_slot]);

  a_wr_under :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) l2w_ack |-> wr_out != 0);

  a_fl_under :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) l2f_ack |-> fl_out != 0);

  a_flush_err :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    flush |-> l2r_err && l2w_err && l2f_err && l2a_err);

endmodule
