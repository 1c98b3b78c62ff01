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

  logic busy_q;
  always @(posedge clk) busy_q <= busy;

  default clocking @(posedge clk);
  endclocking

  dr3_read_staging_full: cover property (disable iff (!l2_rst_n) m_axi_rvalid && !m_axi_rready);
  dr4_tile_reset_write_begun: cover property (disable iff (!l2_rst_n) absorb && w_pending);
  axi_write_queue_full: cover property (disable iff (!l2_rst_n) wq_count == WQ_DEPTH);
  tile_reset_alone_axi_busy: cover property (disable iff (!l2_rst_n)
    !core_open && l2_rst_in_n && busy);
  l2_reset_alone_axi_busy: cover property (!l2_rst_in_n && core_open && busy_q);
endmodule
