interface spw_axi_if (
    input logic clk,
    input logic l2_rst_n
);
  logic [  3:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awvalid;
  logic         awready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  // accepted AWs still owed a W beat, and reads still owed their last beat
  int w_owed;
  int reads_open;

  always @(posedge clk or negedge l2_rst_n)
    if (!l2_rst_n) begin
      w_owed <= 0;
      reads_open <= 0;
    end else begin
      w_owed <= w_owed + int'(awvalid && awready) - int'(wvalid && wready);
      reads_open <= reads_open + int'(arvalid && arready) - int'(rvalid && rready && rlast);
    end

  default clocking cb @(posedge clk);
  endclocking

  // valid held and payload stable until ready, on every channel
  a_aw_hold :
  assert property (disable iff (!l2_rst_n)
    awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst}))
  else $fatal(1, "axi: AW dropped or changed before AWREADY");
  a_w_hold :
  assert property (disable iff (!l2_rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else $fatal(1, "axi: W dropped or changed before WREADY");
  a_ar_hold :
  assert property (disable iff (!l2_rst_n)
    arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen, arsize, arburst}))
  else $fatal(1, "axi: AR dropped or changed before ARREADY");
  a_b_hold :
  assert property (disable iff (!l2_rst_n)
    bvalid && !bready |=> bvalid && $stable({bid, bresp}))
  else $fatal(1, "axi: B dropped or changed before BREADY");
  a_r_hold :
  assert property (disable iff (!l2_rst_n)
    rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}))
  else $fatal(1, "axi: R dropped or changed before RREADY");

  // fixed burst shapes on one id
  a_aw_fields :
  assert property (disable iff (!l2_rst_n)
    awvalid |-> awid == 4'd0 && awlen == 8'd0 && awsize == 3'd6 && awburst == 2'b01 &&
        awaddr[5:0] == 6'd0)
  else $fatal(1, "axi: AW id %0d len %0d size %0d burst %0d addr %h", awid, awlen, awsize,
              awburst, awaddr);
  a_ar_fields :
  assert property (disable iff (!l2_rst_n)
    arvalid |-> arid == 4'd0 && arlen == 8'd1 && arsize == 3'd6 && arburst == 2'b01 &&
        araddr[6:0] == 7'd0)
  else $fatal(1, "axi: AR id %0d len %0d size %0d burst %0d addr %h", arid, arlen, arsize,
              arburst, araddr);
  a_wlast :
  assert property (disable iff (!l2_rst_n) wvalid |-> wlast)
  else $fatal(1, "axi: W beat without WLAST");

  // write data never leads its address
  a_w_after_aw :
  assert property (disable iff (!l2_rst_n) wvalid |-> w_owed > 0)
  else $fatal(1, "axi: W presented with no accepted AW waiting for it");
  a_w_owed :
  assert property (disable iff (!l2_rst_n) w_owed <= 4)
  else $fatal(1, "axi: %0d accepted AWs wait for their W", w_owed);
  a_reads_open :
  assert property (disable iff (!l2_rst_n) reads_open <= 32)
  else $fatal(1, "axi: %0d reads outstanding", reads_open);

  a_quiet_in_reset :
  assert property (!l2_rst_n |-> !awvalid && !wvalid && !arvalid && !bready && !rready)
  else $fatal(1, "axi: a valid or ready output is high while l2_rst_n is low");
endinterface

package spw_axi_pkg;
  import spw_tb_pkg::*;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  class spw_axi_read;
    bit [3:0] id;
    bit [SPW_ADDR_W-1:0] addr;
    longint accepted_at;
    longint due;
    bit performed;
    bit old;
    int beat;
    bit [1:0] resp[2];
    bit [SPW_L2_DATA_W-1:0] data[2];

    function longint block(int half);
      return longint'(addr >> 6) + half;
    endfunction
  endclass

  class spw_axi_write;
    bit [3:0] id;
    bit [SPW_ADDR_W-1:0] addr;
    bit [SPW_L2_MASK_W-1:0] strb;
    bit [SPW_L2_DATA_W-1:0] data;
    bit has_data;
    longint handle;
    longint aw_at;
    longint w_at;
    longint due;
    bit performed;
    bit old;
    bit [1:0] resp;

    function longint block();
      return longint'(addr >> 6);
    endfunction
  endclass

  class spw_axi_model;
    virtual spw_l1d_if vif;
    virtual spw_axi_if axi;
    spw_scoreboard sb;
    longint cycle;

    // timing and fault knobs
    int read_lat_min = 20;
    int read_lat_max = 40;
    int write_lat_min = 30;
    int write_lat_max = 60;
    int aw_ready_pct = 100;
    int w_ready_pct = 100;
    int ar_ready_pct = 100;
    int b_gap_pct;
    int r_gap_pct;
    int read_err_pct;
    int write_err_pct;
    bit hold_aw;
    bit hold_w;
    bit hold_ar;
    bit hold_b;
    bit hold_r;
    int line_read_lat[longint];
    int block_write_lat[longint];
    bit fail_line[longint];
    bit fail_block[longint];
    bit hold_line[longint];
    int fail_write_at = -1;

    // transactions in AR and AW order
    spw_axi_read reads[$];
    spw_axi_write writes[$];
    spw_axi_write w_waiting[$];
    bit in_reset;
    bit started;

    // response channels
    spw_axi_read r_current;
    bit r_valid;
    spw_axi_write b_current;
    bit b_valid;

    // manager channels as offered
    bit aw_offered;
    bit ar_offered;
    bit aw_offered_old;
    bit ar_offered_old;

    // after a tile reset nothing new may be offered while an old request is open
    longint quiet_from = -1;
    bit quiet_marked;

    // statistics
    int ar_count;
    int aw_count;
    int read_errors;
    int write_errors;
    int max_reads_open;
    int max_writes_open;
    int read_count[longint];
    int write_count[longint];
    longint handle_next = 1;
    bit count_beats;
    longint beat_at[$];
    longint last_b_at;
    longint last_ar_at;
    longint line_ar_at[longint];
    longint line_r_done_at[longint];
    longint block_b_at[longint];
    spw_axi_write log[$];

    function new(virtual spw_l1d_if vif, virtual spw_axi_if axi, spw_scoreboard sb);
      this.vif = vif;
      this.axi = axi;
      this.sb = sb;
    endfunction

    function void set_latency(int read_min, int read_max, int write_min, int write_max);
      read_lat_min = read_min;
      read_lat_max = read_max;
      write_lat_min = write_min;
      write_lat_max = write_max;
    endfunction

    function void backpressure(int ready_pct, int gap_pct);
      aw_ready_pct = ready_pct;
      w_ready_pct = ready_pct;
      ar_ready_pct = ready_pct;
      b_gap_pct = gap_pct;
      r_gap_pct = gap_pct;
    endfunction

    function bit idle();
      return reads.size() == 0 && writes.size() == 0;
    endfunction

    function int outstanding();
      return reads.size() + writes.size();
    endfunction

    function int writes_open();
      return writes.size();
    endfunction

    function int reads_of_line(longint line);
      return read_count.exists(line) ? read_count[line] : 0;
    endfunction

    function int writes_of_block(longint block);
      return write_count.exists(block) ? write_count[block] : 0;
    endfunction

    function int old_open();
      int count = 0;
      foreach (reads[i]) if (reads[i].old) count++;
      foreach (writes[i]) if (writes[i].old) count++;
      return count;
    endfunction

    function bit [1:0] error_resp();
      return $urandom_range(1) ? RESP_SLVERR : RESP_DECERR;
    endfunction

    // l2_rst_n resets the subordinate with the port: whatever is open is lost
    function void reset();
      foreach (writes[i])
        if (writes[i].has_data && !writes[i].performed) spw_model_write_drop(writes[i].handle);
      if (started) sb.l2_failure();
      reads.delete();
      writes.delete();
      w_waiting.delete();
      r_current = null;
      r_valid = 1'b0;
      b_current = null;
      b_valid = 1'b0;
      aw_offered = 1'b0;
      ar_offered = 1'b0;
    endfunction

    // performing

    function void perform_read(spw_axi_read rd);
      bit failed = 1'b0;
      rd.performed = 1'b1;
      spw_model_l2_block(longint'(rd.addr), rd.data[0]);
      spw_model_l2_block(longint'(rd.addr) + 64, rd.data[1]);
      for (int beat = 0; beat < 2; beat++) begin
        if (rd.resp[beat] == RESP_OKAY) continue;
        failed = 1'b1;
        for (int word = 0; word < SPW_L2_DATA_W / 32; word++) rd.data[beat][32*word+:32] = $urandom;
      end
      if (failed) begin
        read_errors++;
        sb.l2_failure();
      end
    endfunction

    function void perform_write(spw_axi_write wr);
      wr.performed = 1'b1;
      if (wr.resp != RESP_OKAY) begin
        write_errors++;
        spw_model_write_drop(wr.handle);
        sb.l2_failure();
      end else begin
        spw_model_write_perform(wr.handle);
      end
    endfunction

    // Writes to one block are performed in AW order. Reads and writes are
    // performed whenever they fall due, so either may pass the other.
    function void perform_due();
      longint blocked[$];
      foreach (reads[i])
        if (!reads[i].performed && cycle >= reads[i].due && !hold_line.exists(longint'(reads[i].addr >> 7)))
          perform_read(reads[i]);
      foreach (writes[i]) begin
        spw_axi_write wr = writes[i];
        bit stuck = 1'b0;
        if (wr.performed) continue;
        foreach (blocked[k]) if (blocked[k] == wr.block()) stuck = 1'b1;
        if (!stuck && wr.has_data && cycle >= wr.due) perform_write(wr);
        else blocked.push_back(wr.block());
      end
    endfunction

    // Per id, only the oldest open burst may send and bursts of one id never
    // interleave. Across ids the beats of different bursts may interleave.
    function void choose_r();
      spw_axi_read heads[$];
      bit [15:0] seen = '0;
      foreach (reads[i]) begin
        if (seen[reads[i].id]) continue;
        seen[reads[i].id] = 1'b1;
        if (reads[i].performed) heads.push_back(reads[i]);
      end
      if (heads.size() == 0) return;
      r_current = heads[$urandom_range(heads.size() - 1)];
    endfunction

    function void choose_b();
      spw_axi_write heads[$];
      bit [15:0] seen = '0;
      foreach (writes[i]) begin
        if (seen[writes[i].id]) continue;
        seen[writes[i].id] = 1'b1;
        if (writes[i].performed) heads.push_back(writes[i]);
      end
      if (heads.size() == 0) return;
      b_current = heads[$urandom_range(heads.size() - 1)];
    endfunction

    function void drive();
      if (!vif.l2_rst_n) begin
        if (!in_reset) reset();
        in_reset = 1'b1;
        axi.awready = 1'b0;
        axi.wready = 1'b0;
        axi.arready = 1'b0;
        axi.bvalid = 1'b0;
        axi.rvalid = 1'b0;
        return;
      end
      in_reset = 1'b0;
      started = 1'b1;
      perform_due();

      // read data
      if (!r_valid) begin
        r_current = null;
        if (!hold_r && $urandom_range(99) >= r_gap_pct) choose_r();
        r_valid = r_current != null;
      end
      axi.rvalid = r_valid;
      if (r_valid) begin
        axi.rid = r_current.id;
        axi.rdata = r_current.data[r_current.beat];
        axi.rresp = r_current.resp[r_current.beat];
        axi.rlast = r_current.beat == 1;
      end else begin
        axi.rid = 4'($urandom);
        axi.rdata = {16{$urandom}};
        axi.rresp = 2'($urandom);
        axi.rlast = 1'($urandom);
      end

      // write responses
      if (!b_valid) begin
        b_current = null;
        if (!hold_b && $urandom_range(99) >= b_gap_pct) choose_b();
        b_valid = b_current != null;
      end
      axi.bvalid = b_valid;
      axi.bid = b_valid ? b_current.id : 4'($urandom);
      axi.bresp = b_valid ? b_current.resp : 2'($urandom);

      axi.awready = !hold_aw && $urandom_range(99) < aw_ready_pct;
      axi.wready = !hold_w && $urandom_range(99) < w_ready_pct;
      axi.arready = !hold_ar && $urandom_range(99) < ar_ready_pct;
    endfunction

    // accepting

    // A read of a block must not be issued while a write to it is offered
    // or waits for its response, because AXI does not order the two.
    function void check_read_after_write(spw_axi_read rd);
      for (int half = 0; half < 2; half++) begin
        foreach (writes[i])
          if (writes[i].block() == rd.block(half))
            fail($sformatf("AR of line %h while the write to block %h accepted at %0d awaits its response",
                           rd.addr, writes[i].addr, writes[i].aw_at));
        if (axi.awvalid && longint'(axi.awaddr >> 6) == rd.block(half))
          fail($sformatf("AR of line %h while AW to block %h is offered", rd.addr, axi.awaddr));
      end
    endfunction

    function void accept_ar();
      spw_axi_read rd = new;
      longint line;
      int lat;
      rd.id = axi.arid;
      rd.addr = axi.araddr;
      rd.accepted_at = cycle + 1;
      rd.old = ar_offered_old;
      line = longint'(rd.addr >> 7);
      check_read_after_write(rd);
      lat = $urandom_range(read_lat_max, read_lat_min);
      if (line_read_lat.exists(line)) lat = line_read_lat[line];
      rd.due = rd.accepted_at + lat - 1;
      rd.resp[0] = RESP_OKAY;
      rd.resp[1] = RESP_OKAY;
      if (fail_line.exists(line) || $urandom_range(99) < read_err_pct) begin
        case ($urandom_range(2))
          0: rd.resp[0] = error_resp();
          1: rd.resp[1] = error_resp();
          default: begin
            rd.resp[0] = error_resp();
            rd.resp[1] = error_resp();
          end
        endcase
      end
      if (sb.trace) $display("%0d AR %h", cycle + 1, rd.addr);
      reads.push_back(rd);
      ar_count++;
      last_ar_at = rd.accepted_at;
      line_ar_at[line] = rd.accepted_at;
      if (read_count.exists(line)) read_count[line]++;
      else read_count[line] = 1;
      if (reads.size() > max_reads_open) max_reads_open = reads.size();
    endfunction

    function void accept_aw();
      spw_axi_write wr = new;
      wr.id = axi.awid;
      wr.addr = axi.awaddr;
      wr.aw_at = cycle + 1;
      wr.old = aw_offered_old;
      wr.handle = handle_next++;
      wr.resp = RESP_OKAY;
      if (fail_block.exists(wr.block()) || $urandom_range(99) < write_err_pct ||
          aw_count == fail_write_at)
        wr.resp = error_resp();
      if (sb.trace) $display("%0d AW %h", cycle + 1, wr.addr);
      writes.push_back(wr);
      w_waiting.push_back(wr);
      aw_count++;
      if (writes.size() > max_writes_open) max_writes_open = writes.size();
    endfunction

    function void accept_w();
      spw_axi_write wr;
      int lat;
      if (w_waiting.size() == 0) fail("W beat accepted with no AW waiting for it");
      wr = w_waiting.pop_front();
      wr.strb = axi.wstrb;
      wr.data = axi.wdata;
      wr.has_data = 1'b1;
      wr.w_at = cycle + 1;
      if (sb.trace) $display("%0d W %h strobe %h", cycle + 1, wr.addr, wr.strb);
      if (spw_model_write_check(wr.handle, longint'(wr.addr), wr.strb, wr.data) != 0)
        fail($sformatf("W to %h strobe %h: %s", wr.addr, wr.strb, spw_model_message()));
      lat = $urandom_range(write_lat_max, write_lat_min);
      if (block_write_lat.exists(wr.block())) lat = block_write_lat[wr.block()];
      wr.due = wr.w_at + lat - 1;
      if (write_count.exists(wr.block())) write_count[wr.block()]++;
      else write_count[wr.block()] = 1;
      log.push_back(wr);
    endfunction

    function void mark_old();
      foreach (reads[i]) reads[i].old = 1'b1;
      foreach (writes[i]) writes[i].old = 1'b1;
      aw_offered_old = aw_offered;
      ar_offered_old = ar_offered;
      quiet_marked = 1'b1;
    endfunction

    function void sample();
      bit quiet;
      if (!vif.l2_rst_n) return;

      // the core channels close a few edges after rst_n falls
      if (quiet_from < 0) quiet_marked = 1'b0;
      else if (!quiet_marked && cycle >= quiet_from + 4) mark_old();
      quiet = quiet_marked && old_open() != 0;
      if (quiet && axi.arvalid && !ar_offered)
        fail($sformatf("new AR of %h while requests from before the tile reset are open",
                       axi.araddr));
      if (quiet && axi.awvalid && !aw_offered)
        fail($sformatf("new AW of %h while requests from before the tile reset are open",
                       axi.awaddr));

      // the W of an AW accepted in this cycle is taken in a later one
      if (axi.wvalid && axi.wready) accept_w();
      if (axi.awvalid && axi.awready) begin
        accept_aw();
        aw_offered = 1'b0;
        aw_offered_old = 1'b0;
      end else begin
        aw_offered = axi.awvalid;
      end
      if (axi.arvalid && axi.arready) begin
        accept_ar();
        ar_offered = 1'b0;
        ar_offered_old = 1'b0;
      end else begin
        ar_offered = axi.arvalid;
      end

      if (r_valid && axi.rready) begin
        if (sb.trace)
          $display("%0d R %h beat %0d resp %0d", cycle + 1, r_current.addr, r_current.beat,
                   r_current.resp[r_current.beat]);
        if (count_beats) beat_at.push_back(cycle + 1);
        if (r_current.beat == 0) begin
          r_current.beat = 1;
        end else begin
          line_r_done_at[longint'(r_current.addr >> 7)] = cycle + 1;
          if (r_current.resp[0] != RESP_OKAY || r_current.resp[1] != RESP_OKAY)
            sb.failed_read_answered(cycle + 1);
          reads.delete(find_read(r_current));
          r_current = null;
        end
        r_valid = 1'b0;
      end
      if (b_valid && axi.bready) begin
        if (sb.trace) $display("%0d B %h resp %0d", cycle + 1, b_current.addr, b_current.resp);
        writes.delete(find_write(b_current));
        spw_model_ack();
        last_b_at = cycle + 1;
        block_b_at[b_current.block()] = cycle + 1;
        b_current = null;
        b_valid = 1'b0;
      end
    endfunction

    function int find_read(spw_axi_read rd);
      foreach (reads[i]) if (reads[i] == rd) return i;
      fail("read burst lost from the model");
      return 0;
    endfunction

    function int find_write(spw_axi_write wr);
      foreach (writes[i]) if (writes[i] == wr) return i;
      fail("write lost from the model");
      return 0;
    endfunction

    // another tile's store, performed at once
    function void tile_write(int tile, bit [SPW_ADDR_W-1:0] address, bit [31:0] value,
                             bit [3:0] strobe = 4'hf);
      spw_model_vt_write(tile, longint'(address), int'(value), int'(strobe));
    endfunction

    function bit [31:0] tile_read(bit [SPW_ADDR_W-1:0] address);
      bit [31:0] word;
      for (int i = 0; i < 4; i++) word[8*i+:8] = 8'(spw_model_l2_byte(longint'(address) + i));
      return word;
    endfunction
  endclass
endpackage
