module spw_amo_alu (
    clk,
    rst_n,
    a1_valid,
    a1_op,
    a1_old,
    a1_operand,
    a1_cmp,
    a2_valid,
    a2_new,
    a2_old
);

  // the shared include also holds the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // fp32 fields
  localparam FP_EXP_W = 8;
  localparam FP_FRAC_W = 23;
  localparam FP_SIG_W = 24;
  localparam FP_GRS_W = 3;
  localparam FP_EXT_W = 27;
  localparam FP_SUM_W = 28;
  localparam FP_EXPN_W = 10;
  localparam FP_LEAD_W = 5;
  localparam [FP_EXP_W-1:0] FP_EXP_MAX = 8'hff;
  localparam [SPW_WORD_W-1:0] FP_QNAN = 32'h7fc0_0000;

  input wire clk;
  input wire rst_n;
  input wire a1_valid;
  input wire [SPW_AMO_W-1:0] a1_op;
  input wire [SPW_WORD_W-1:0] a1_old;
  input wire [SPW_WORD_W-1:0] a1_operand;
  input wire [SPW_WORD_W-1:0] a1_cmp;
  output reg a2_valid;
  output reg [SPW_WORD_W-1:0] a2_new;
  output reg [SPW_WORD_W-1:0] a2_old;

  // integer ops
  wire [SPW_WORD_W-1:0] a1_sum;
  wire a1_below;
  wire a1_below_signed;
  reg [SPW_WORD_W-1:0] a1_int_new;

  assign a1_sum = a1_old + a1_operand;
  assign a1_below = a1_operand < a1_old;
  assign a1_below_signed = (a1_operand[SPW_WORD_W-1] ^ a1_old[SPW_WORD_W-1]) ?
      a1_operand[SPW_WORD_W-1] : a1_below;

  always @* begin
    case (a1_op)
      SPW_AMO_ADD: a1_int_new = a1_sum;
      SPW_AMO_AND: a1_int_new = a1_old & a1_operand;
      SPW_AMO_OR: a1_int_new = a1_old | a1_operand;
      SPW_AMO_XOR: a1_int_new = a1_old ^ a1_operand;
      SPW_AMO_MIN: a1_int_new = a1_below_signed ? a1_operand : a1_old;
      SPW_AMO_MAX: a1_int_new = a1_below_signed ? a1_old : a1_operand;
      SPW_AMO_MINU: a1_int_new = a1_below ? a1_operand : a1_old;
      SPW_AMO_MAXU: a1_int_new = a1_below ? a1_old : a1_operand;
      SPW_AMO_SWAP: a1_int_new = a1_operand;
      SPW_AMO_CAS: a1_int_new = (a1_old == a1_cmp) ? a1_operand : a1_old;
      default: a1_int_new = a1_old;
    endcase
  end

  // fp32 unpack
  // an exponent field of zero is taken as a zero of the same sign, which
  // flushes subnormal inputs.
  wire a1_old_sign;
  wire [FP_EXP_W-1:0] a1_old_exp;
  wire a1_old_zero;
  wire a1_old_nan;
  wire a1_old_inf;
  wire [FP_SIG_W-1:0] a1_old_sig;
  wire a1_operand_sign;
  wire [FP_EXP_W-1:0] a1_operand_exp;
  wire a1_operand_zero;
  wire a1_operand_nan;
  wire a1_operand_inf;
  wire [FP_SIG_W-1:0] a1_operand_sig;

  assign a1_old_sign = a1_old[SPW_WORD_W-1];
  assign a1_old_exp = a1_old[FP_FRAC_W+:FP_EXP_W];
  assign a1_old_zero = a1_old_exp == {FP_EXP_W{1'b0}};
  assign a1_old_nan = (a1_old_exp == FP_EXP_MAX) && (|a1_old[FP_FRAC_W-1:0]);
  assign a1_old_inf = (a1_old_exp == FP_EXP_MAX) && !(|a1_old[FP_FRAC_W-1:0]);
  assign a1_old_sig = a1_old_zero ? {FP_SIG_W{1'b0}} : {1'b1, a1_old[FP_FRAC_W-1:0]};

  assign a1_operand_sign = a1_operand[SPW_WORD_W-1];
  assign a1_operand_exp = a1_operand[FP_FRAC_W+:FP_EXP_W];
  assign a1_operand_zero = a1_operand_exp == {FP_EXP_W{1'b0}};
  assign a1_operand_nan = (a1_operand_exp == FP_EXP_MAX) && (|a1_operand[FP_FRAC_W-1:0]);
  assign a1_operand_inf = (a1_operand_exp == FP_EXP_MAX) && !(|a1_operand[FP_FRAC_W-1:0]);
  assign a1_operand_sig = a1_operand_zero ? {FP_SIG_W{1'b0}} : {1'b1, a1_operand[FP_FRAC_W-1:0]};

  // swap by exponent
  // both differences are formed at once so that the shift amount does not
  // wait for the swap.
  wire [FP_EXP_W:0] a1_diff_old;
  wire [FP_EXP_W-1:0] a1_diff_operand;
  wire a1_old_big;
  wire [FP_EXP_W-1:0] a1_shift;
  wire [FP_EXP_W-1:0] a1_big_exp;
  wire [FP_SIG_W-1:0] a1_big_sig;
  wire [FP_SIG_W-1:0] a1_small_sig;
  wire a1_big_sign;
  wire a1_subtract;

  assign a1_diff_old = {1'b0, a1_old_exp} - {1'b0, a1_operand_exp};
  assign a1_diff_operand = a1_operand_exp - a1_old_exp;
  assign a1_old_big = !a1_diff_old[FP_EXP_W];
  assign a1_shift = a1_old_big ? a1_diff_old[FP_EXP_W-1:0] : a1_diff_operand;
  assign a1_big_exp = a1_old_big ? a1_old_exp : a1_operand_exp;
  assign a1_big_sig = a1_old_big ? a1_old_sig : a1_operand_sig;
  assign a1_small_sig = a1_old_big ? a1_operand_sig : a1_old_sig;
  assign a1_big_sign = a1_old_big ? a1_old_sign : a1_operand_sign;
  assign a1_subtract = a1_old_sign ^ a1_operand_sign;

  // alignment with guard, round and sticky
  // the sticky bit is taken from a mask decoded from the shift amount, in
  // parallel with the shifter, because it feeds the carry-in end of the add.
  wire [FP_EXT_W-1:0] a1_shifted;
  wire [FP_SIG_W-1:0] a1_lost;
  wire [FP_EXT_W-1:0] a1_aligned;

  assign a1_shifted = {a1_small_sig, {FP_GRS_W{1'b0}}} >> a1_shift;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < FP_SIG_W; bit_index = bit_index + 1) begin : g_lost
      assign a1_lost[bit_index] = a1_small_sig[bit_index] && (a1_shift > bit_index + FP_GRS_W);
    end
  endgenerate

  assign a1_aligned = {a1_shifted[FP_EXT_W-1:1], a1_shifted[0] | (|a1_lost)};

  // significand add
  // with equal exponents a subtraction can go negative. The reverse
  // difference is formed in parallel and selected by a compare that does not
  // wait for the adder.
  wire [FP_SUM_W-1:0] a1_big_ext;
  wire [FP_SUM_W-1:0] a1_small_ext;
  wire [FP_SUM_W-1:0] a1_far;
  wire [FP_SIG_W-1:0] a1_reverse_sig;
  wire a1_reverse;
  wire [FP_SUM_W-1:0] a1_magnitude;
  wire a1_sign;

  assign a1_big_ext = {1'b0, a1_big_sig, {FP_GRS_W{1'b0}}};
  assign a1_small_ext = {1'b0, a1_aligned} ^ {FP_SUM_W{a1_subtract}};
  assign a1_far = a1_big_ext + a1_small_ext + {{(FP_SUM_W - 1) {1'b0}}, a1_subtract};
  assign a1_reverse_sig = a1_operand_sig - a1_old_sig;
  assign a1_reverse = a1_subtract && (a1_old_exp == a1_operand_exp) && (a1_old_sig < a1_operand_sig);
  assign a1_magnitude = a1_reverse ? {1'b0, a1_reverse_sig, {FP_GRS_W{1'b0}}} : a1_far;
  assign a1_sign = a1_reverse ? a1_operand_sign : a1_big_sign;

  // special operands
  wire a1_nan;
  wire a1_inf;
  wire a1_inf_sign;

  assign a1_nan = a1_old_nan || a1_operand_nan || (a1_old_inf && a1_operand_inf && a1_subtract);
  assign a1_inf = a1_old_inf || a1_operand_inf;
  assign a1_inf_sign = a1_old_inf ? a1_old_sign : a1_operand_sign;

  // stage register
  reg s2_valid;
  reg s2_fadd;
  reg [SPW_WORD_W-1:0] s2_old;
  reg [SPW_WORD_W-1:0] s2_int_new;
  reg [FP_SUM_W-1:0] s2_magnitude;
  reg [FP_EXP_W-1:0] s2_exp;
  reg s2_sign;
  reg s2_subtract;
  reg s2_nan;
  reg s2_inf;
  reg s2_inf_sign;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= a1_valid;
    end
  end

  always @(posedge clk) begin
    s2_fadd <= a1_op == SPW_AMO_FADD;
    s2_old <= a1_old;
    s2_int_new <= a1_int_new;
    s2_magnitude <= a1_magnitude;
    s2_exp <= a1_big_exp;
    s2_sign <= a1_sign;
    s2_subtract <= a1_subtract;
    s2_nan <= a1_nan;
    s2_inf <= a1_inf;
    s2_inf_sign <= a1_inf_sign;
  end

  // leading zero count
  // four ones are appended to make 32 bits, so a zero magnitude counts 28.
  wire [31:0] s2_padded;
  reg [15:0] s2_any1;
  reg [15:0] s2_count1;
  reg [7:0] s2_any2;
  reg [15:0] s2_count2;
  reg [3:0] s2_any3;
  reg [11:0] s2_count3;
  reg s2_any_upper;
  reg [7:0] s2_count4;
  reg [FP_LEAD_W-1:0] s2_lead;
  integer group;

  assign s2_padded = {s2_magnitude, 4'b1111};

  always @* begin
    for (group = 0; group < 16; group = group + 1) begin
      s2_any1[group]   = |s2_padded[2*group+:2];
      s2_count1[group] = !s2_padded[2*group+1];
    end
    for (group = 0; group < 8; group = group + 1) begin
      s2_any2[group] = s2_any1[2*group+1] || s2_any1[2*group];
      s2_count2[2*group+:2] = s2_any1[2*group+1] ? {1'b0, s2_count1[2*group+1]} :
          {1'b1, s2_count1[2*group]};
    end
    for (group = 0; group < 4; group = group + 1) begin
      s2_any3[group] = s2_any2[2*group+1] || s2_any2[2*group];
      s2_count3[3*group+:3] = s2_any2[2*group+1] ? {1'b0, s2_count2[4*group+2+:2]} :
          {1'b1, s2_count2[4*group+:2]};
    end
    for (group = 0; group < 2; group = group + 1) begin
      s2_count4[4*group+:4] = s2_any3[2*group+1] ? {1'b0, s2_count3[6*group+3+:3]} :
          {1'b1, s2_count3[6*group+:3]};
    end
    s2_any_upper = s2_any3[3] || s2_any3[2];
    s2_lead = s2_any_upper ? {1'b0, s2_count4[7:4]} : {1'b1, s2_count4[3:0]};
  end

  // normalise
  wire [FP_SUM_W-1:0] s2_normal;
  wire [FP_EXPN_W-1:0] s2_exp_normal;
  wire [FP_SIG_W-1:0] s2_sig;
  wire s2_guard;
  wire s2_sticky;
  wire s2_zero;

  assign s2_normal = s2_magnitude << s2_lead;
  assign s2_exp_normal = {{(FP_EXPN_W - FP_EXP_W) {1'b0}}, s2_exp} + 1'b1 -
      {{(FP_EXPN_W - FP_LEAD_W) {1'b0}}, s2_lead};
  assign s2_sig = s2_normal[FP_SUM_W-1-:FP_SIG_W];
  assign s2_guard = s2_normal[FP_GRS_W];
  assign s2_sticky = |s2_normal[FP_GRS_W-1:0];
  assign s2_zero = !(|s2_magnitude);

  // round to nearest even
  // a result below the smallest normal is exact here, because both inputs
  // are multiples of the smallest subnormal, so the underflow test needs no
  // rounding.
  wire s2_round_up;
  wire [FP_SIG_W:0] s2_rounded;
  wire [FP_EXPN_W-1:0] s2_exp_final;
  wire s2_underflow;
  wire s2_overflow;

  assign s2_round_up = s2_guard && (s2_sticky || s2_sig[0]);
  assign s2_rounded = {1'b0, s2_sig} + {{FP_SIG_W{1'b0}}, s2_round_up};
  assign s2_exp_final = s2_exp_normal + {{(FP_EXPN_W - 1) {1'b0}}, s2_rounded[FP_SIG_W]};
  assign s2_underflow = s2_exp_normal[FP_EXPN_W-1] || (s2_exp_normal == {FP_EXPN_W{1'b0}});
  assign s2_overflow = !s2_exp_final[FP_EXPN_W-1] &&
      (s2_exp_final >= {{(FP_EXPN_W - FP_EXP_W) {1'b0}}, FP_EXP_MAX});

  // result select
  reg [SPW_WORD_W-1:0] s2_new;

  always @* begin
    if (!s2_fadd) begin
      s2_new = s2_int_new;
    end else if (s2_nan) begin
      s2_new = FP_QNAN;
    end else if (s2_inf) begin
      s2_new = {s2_inf_sign, FP_EXP_MAX, {FP_FRAC_W{1'b0}}};
    end else if (s2_zero) begin
      s2_new = {s2_sign && !s2_subtract, {(SPW_WORD_W - 1) {1'b0}}};
    end else if (s2_underflow) begin
      s2_new = {s2_sign, {(SPW_WORD_W - 1) {1'b0}}};
    end else if (s2_overflow) begin
      s2_new = {s2_sign, FP_EXP_MAX, {FP_FRAC_W{1'b0}}};
    end else begin
      s2_new = {s2_sign, s2_exp_final[FP_EXP_W-1:0], s2_rounded[FP_FRAC_W-1:0]};
    end
  end

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_valid <= 1'b0;
    end else begin
      a2_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin
    a2_new <= s2_new;
    a2_old <= s2_old;
  end

endmodule
