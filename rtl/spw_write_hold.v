module spw_write_hold #(
    parameter ENTRIES = 4
) (
    fence_e,
    epoch_adv,
    load_ep,
    load_old_ep,
    entry_epoch,
    entry_old,
    entry_open,
    entry_hold,
    old_open_ep
);

  // the shared include also holds the sizes of every other unit
  /* verilator lint_off UNUSEDPARAM */
  `include "spw_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [SPW_EPOCH_W-1:0] fence_e;
  input wire epoch_adv;
  input wire [SPW_EPOCHS-1:0] load_ep;
  input wire [SPW_EPOCHS-1:0] load_old_ep;
  input wire [ENTRIES*SPW_EPOCH_W-1:0] entry_epoch;
  input wire [ENTRIES-1:0] entry_old;
  input wire [ENTRIES-1:0] entry_open;
  output reg [ENTRIES-1:0] entry_hold;
  output reg [SPW_EPOCHS-1:0] old_open_ep;

  integer i;
  integer k;

  // The MSHR file marks groups old one edge after epoch_adv, so groups of
  // the epoch E has just reached count as old in that cycle already.
  wire [SPW_EPOCHS-1:0] epoch_reached = {{(SPW_EPOCHS - 1) {1'b0}}, epoch_adv} << fence_e;
  wire [SPW_EPOCHS-1:0] wait_new = load_ep & ~epoch_reached;
  wire [SPW_EPOCHS-1:0] wait_old = load_old_ep | (load_ep & epoch_reached);

  // hold per entry
  reg [SPW_EPOCH_W-1:0] entry_age;
  reg [SPW_EPOCH_W-1:0] load_age;
  reg older_new;
  reg older_old;

  // An old entry has seen E come round to its own epoch, so only old load
  // groups of older epochs are older than it. Waiting on every old group
  // would also wait on a younger load of its own line.
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      entry_age = fence_e - entry_epoch[i*SPW_EPOCH_W+:SPW_EPOCH_W];
      older_new = 1'b0;
      older_old = 1'b0;
      for (k = 0; k < SPW_EPOCHS; k = k + 1) begin
        load_age = fence_e - k[SPW_EPOCH_W-1:0];
        if (load_age > entry_age) begin
          older_new = older_new | wait_new[k];
          older_old = older_old | wait_old[k];
        end
      end
      entry_hold[i] = entry_old[i] ? older_old : ((|wait_old) | older_new);
    end
  end

  // epochs of old entries with a write still to send
  always @(*) begin
    old_open_ep = {SPW_EPOCHS{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (entry_open[i] && entry_old[i]) begin
        old_open_ep[entry_epoch[i*SPW_EPOCH_W+:SPW_EPOCH_W]] = 1'b1;
      end
    end
  end

endmodule
