module spw_plru (
    plru_bits,
    plru_carved,
    plru_valid,
    plru_pend,
    plru_touch,
    plru_victim,
    plru_found,
    plru_next
);

  // the shared include also holds the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [SPW_WAYS-1:0] plru_bits;
  input wire [SPW_WAYS-1:0] plru_carved;
  input wire [SPW_WAYS-1:0] plru_valid;
  input wire [SPW_WAYS-1:0] plru_pend;
  input wire [SPW_WAYS-1:0] plru_touch;
  output wire [SPW_WAYS-1:0] plru_victim;
  output wire plru_found;
  output wire [SPW_WAYS-1:0] plru_next;

  wire [SPW_WAYS-1:0] empty;
  wire [SPW_WAYS-1:0] movable;
  wire [SPW_WAYS-1:0] cold;
  wire [SPW_WAYS-1:0] pick;
  wire [SPW_WAYS-1:0] marked;

  // victim order
  assign empty = plru_carved & ~plru_valid;
  assign movable = plru_carved & ~plru_pend;
  assign cold = movable & ~plru_bits;
  assign pick = (|empty) ? empty : ((|cold) ? cold : movable);
  assign plru_victim = pick & ~(pick - 1'b1);
  assign plru_found = |(empty | movable);

  // bits update
  // when the touch would leave every carved-out way marked, only the touched
  // way stays marked so that the next victim is never the most recent one.
  assign marked = plru_bits | plru_touch;
  assign plru_next = ((|plru_touch) && ((marked & plru_carved) == plru_carved)) ? plru_touch : marked;

endmodule
