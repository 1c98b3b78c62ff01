module spw_fill_stage #(
    parameter MSHR_W = 5
) (
    input wire clk,
    input wire rst_n,

    // read data beats
    input  wire              l2r_valid,
    output wire              l2r_ready,
    input  wire [MSHR_W-1:0] l2r_mshr,
    input  wire [     511:0] l2r_data,
    input  wire              l2r_err,

    // staged lines
    output wire [         1:0] stage_full,
    output wire [2*MSHR_W-1:0] stage_mshr,
    output wire [         1:0] stage_err,
    output wire                stage_older,
    output wire [      2047:0] stage_data,

    // line completes
    output wire              stage_done,
    output wire [MSHR_W-1:0] stage_done_mshr,
    output wire              stage_done_err,
    output wire              stage_done_slot,

    // fill op granted
    input wire stage_free,
    input wire stage_free_slot
);

  reg [1:0] full_q;
  reg [1:0] half_q;
  reg [1:0] err_q;
  reg [MSHR_W-1:0] mshr_q[0:1];
  reg older_q;
  reg [1023:0] data_q[0:1];

  wire [1:0] busy = full_q | half_q;
  wire beat = l2r_valid && l2r_ready;
  wire upper = |half_q;
  wire slot = half_q[1] || (!half_q[0] && busy[0]);

  // a half-filled slot always takes the upper beat
  assign l2r_ready = upper || !busy[0] || !busy[1];

  assign stage_full = full_q;
  assign stage_mshr = {mshr_q[1], mshr_q[0]};
  assign stage_err = err_q;
  assign stage_older = older_q;
  assign stage_data = {data_q[1], data_q[0]};

  assign stage_done = beat && upper;
  assign stage_done_mshr = mshr_q[slot];
  assign stage_done_err = err_q[slot] || l2r_err;
  assign stage_done_slot = slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q  <= 2'b00;
      half_q  <= 2'b00;
      err_q   <= 2'b00;
      older_q <= 1'b0;
    end else begin
      if (stage_free) begin
        full_q[stage_free_slot] <= 1'b0;
      end

      if (beat && !upper) begin
        half_q[slot] <= 1'b1;
        err_q[slot]  <= l2r_err;
      end

      if (stage_done) begin
        half_q[slot] <= 1'b0;
        full_q[slot] <= 1'b1;
        err_q[slot]  <= stage_done_err;
        older_q      <= !slot;
      end
    end
  end

  // staging data
  always @(posedge clk) begin
    if (beat && !upper) begin
      mshr_q[slot] <= l2r_mshr;
      data_q[slot][511:0] <= l2r_data;
    end
    if (beat && upper) begin
      data_q[slot][1023:512] <= l2r_data;
    end
  end

endmodule
