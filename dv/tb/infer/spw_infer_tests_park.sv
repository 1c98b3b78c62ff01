// the parked-store rounds of the training top, with AR held and the flag
// written through

virtual function void hold_reads(bit on);
  axi.hold_ar = on;
endfunction

virtual function void peer_write(bit [SPW_ADDR_W-1:0] address, bit [31:0] value);
  axi.tile_write(1, address, value);
endfunction

virtual function bit [31:0] peer_read(bit [SPW_ADDR_W-1:0] address);
  return axi.tile_read(address);
endfunction

// a store in this build parks on a set only behind a parked load, so only
// the line case runs
task axi_parked_store_wrap();
  carve(1);
  axi.set_latency(20, 20, 30, 30);
  for (int round = 0; round < 2; round++) parked_store_round(1'b0, round);
  axi_settle();
endtask
