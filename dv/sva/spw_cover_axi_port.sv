module spw_cover_axi_port #(
    parameter WQ_W = 2,
    parameter WQ_DEPTH = 4
) (
    input wire clk,
    input wire l2_rst_n,
    input wire l2_rst_in_n,
    input wire core_open,
    input wire busy,
    input wire absorb,
    input wire w_pending,
    input wire [WQ_W:0] wq_count,
    input wire m_axi_rvalid,
    input wire m_axi_rready
);

  // flops start from random state and only settle at the first reset edge
  bit armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!l2_rst_n) armed <= 1'b1;

  logic busy_q;
  always @(posedge clk) busy_q <= armed && busy;

  default clocking @(posedge clk);
  endclocking

  dr3_read_staging_full: cover property (disable iff (!l2_rst_n || !armed) m_axi_rvalid && !m_axi_rready);
  dr4_tile_reset_write_begun: cover property (disable iff (!l2_rst_n || !armed) absorb && w_pending);
  axi_write_queue_full: cover property (disable iff (!l2_rst_n || !armed) wq_count == WQ_DEPTH);
  tile_reset_alone_axi_busy: cover property (disable iff (!l2_rst_n || !armed)
    !core_open && l2_rst_in_n && busy);
  l2_reset_alone_axi_busy: cover property (armed && !l2_rst_in_n && core_open && busy_q);
endmodule
