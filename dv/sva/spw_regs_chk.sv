module spw_regs_chk (
    // every port of the unit is taken, and not every one is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input logic pin_rst_n,
    input logic pin_psel,

    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic        irq,

    input logic [ 2:0] cfg_ways,
    input logic [21:0] cfg_spad_base,
    input logic        carve_req,
    input logic [ 2:0] carve_ways,
    input logic        carve_done,

    input logic        fe_err_valid,
    input logic [ 3:0] fe_err_bits,
    input logic [39:0] fe_err_addr,
    input logic        err_read,
    input logic [39:0] err_read_addr,
    input logic        err_write,
    input logic [39:0] err_write_addr,
    input logic        err_fence,
    input logic        err_atomic,
    input logic [39:0] err_atomic_addr,

    input logic [2:0] fence_e,
    input logic [2:0] fence_f,
    input logic       swp_running,
    input logic [6:0] wb_count,

    input logic        carve_busy,
    input logic        carve_done_flag,
    input logic [ 7:0] err_status,
    input logic [ 7:0] err_event,
    input logic [ 7:0] err_clear,
    input logic [39:0] err_addr,
    input logic [ 8:0] irq_enable
    /* verilator lint_on UNUSEDSIGNAL */
);

  // the domain comes up with random state, so nothing is checked before its
  // reset has been seen at a clock edge
  bit armed;

  initial armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  wire         setup = apb_psel && !apb_penable;
  wire         access = apb_psel && apb_penable;

  // values of the previous cycle
  logic [44:0] setup_last;
  logic        setup_seen;
  logic [ 7:0] keep_last;
  logic [ 7:0] event_last;
  logic [ 7:0] status_last;
  logic [39:0] addr_last;
  logic [ 2:0] ways_last;
  logic        busy_last;
  logic        done_last;

  // The shell closes apb_psel from the reset pin at once, and the unit's
  // own reset follows three edges later. A transfer caught by the pin reset
  // is held in its access phase by the master and completes after the rise.
  // Its setup phase is taken from the pins, because the closed select can
  // hide it from the unit.
  bit          held;
  bit          setup_open;
  logic [44:0] setup_fields;
  wire         pin_setup = pin_psel && !apb_penable;

  always @(posedge clk) begin
    if (!pin_rst_n) held <= 1'b1;
    else if (setup || access) held <= 1'b0;
  end

  always @(posedge clk) begin
    if (pin_setup) begin
      setup_open   <= 1'b1;
      setup_fields <= {apb_paddr, apb_pwrite, apb_pwdata};
    end else if (access && apb_pready) begin
      setup_open <= 1'b0;
    end
  end

  always @(posedge clk) begin
    setup_last  <= {apb_paddr, apb_pwrite, apb_pwdata};
    setup_seen  <= setup;
    keep_last   <= err_status & ~err_clear;
    event_last  <= err_event;
    status_last <= err_status;
    addr_last   <= err_addr;
    ways_last   <= cfg_ways;
    busy_last   <= carve_busy;
    done_last   <= carve_done;
  end

  // apb protocol
  a_enable_sel :
  assert property (@(posedge clk) disable iff (!rst_n || !pin_rst_n || !armed)
    apb_penable |-> apb_psel);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !pin_rst_n || !armed)
    access |-> setup_seen || held && setup_open);

  a_held_access :
  assert property (@(posedge clk) disable iff (!rst_n || !pin_rst_n || !armed)
    access && held |-> {apb_paddr, apb_pwrite, apb_pwdata} == setup_fields);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !pin_rst_n || !armed)
    setup |=> access && {apb_paddr, apb_pwrite, apb_pwdata} == setup_last);

  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !pin_rst_n || !armed)
    access |-> apb_pready);

  a_slverr_access :
  assert property (@(posedge clk) disable iff (!rst_n || !pin_rst_n || !armed)
    apb_pslverr |-> access);

  a_closed_in_reset :
  assert property (@(posedge clk) disable iff (!armed) !pin_rst_n |-> !apb_psel);

  // error status
  a_err_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    (err_status & keep_last) == keep_last);

  a_err_set :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    (err_status & event_last) == event_last);

  a_err_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    (err_status & ~(status_last | event_last)) == 8'd0);

  a_err_addr_first :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    status_last != 8'd0 || event_last == 8'd0 |-> err_addr == addr_last);

  // carve-out handshake
  a_carve_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    carve_req |-> !busy_last && carve_busy);

  a_carve_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    carve_done |-> carve_busy && !carve_req);

  a_ways_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    !done_last |-> cfg_ways == ways_last);

  a_ways_range :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    cfg_ways <= 3'd6 && carve_ways <= 3'd6);

  // interrupt
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    irq == ((|(err_status & irq_enable[7:0])) || (carve_done_flag && irq_enable[8])));

endmodule
