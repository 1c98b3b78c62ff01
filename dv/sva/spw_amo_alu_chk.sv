module spw_amo_alu_chk (
    input logic clk,
    input logic rst_n,

    input logic        a1_valid,
    input logic [ 3:0] a1_op,
    input logic [31:0] a1_old,
    input logic [31:0] a1_operand,
    input logic [31:0] a1_cmp,

    input logic        a2_valid,
    input logic [31:0] a2_new,
    input logic [31:0] a2_old
);

  localparam logic [3:0] OP_ADD = 4'd0;
  localparam logic [3:0] OP_AND = 4'd1;
  localparam logic [3:0] OP_OR = 4'd2;
  localparam logic [3:0] OP_XOR = 4'd3;
  localparam logic [3:0] OP_MIN = 4'd4;
  localparam logic [3:0] OP_MAX = 4'd5;
  localparam logic [3:0] OP_MINU = 4'd6;
  localparam logic [3:0] OP_MAXU = 4'd7;
  localparam logic [3:0] OP_SWAP = 4'd8;
  localparam logic [3:0] OP_CAS = 4'd9;
  localparam logic [3:0] OP_FADD = 4'd10;
  localparam logic [31:0] QNAN = 32'h7fc0_0000;

  // the unit comes up with random state, so nothing is checked before its
  // reset has been seen at a clock edge, nor until two edges after it ends
  bit armed;
  bit [1:0] settled;

  initial armed = 1'b0;
  initial settled = 2'b00;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 2'b00;
    else settled <= {settled[0], 1'b1};
  end

  wire ready = settled[1] && armed;

  // values two cycles back
  logic [3:0] op_q[2];
  logic [31:0] old_q[2];
  logic [31:0] operand_q[2];
  logic [31:0] cmp_q[2];

  always @(posedge clk) begin
    op_q[0] <= a1_op;
    op_q[1] <= op_q[0];
    old_q[0] <= a1_old;
    old_q[1] <= old_q[0];
    operand_q[0] <= a1_operand;
    operand_q[1] <= operand_q[0];
    cmp_q[0] <= a1_cmp;
    cmp_q[1] <= cmp_q[0];
  end

  function automatic logic [31:0] integer_result(input logic [3:0] op, input logic [31:0] old,
                                                 input logic [31:0] operand,
                                                 input logic [31:0] cmp);
    case (op)
      OP_ADD:  return old + operand;
      OP_AND:  return old & operand;
      OP_OR:   return old | operand;
      OP_XOR:  return old ^ operand;
      OP_MIN:  return ($signed(operand) < $signed(old)) ? operand : old;
      OP_MAX:  return ($signed(operand) > $signed(old)) ? operand : old;
      OP_MINU: return (operand < old) ? operand : old;
      OP_MAXU: return (operand > old) ? operand : old;
      OP_SWAP: return operand;
      OP_CAS:  return (old == cmp) ? operand : old;
      default: return old;
    endcase
  endfunction

  wire fadd_q = op_q[1] == OP_FADD;
  wire [7:0] new_exp = a2_new[30:23];
  wire new_frac_nz = |a2_new[22:0];

  // pipeline
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) ready |-> a2_valid == $past(a1_valid, 2))
  else $error("spw_amo_alu: a2_valid is not a1_valid two cycles later");

  a_old :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) ready && a2_valid |-> a2_old == old_q[1])
  else $error("spw_amo_alu: a2_old is not a1_old two cycles later");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) ready && a2_valid |-> !$isunknown(
      {a2_new, a2_old}
  ))
  else $error("spw_amo_alu: unknown result");

  // integer ops and unused codes
  a_integer :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      ready && a2_valid && !fadd_q |->
      a2_new == integer_result(
      op_q[1], old_q[1], operand_q[1], cmp_q[1]
  ))
  else $error("spw_amo_alu: op %0d result %08x", op_q[1], a2_new);

  // fp32 result forms
  a_no_subnormal :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      ready && a2_valid && fadd_q |-> !(new_exp == 8'h00 && new_frac_nz))
  else $error("spw_amo_alu: subnormal fp32 result %08x", a2_new);

  a_nan_canonical :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      ready && a2_valid && fadd_q && new_exp == 8'hff && new_frac_nz |-> a2_new == QNAN)
  else $error("spw_amo_alu: NaN result %08x is not canonical", a2_new);

  a_nan_input :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      ready && a2_valid && fadd_q &&
      ((old_q[1][30:23] == 8'hff && |old_q[1][22:0]) ||
       (operand_q[1][30:23] == 8'hff && |operand_q[1][22:0])) |-> a2_new == QNAN)
  else $error("spw_amo_alu: NaN operand did not give the canonical NaN");

  c_fadd :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) ready && a2_valid && fadd_q);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) a2_valid && $past(a2_valid));

endmodule
