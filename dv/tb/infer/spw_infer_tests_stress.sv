// the AXI subordinate stalls one channel, or both responses, for a stretch
virtual function void stress_stall(int kind, bit on);
  case (kind)
    0: axi.hold_aw = on;
    1: axi.hold_w = on;
    2: axi.hold_ar = on;
    3: axi.hold_b = on;
    4: axi.hold_r = on;
    default: begin
      axi.hold_b = on;
      axi.hold_r = on;
    end
  endcase
endfunction

virtual function int stress_stall_kinds();
  return 6;
endfunction

// no release bound is specified for this build
virtual function int stress_release_limit();
  return 0;
endfunction

virtual function void stress_setup();
  axi.set_latency(stress_rd_min, stress_rd_max, stress_wr_min, stress_wr_max);
  axi.backpressure(stress_ready_pct, stress_gap_pct);
  axi.read_err_pct = stress_rd_err_pct;
  axi.write_err_pct = stress_wr_err_pct;
endfunction

virtual function void stress_faults_off();
  axi.read_err_pct = 0;
  axi.write_err_pct = 0;
endfunction

virtual task stress_first_carve(int ways);
  carve(ways);
endtask

virtual function void carve_release_check(longint stored_before, int ways);
endfunction

virtual function void stress_quiet(bit on);
  axi.quiet_from = on ? env.cycle : -1;
endfunction

// an AW or AR offered before the reset stays offered until it is taken
virtual task stress_l2_settle();
  axi_settle();
endtask
