// first L2 request for the message word since log index `from`
function int message_request(bit [SPW_ADDR_W-1:0] address, bit load, int from);
  if (load) return log_first(SPW_L2_READ, address, from);
  return log_first_atomic(address, from);
endfunction

// Message passing with far atomics across an acquire. L2 performs the
// ATOMIC on X 300 cycles after accepting it and another tile writes Y and
// then X while it waits. A request for Y sent ahead of the answer to X would
// be performed first and read the old Y after X had returned the new X.
task far_atomic_acquire_case(bit [SPW_SCOPE_W-1:0] scope, bit load, int placement, int gap,
                             int round);
  int set = 60 + round;
  bit [SPW_ADDR_W-1:0] x = cache_addr(32'h7100 + round, set, 3 + round % 4);
  bit [SPW_ADDR_W-1:0] y;
  bit [31:0] x_new = 32'h0a70_0000 + 32'(round);
  bit [31:0] y_new = 32'h0b70_0000 + 32'(round);
  string where;
  string what;
  spw_req first;
  spw_req later;
  int start = l2.log.size();
  int x_index;
  int y_index;
  longint sent_at;
  bit wrote = 1'b0;
  bit reported = 1'b0;

  // placement of Y
  case (placement)
    0: begin
      y = cache_addr(32'h7180 + round, set + 100, 9);
      where = "another set";
    end
    1: begin
      y = cache_addr(32'h7140 + round, set, 5);
      where = "the same set";
    end
    default: begin
      y = cache_addr(32'h7100 + round, set, 16 + 7);
      where = "the other block of the line";
    end
  endcase
  what = $sformatf("round %0d (%s acquire, %s of Y in %s, writes after %0d cycles)", round,
                   scope == SPW_SCOPE_CLUSTER ? string'("cluster") : string'("device"),
                   load ? string'("load") : string'("atomic"), where, gap);

  // ATOMIC X at L2, then the acquire and the request for Y
  l2.block_atomic_lat[longint'(x >> 6)] = 300;
  first = amo_new(SPW_AMO_ADD, SPW_SCOPE_DEVICE);
  amo_lane(first, 0, x, 32'h0);
  send(first);
  sent_at = env.cycle;
  while (log_first_atomic(x, start) < 0) begin
    if (env.cycle > sent_at + 500) fail({what, ": no ATOMIC of X reached L2"});
    @(negedge vif.clk);
  end
  x_index = log_first_atomic(x, start);
  send(fence(SPW_FENCE_ACQUIRE, scope));
  if (load) begin
    later = load_words(y, 1);
  end else begin
    later = amo_new(SPW_AMO_OR, SPW_SCOPE_DEVICE);
    amo_lane(later, 0, y, 32'h0);
  end
  send(later);
  sent_at = env.cycle;

  // other tile writes while X is unanswered
  while (l2.log[x_index].answered_at == 0) begin
    if (env.cycle == sent_at + gap) begin
      l2.tile_write(1, y, y_new);
      l2.tile_write(1, x, x_new);
      wrote = 1'b1;
    end
    y_index = message_request(y, load, start);
    if (y_index >= 0 && !reported) begin
      $display("%0d %s: request for Y accepted at %0d, ATOMIC of X accepted at %0d unanswered",
               env.cycle, what, l2.log[y_index].accepted_at, l2.log[x_index].accepted_at);
      reported = 1'b1;
    end
    if (env.cycle > sent_at + 2000) fail({what, ": ATOMIC of X never answered"});
    @(negedge vif.clk);
  end
  if (!wrote) fail({what, ": ATOMIC of X answered before the other tile wrote"});
  wait_answer(first, 2000, {what, ", atomic on X"});
  wait_answer(later, 2000, {what, ", request for Y"});
  drain();
  l2.block_atomic_lat.delete(longint'(x >> 6));

  // order at the L2 port, then the values
  y_index = message_request(y, load, start);
  if (y_index < 0) fail({what, ": no request for Y reached L2"});
  if (l2.log[y_index].accepted_at < l2.log[x_index].answered_at)
    fail($sformatf("%s: request for Y accepted at %0d, before the ATOMIC of X (accepted at %0d) was answered at %0d",
                   what, l2.log[y_index].accepted_at, l2.log[x_index].accepted_at,
                   l2.log[x_index].answered_at));
  if (first.data[0] != x_new)
    fail($sformatf("%s: atomic on X returned %h, expected the new %h", what, first.data[0], x_new));
  if (later.data[0] != y_new)
    fail($sformatf("%s: X returned the new value, Y returned the old %h", what, later.data[0]));
  $display("%s: ATOMIC X answered %0d, request for Y accepted %0d", what,
           l2.log[x_index].answered_at, l2.log[y_index].accepted_at);
endtask

// +round=N runs round N alone
task far_atomic_acquire_order();
  int round = 0;
  int only = -1;
  void'($value$plusargs("round=%d", only));
  carve(2);
  l2.set_latency(10, 10, 60, 60);
  for (int load = 0; load < 2; load++)
    for (int placement = 0; placement < 3; placement++)
      for (int wide = 0; wide < 2; wide++) begin

        // a READ covers the whole line and L2 would order it behind X itself
        if (load == 1 && placement == 2) continue;
        if (only >= 0 && round != only) begin
          round++;
          continue;
        end
        far_atomic_acquire_case(wide ? SPW_SCOPE_DEVICE : SPW_SCOPE_CLUSTER, 1'(load), placement,
                                40 + 30 * (round % 3), round);
        round++;
      end
endtask
