class spw_scoreboard;
  spw_req by_id[NUM_IDS];
  int ways;
  bit [SPW_SPAD_BASE_W-1:0] spad_base;
  longint next_seq = 1;
  int next_id;
  longint cycle;

  // expected error registers
  bit [7:0] err_bits;
  bit [SPW_ADDR_W-1:0] err_addr;
  bit err_exact = 1'b1;

  // L2 failures that make lane and fence errors legal
  int l2_events;
  longint last_failure_at = -1000;
  localparam int FAILED_FILL_WINDOW = 72;
  bit release_err_allowed;
  bit fence_failed;
  longint fence_failed_at;
  bit fence_maybe_failed;

  // reset window
  bit in_reset;
  longint reset_at;

  bit trace;

  // the inference build answers atomics on the cacheable region with errors
  bit cache_atomics = 1'b1;

  // value each local atomic lane left in a word, per request and address
  bit [31:0] amo_chain[longint];

  // Tile atomics on the cacheable region still unanswered, by word. A
  // younger load or atomic lane of that word answered first is checked
  // only once the atomic's own store is known to the model.
  longint amo_open[longint][$];
  spw_req deferred_req[$];
  int deferred_lane[$];
  bit [31:0] deferred_word[$];

  // statistics
  int requests_done;
  int lanes_done;
  int error_lanes;
  int fences_done;
  int release_checks;

  function new();
    for (int i = 0; i < NUM_IDS; i++) by_id[i] = null;
  endfunction

  function int region(bit [SPW_ADDR_W-1:0] address);
    longint offset = longint'(address[SPW_SPAD_OFF_W-1:0]);
    if (address[1:0] != 2'b00) return REGION_MISALIGNED;
    if (address[SPW_ADDR_W-1:SPW_SPAD_OFF_W] == spad_base) begin
      if (offset < longint'(256 * 1024 - 32 * 1024 * ways)) return REGION_SPAD;
      return REGION_RANGE;
    end
    if (ways == 0) return REGION_NO_WAYS;
    return REGION_CACHE;
  endfunction

  function void set_map(int new_ways, bit [SPW_SPAD_BASE_W-1:0] base);
    ways = new_ways;
    spad_base = base;
    spw_model_map(new_ways, {base, 18'b0});
  endfunction

  function bit id_free(int id);
    return by_id[id] == null;
  endfunction

  function int free_ids();
    int count = 0;
    for (int i = 0; i < NUM_IDS; i++) if (by_id[i] == null) count++;
    return count;
  endfunction

  function int alloc_id(spw_req r);
    for (int k = 0; k < NUM_IDS; k++) begin
      int id = (next_id + k) % (NUM_IDS);
      if (by_id[id] == null) begin
        by_id[id] = r;
        r.id = SPW_ID_W'(id);
        next_id = id + 1;
        return 1;
      end
    end
    return 0;
  endfunction

  function string open_summary();
    string text = "";
    for (int i = 0; i < NUM_IDS; i++)
      if (by_id[i] != null && by_id[i].accepted)
        text = {text, $sformatf(" id %0d op %0d kind %0d scope %0d at %0d lanes %h;", i,
                                by_id[i].op, by_id[i].kind, by_id[i].scope, by_id[i].accepted_at,
                                by_id[i].open)};
    return text;
  endfunction

  function bit idle();
    return free_ids() == NUM_IDS;
  endfunction

  function void note_error(int bit_index, bit [SPW_ADDR_W-1:0] address);
    if (err_bits == 0) err_addr = address;
    err_bits[bit_index] = 1'b1;
  endfunction

  // request accepted at edge `at`
  function void accept(spw_req r, longint at);
    bit first_err = 1'b1;
    r.seq = next_seq++;
    r.accepted = 1'b1;
    r.accepted_at = at;
    if (trace) $display("%0d accept %s", at, r.image());
    r.l2_events = l2_events;
    r.open = r.op == SPW_OP_FENCE ? '0 : r.mask;
    r.expect_err = '0;
    r.got_err = '0;
    r.uses_cache = 1'b0;
    if (r.op == SPW_OP_FENCE) begin
      if (r.scope != SPW_SCOPE_TILE && r.kind != SPW_FENCE_RELEASE) spw_model_acquire(r.seq);
      return;
    end
    for (int lane = 0; lane < SPW_LANES; lane++) begin
      if (!r.mask[lane]) continue;
      r.region[lane] = region(r.addr[lane]);
      if (r.op == SPW_OP_ATOMIC && r.region[lane] <= REGION_CACHE
          && (r.amo_op > SPW_AMO_FADD || (r.region[lane] == REGION_CACHE && !cache_atomics)))
      begin
        r.expect_err[lane] = 1'b1;
        if (first_err) note_error(3, r.addr[lane]);
        else err_bits[3] = 1'b1;
        first_err = 1'b0;
        continue;
      end
      case (r.region[lane])
        REGION_SPAD: begin
          if (r.op == SPW_OP_LOAD || r.op == SPW_OP_ATOMIC) begin
            r.spad_expect[lane] = spw_model_spad_word(int'(r.addr[lane][SPW_SPAD_OFF_W-1:0]));
            r.spad_known[lane] = 4'(spw_model_spad_defined(int'(r.addr[lane][SPW_SPAD_OFF_W-1:0])));
          end
          if (r.op == SPW_OP_ATOMIC) begin
            if (r.spad_known[lane] == 4'hf)
              spw_model_spad_store(int'(r.addr[lane][SPW_SPAD_OFF_W-1:0]),
                                   spw_model_amo(int'(r.amo_op), int'(r.spad_expect[lane]),
                                                 int'(r.wdata[lane]), int'(r.cmp[lane])), 4'hf);
            else spw_model_spad_forget(int'(r.addr[lane][SPW_SPAD_OFF_W-1:0]));
          end
          if (r.op == SPW_OP_STORE)
            spw_model_spad_store(int'(r.addr[lane][SPW_SPAD_OFF_W-1:0]), int'(r.wdata[lane]),
                                 int'(r.wstrb[lane]));
        end
        REGION_CACHE: begin
          r.uses_cache = 1'b1;
          if (r.op == SPW_OP_ATOMIC && r.scope == SPW_SCOPE_TILE)
            amo_open[word_key(r.addr[lane])].push_back(r.seq);
          if (r.op == SPW_OP_STORE)
            spw_model_store(r.seq, longint'(r.addr[lane]), int'(r.wdata[lane]),
                            int'(r.wstrb[lane]));
        end
        default: begin
          r.expect_err[lane] = 1'b1;
          if (first_err) note_error(r.region[lane] - REGION_MISALIGNED, r.addr[lane]);
          else err_bits[r.region[lane]-REGION_MISALIGNED] = 1'b1;
          first_err = 1'b0;
        end
      endcase
    end
    if ((r.op == SPW_OP_LOAD || r.op == SPW_OP_ATOMIC) && r.uses_cache)
      spw_model_load_begin(r.seq);
  endfunction

  function void finish(spw_req r);
    r.done = 1'b1;
    r.done_at = cycle;
    by_id[r.id] = null;
    requests_done++;
    if ((r.op == SPW_OP_LOAD || r.op == SPW_OP_ATOMIC) && r.uses_cache)
      spw_model_load_end(r.seq);
    if (r.op == SPW_OP_ATOMIC)
      for (int lane = 0; lane < SPW_LANES; lane++)
        if (r.mask[lane]) amo_chain.delete(amo_key(r, lane));
  endfunction

  function longint word_key(bit [SPW_ADDR_W-1:0] address);
    return longint'(address >> 2);
  endfunction

  function bit behind_open_atomic(spw_req r, int lane);
    longint key = word_key(r.addr[lane]);
    if (!amo_open.exists(key)) return 1'b0;
    foreach (amo_open[key][i]) if (amo_open[key][i] < r.seq) return 1'b1;
    return 1'b0;
  endfunction

  function void close_atomic(spw_req r, int lane);
    longint key = word_key(r.addr[lane]);
    if (r.op != SPW_OP_ATOMIC || r.scope != SPW_SCOPE_TILE || !amo_open.exists(key)) return;
    foreach (amo_open[key][i])
      if (amo_open[key][i] == r.seq) begin
        amo_open[key].delete(i);
        break;
      end
    if (amo_open[key].size() == 0) amo_open.delete(key);
  endfunction

  function void cache_lane(spw_req r, int lane, bit [31:0] word);
    if (r.op == SPW_OP_ATOMIC) atomic_lane(r, lane, word);
    else if (spw_model_load_check(r.seq, longint'(r.addr[lane]), int'(word)) != 0)
      fail($sformatf("id %0d lane %0d: %s", r.id, lane, spw_model_message()));
    close_atomic(r, lane);
  endfunction

  // checks of deferred lanes whose older atomics have all been answered
  function void run_deferred();
    bit progress = 1'b1;
    while (progress) begin
      progress = 1'b0;
      foreach (deferred_req[i]) begin
        spw_req r = deferred_req[i];
        int lane = deferred_lane[i];
        bit [31:0] word = deferred_word[i];
        if (behind_open_atomic(r, lane)) continue;
        deferred_req.delete(i);
        deferred_lane.delete(i);
        deferred_word.delete(i);
        cache_lane(r, lane, word);
        if (--r.deferred == 0 && r.open == 0) finish(r);
        progress = 1'b1;
        break;
      end
    end
  endfunction

  function longint amo_key(spw_req r, int lane);
    return (r.seq << 40) | longint'(r.addr[lane]);
  endfunction

  // A tile-scope atomic on the cacheable region reads like a load and writes
  // like a store. Lanes of one request to one word are answered in lane order,
  // so the later ones must see the value the earlier ones left.
  function void atomic_lane(spw_req r, int lane, bit [31:0] word);
    longint key = amo_key(r, lane);
    if (amo_chain.exists(key) && r.scope == SPW_SCOPE_TILE) begin
      if (word != amo_chain[key])
        fail($sformatf("id %0d lane %0d: atomic on %h returned %h, the previous lane left %h",
                       r.id, lane, r.addr[lane], word, amo_chain[key]));
    end else if (spw_model_load_check(r.seq, longint'(r.addr[lane]), int'(word)) != 0) begin
      fail($sformatf("id %0d lane %0d: atomic %s", r.id, lane, spw_model_message()));
    end
    if (r.scope == SPW_SCOPE_TILE) begin
      amo_chain[key] = 32'(spw_model_amo(int'(r.amo_op), int'(word), int'(r.wdata[lane]),
                                         int'(r.cmp[lane])));
      spw_model_store(r.seq, longint'(r.addr[lane]), int'(amo_chain[key]), 4'hf);
    end
  endfunction

  // A failed FENCE of either kind is reported by the next system release to
  // complete, and no other fence reports it.
  function void fence_failure();
    if (!fence_failed) fence_failed_at = cycle;
    fence_failed = 1'b1;
  endfunction

  function void fence_beat(spw_req r, bit err);
    bit system_release = r.scope == SPW_SCOPE_SYSTEM && r.kind != SPW_FENCE_ACQUIRE;
    bit fence_owed = system_release && (fence_failed || fence_maybe_failed);
    r.fence_err = err;
    if (err && !fence_owed && !release_err_allowed && r.l2_events == l2_events)
      fail($sformatf("fence id %0d completed with rsp_fence_err but no L2 write or fence failed",
                     r.id));
    if (!err && system_release && fence_failed && fence_failed_at < r.accepted_at)
      fail($sformatf("system release id %0d completed without rsp_fence_err after a FENCE failed in cycle %0d",
                     r.id, fence_failed_at));
    if (system_release) begin
      fence_failed = 1'b0;
      fence_maybe_failed = 1'b0;
    end
    if (r.scope != SPW_SCOPE_TILE && r.kind != SPW_FENCE_ACQUIRE) begin
      if ((!err || fence_owed) && !release_err_allowed && r.l2_events == l2_events) begin
        if (spw_model_release_check(r.seq) != 0)
          fail($sformatf("release id %0d, after it: %s", r.id, spw_model_message()));
        release_checks++;
      end
      release_err_allowed = 1'b0;
    end
    if (r.kind == SPW_FENCE_ACQ_REL && r.scope != SPW_SCOPE_TILE) spw_model_acquire_late(r.seq);
    fences_done++;
    finish(r);
  endfunction

  function void beat(bit [SPW_ID_W-1:0] id, bit [SPW_LANES-1:0] lanes, bit [SPW_LANES-1:0] errs,
                     bit [SPW_LANES*SPW_WORD_W-1:0] data, bit fence, bit fence_err);
    spw_req r = by_id[id];
    if (trace) $display("%0d beat id %0d lanes %h err %h fence %0d", cycle, id, lanes, errs, fence);
    if (r == null || !r.accepted)
      fail($sformatf("response beat for id %0d, which has no request outstanding", id));
    if (fence) begin
      if (r.op != SPW_OP_FENCE || lanes != 0)
        fail($sformatf("fence beat for id %0d (op %0d) with lanes %h", id, r.op, lanes));
      fence_beat(r, fence_err);
      return;
    end
    if (r.op == SPW_OP_FENCE) fail($sformatf("lane beat for fence id %0d", id));
    if ((lanes & ~r.open) != 0)
      fail($sformatf("id %0d: lanes %h answered, only %h open", id, lanes, r.open));
    if ((errs & ~lanes) != 0) fail($sformatf("id %0d: error lanes %h outside lanes %h", id, errs, lanes));
    if (r.first_beat_at == 0 && (r.expect_err & ~lanes) != 0)
      fail($sformatf("id %0d: lanes in error %h not answered in the first beat (lanes %h)", id,
                     r.expect_err, lanes));
    if (r.first_beat_at == 0) r.first_beat_at = cycle;
    for (int lane = 0; lane < SPW_LANES; lane++) begin
      bit [31:0] word = data[lane*SPW_WORD_W+:SPW_WORD_W];
      if (!lanes[lane]) continue;
      if (trace) $display("%0d   lane %0d %h = %h", cycle, lane, r.addr[lane], word);
      r.data[lane] = word;
      lanes_done++;
      if (errs[lane]) begin
        error_lanes++;
        r.got_err[lane] = 1'b1;
        if (word != 0) fail($sformatf("id %0d lane %0d: error lane with data %h", id, lane, word));
        close_atomic(r, lane);
        if (!r.expect_err[lane]) begin
          // A failed READ answers every lane parked on its line until its
          // fill passes T. That fill can wait behind a request in D that
          // issues 32 groups and 32 returned tries, and behind the other
          // staged fill, so a request accepted up to 72 cycles after the
          // error response can still park on it.
          if (r.region[lane] != REGION_CACHE ||
              (r.l2_events == l2_events && last_failure_at + FAILED_FILL_WINDOW < r.accepted_at))
            fail($sformatf("id %0d lane %0d addr %h: unexpected lane error (region %0d)", id,
                           lane, r.addr[lane], r.region[lane]));
          if (r.op == SPW_OP_STORE) spw_model_l2_loss(next_seq);
        end
        continue;
      end
      if (r.expect_err[lane])
        fail($sformatf("id %0d lane %0d addr %h: expected an error (region %0d), seen data %h",
                       id, lane, r.addr[lane], r.region[lane], word));
      if (r.op == SPW_OP_STORE) begin
        if (word != 0) fail($sformatf("id %0d lane %0d: store lane data %h", id, lane, word));
      end else if (r.region[lane] == REGION_SPAD) begin
        for (int b = 0; b < 4; b++)
          if (r.spad_known[lane][b] && word[8*b+:8] != r.spad_expect[lane][8*b+:8])
            fail($sformatf("id %0d lane %0d: scratchpad %h byte %0d: expected %h, seen %h", id,
                           lane, r.addr[lane], b, r.spad_expect[lane][8*b+:8], word[8*b+:8]));
      end else if (behind_open_atomic(r, lane)) begin
        deferred_req.push_back(r);
        deferred_lane.push_back(lane);
        deferred_word.push_back(word);
        r.deferred++;
      end else begin
        cache_lane(r, lane, word);
      end
    end
    r.open &= ~lanes;
    if (r.open == 0 && r.deferred == 0) finish(r);
    if (r.op == SPW_OP_ATOMIC) run_deferred();
  endfunction

  // rst_n fell: nothing outstanding is answered any more
  function void tile_reset();
    for (int i = 0; i < NUM_IDS; i++) if (by_id[i] != null && by_id[i].accepted) by_id[i] = null;
    fence_failed = 1'b0;
    fence_maybe_failed = 1'b0;
    amo_open.delete();
    deferred_req.delete();
    deferred_lane.delete();
    deferred_word.delete();
    spw_model_tile_reset(next_seq);
    ways = 0;
    spad_base = '0;
    err_bits = '0;
    err_exact = 1'b1;
  endfunction

  function void l2_failure();
    l2_events++;
    last_failure_at = cycle;
    release_err_allowed = 1'b1;
    spw_model_l2_loss(next_seq);
  endfunction

  // The window of a failed fill opens at its error response, because a
  // stalled response channel can hold that response long after L2 failed it.
  function void failed_read_answered(longint at);
    if (at > last_failure_at) last_failure_at = at;
  endfunction
endclass
