module spw_rst_sync (
    input  wire clk,
    input  wire rst_in_n,
    // also read as data by the last stage, see below
    /* verilator lint_off SYNCASYNCNET */
    output wire rst_out_n,
    /* verilator lint_on SYNCASYNCNET */
    output wire chan_open
);

  reg sync_first;
  reg sync_open;
  reg sync_late;

  // the output reset holds the first two stages clear, so once the domain
  // reset has fallen it stays low until the input rises, also from a random
  // power-up state
  always @(posedge clk or negedge rst_out_n) begin
    if (!rst_out_n) begin
      sync_first <= 1'b0;
      sync_open  <= 1'b0;
    end else begin
      sync_first <= rst_in_n;
      sync_open  <= sync_first;
    end
  end

  // this stage has no reset, because clearing it from the input would
  // assert the domain reset before the channels close. The and repeats the
  // clear of the stages above for simulators that act only on a reset edge,
  // where a reset already low at time zero would otherwise not hold.
  always @(posedge clk) begin
    sync_late <= sync_open & rst_out_n;
  end

  // close the channels first, then clear the domain one edge later; the
  // release follows the input directly, which is deasserted synchronously
  assign chan_open = sync_open;
  assign rst_out_n = rst_in_n | sync_late;

endmodule
