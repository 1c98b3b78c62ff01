class spw_l2_op;
  bit [SPW_L2_TYPE_W-1:0] kind;
  bit [SPW_L2_ID_W-1:0] id;
  bit [SPW_ADDR_W-1:0] addr;
  bit [SPW_L2_MASK_W-1:0] mask;
  bit [SPW_L2_DATA_W-1:0] data;
  bit [SPW_SCOPE_W-1:0] scope;
  bit [SPW_FENCE_W-1:0] fence_kind;
  bit [SPW_AMO_W-1:0] amo_op;
  longint accepted_at;
  longint answered_at;
  longint due;
  longint ack_at;
  longint handle;
  bit err;
  bit [SPW_L2_DATA_W-1:0] beat_data[2];

  function longint block(int half);
    return longint'(addr >> 6) + half;
  endfunction

  function bit shares_block(spw_l2_op other);
    int mine = kind == SPW_L2_READ ? 2 : 1;
    int theirs = other.kind == SPW_L2_READ ? 2 : 1;
    if (kind == SPW_L2_FENCE || other.kind == SPW_L2_FENCE) return 1'b0;
    for (int i = 0; i < mine; i++)
      for (int k = 0; k < theirs; k++) if (block(i) == other.block(k)) return 1'b1;
    return 1'b0;
  endfunction
endclass

