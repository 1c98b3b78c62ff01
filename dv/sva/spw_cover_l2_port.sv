module spw_cover_l2_port (
    clk,
    l2_rst_n,
    l2_rst_in_n,
    core_open,
    busy,
    l2_req_valid,
    l2_req_ready,
    l2_req_type,
    l2_req_id,
    l2_rsp_valid,
    l2_rsp_ready,
    l2_rsp_type,
    l2_rsp_id
);
  `include "spw_params.vh"

  input wire clk;
  input wire l2_rst_n;
  input wire l2_rst_in_n;
  input wire core_open;
  input wire busy;
  input wire l2_req_valid;
  input wire l2_req_ready;
  input wire [SPW_L2_TYPE_W-1:0] l2_req_type;
  input wire [SPW_L2_ID_W-1:0] l2_req_id;
  input wire l2_rsp_valid;
  input wire l2_rsp_ready;
  input wire [SPW_L2_TYPE_W-1:0] l2_rsp_type;
  input wire [SPW_L2_ID_W-1:0] l2_rsp_id;

  // flops start from random state and only settle at the first reset edge
  bit armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!l2_rst_n) armed <= 1'b1;

  localparam IDS = 1 << SPW_L2_ID_W;

  // read order as sent
  logic read_open[IDS];
  longint read_sent_at[IDS];
  longint reads_sent;
  logic second_beat;
  logic older_read_open;

  wire read_sent = l2_req_valid && l2_req_ready && l2_req_type == SPW_L2_READ;
  wire read_beat = l2_rsp_valid && l2_rsp_ready && l2_rsp_type == SPW_L2_READ_DATA;

  always_comb begin
    older_read_open = 1'b0;
    for (int id = 0; id < IDS; id++)
      if (read_open[id] && id != int'(l2_rsp_id) && read_sent_at[id] < read_sent_at[l2_rsp_id])
        older_read_open = 1'b1;
  end

  always @(posedge clk or negedge l2_rst_n)
    if (!l2_rst_n) begin
      foreach (read_open[id]) read_open[id] <= 1'b0;
      reads_sent <= 0;
      second_beat <= 1'b0;
    end else begin
      if (read_sent) begin
        read_open[l2_req_id] <= 1'b1;
        read_sent_at[l2_req_id] <= reads_sent;
        reads_sent <= reads_sent + 1;
      end
      if (read_beat) begin
        second_beat <= !second_beat;
        if (second_beat) read_open[l2_rsp_id] <= 1'b0;
      end
    end

  // Sampled without reset, so the first edge in reset still sees the
  // adapter's own state from before it.
  logic busy_q;
  always @(posedge clk) busy_q <= armed && busy;

  default clocking @(posedge clk);
  endclocking

  read_answered_out_of_order: cover property (disable iff (!l2_rst_n || !armed)
    read_beat && !second_beat && older_read_open);
  read_data_gap: cover property (disable iff (!l2_rst_n || !armed) second_beat && !l2_rsp_valid);
  l2_ready_low_write_waiting: cover property (disable iff (!l2_rst_n || !armed)
    l2_req_valid && !l2_req_ready && l2_req_type == SPW_L2_WRITE);
  tile_reset_alone_l2_busy: cover property (disable iff (!l2_rst_n || !armed)
    !core_open && l2_rst_in_n && busy);
  l2_reset_alone_l2_busy: cover property (armed && !l2_rst_in_n && core_open && busy_q);
endmodule
