module tb_amo_alu;

  // the shared include also holds the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  import "DPI-C" function int amo_fadd_ref(
    input int old_word,
    input int operand_word
  );
  import "DPI-C" function int amo_fadd_class(
    input int old_word,
    input int operand_word
  );
  import "DPI-C" function int amo_ref_env_ok();

  localparam int SEED = 20261;
  localparam int RANDOM_VECTORS = 250000;
  localparam int RESET_VECTORS = 2000;
  longint max_cycles = 2000000;
  initial void'($value$plusargs("max_cycles=%d", max_cycles));
  localparam int CLASSES = 8;
  localparam string CLASS_NAMES[CLASSES] = '{
      "inexact",
      "tie",
      "overflow",
      "flushed result",
      "cancel to zero",
      "carry",
      "deep cancel",
      "subnormal input"
  };

  localparam logic [31:0] POS_ZERO = 32'h0000_0000;
  localparam logic [31:0] NEG_ZERO = 32'h8000_0000;
  localparam logic [31:0] ONE = 32'h3f80_0000;
  localparam logic [31:0] NEG_ONE = 32'hbf80_0000;
  localparam logic [31:0] MAX_FINITE = 32'h7f7f_ffff;
  localparam logic [31:0] MIN_NORMAL = 32'h0080_0000;
  localparam logic [31:0] POS_INF = 32'h7f80_0000;
  localparam logic [31:0] NEG_INF = 32'hff80_0000;
  localparam logic [31:0] QNAN = 32'h7fc0_0000;

  typedef struct packed {
    logic [3:0]  op;
    logic [31:0] old;
    logic [31:0] operand;
    logic [31:0] cmp;
  } vector_t;

  typedef struct packed {
    vector_t     in;
    logic [31:0] new_word;
  } expect_t;

  logic clk;
  // the monitor samples the reset that the unit takes asynchronously
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic a1_valid;
  logic [SPW_AMO_W-1:0] a1_op;
  logic [SPW_WORD_W-1:0] a1_old;
  logic [SPW_WORD_W-1:0] a1_operand;
  logic [SPW_WORD_W-1:0] a1_cmp;
  logic a2_valid;
  logic [SPW_WORD_W-1:0] a2_new;
  logic [SPW_WORD_W-1:0] a2_old;

  spw_amo_alu dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .a1_valid  (a1_valid),
      .a1_op     (a1_op),
      .a1_old    (a1_old),
      .a1_operand(a1_operand),
      .a1_cmp    (a1_cmp),
      .a2_valid  (a2_valid),
      .a2_new    (a2_new),
      .a2_old    (a2_old)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // reference
  function automatic logic [31:0] reference(input vector_t vector);
    logic [31:0] old = vector.old;
    logic [31:0] operand = vector.operand;
    case (vector.op)
      SPW_AMO_ADD: return old + operand;
      SPW_AMO_AND: return old & operand;
      SPW_AMO_OR: return old | operand;
      SPW_AMO_XOR: return old ^ operand;
      SPW_AMO_MIN: return ($signed(old) <= $signed(operand)) ? old : operand;
      SPW_AMO_MAX: return ($signed(old) >= $signed(operand)) ? old : operand;
      SPW_AMO_MINU: return (old <= operand) ? old : operand;
      SPW_AMO_MAXU: return (old >= operand) ? old : operand;
      SPW_AMO_SWAP: return operand;
      SPW_AMO_CAS: return (old == vector.cmp) ? operand : old;
      SPW_AMO_FADD: return 32'(amo_fadd_ref(int'(old), int'(operand)));
      default: return old;
    endcase
  endfunction

  // scoreboard
  expect_t expected[$];
  longint checked;
  longint cycles;
  logic valid_d1;
  logic valid_d2;

  initial begin
    checked  = 0;
    cycles   = 0;
    valid_d1 = 1'b0;
    valid_d2 = 1'b0;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) $fatal(1, "watchdog: %0d cycles", cycles);
    valid_d1 <= rst_n && a1_valid;
    valid_d2 <= rst_n && valid_d1;
    if (rst_n) begin
      if (a2_valid !== valid_d2) $fatal(1, "a2_valid %b, expected %b", a2_valid, valid_d2);
      if (a2_valid) begin
        expect_t head;
        if (expected.size() == 0) $fatal(1, "a2_valid with nothing issued");
        head = expected.pop_front();
        if (a2_new !== head.new_word || a2_old !== head.in.old)
          $fatal(
              1,
              "op %0d old %08x operand %08x cmp %08x: new %08x old %08x, expected new %08x old %08x",
              head.in.op,
              head.in.old,
              head.in.operand,
              head.in.cmp,
              a2_new,
              a2_old,
              head.new_word,
              head.in.old
          );
        checked <= checked + 1;
      end
    end
  end

  final $display("cycles %0d", cycles);

  // driver
  // inputs change at the falling edge. Each step ends one time unit later, so that
  // the next wait for a falling edge never sees the edge that woke it.
  task automatic drive(input vector_t vector);
    expect_t entry;
    a1_valid = 1'b1;
    a1_op = vector.op;
    a1_old = vector.old;
    a1_operand = vector.operand;
    a1_cmp = vector.cmp;
    entry.in = vector;
    entry.new_word = reference(vector);
    expected.push_back(entry);
  endtask

  task automatic issue(input vector_t vector);
    @(negedge clk);
    drive(vector);
    #1;
  endtask

  task automatic idle(input int count);
    repeat (count) begin
      @(negedge clk);
      a1_valid = 1'b0;
      a1_op = 4'($urandom);
      a1_old = $urandom;
      a1_operand = $urandom;
      a1_cmp = $urandom;
      #1;
    end
  endtask

  task automatic gap();
    int draw = $urandom_range(99);
    if (draw >= 70) idle($urandom_range(3, 1));
  endtask

  task automatic fadd(input logic [31:0] old, input logic [31:0] operand);
    issue('{op: SPW_AMO_FADD, old: old, operand: operand, cmp: $urandom});
    issue('{op: SPW_AMO_FADD, old: operand, operand: old, cmp: $urandom});
  endtask

  task automatic integer_op(input logic [3:0] op, input logic [31:0] old,
                            input logic [31:0] operand, input logic [31:0] cmp);
    issue('{op: op, old: old, operand: operand, cmp: cmp});
  endtask

  task automatic drain();
    idle(4);
    if (expected.size() != 0) $fatal(1, "%0d results missing", expected.size());
  endtask

  // directed integer cases
  task automatic directed_integer();
    logic [31:0] edges[8] = '{
        32'h0000_0000,
        32'h0000_0001,
        32'h7fff_ffff,
        32'h8000_0000,
        32'h8000_0001,
        32'hffff_ffff,
        32'hffff_fffe,
        32'h1234_5678
    };
    for (int op = 0; op < 16; op++) begin
      foreach (edges[i]) begin
        foreach (edges[j]) begin
          integer_op(4'(op), edges[i], edges[j], edges[j]);
          integer_op(4'(op), edges[i], edges[j], edges[i]);
        end
      end
    end
  endtask

  // directed fp32 cases
  task automatic directed_fadd();
    // zeros and signs
    fadd(POS_ZERO, POS_ZERO);
    fadd(NEG_ZERO, NEG_ZERO);
    fadd(POS_ZERO, NEG_ZERO);
    fadd(ONE, NEG_ONE);
    fadd(ONE, POS_ZERO);
    fadd(NEG_ONE, NEG_ZERO);

    // carries that renormalise
    fadd(ONE, ONE);
    fadd(32'h3fc0_0000, 32'h3fc0_0000);
    fadd(32'h3fff_ffff, 32'h3fff_ffff);
    fadd(32'h4b7f_ffff, ONE);

    // halfway cases, even and odd lsb
    fadd(ONE, 32'h3380_0000);
    fadd(32'h3f80_0001, 32'h3380_0000);
    fadd(32'h3f80_0002, 32'h3380_0000);
    fadd(32'h3f80_0003, 32'h3380_0000);
    fadd(ONE, 32'hb300_0000);
    fadd(32'h3f80_0001, 32'hb380_0000);
    fadd(32'h3fff_ffff, 32'h3380_0000);
    fadd(32'h4b80_0001, 32'h3f00_0000);
    fadd(32'h4b80_0000, 32'h3f00_0001);
    fadd(32'h4b80_0000, 32'h3eff_ffff);

    // cancellation
    fadd(32'h3f80_0001, NEG_ONE);
    fadd(32'h4000_0000, 32'hbfff_ffff);
    fadd(32'h4000_0000, 32'hc000_0000);
    fadd(32'h0080_0001, 32'h8080_0000);
    fadd(32'h0080_0000, 32'h8080_0001);
    fadd(32'h0100_0000, 32'h8080_0001);
    fadd(32'h0100_0001, 32'h8100_0000);
    fadd(32'h0180_0000, 32'h8100_0001);
    fadd(32'h8180_0000, 32'h0100_0001);

    // far apart
    fadd(ONE, 32'h0d00_0000);
    fadd(ONE, 32'h8d00_0000);
    fadd(MAX_FINITE, MIN_NORMAL);
    fadd(32'h4c00_0000, 32'hbf80_0001);
    fadd(32'h4c00_0000, 32'hbf00_0000);

    // overflow
    fadd(MAX_FINITE, 32'h7380_0000);
    fadd(MAX_FINITE, 32'h7300_0000);
    fadd(MAX_FINITE, 32'h72ff_ffff);
    fadd(MAX_FINITE, MAX_FINITE);
    fadd(MAX_FINITE | 32'h8000_0000, MAX_FINITE | 32'h8000_0000);
    fadd(MAX_FINITE, MAX_FINITE | 32'h8000_0000);

    // infinities and NaNs
    fadd(POS_INF, ONE);
    fadd(NEG_INF, MAX_FINITE);
    fadd(POS_INF, POS_INF);
    fadd(NEG_INF, NEG_INF);
    fadd(POS_INF, NEG_INF);
    fadd(POS_INF, 32'h0000_0001);
    fadd(QNAN, ONE);
    fadd(32'h7f80_0001, POS_ZERO);
    fadd(32'hffc0_0001, POS_INF);
    fadd(32'h7fff_ffff, NEG_INF);
    fadd(32'hff80_0001, 32'h7f80_0001);

    // subnormal inputs
    fadd(32'h0000_0001, POS_ZERO);
    fadd(32'h007f_ffff, 32'h0000_0001);
    fadd(32'h8000_0001, NEG_ZERO);
    fadd(32'h8000_0001, 32'h0000_0001);
    fadd(32'h8040_0000, 32'h8000_0001);
    fadd(32'h0040_0000, ONE);
    fadd(32'h807f_ffff, MIN_NORMAL);
    fadd(32'h0040_0000, MIN_NORMAL);
    fadd(32'h0040_0000, 32'h8080_0000);
  endtask

  // random operands
  function automatic logic [7:0] random_exponent();
    int draw = $urandom_range(99);
    if (draw < 40) return 8'($urandom_range(150, 104));
    if (draw < 50) return 8'($urandom_range(3));
    if (draw < 60) return 8'($urandom_range(255, 252));
    return 8'($urandom);
  endfunction

  function automatic logic [22:0] random_fraction();
    int draw = $urandom_range(99);
    if (draw < 10) return 23'h0;
    if (draw < 20) return 23'h7f_ffff;
    if (draw < 30) return 23'($urandom_range(7));
    if (draw < 40) return 23'h7f_ffff - 23'($urandom_range(7));
    return 23'($urandom);
  endfunction

  function automatic logic [7:0] near_exponent(input logic [7:0] base);
    int draw = $urandom_range(99);
    int offset;
    if (draw < 30) offset = 0;
    else if (draw < 50) offset = $urandom_range(2) - 1;
    else if (draw < 80) offset = $urandom_range(56) - 28;
    else return random_exponent();
    if (int'(base) + offset < 0) return 8'h00;
    if (int'(base) + offset > 255) return 8'hff;
    return 8'(int'(base) + offset);
  endfunction

  function automatic vector_t random_fadd();
    vector_t vector;
    logic [7:0] exponent = random_exponent();
    vector.op = SPW_AMO_FADD;
    vector.old = {1'($urandom), exponent, random_fraction()};
    vector.operand = {1'($urandom), near_exponent(exponent), random_fraction()};
    vector.cmp = $urandom;
    // exact cancellation and sums of one value
    if ($urandom_range(99) < 3) vector.operand = vector.old ^ 32'h8000_0000;
    else if ($urandom_range(99) < 3) vector.operand = vector.old;
    if ($urandom_range(1) == 1) begin
      logic [31:0] swap = vector.old;
      vector.old = vector.operand;
      vector.operand = swap;
    end
    return vector;
  endfunction

  function automatic logic [31:0] random_integer();
    int draw = $urandom_range(99);
    if (draw < 10) return 32'h8000_0000 + 32'($urandom_range(2)) - 32'd1;
    if (draw < 20) return 32'($urandom_range(2)) - 32'd1;
    if (draw < 25) return 32'hffff_ffff - 32'($urandom_range(1));
    return $urandom;
  endfunction

  function automatic vector_t random_vector();
    vector_t vector;
    int draw = $urandom_range(99);
    if (draw < 55) return random_fadd();
    vector.op = (draw < 60) ? 4'($urandom_range(15, 11)) : 4'($urandom_range(9));
    vector.old = random_integer();
    vector.operand = random_integer();
    vector.cmp = ($urandom_range(1) == 1) ? vector.old : random_integer();
    return vector;
  endfunction

  // random fp32 case mix
  int class_count[CLASSES];

  task automatic random_phase();
    vector_t vector;
    int flags;
    foreach (class_count[i]) class_count[i] = 0;
    repeat (RANDOM_VECTORS) begin
      vector = random_vector();
      if (vector.op == SPW_AMO_FADD) begin
        flags = amo_fadd_class(int'(vector.old), int'(vector.operand));
        foreach (class_count[i]) if (flags[i]) class_count[i]++;
      end
      issue(vector);
      gap();
    end
    drain();
    foreach (class_count[i]) begin
      $display("random fadd %s: %0d", CLASS_NAMES[i], class_count[i]);
      if (class_count[i] == 0) $fatal(1, "no random fadd case of kind %s", CLASS_NAMES[i]);
    end
  endtask

  // reset in mid-traffic
  // every op in flight is abandoned, and an op is issued in the first cycle
  // after the release.
  task automatic reset_under_traffic();
    fork
      begin
        repeat (RESET_VECTORS) issue(random_vector());
      end
      begin
        repeat (RESET_VECTORS / 2) @(posedge clk);
        #2 rst_n = 1'b0;
      end
    join_any
    disable fork;
    expected.delete();
    idle(3);
    if (a2_valid) $fatal(1, "a2_valid during reset");

    @(negedge clk);
    rst_n = 1'b1;
    drive(random_vector());
    #1;
    repeat (RESET_VECTORS) begin
      issue(random_vector());
      gap();
    end
    drain();
  endtask

  initial begin
    void'($urandom(SEED));
    if (amo_ref_env_ok() == 0) $fatal(1, "host floating point is not in nearest-even mode");

    rst_n = 1'b0;
    a1_valid = 1'b0;
    a1_op = '0;
    a1_old = '0;
    a1_operand = '0;
    a1_cmp = '0;
    idle(4);
    rst_n = 1'b1;

    directed_integer();
    drain();
    directed_fadd();
    drain();
    $display("directed: %0d results checked", checked);

    random_phase();
    $display("random: %0d results checked", checked);

    reset_under_traffic();
    $display("reset: %0d results checked", checked);

    $display("PASS");
    $finish;
  end

endmodule
