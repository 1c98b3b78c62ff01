module spw_cover_wb (
    clk,
    rst_n,
    t_wb_enq_valid,
    t_wb_enq_set,
    t_wb_enq_tag,
    t_wb_cap_valid,
    t_wb_cap_kind,
    t_wb_cap_mask,
    t_wb_nack_valid,
    t_wb_nack_pending,
    wbb_valid,
    wbb_line,
    wr_hold
);
  `include "spw_params.vh"
  `include "spw_ops.vh"

  input wire clk;
  input wire rst_n;
  input wire t_wb_enq_valid;
  input wire [SPW_SET_W-1:0] t_wb_enq_set;
  input wire [SPW_TAG_W-1:0] t_wb_enq_tag;
  input wire t_wb_cap_valid;
  input wire [SPW_CAP_W-1:0] t_wb_cap_kind;
  input wire [SPW_LINE_BYTES-1:0] t_wb_cap_mask;
  input wire t_wb_nack_valid;
  input wire t_wb_nack_pending;
  input wire [SPW_WBB-1:0] wbb_valid;
  input wire [SPW_LINE_ADDR_W-1:0] wbb_line[0:SPW_WBB-1];
  input wire [SPW_WBB-1:0] wr_hold;

  // flops start from random state and only settle at the first reset edge
  bit armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  logic store_hits_write_back;
  always_comb begin
    store_hits_write_back = 1'b0;
    for (int i = 0; i < SPW_WBB; i++)
      if (t_wb_enq_valid && wbb_valid[i] && wbb_line[i] == {t_wb_enq_tag, t_wb_enq_set})
        store_hits_write_back = 1'b1;
  end

  default clocking @(posedge clk);
  endclocking

  // corner cases
  store_to_draining_line: cover property (disable iff (!rst_n || !armed) store_hits_write_back);
  far_atomic_partly_dirty: cover property (disable iff (!rst_n || !armed)
    t_wb_cap_valid && t_wb_cap_kind == SPW_CAP_FLUSH && t_wb_cap_mask != '0 && !(&t_wb_cap_mask));

  // design review cases
  dr10_claim_meets_pending: cover property (disable iff (!rst_n || !armed)
    t_wb_nack_valid && t_wb_nack_pending);
  r2_1_write_held_for_older_load: cover property (disable iff (!rst_n || !armed) |(wbb_valid & wr_hold));

  // full queues
  write_back_buffer_full: cover property (disable iff (!rst_n || !armed) &wbb_valid);
endmodule
