    // hooks of the try and acquire tests

    virtual function bit has_dirty_bytes();
      return 1'b0;
    endfunction

    // no byte stays valid across an acquire in this build but a scratchpad byte
    virtual function bit [SPW_ADDR_W-1:0] dirty_probe();
      return spad_addr(32'h1_0000 + 12);
    endfunction

    virtual function void set_fill_latency(int cycles);
      axi.set_latency(cycles, cycles, 60, 60);
    endfunction

    virtual function void hold_line_fill(bit [SPW_ADDR_W-1:0] address);
      axi.line_read_lat[line_of(address)] = 1000000;
    endfunction

    virtual function void release_line_fill(bit [SPW_ADDR_W-1:0] address);
      axi.line_read_lat.delete(line_of(address));
      foreach (axi.reads[i])
        if (line_of(axi.reads[i].addr) == line_of(address) && !axi.reads[i].performed)
          axi.reads[i].due = env.cycle;
    endfunction

    virtual function longint line_read_at(bit [SPW_ADDR_W-1:0] address);
      return axi.line_ar_at.exists(line_of(address)) ? axi.line_ar_at[line_of(address)] : 0;
    endfunction

    virtual function longint line_fill_at(bit [SPW_ADDR_W-1:0] address);
      longint at = axi.line_r_done_at.exists(line_of(address)) ? axi.line_r_done_at[line_of(address)] : 0;
      return at >= line_read_at(address) ? at : 0;
    endfunction

    // every AR uses one id
    virtual function int line_read_slot(bit [SPW_ADDR_W-1:0] address);
      return -1;
    endfunction

    // bursts return in AR order, so only the oldest held read can come back
    virtual function bit [SPW_ADDR_W-1:0] first_held();
      foreach (axi.reads[i])
        foreach (held_lines[k])
          if (line_of(axi.reads[i].addr) == line_of(held_lines[k])) return held_lines[k];
      return held_lines[0];
    endfunction