class spw_l2_model;
  virtual spw_l1d_if vif;
  spw_scoreboard sb;
  longint cycle;

  // timing and fault knobs
  int read_lat_min = 20;
  int read_lat_max = 40;
  int write_lat_min = 60;
  int write_lat_max = 60;
  int fence_lat = 10;
  int ready_pct = 100;
  int rsp_gap_pct;
  int read_err_pct;
  int write_err_pct;
  bit hold_requests;
  bit hold_writes;
  bit hold_reads;
  bit hold_acks;
  bit hold_answers;
  int atomic_err_pct;
  int fence_err_pct;
  bit hold_line[longint];
  int line_read_lat[longint];
  int line_atomic_lat[longint];
  int block_atomic_lat[longint];
  bit fail_line[longint];
  int fail_write_at = -1;
  bit write_acks_in_order = 1'b1;
  int write_ack_delay;
  bit acks_first;
  bit acks_on_time;

  // queues
  spw_l2_op order[$];
  spw_l2_op answers[$];
  spw_l2_op sending;
  int sending_beat;
  bit sending_valid;
  bit read_open[128];
  bit in_reset;

  // request channel protocol state
  bit waiting;
  spw_l2_op offered;

  // no new request may appear between these cycles
  longint quiet_from = -1;

  // statistics
  int reads;
  int writes;
  int fences;
  int atomics;
  int max_atomics;
  bit atomic_open[16];
  int read_count[longint];
  int write_count[longint];
  longint newest_read_at[longint];
  int max_outstanding;
  longint handle_next = 1;
  longint last_ack_at;
  longint last_read_at;
  spw_l2_op recent[$];
  spw_l2_op log[$];
  bit keep_log = 1'b1;
  bit count_beats;
  longint beat_at[$];

  function new(virtual spw_l1d_if vif, spw_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
  endfunction

  function bit idle();
    return order.size() == 0 && answers.size() == 0 && sending == null;
  endfunction

  function int outstanding();
    return order.size() + answers.size() + (sending != null ? 1 : 0);
  endfunction

  function void set_latency(int read_min, int read_max, int write_min, int write_max);
    read_lat_min = read_min;
    read_lat_max = read_max;
    write_lat_min = write_min;
    write_lat_max = write_max;
  endfunction

  // the L2 side went through l2_rst_n: everything not yet answered is gone
  function void reset();
    foreach (order[i]) if (order[i].kind == SPW_L2_WRITE) spw_model_write_drop(order[i].handle);
    sb.l2_failure();

    // the adapter fails a FENCE still open, or still held inside it, which
    // the next system release then reports
    if (cycle != 0) sb.fence_maybe_failed = 1'b1;
    order.delete();
    answers.delete();
    sending = null;
    sending_valid = 1'b0;
    waiting = 1'b0;
    foreach (read_open[i]) read_open[i] = 1'b0;
    foreach (atomic_open[i]) atomic_open[i] = 1'b0;
  endfunction

  function void perform(spw_l2_op op);
    case (op.kind)
      SPW_L2_READ: begin
        spw_model_l2_block(longint'(op.addr), op.beat_data[0]);
        spw_model_l2_block(longint'(op.addr) + 64, op.beat_data[1]);
        if (op.err) sb.l2_failure();
      end
      SPW_L2_ATOMIC: begin
        op.beat_data[0] = '0;
        if (op.err) sb.l2_failure();
        else
          op.beat_data[0][31:0] = 32'(spw_model_l2_atomic(longint'(op.addr), int'(op.amo_op),
                                                         int'(op.data[31:0]), int'(op.data[63:32])));
      end
      SPW_L2_WRITE: begin
        if (op.err) begin
          spw_model_write_drop(op.handle);
          sb.l2_failure();
        end else begin
          spw_model_write_perform(op.handle);
        end
      end
      SPW_L2_FENCE: if (op.err) sb.fence_failure();
      default: ;
    endcase
    op.ack_at = op.kind == SPW_L2_WRITE ? cycle + write_ack_delay : cycle;
    answers.push_back(op);
  endfunction

  // Requests to one 64-byte block are performed in acceptance order, and
  // nothing passes an unperformed FENCE.
  function void perform_due();
    spw_l2_op keep[$];
    spw_l2_op blocked[$];
    bit fence_ahead = 1'b0;
    foreach (order[i]) begin
      spw_l2_op op = order[i];
      bit stuck = fence_ahead;
      if (op.kind == SPW_L2_READ && (hold_reads || hold_line.exists(longint'(op.addr >> 7))))
        stuck = 1'b1;
      if (op.kind == SPW_L2_FENCE) stuck = stuck || keep.size() != 0;
      foreach (blocked[k]) if (op.shares_block(blocked[k])) stuck = 1'b1;
      if (!stuck && cycle >= op.due) begin
        perform(op);
      end else begin
        keep.push_back(op);
        blocked.push_back(op);
        if (op.kind == SPW_L2_FENCE) fence_ahead = 1'b1;
      end
    end
    order = keep;
  endfunction

  // an older WRITE still unanswered, anywhere in the model
  function bit write_ahead(spw_l2_op op);
    foreach (order[i]) if (order[i].kind == SPW_L2_WRITE && order[i].handle < op.handle) return 1'b1;
    foreach (answers[i])
      if (answers[i].kind == SPW_L2_WRITE && answers[i].handle < op.handle) return 1'b1;
    return 1'b0;
  endfunction

  // The second beat of a READ_DATA started now would push back a WRITE_ACK
  // that falls due next cycle, so `acks_on_time` starts no READ_DATA then.
  function bit write_due_next();
    foreach (order[i]) if (order[i].kind == SPW_L2_WRITE && order[i].due == cycle + 1) return 1'b1;
    return 1'b0;
  endfunction

  function void choose_answer();
    int pick[$];
    if (hold_answers) return;
    foreach (answers[i]) begin
      bit clear = 1'b1;
      // a performed WRITE whose ack is still delayed does not hold back
      // later answers to its block
      for (int k = 0; k < i; k++)
        if (answers[i].shares_block(answers[k]) && answers[k].ack_at <= cycle) clear = 1'b0;
      if (answers[i].ack_at > cycle) clear = 1'b0;
      if (hold_acks && answers[i].kind == SPW_L2_WRITE) clear = 1'b0;
      if (write_acks_in_order && answers[i].kind == SPW_L2_WRITE && write_ahead(answers[i]))
        clear = 1'b0;
      if (clear) pick.push_back(i);
    end
    if (acks_on_time && write_due_next()) begin
      int others[$];
      foreach (pick[i]) if (answers[pick[i]].kind != SPW_L2_READ) others.push_back(pick[i]);
      pick = others;
    end
    if (pick.size() == 0) return;
    if (acks_first) begin
      int acks[$];
      foreach (pick[i]) if (answers[pick[i]].kind == SPW_L2_WRITE) acks.push_back(pick[i]);
      if (acks.size() != 0) pick = acks;
    end
    begin
      int index = pick[$urandom_range(pick.size() - 1)];
      sending = answers[index];
      answers.delete(index);
      sending_beat = 0;
    end
  endfunction

  function void drive();
    if (!vif.l2_rst_n) begin
      if (!in_reset) reset();
      in_reset = 1'b1;
      vif.l2_req_ready = 1'b0;
      vif.l2_rsp_valid = 1'b0;
      return;
    end
    in_reset = 1'b0;
    perform_due();
    if (sending == null) choose_answer();
    if (sending != null && !sending_valid && $urandom_range(99) >= rsp_gap_pct)
      sending_valid = 1'b1;
    vif.l2_rsp_valid = sending_valid;
    if (sending != null) begin
      case (sending.kind)
        SPW_L2_READ: vif.l2_rsp_type = SPW_L2_READ_DATA;
        SPW_L2_WRITE: vif.l2_rsp_type = SPW_L2_WRITE_ACK;
        SPW_L2_ATOMIC: vif.l2_rsp_type = SPW_L2_ATOMIC_DATA;
        default: vif.l2_rsp_type = SPW_L2_FENCE_ACK;
      endcase
      vif.l2_rsp_id = sending.id;
      vif.l2_rsp_err = sending.err;
      vif.l2_rsp_data = sending.kind == SPW_L2_READ ? sending.beat_data[sending_beat]
          : (sending.kind == SPW_L2_ATOMIC ? sending.beat_data[0] : '0);
    end
    vif.l2_req_ready = !hold_requests && !(hold_writes && vif.l2_req_valid &&
                                           vif.l2_req_type == SPW_L2_WRITE) &&
        $urandom_range(99) < ready_pct;
  endfunction

  function spw_l2_op capture();
    spw_l2_op op = new;
    op.kind = vif.l2_req_type;
    op.id = vif.l2_req_id;
    op.addr = vif.l2_req_addr;
    op.mask = vif.l2_req_mask;
    op.data = vif.l2_req_data;
    op.scope = vif.l2_req_scope;
    op.fence_kind = vif.l2_req_fence_kind;
    op.amo_op = vif.l2_req_amo_op;
    return op;
  endfunction

  function void check_stable(spw_l2_op now);
    if (!vif.l2_req_valid)
      fail($sformatf("l2_req_valid dropped before the request (type %0d addr %h) was accepted",
                     offered.kind, offered.addr));
    if (now.kind != offered.kind || now.id != offered.id || now.addr != offered.addr ||
        now.scope != offered.scope || (now.kind == SPW_L2_WRITE &&
        (now.mask != offered.mask || now.data != offered.data)) ||
        (now.kind == SPW_L2_ATOMIC && (now.data != offered.data || now.amo_op != offered.amo_op)))
      fail($sformatf("L2 request changed while waiting: type %0d addr %h became type %0d addr %h",
                     offered.kind, offered.addr, now.kind, now.addr));
  endfunction

  function void accept(spw_l2_op op);
    int lat;
    op.accepted_at = cycle + 1;
    op.handle = handle_next++;
    case (op.kind)
      SPW_L2_READ: begin
        if (op.addr[6:0] != 0) fail($sformatf("READ address %h not line aligned", op.addr));
        if (op.id[6:5] != SPW_L2_ID_CLASS_READ) fail($sformatf("READ with id %h", op.id));
        if (read_open[op.id]) fail($sformatf("READ id %h reused while outstanding", op.id));
        if (op.scope != SPW_SCOPE_DEVICE) fail($sformatf("READ scope %0d", op.scope));
        read_open[op.id] = 1'b1;
        lat = $urandom_range(read_lat_max, read_lat_min);
        if (line_read_lat.exists(longint'(op.addr >> 7))) lat = line_read_lat[longint'(op.addr >> 7)];
        op.err = $urandom_range(99) < read_err_pct || fail_line.exists(longint'(op.addr >> 7));
        reads++;
        last_read_at = op.accepted_at;
        newest_read_at[longint'(op.addr >> 7)] = op.accepted_at;
        if (read_count.exists(longint'(op.addr >> 7))) read_count[longint'(op.addr>>7)]++;
        else read_count[longint'(op.addr >> 7)] = 1;
      end
      SPW_L2_WRITE: begin
        if (op.addr[5:0] != 0) fail($sformatf("WRITE address %h not block aligned", op.addr));
        if (op.id[6:5] != SPW_L2_ID_CLASS_WRITE) fail($sformatf("WRITE with id %h", op.id));
        if (op.mask == 0) fail($sformatf("WRITE to %h with an empty mask", op.addr));
        if (spw_model_write_check(op.handle, longint'(op.addr), op.mask, op.data) != 0)
          fail(spw_model_message());
        lat = $urandom_range(write_lat_max, write_lat_min);
        op.err = $urandom_range(99) < write_err_pct || writes == fail_write_at;
        writes++;
        if (write_count.exists(longint'(op.addr >> 7))) write_count[longint'(op.addr>>7)]++;
        else write_count[longint'(op.addr >> 7)] = 1;
      end
      SPW_L2_FENCE: begin
        if (op.id[6:5] != SPW_L2_ID_CLASS_FENCE) fail($sformatf("FENCE with id %h", op.id));
        if (op.addr != 0) fail($sformatf("FENCE with address %h", op.addr));
        lat = fence_lat;
        op.err = fence_err_pct != 0 && $urandom_range(99) < fence_err_pct;
        fences++;
      end
      default: begin
        if (op.addr[1:0] != 0) fail($sformatf("ATOMIC address %h not word aligned", op.addr));
        if (op.id[6:5] != SPW_L2_ID_CLASS_ATOMIC || op.id[4])
          fail($sformatf("ATOMIC with id %h", op.id));
        if (atomic_open[op.id[3:0]]) fail($sformatf("ATOMIC id %h reused while outstanding", op.id));
        if (op.scope == SPW_SCOPE_TILE) fail($sformatf("ATOMIC to %h with tile scope", op.addr));
        if (op.amo_op > SPW_AMO_FADD) fail($sformatf("ATOMIC op %0d", op.amo_op));
        atomic_open[op.id[3:0]] = 1'b1;
        begin
          int open_count = 0;
          foreach (atomic_open[i]) open_count += int'(atomic_open[i]);
          if (open_count > max_atomics) max_atomics = open_count;
        end
        lat = $urandom_range(read_lat_max, read_lat_min);
        if (line_atomic_lat.exists(longint'(op.addr >> 7))) lat = line_atomic_lat[longint'(op.addr >> 7)];
        if (block_atomic_lat.exists(longint'(op.addr >> 6))) lat = block_atomic_lat[longint'(op.addr >> 6)];
        op.err = atomic_err_pct != 0 && $urandom_range(99) < atomic_err_pct;
        atomics++;
      end
    endcase
    // performed in the drive phase of cycle accepted_at + lat - 1, so the
    // response can be taken at edge accepted_at + lat
    op.due = op.accepted_at + lat - 1;
    if (sb.trace)
      $display("%0d L2 accept type %0d id %h addr %h mask %h due %0d data %h", op.accepted_at,
               op.kind, op.id, op.addr, op.mask, op.due + 1, op.data);
    order.push_back(op);
    recent.push_back(op);
    if (keep_log) log.push_back(op);
    if (recent.size() > 64) void'(recent.pop_front());
    if (outstanding() > max_outstanding) max_outstanding = outstanding();
  endfunction

  function void sample();
    spw_l2_op now;
    if (!vif.l2_rst_n) begin
      if (vif.l2_req_valid) fail("l2_req_valid high while l2_rst_n is low");
      if (vif.l2_rsp_ready) fail("l2_rsp_ready high while l2_rst_n is low");
      waiting = 1'b0;
      return;
    end
    now = capture();
    if (waiting) check_stable(now);
    else if (vif.l2_req_valid && quiet_from >= 0 && cycle > quiet_from + 4)
      fail($sformatf("new L2 request (type %0d addr %h) after the tile reset", now.kind, now.addr));
    if (vif.l2_req_valid && vif.l2_req_ready) begin
      accept(now);
      waiting = 1'b0;
    end else begin
      waiting = vif.l2_req_valid;
      offered = now;
    end

    if (sending != null && sending_valid && vif.l2_rsp_ready) begin
      if (count_beats && sending.kind == SPW_L2_READ) beat_at.push_back(cycle + 1);
      if (sending.kind == SPW_L2_READ && sending_beat == 0) begin
        sending_beat = 1;
        if ($urandom_range(99) < rsp_gap_pct) sending_valid = 1'b0;
      end else begin
        sending.answered_at = cycle + 1;
        if (sb.trace)
          $display("%0d L2 answer type %0d id %h addr %h err %0d", cycle + 1, sending.kind,
                   sending.id, sending.addr, sending.err);
        if (sending.kind == SPW_L2_READ && sending.err) sb.failed_read_answered(cycle + 1);
        if (sending.kind == SPW_L2_READ) read_open[sending.id] = 1'b0;
        else if (sending.kind == SPW_L2_ATOMIC) atomic_open[sending.id[3:0]] = 1'b0;
        else begin
          spw_model_ack();
          last_ack_at = cycle + 1;
        end
        sending = null;
        sending_valid = 1'b0;
      end
    end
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
