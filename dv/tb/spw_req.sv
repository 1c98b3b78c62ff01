class spw_req;
  bit [SPW_ID_W-1:0] id;
  bit [SPW_OP_W-1:0] op;
  bit [SPW_AMO_W-1:0] amo_op;
  bit [SPW_SCOPE_W-1:0] scope;
  bit [SPW_FENCE_W-1:0] kind;
  bit [SPW_LANES-1:0] mask;
  bit [SPW_ADDR_W-1:0] addr[SPW_LANES];
  bit [SPW_WORD_W-1:0] wdata[SPW_LANES];
  bit [SPW_STRB_W-1:0] wstrb[SPW_LANES];
  bit [SPW_WORD_W-1:0] cmp[SPW_LANES];

  // filled in by the scoreboard
  longint seq;
  bit accepted;
  bit done;
  longint offered_at;
  longint accepted_at;
  longint first_beat_at;
  longint done_at;
  bit [SPW_LANES-1:0] open;
  bit [SPW_LANES-1:0] expect_err;
  bit [SPW_LANES-1:0] got_err;
  int region[SPW_LANES];
  bit [SPW_WORD_W-1:0] data[SPW_LANES];
  bit [SPW_WORD_W-1:0] spad_expect[SPW_LANES];
  bit [SPW_STRB_W-1:0] spad_known[SPW_LANES];
  int l2_events;
  bit fence_err;
  bit uses_cache;
  int deferred;

  function new(bit [SPW_OP_W-1:0] op = SPW_OP_LOAD);
    this.op = op;
    for (int lane = 0; lane < SPW_LANES; lane++) begin
      addr[lane] = '0;
      wdata[lane] = '0;
      wstrb[lane] = 4'hf;
      cmp[lane] = '0;
    end
  endfunction

  function void set_lane(int lane, bit [SPW_ADDR_W-1:0] address, bit [31:0] value = 0,
                         bit [3:0] strobe = 4'hf);
    mask[lane] = 1'b1;
    addr[lane] = address;
    wdata[lane] = value;
    wstrb[lane] = strobe;
  endfunction

  // cycles counted as the interface does: accepted in cycle 0, a load
  // hit answers in cycle 4
  function int latency();
    return int'(done_at - accepted_at) + 1;
  endfunction

  function string image();
    string text = $sformatf("id %0d op %0d seq %0d", id, op, seq);
    if (op == SPW_OP_FENCE || op == SPW_OP_ATOMIC)
      text = {text, $sformatf(" kind %0d scope %0d amo %0d", kind, scope, amo_op)};
    for (int lane = 0; lane < SPW_LANES; lane++)
      if (mask[lane])
        text = {text, $sformatf(" [%0d] %h", lane, addr[lane]), op == SPW_OP_STORE ?
                $sformatf("=%h/%b", wdata[lane], wstrb[lane]) : op == SPW_OP_ATOMIC ?
                $sformatf("=%h/%h", wdata[lane], cmp[lane]) : ""};
    return text;
  endfunction
endclass
