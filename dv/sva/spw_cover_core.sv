module spw_cover_core (
    clk,
    rst_n,
    mshr_idle,
    fe_idle,
    fe_valid,
    fe_d_new,
    wb_empty,
    wb_count,
    fe_store_wait,
    carve_req,
    bk_hold,
    mshr_parked_store,
    t_wb_nack_valid,
    t_wb_nack_pending,
    mshr_op_valid,
    mshr_op_grant,
    mshr_op_kind,
    mshr_op_err,
    fence_rel_accept,
    fe_rel_scope,
    creq_valid,
    creq_type,
    t_try_return,
    t_bk_rd
);
  `include "spw_params.vh"
  `include "spw_ops.vh"

  input wire clk;
  input wire rst_n;
  input wire mshr_idle;
  input wire fe_idle;
  input wire fe_valid;
  input wire fe_d_new;
  input wire wb_empty;
  input wire [SPW_FIFO_W:0] wb_count;
  input wire fe_store_wait;
  input wire carve_req;
  input wire [SPW_BANKS-1:0] bk_hold;
  input wire mshr_parked_store;
  input wire t_wb_nack_valid;
  input wire t_wb_nack_pending;
  input wire mshr_op_valid;
  input wire mshr_op_grant;
  input wire [SPW_PK_W-1:0] mshr_op_kind;
  input wire mshr_op_err;
  input wire fence_rel_accept;
  input wire [SPW_SCOPE_W-1:0] fe_rel_scope;
  input wire creq_valid;
  input wire [SPW_L2_TYPE_W-1:0] creq_type;
  input wire t_try_return;
  input wire [SPW_BANKS-1:0] t_bk_rd;

  // flops start from random state and only settle at the first reset edge
  bit armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // state one edge before a reset
  // These flops are never reset, so the edge that first sees rst_n low
  // still holds what the core was doing just before it.
  logic traffic_q;
  logic write_offered_q;
  always @(posedge clk) begin
    traffic_q <= armed && rst_n && (!mshr_idle || !fe_idle || !wb_empty);
    write_offered_q <= armed && rst_n && creq_valid && creq_type == SPW_L2_WRITE;
  end

  logic [SPW_FIFO_W:0] wb_count_q;
  always @(posedge clk) wb_count_q <= wb_count;

  logic [SPW_BANKS-1:0] hold_q;
  always @(posedge clk) hold_q <= bk_hold;

  default clocking @(posedge clk);
  endclocking

  // corner cases
  carve_with_dirty_lines: cover property (disable iff (!rst_n || !armed) carve_req && wb_count != 0);
  reset_under_traffic: cover property (armed && !rst_n && traffic_q);

  // design review cases
  dr1_full_fifo_oldest_pending: cover property (disable iff (!rst_n || !armed)
    wb_count >= SPW_FIFO - 1 && mshr_parked_store && t_wb_nack_valid && t_wb_nack_pending);
  dr2_release_full_fifo_misses: cover property (disable iff (!rst_n || !armed)
    fence_rel_accept && fe_rel_scope != SPW_SCOPE_TILE && wb_count >= SPW_FIFO - 1 && !mshr_idle);
  dr6_store_waits_admission: cover property (disable iff (!rst_n || !armed)
    fe_store_wait && wb_count > SPW_FIFO - SPW_STORE_ADMIT);
  dr11_fill_during_request: cover property (disable iff (!rst_n || !armed)
    mshr_op_valid && mshr_op_grant && mshr_op_kind == SPW_PK_FILL && fe_valid && !fe_d_new);
  dr41_read_behind_full_queue: cover property (disable iff (!rst_n || !armed)
    (t_bk_rd & hold_q) != '0);
  r2_6_reset_with_write_offered: cover property (armed && !rst_n && write_offered_q);

  // full queues
  fifo_full: cover property (disable iff (!rst_n || !armed) wb_count == SPW_FIFO);
  fifo_early_writeback: cover property (disable iff (!rst_n || !armed)
    wb_count == SPW_FIFO - 1 && wb_count_q == SPW_FIFO);

  // load try sent back from T to D
  load_try_returned: cover property (disable iff (!rst_n || !armed) t_try_return);

  // errors
  lane_error_after_failed_read: cover property (disable iff (!rst_n || !armed)
    mshr_op_valid && mshr_op_grant && mshr_op_err);

  // every bank write queue full
  covergroup write_queue_full_cg with function sample (int bank);
    full: coverpoint bank {bins bank[] = {[0 : SPW_BANKS - 1]};}
  endgroup

  write_queue_full_cg write_queue_full = new;

  always @(posedge clk)
    if (rst_n && armed)
      for (int bank = 0; bank < SPW_BANKS; bank++)
        if (bk_hold[bank]) write_queue_full.sample(bank);
endmodule
