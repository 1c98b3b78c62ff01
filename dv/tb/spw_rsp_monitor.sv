class spw_rsp_monitor;
  virtual spw_l1d_if vif;
  spw_scoreboard sb;
  longint cycle;
  bit rst_seen;
  longint rst_fell_at;

  function new(virtual spw_l1d_if vif, spw_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
  endfunction

  // A beat registered before the reset reached the core may still leave
  // within the synchronizer delay, so beats are checked for 3 cycles after
  // rst_n falls and refused after that.
  function void sample();
    sb.cycle = cycle;
    if (!vif.rst_n && !rst_seen) begin
      rst_seen = 1'b1;
      rst_fell_at = cycle;
    end
    if (vif.rst_n && rst_seen) begin
      rst_seen = 1'b0;
      sb.tile_reset();
    end
    if (!vif.rsp_valid) return;
    if (rst_seen && cycle > rst_fell_at + 3) fail("rsp_valid high while rst_n is low");
    sb.beat(vif.rsp_id, vif.rsp_lane_mask, vif.rsp_lane_err, vif.rsp_data, vif.rsp_fence,
            vif.rsp_fence_err);
  endfunction
endclass
