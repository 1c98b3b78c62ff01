module spw_regs #(
    parameter TRAINING = 1
) (
    input wire clk,
    input wire rst_n,

    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    // byte lanes of the address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] apb_pwdata,
    output reg  [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,
    output wire        irq,

    output reg  [ 2:0] cfg_ways,
    output reg  [21:0] cfg_spad_base,
    output reg         carve_req,
    output reg  [ 2:0] carve_ways,
    input  wire        carve_done,

    input wire        fe_err_valid,
    input wire [ 3:0] fe_err_bits,
    input wire [39:0] fe_err_addr,
    input wire        err_read,
    input wire [39:0] err_read_addr,
    input wire        err_write,
    input wire [39:0] err_write_addr,
    input wire        err_fence,
    input wire        err_atomic,
    input wire [39:0] err_atomic_addr,

    input wire [2:0] fence_e,
    input wire [2:0] fence_f,
    input wire       swp_running,
    input wire [6:0] wb_count
);

  `include "spw_params.vh"

  // register map
  localparam REG_SEL_W = 3;
  localparam [REG_SEL_W-1:0] REG_ID = 3'd0;
  localparam [REG_SEL_W-1:0] REG_CARVE = 3'd1;
  localparam [REG_SEL_W-1:0] REG_STATUS = 3'd2;
  localparam [REG_SEL_W-1:0] REG_SPAD_BASE = 3'd3;
  localparam [REG_SEL_W-1:0] REG_ERR_STATUS = 3'd4;
  localparam [REG_SEL_W-1:0] REG_ERR_ADDR_LO = 3'd5;
  localparam [REG_SEL_W-1:0] REG_ERR_ADDR_HI = 3'd6;
  localparam [REG_SEL_W-1:0] REG_IRQ_ENABLE = 3'd7;

  localparam [15:0] ID_MAGIC = 16'h5357;
  localparam [7:0] ID_VERSION = 8'd1;
  localparam [SPW_WAY_W-1:0] WAYS_MAX = SPW_WAYS[SPW_WAY_W-1:0];

  localparam ERR_BITS = 8;
  localparam ERR_L2_READ = 4;
  localparam ERR_L2_WRITE = 5;
  localparam ERR_L2_ATOMIC = 6;
  localparam ERR_L2_FENCE = 7;
  localparam STATUS_DONE_BIT = 1;
  localparam IRQ_EN_W = 9;

  reg                   carve_busy;
  reg                   carve_done_flag;
  reg  [  ERR_BITS-1:0] err_status;
  reg  [SPW_ADDR_W-1:0] err_addr;
  reg  [  IRQ_EN_W-1:0] irq_enable;

  // access decode
  wire                  access = apb_psel & apb_penable;
  wire [ REG_SEL_W-1:0] reg_sel = apb_paddr[REG_SEL_W+1:2];
  wire                  mapped = apb_paddr[SPW_APB_ADDR_W-1:REG_SEL_W+2] == 0;
  wire                  carve_sel = mapped & (reg_sel == REG_CARVE);
  wire                  carve_bad = carve_busy | (apb_pwdata > {29'd0, WAYS_MAX});
  wire                  write_error = carve_sel & carve_bad;

  assign apb_pready  = 1'b1;
  assign apb_pslverr = access & (~mapped | (apb_pwrite & write_error));

  wire write_ok = access & apb_pwrite & mapped & ~write_error;
  wire write_carve = write_ok & (reg_sel == REG_CARVE);
  wire write_status = write_ok & (reg_sel == REG_STATUS);
  wire write_spad = write_ok & (reg_sel == REG_SPAD_BASE);
  wire write_err = write_ok & (reg_sel == REG_ERR_STATUS);
  wire write_irq = write_ok & (reg_sel == REG_IRQ_ENABLE);
  wire [SPW_WAY_W-1:0] new_ways = apb_pwdata[SPW_WAY_W-1:0];
  wire carve_same = new_ways == cfg_ways;

  // read mux
  always @(*) begin
    apb_prdata = 32'd0;
    if (access & ~apb_pwrite & mapped) begin
      case (reg_sel)
        REG_ID: apb_prdata = {ID_MAGIC, ID_VERSION, 7'd0, TRAINING != 0};
        REG_CARVE: apb_prdata = {29'd0, carve_ways};
        REG_STATUS:
        apb_prdata = {
          9'd0,
          wb_count,
          swp_running,
          fence_f,
          1'b0,
          fence_e,
          1'b0,
          cfg_ways,
          2'd0,
          carve_done_flag,
          carve_busy
        };
        REG_SPAD_BASE: apb_prdata = {10'd0, cfg_spad_base};
        REG_ERR_STATUS: apb_prdata = {24'd0, err_status};
        REG_ERR_ADDR_LO: apb_prdata = err_addr[31:0];
        REG_ERR_ADDR_HI: apb_prdata = {24'd0, err_addr[SPW_ADDR_W-1:32]};
        default: apb_prdata = {23'd0, irq_enable};
      endcase
    end
  end

  // error events
  wire [ERR_BITS-1:0] err_event;

  assign err_event[3:0] = fe_err_valid ? fe_err_bits : 4'd0;
  assign err_event[ERR_L2_READ] = err_read;
  assign err_event[ERR_L2_WRITE] = err_write;
  assign err_event[ERR_L2_ATOMIC] = err_atomic;
  assign err_event[ERR_L2_FENCE] = err_fence;

  reg [SPW_ADDR_W-1:0] event_addr;

  always @(*) begin
    event_addr = {SPW_ADDR_W{1'b0}};
    if (|err_event[3:0]) event_addr = fe_err_addr;
    else if (err_read) event_addr = err_read_addr;
    else if (err_write) event_addr = err_write_addr;
    else if (err_atomic) event_addr = err_atomic_addr;
  end

  wire [ERR_BITS-1:0] err_clear = write_err ? apb_pwdata[ERR_BITS-1:0] : {ERR_BITS{1'b0}};
  wire                first_error = (err_status == {ERR_BITS{1'b0}}) & (|err_event);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status <= {ERR_BITS{1'b0}};
      err_addr   <= {SPW_ADDR_W{1'b0}};
    end else begin
      // a new error wins over a clear of the same bit in one cycle
      err_status <= (err_status & ~err_clear) | err_event;
      if (first_error) err_addr <= event_addr;
    end
  end

  // carve-out handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ways        <= {SPW_WAY_W{1'b0}};
      carve_ways      <= {SPW_WAY_W{1'b0}};
      carve_req       <= 1'b0;
      carve_busy      <= 1'b0;
      carve_done_flag <= 1'b0;
    end else begin
      carve_req <= write_carve & ~carve_same;
      if (write_carve) carve_ways <= new_ways;
      if (write_carve & ~carve_same) carve_busy <= 1'b1;
      else if (carve_done) carve_busy <= 1'b0;
      if (carve_done) cfg_ways <= carve_ways;
      if ((write_carve & carve_same) | carve_done) carve_done_flag <= 1'b1;
      else if (write_status & apb_pwdata[STATUS_DONE_BIT]) carve_done_flag <= 1'b0;
    end
  end

  // plain registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_spad_base <= {SPW_SPAD_BASE_W{1'b0}};
      irq_enable    <= {IRQ_EN_W{1'b0}};
    end else begin
      if (write_spad) cfg_spad_base <= apb_pwdata[SPW_SPAD_BASE_W-1:0];
      if (write_irq) irq_enable <= apb_pwdata[IRQ_EN_W-1:0];
    end
  end

  assign irq = (|(err_status & irq_enable[ERR_BITS-1:0])) | (carve_done_flag & irq_enable[ERR_BITS]);

endmodule
