class spw_access_driver;
  virtual spw_l1d_if vif;
  spw_scoreboard sb;
  spw_req queue[$];
  spw_req current;
  int gap_pct;
  bit pause;
  longint cycle;

  function new(virtual spw_l1d_if vif, spw_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
  endfunction

  function void flush();
    queue.delete();
    current = null;
  endfunction

  function bit busy();
    return current != null || queue.size() != 0;
  endfunction

  function void drive();
    if (current == null && !pause && queue.size() != 0 && $urandom_range(99) >= gap_pct) begin
      current = queue.pop_front();
      current.offered_at = cycle + 1;
    end
    if (current == null) begin
      vif.req_valid = 1'b0;
      vif.req_id = SPW_ID_W'($urandom);
      vif.req_op = SPW_OP_W'($urandom);
      vif.req_lane_mask = $urandom;
      return;
    end
    vif.req_valid = 1'b1;
    vif.req_id = current.id;
    vif.req_op = current.op;
    vif.req_amo_op = current.amo_op;
    vif.req_scope = current.scope;
    vif.req_fence_kind = current.kind;
    vif.req_lane_mask = current.mask;
    for (int lane = 0; lane < SPW_LANES; lane++) begin
      vif.req_addr[lane*SPW_ADDR_W+:SPW_ADDR_W] = current.addr[lane];
      vif.req_wdata[lane*SPW_WORD_W+:SPW_WORD_W] = current.wdata[lane];
      vif.req_wstrb[lane*SPW_STRB_W+:SPW_STRB_W] = current.wstrb[lane];
      vif.req_cmp[lane*SPW_WORD_W+:SPW_WORD_W] = current.cmp[lane];
    end
  endfunction

  function void sample();
    if (!vif.rst_n && vif.req_ready) fail("req_ready high while rst_n is low");
    if (current != null && vif.req_valid && vif.req_ready) begin
      sb.accept(current, cycle + 1);
      current = null;
    end
  endfunction
endclass
