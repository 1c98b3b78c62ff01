-- one tile, one set, lines H (0), C (1) and A (2)
-- byte group 0 is written by this tile, byte group 1 by another tile through L2

const
  line_count: 3;
  way_count: 2;
  mshr_count: 2;
  park_count: 2;
  fifo_count: 2;
  wb_count: 1;
  queue_count: 3;
  epoch_count: 4;
  program_length: 6;
  scenario_count: 8;
  no_store: 3;

  -- set to false to get back the rules as first written
  claim_tests_pending_at_t: true;
  parked_store_keeps_fifo_credit: true;
  replay_parked_stores: true;

type
  line_t: 0..line_count-1;
  way_t: 0..way_count-1;
  mshr_t: 0..mshr_count-1;
  park_t: 0..park_count-1;
  park_used_t: 0..park_count;
  fifo_t: 0..fifo_count-1;
  fifo_used_t: 0..fifo_count;
  queue_t: 0..queue_count-1;
  queue_used_t: 0..queue_count;
  epoch_t: 0..epoch_count-1;
  value_t: 0..2;
  pc_t: 0..program_length;
  slot_t: 0..program_length-1;
  scenario_t: 0..scenario_count-1;

  request_kind_t: enum { rq_load, rq_store, rq_acquire, rq_release, rq_end };
  slot_kind_t: enum { none, front_load, front_store, fill_op, replay_op, set_replay_op, claim_op, sweep_op };
  source_t: enum { from_fill, from_replay, from_set_replay, from_claim };

  frame_t: record
    valid: boolean;
    line: line_t;
    epoch: epoch_t;
    clean_valid: boolean;
    pending: boolean;
    dirty: boolean;
    own: value_t;
    remote: value_t;
  end;

  group_t: record
    store: boolean;
    line: line_t;
    value: value_t;
    slot: slot_t;
    epoch: epoch_t;
    old: boolean;
    floor: value_t;
    on_set: boolean;
    mshr: mshr_t;
  end;

  mshr_state_t: enum { read_wait, read_sent, filled };

  mshr_entry_t: record
    valid: boolean;
    line: line_t;
    way: way_t;
    epoch: epoch_t;
    old: boolean;
    state: mshr_state_t;
    written_back: boolean;
    primary: slot_t;
    floor: value_t;
  end;

  slot_op_t: record
    kind: slot_kind_t;
    group: group_t;
    mshr: mshr_t;
    way: way_t;
    epoch: epoch_t;
    pending_at_d: boolean;
    try_op: boolean;
    held_mshr: boolean;
    held_park: boolean;
    held_wb: boolean;
  end;

  request_t: record
    write: boolean;
    line: line_t;
    own: value_t;
    mshr: mshr_t;
  end;

var
  scenario: scenario_t;
  memory_own: array [line_t] of value_t;
  memory_remote: array [line_t] of value_t;
  remote_floor: array [line_t] of value_t;
  pc: pc_t;
  epoch: epoch_t;
  floor: epoch_t;
  sweep_active: boolean;
  sweep_start: epoch_t;
  frames: array [way_t] of frame_t;
  plru: way_t;
  mshrs: array [mshr_t] of mshr_entry_t;
  parks: array [park_t] of group_t;
  park_used: park_used_t;
  fifo: array [fifo_t] of way_t;
  fifo_used: fifo_used_t;
  wb_valid: boolean;
  wb_line: line_t;
  wb_own: value_t;
  wb_epoch: epoch_t;
  wb_old: boolean;
  writes_unacked: 0..queue_count;
  requests: array [queue_t] of request_t;
  request_used: queue_used_t;
  staging_valid: boolean;
  staging_mshr: mshr_t;
  staging_remote: value_t;
  staging_own: value_t;
  release_active: boolean;
  claim_wanted: boolean;
  ready_before: array [source_t] of boolean;
  t_op: slot_op_t;
  pending_before_t: array [way_t] of boolean;

  -- credit-less load try
  returned: boolean;
  acquire_first: boolean;

  -- credits reserved at D and not yet returned or used
  mshr_reserved: 0..park_count + 1;
  park_reserved: 0..park_count + 1;
  fifo_reserved: 0..park_count + 1;
  wb_reserved: 0..park_count + 1;

-- programs

function request_kind(p: pc_t): request_kind_t;
begin
  switch scenario
    case 0:
      switch p
        case 0, 2, 3: return rq_store;
        case 1, 4: return rq_load;
      endswitch;
    case 1:
      switch p
        case 0, 1, 3: return rq_store;
        case 2, 4: return rq_load;
      endswitch;
    case 2:
      switch p
        case 0, 3: return rq_load;
        case 1: return rq_acquire;
        case 2: return rq_store;
        case 4: return rq_release;
        case 5: return rq_load;
      endswitch;
    case 4:
      switch p
        case 0, 1, 2, 3, 5: return rq_load;
        case 4: return rq_acquire;
      endswitch;
    case 5:
      switch p
        case 0, 3: return rq_store;
        case 1, 2, 4: return rq_load;
        case 5: return rq_release;
      endswitch;
    case 6:
      switch p
        case 0: return rq_store;
        case 1, 3: return rq_load;
        case 2, 4: return rq_acquire;
        case 5: return rq_release;
      endswitch;
    case 7:
      switch p
        case 0: return rq_store;
        case 1, 3: return rq_load;
        case 2, 4: return rq_acquire;
        case 5: return rq_release;
      endswitch;
    else
      switch p
        case 0, 1, 2, 5: return rq_load;
        case 3: return rq_acquire;
        case 4: return rq_store;
      endswitch;
  endswitch;
  return rq_end;
end;

function request_line(p: pc_t): line_t;
begin
  switch scenario
    case 0:
      switch p
        case 3: return 1;
      endswitch;
    case 1:
      switch p
        case 1: return 1;
        case 3: return 2;
      endswitch;
    case 2:
      switch p
        case 5: return 1;
      endswitch;
    case 4:
      switch p
        case 1, 5: return 1;
      endswitch;
    case 5:
      switch p
        case 4: return 1;
      endswitch;
    case 6:
      switch p
        case 1: return 1;
      endswitch;
    case 7:
      return 0;
    else
      switch p
        case 1: return 1;
        case 2, 4: return 2;
      endswitch;
  endswitch;
  return 0;
end;

function request_value(p: pc_t): value_t;
begin
  if (scenario = 0 & p = 2) | (scenario = 5 & p = 3) then
    return 2;
  endif;
  return 1;
end;

function own_store_before(slot: slot_t; line: line_t): 0..no_store;
var value: 0..no_store;
begin
  value := no_store;
  for p: slot_t do
    if p < slot & request_kind(p) = rq_store & request_line(p) = line then
      value := request_value(p);
    endif;
  endfor;
  return value;
end;

-- epoch order

function age(e: epoch_t): epoch_t;
begin
  return (epoch + epoch_count - e) % epoch_count;
end;

function older(epoch_a: epoch_t; old_a: boolean; epoch_b: epoch_t; old_b: boolean): boolean;
begin
  if old_b then
    return old_a & age(epoch_a) > age(epoch_b);
  elsif old_a then
    return true;
  else
    return age(epoch_a) > age(epoch_b);
  endif;
end;

function matches(group: group_t; m: mshr_t): boolean;
begin
  return group.epoch = mshrs[m].epoch & group.old = mshrs[m].old;
end;

function group_read_sent(p: park_t): boolean;
begin
  if parks[p].on_set then
    return false;
  endif;
  return mshrs[parks[p].mshr].state != read_wait & matches(parks[p], parks[p].mshr);
end;

function older_load_unanswered(e: epoch_t; old: boolean): boolean;
begin
  for m: mshr_t do
    if mshrs[m].valid & mshrs[m].state != filled & older(mshrs[m].epoch, mshrs[m].old, e, old) then
      return true;
    endif;
  endfor;
  for p: park_t do
    if p < park_used & !parks[p].store & older(parks[p].epoch, parks[p].old, e, old) then
      return true;
    endif;
  endfor;
  return false;
end;

function older_read_unsent(e: epoch_t; old: boolean): boolean;
begin
  for m: mshr_t do
    if mshrs[m].valid & mshrs[m].state = read_wait & older(mshrs[m].epoch, mshrs[m].old, e, old) then
      return true;
    endif;
  endfor;
  for p: park_t do
    if p < park_used & !parks[p].store & !group_read_sent(p) & older(parks[p].epoch, parks[p].old, e, old) then
      return true;
    endif;
  endfor;
  return false;
end;

-- lookups

function find_frame(line: line_t): 0..way_count;
begin
  for w: way_t do
    if frames[w].valid & frames[w].line = line then
      return w;
    endif;
  endfor;
  return way_count;
end;

function find_victim(): 0..way_count;
begin
  for w: way_t do
    if !frames[w].valid then
      return w;
    endif;
  endfor;
  if !frames[plru].pending then
    return plru;
  endif;
  for w: way_t do
    if !frames[w].pending then
      return w;
    endif;
  endfor;
  return way_count;
end;

function find_mshr(w: way_t): mshr_t;
begin
  for m: mshr_t do
    if mshrs[m].valid & mshrs[m].way = w then
      return m;
    endif;
  endfor;
  error "pending frame without an mshr";
end;

-- the mshr's own read, or a re-request for a parked load of another epoch, is still to be sent
function read_to_send(m: mshr_t): boolean;
begin
  if mshrs[m].state = read_wait then
    return true;
  endif;
  for p: park_t do
    if p < park_used & !parks[p].store & !parks[p].on_set & parks[p].mshr = m & !matches(parks[p], m) then
      return true;
    endif;
  endfor;
  return false;
end;

function written_back(w: way_t): boolean;
begin
  for m: mshr_t do
    if mshrs[m].valid & mshrs[m].way = w & mshrs[m].written_back then
      return true;
    endif;
  endfor;
  return false;
end;

function mshrs_used(): 0..mshr_count;
var count: 0..mshr_count;
begin
  count := 0;
  for m: mshr_t do
    if mshrs[m].valid then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function set_parked(): boolean;
begin
  for p: park_t do
    if p < park_used & parks[p].on_set then
      return true;
    endif;
  endfor;
  return false;
end;

function first_set_parked(): park_t;
begin
  for p: park_t do
    if p < park_used & parks[p].on_set then
      return p;
    endif;
  endfor;
  error "no set-parked group";
end;

function next_parked(m: mshr_t): 0..park_count;
begin
  for p: park_t do
    if p < park_used & !parks[p].on_set & parks[p].mshr = m then
      return p;
    endif;
  endfor;
  return park_count;
end;

-- program 4 has one mshr, so that a try can hit while every mshr is busy
function mshr_limit(): mshr_count - 1..mshr_count;
begin
  if scenario = 4 then
    return mshr_count - 1;
  endif;
  return mshr_count;
end;

function replay_mshr(): 0..mshr_count;
begin
  for m: mshr_t do
    if mshrs[m].valid & mshrs[m].state = filled then
      return m;
    endif;
  endfor;
  return mshr_count;
end;

function wb_free(): boolean;
begin
  return !wb_valid & wb_reserved = 0;
end;

-- op sources that want the tag slot

function source_ready(source: source_t): boolean;
begin
  switch source
    case from_fill:
      return staging_valid;
    case from_replay:
      if replay_mshr() = mshr_count then
        return false;
      endif;
      if parked_store_keeps_fifo_credit | next_parked(replay_mshr()) = park_count then
        return true;
      endif;
      return !parks[next_parked(replay_mshr())].store | fifo_used + fifo_reserved < fifo_count;
    case from_set_replay:
      if !set_parked() then
        return false;
      endif;
      return find_frame(parks[first_set_parked()].line) < way_count | find_victim() < way_count;
    case from_claim:
      if fifo_used = 0 | !wb_free() then
        return false;
      endif;
      -- the engine does not see pending, the claim tests it at T
      return release_active | claim_wanted;
  endswitch;
  return false;
end;

function request_credits(): boolean;
var kind: request_kind_t;
begin
  kind := request_kind(pc);
  if kind != rq_load & kind != rq_store then
    return false;
  endif;
  if park_used + park_reserved >= park_count | !wb_free() then
    return false;
  endif;
  if kind = rq_load then
    return mshrs_used() + mshr_reserved < mshr_limit();
  endif;
  return fifo_used + fifo_reserved < fifo_count;
end;

-- a fill is staged for an mshr with nothing parked on it, so its credit comes back next
function mshr_about_to_free(): boolean;
begin
  return staging_valid & next_parked(staging_mshr) = park_count;
end;

-- what a try needs at T, against the credits it took at D
function try_fits(): boolean;
var w: 0..way_count;
var v: 0..way_count;
begin
  if set_parked() then
    return t_op.held_mshr & t_op.held_park & t_op.held_wb;
  endif;
  w := find_frame(t_op.group.line);
  if w < way_count then
    if frames[w].pending then
      return t_op.held_park;
    endif;
    if frames[w].clean_valid & !t_op.group.old & frames[w].epoch = t_op.group.epoch then
      return true;
    endif;
    return t_op.held_mshr;
  endif;
  v := find_victim();
  if v = way_count then
    return t_op.held_mshr & t_op.held_park & t_op.held_wb;
  endif;
  if frames[v].valid & frames[v].dirty & !t_op.held_wb then
    return false;
  endif;
  return t_op.held_mshr;
end;

function release_may_complete(): boolean;
begin
  for m: mshr_t do
    if mshrs[m].valid & mshrs[m].state = read_wait then
      return false;
    endif;
  endfor;
  for p: park_t do
    if p < park_used then
      if parks[p].store | !group_read_sent(p) then
        return false;
      endif;
    endif;
  endfor;
  return fifo_used = 0 & !wb_valid & writes_unacked = 0 & t_op.kind = none;
end;

-- state updates

procedure answer(slot: slot_t; line: line_t; own: value_t; remote: value_t; remote_min: value_t);
var expected: 0..no_store;
begin
  expected := own_store_before(slot, line);
  if expected = no_store then
    assert own = 0 "load returned a byte nobody stored";
  else
    assert own = expected "load returned a value older than its own store";
  endif;
  assert remote >= remote_min "load returned a clean byte from a previous epoch";
end;

procedure park(group: group_t);
begin
  assert park_used < park_count "park pool overflow";
  parks[park_used] := group;
  park_used := park_used + 1;
end;

procedure unpark(p: park_t);
begin
  for q: park_t do
    if q >= p & q + 1 < park_used then
      parks[q] := parks[q + 1];
    endif;
  endfor;
  park_used := park_used - 1;
  undefine parks[park_used];
end;

procedure fifo_push(w: way_t);
begin
  assert fifo_used < fifo_count "fifo overflow";
  fifo[fifo_used] := w;
  fifo_used := fifo_used + 1;
end;

procedure fifo_remove(f: fifo_t);
begin
  for q: fifo_t do
    if q >= f & q + 1 < fifo_used then
      fifo[q] := fifo[q + 1];
    endif;
  endfor;
  fifo_used := fifo_used - 1;
  undefine fifo[fifo_used];
end;

procedure fifo_remove_way(w: way_t);
var found: 0..fifo_count;
begin
  found := fifo_count;
  for f: fifo_t do
    if f < fifo_used & fifo[f] = w then
      found := f;
    endif;
  endfor;
  assert found < fifo_count "dirty frame missing from the fifo";
  fifo_remove(found);
end;

procedure wb_capture(w: way_t);
begin
  assert !wb_valid "write-back buffer overflow";
  wb_valid := true;
  wb_line := frames[w].line;
  wb_own := frames[w].own;
  wb_epoch := epoch;
  wb_old := false;
end;

procedure clear_clean(w: way_t);
begin
  frames[w].clean_valid := false;
  undefine frames[w].epoch;
  undefine frames[w].remote;
  if !frames[w].dirty then
    undefine frames[w].own;
  endif;
end;

procedure store_into(w: way_t; value: value_t);
begin
  assert !written_back(w) "store onto a written-back pending frame";
  if !frames[w].dirty then
    fifo_push(w);
  endif;
  frames[w].dirty := true;
  frames[w].own := value;
  plru := (w + 1) % way_count;
end;

procedure leave_pending(m: mshr_t);
var w: way_t;
begin
  w := mshrs[m].way;
  assert !mshrs[m].written_back "mshr freed with its line written back";
  frames[w].pending := false;
  if frames[w].clean_valid then
    if mshrs[m].old | frames[w].epoch != epoch then
      clear_clean(w);
    endif;
  endif;
  undefine mshrs[m];
  mshrs[m].valid := false;
end;

procedure park_on_set(group: group_t);
var parked: group_t;
begin
  parked := group;
  parked.on_set := true;
  undefine parked.mshr;
  park(parked);
  if group.store then
    fifo_reserved := fifo_reserved + 1;
  else
    mshr_reserved := mshr_reserved + 1;
  endif;
  wb_reserved := wb_reserved + 1;
end;

-- a load or store at T, holding its park, wb and mshr or fifo credits
procedure perform(group: group_t);
var w: 0..way_count;
var m: mshr_t;
var parked: group_t;
begin
  park_reserved := park_reserved - 1;
  if group.store then
    fifo_reserved := fifo_reserved - 1;
  else
    mshr_reserved := mshr_reserved - 1;
  endif;
  wb_reserved := wb_reserved - 1;

  w := find_frame(group.line);

  -- park on the line
  if w < way_count then
    if frames[w].pending then
      parked := group;
      parked.on_set := false;
      parked.mshr := find_mshr(w);
      park(parked);
      if group.store & parked_store_keeps_fifo_credit then
        fifo_reserved := fifo_reserved + 1;
      endif;
      return;
    endif;
  endif;

  -- park on the set
  if w = way_count then
    w := find_victim();
    if w = way_count then
      park_on_set(group);
      return;
    endif;
    if frames[w].valid & frames[w].dirty then
      wb_capture(w);
      fifo_remove_way(w);
    endif;
    frames[w].valid := true;
    frames[w].line := group.line;
    frames[w].pending := false;
    frames[w].dirty := false;
    clear_clean(w);
  endif;

  if group.store then
    store_into(w, group.value);
  elsif frames[w].clean_valid & !group.old & frames[w].epoch = group.epoch then
    answer(group.slot, group.line, frames[w].own, frames[w].remote, group.floor);
    plru := (w + 1) % way_count;
  else
    -- miss: allocate an mshr, the group is primary
    m := 0;
    while mshrs[m].valid do
      m := m + 1;
    endwhile;
    mshrs[m].valid := true;
    mshrs[m].line := group.line;
    mshrs[m].way := w;
    mshrs[m].epoch := group.epoch;
    mshrs[m].old := group.old;
    mshrs[m].state := read_wait;
    mshrs[m].written_back := false;
    mshrs[m].primary := group.slot;
    mshrs[m].floor := group.floor;
    frames[w].pending := true;
    clear_clean(w);
    plru := (w + 1) % way_count;
  endif;
end;

-- the request leaves D and the next one is accepted
procedure leave_d();
begin
  pc := pc + 1;
  returned := false;
  for source: source_t do
    ready_before[source] := source_ready(source);
  endfor;
end;

procedure execute_t();
var w: way_t;
var m: mshr_t;
var p: 0..park_count;
var group: group_t;
var seen_pending: boolean;
begin
  switch t_op.kind
    case none:

    case front_load, front_store:
      if t_op.try_op then
        if !try_fits() then
          -- nothing changes, the group goes back to D and waits for its credits
          assert !returned "a group tried twice";
          cover "try returned" true;
          if t_op.held_mshr then
            mshr_reserved := mshr_reserved - 1;
          endif;
          if t_op.held_park then
            park_reserved := park_reserved - 1;
          endif;
          if t_op.held_wb then
            wb_reserved := wb_reserved - 1;
          endif;
          returned := true;
          undefine t_op;
          t_op.kind := none;
          return;
        endif;

        -- a try that fits never consumes the credits it lacks, so they are stood in
        -- and the group proceeds as usual
        cover "try hits without an mshr credit" !t_op.held_mshr & !set_parked()
          & find_frame(t_op.group.line) < way_count & !frames[find_frame(t_op.group.line)].pending;
        cover "try parks on a pending frame without an mshr credit" !t_op.held_mshr & !set_parked()
          & find_frame(t_op.group.line) < way_count & frames[find_frame(t_op.group.line)].pending;
        if !t_op.held_mshr then
          mshr_reserved := mshr_reserved + 1;
        endif;
        if !t_op.held_park then
          park_reserved := park_reserved + 1;
        endif;
        if !t_op.held_wb then
          wb_reserved := wb_reserved + 1;
        endif;
      endif;
      if set_parked() then
        park_reserved := park_reserved - 1;
        park(t_op.group);
        parks[park_used - 1].on_set := true;
        undefine parks[park_used - 1].mshr;
      else
        perform(t_op.group);
      endif;
      if t_op.try_op then
        leave_d();
      endif;

    case fill_op:
      -- merge under the dirty mask and answer the primary
      m := staging_mshr;
      w := mshrs[m].way;
      assert mshrs[m].valid & mshrs[m].state = read_sent "fill without a read";
      if !frames[w].dirty then
        frames[w].own := staging_own;
      endif;
      frames[w].remote := staging_remote;
      frames[w].clean_valid := true;
      frames[w].epoch := mshrs[m].epoch;
      answer(mshrs[m].primary, mshrs[m].line, frames[w].own, frames[w].remote, mshrs[m].floor);
      if mshrs[m].written_back then
        cover "fill clears a written-back mask" true;
        frames[w].dirty := false;
        mshrs[m].written_back := false;
      endif;
      mshrs[m].state := filled;
      undefine mshrs[m].primary;
      undefine mshrs[m].floor;
      staging_valid := false;
      undefine staging_mshr;
      undefine staging_own;
      undefine staging_remote;
      if next_parked(m) = park_count then
        leave_pending(m);
      endif;

    case replay_op:
      m := t_op.mshr;
      p := next_parked(m);
      group := parks[p];
      unpark(p);
      w := mshrs[m].way;
      if group.store then
        assert replay_parked_stores | matches(group, m) "parked store dropped across an acquire";
        fifo_reserved := fifo_reserved - 1;
        store_into(w, group.value);
      elsif matches(group, m) then
        assert frames[w].clean_valid "replay misses";
        answer(group.slot, group.line, frames[w].own, frames[w].remote, group.floor);
      else
        assert !mshrs[m].written_back "re-request of a written-back line";
        mshrs[m].epoch := group.epoch;
        mshrs[m].old := group.old;
        mshrs[m].state := read_wait;
        mshrs[m].primary := group.slot;
        mshrs[m].floor := group.floor;
        clear_clean(w);
      endif;
      if mshrs[m].state = filled & next_parked(m) = park_count then
        leave_pending(m);
      endif;

    case set_replay_op:
      p := first_set_parked();
      group := parks[p];
      unpark(p);
      park_reserved := park_reserved + 1;
      perform(group);

    case claim_op:
      w := t_op.way;
      wb_reserved := wb_reserved - 1;
      seen_pending := frames[w].pending & (claim_tests_pending_at_t | t_op.pending_at_d);
      if fifo_used > 0 & fifo[0] = w & !set_parked() then
        if seen_pending & read_to_send(find_mshr(w)) then
          m := find_mshr(w);
          cover "claim refused while rule 3 holds an older read"
            mshrs[m].state = read_wait & older_load_unanswered(mshrs[m].epoch, mshrs[m].old)
            & older(mshrs[m].epoch, mshrs[m].old, epoch, false);
          cover "claim refused while a parked load of an older epoch waits to re-request"
            mshrs[m].state != read_wait & older(mshrs[m].epoch, mshrs[m].old, epoch, false);
          -- early write-back retries, a drain moves the line to the tail
          if release_active & fifo_used > 1 then
            fifo_remove(0);
            fifo_push(w);
          endif;
        elsif seen_pending & mshrs[find_mshr(w)].state = read_sent then
          -- the fill still merges under the mask, so only the fifo entry goes
          cover "claim writes back a pending frame" true;
          wb_capture(w);
          mshrs[find_mshr(w)].written_back := true;
          fifo_remove(0);
        else
          assert !frames[w].pending | mshrs[find_mshr(w)].state = filled
                 "dirty bits cleared under a fill";
          cover "claim lands while a store waits to replay"
            frames[w].pending & exists p: park_t do p < park_used & parks[p].store & !parks[p].on_set endexists;
          wb_capture(w);
          frames[w].dirty := false;
          if !frames[w].clean_valid then
            undefine frames[w].own;
          endif;
          fifo_remove(0);
        endif;
      endif;

    case sweep_op:
      for v: way_t do
        if frames[v].valid & frames[v].clean_valid & !frames[v].pending & frames[v].epoch != t_op.epoch then
          clear_clean(v);
        endif;
      endfor;
      floor := sweep_start;
      sweep_active := false;
      undefine sweep_start;
  endswitch;
  undefine t_op;
  t_op.kind := none;
end;

procedure mark_old(e: epoch_t);
begin
  for m: mshr_t do
    if mshrs[m].valid & mshrs[m].epoch = e then
      mshrs[m].old := true;
    endif;
  endfor;
  for p: park_t do
    if p < park_used & parks[p].epoch = e then
      parks[p].old := true;
    endif;
  endfor;
  if wb_valid & wb_epoch = e then
    wb_old := true;
  endif;
  for w: way_t do
    if frames[w].valid & frames[w].clean_valid & !frames[w].pending then
      assert frames[w].epoch != e "clean frame survives into a reused epoch";
    endif;
  endfor;
end;

procedure grant(source: source_t);
var m: mshr_t;
begin
  switch source
    case from_fill:
      t_op.kind := fill_op;
    case from_replay:
      t_op.kind := replay_op;
      t_op.mshr := replay_mshr();
      if !parked_store_keeps_fifo_credit & next_parked(t_op.mshr) < park_count then
        if parks[next_parked(t_op.mshr)].store then
          fifo_reserved := fifo_reserved + 1;
        endif;
      endif;
    case from_set_replay:
      t_op.kind := set_replay_op;
    case from_claim:
      t_op.kind := claim_op;
      t_op.way := fifo[0];
      t_op.pending_at_d := pending_before_t[fifo[0]];
      wb_reserved := wb_reserved + 1;
      claim_wanted := false;
  endswitch;
end;

-- a load without every credit issues as a try and takes only those that are free
procedure issue_request(try_op: boolean);
var group: group_t;
begin
  group.store := request_kind(pc) = rq_store;
  group.line := request_line(pc);
  if group.store then
    group.value := request_value(pc);
    undefine group.floor;
  else
    undefine group.value;
    group.floor := remote_floor[group.line];
  endif;
  group.slot := pc;
  group.epoch := epoch;
  group.old := false;
  group.on_set := false;
  undefine group.mshr;
  t_op.kind := front_load;
  t_op.try_op := try_op;
  if try_op then
    t_op.held_mshr := mshrs_used() + mshr_reserved < mshr_limit();
    t_op.held_park := park_used + park_reserved < park_count;
    t_op.held_wb := wb_free();
    if t_op.held_mshr then
      mshr_reserved := mshr_reserved + 1;
    endif;
    if t_op.held_park then
      park_reserved := park_reserved + 1;
    endif;
    if t_op.held_wb then
      wb_reserved := wb_reserved + 1;
    endif;
    t_op.group := group;
    return;
  endif;
  if group.store then
    t_op.kind := front_store;
    fifo_reserved := fifo_reserved + 1;
  else
    mshr_reserved := mshr_reserved + 1;
  endif;
  park_reserved := park_reserved + 1;
  wb_reserved := wb_reserved + 1;
  t_op.group := group;
  leave_d();
end;

procedure reset_all(s: scenario_t);
begin
  undefine scenario;
  scenario := s;
  for l: line_t do
    memory_own[l] := 0;
    memory_remote[l] := 0;
    remote_floor[l] := 0;
  endfor;
  pc := 0;
  epoch := 0;
  floor := 0;
  sweep_active := false;
  undefine sweep_start;
  for w: way_t do
    undefine frames[w];
    frames[w].valid := false;
    frames[w].pending := false;
    frames[w].dirty := false;
    frames[w].clean_valid := false;
  endfor;
  plru := 0;
  for m: mshr_t do
    undefine mshrs[m];
    mshrs[m].valid := false;
  endfor;
  undefine parks;
  park_used := 0;
  undefine fifo;
  fifo_used := 0;
  wb_valid := false;
  undefine wb_line;
  undefine wb_own;
  undefine wb_epoch;
  undefine wb_old;
  writes_unacked := 0;
  undefine requests;
  request_used := 0;
  staging_valid := false;
  undefine staging_mshr;
  undefine staging_own;
  undefine staging_remote;
  release_active := false;
  claim_wanted := false;
  for source: source_t do
    ready_before[source] := false;
  endfor;
  undefine t_op;
  t_op.kind := none;
  undefine pending_before_t;
  returned := false;
  acquire_first := false;
  mshr_reserved := 0;
  park_reserved := 0;
  fifo_reserved := 0;
  wb_reserved := 0;
end;

function quiescent(): boolean;
begin
  return request_kind(pc) = rq_end & t_op.kind = none & park_used = 0 & mshrs_used() = 0
         & !staging_valid & request_used = 0 & !wb_valid & writes_unacked = 0;
end;

ruleset s: scenario_t do
  startstate "reset"
    reset_all(s);
  endstartstate;
endruleset;

-- one clock: T, then the D grant, which sees T's tag write through the forward path

rule "clock"
  !quiescent()
==>
var granted: boolean;
var kind: request_kind_t;
var try_at_t: boolean;
var front: boolean;
var load_waits: boolean;
begin
  for w: way_t do
    pending_before_t[w] := frames[w].pending;
  endfor;
  try_at_t := t_op.kind = front_load & t_op.try_op;
  execute_t();
  granted := false;
  kind := request_kind(pc);

  -- acquire and release at D
  if kind = rq_acquire then
    if (epoch + 1) % epoch_count != floor then
      epoch := (epoch + 1) % epoch_count;
      acquire_first := true;
      mark_old(epoch);
      for l: line_t do
        remote_floor[l] := memory_remote[l];
      endfor;
      pc := pc + 1;
      kind := request_kind(pc);
      for source: source_t do
        ready_before[source] := source_ready(source);
      endfor;
    elsif sweep_active then
      t_op.kind := sweep_op;
      t_op.epoch := epoch;
      granted := true;
    endif;
  elsif kind = rq_release then
    if !release_active then
      release_active := true;
    elsif release_may_complete() then
      release_active := false;
      for l: line_t do
        if own_store_before(pc, l) != no_store then
          assert memory_own[l] = own_store_before(pc, l) "completed release not reflected in L2";
        endif;
      endfor;
      pc := pc + 1;
      kind := request_kind(pc);
      for source: source_t do
        ready_before[source] := source_ready(source);
      endfor;
    endif;
  endif;

  -- a request stays in D until its try has passed T
  if try_at_t then
    kind := rq_end;
  endif;
  front := kind = rq_load | kind = rq_store;
  load_waits := kind = rq_load & (returned | mshr_about_to_free());
  if !front & kind != rq_end then
    acquire_first := false;
  endif;

  -- the first group after an acquire, ahead of every op but the urgent sweep
  if !granted & acquire_first & front & (kind = rq_load | request_credits()) then
    cover "first load after an acquire tries" kind = rq_load & !request_credits();
    issue_request(!request_credits());
    acquire_first := false;
    granted := true;
  endif;

  -- ops that were ready when the request in D was accepted
  for source: source_t do
    if !granted & ready_before[source] & source_ready(source) then
      grant(source);
      ready_before[source] := false;
      granted := true;
    endif;
  endfor;

  -- the request in D, a load without its credits as a try
  if !granted & front & request_credits() then
    issue_request(false);
    granted := true;
  elsif !granted & kind = rq_load & !load_waits then
    issue_request(true);
    granted := true;
  endif;

  -- ops that became ready later, then the background sweep
  for source: source_t do
    if !granted & source_ready(source) then
      grant(source);
      granted := true;
    endif;
  endfor;
  if !granted & sweep_active then
    t_op.kind := sweep_op;
    t_op.epoch := epoch;
    granted := true;
  endif;
  if !sweep_active & epoch != floor then
    sweep_active := true;
    sweep_start := epoch;
  endif;
  undefine pending_before_t;
endrule;

-- the write-back engine may claim its oldest line early at any time

rule "engine asks for an early claim"
  fifo_used > 0 & !claim_wanted
==>
begin
  claim_wanted := true;
endrule;

-- L2 port

ruleset m: mshr_t do
  rule "send read"
    mshrs[m].valid & mshrs[m].state = read_wait & request_used < queue_count
    & !(wb_valid & wb_line = mshrs[m].line)
    & !older_load_unanswered(mshrs[m].epoch, mshrs[m].old)
  ==>
  begin
    requests[request_used].write := false;
    requests[request_used].line := mshrs[m].line;
    undefine requests[request_used].own;
    requests[request_used].mshr := m;
    request_used := request_used + 1;
    mshrs[m].state := read_sent;
  endrule;
endruleset;

rule "send write"
  wb_valid & request_used < queue_count & !older_read_unsent(wb_epoch, wb_old)
==>
begin
  requests[request_used].write := true;
  requests[request_used].line := wb_line;
  requests[request_used].own := wb_own;
  undefine requests[request_used].mshr;
  request_used := request_used + 1;
  writes_unacked := writes_unacked + 1;
  wb_valid := false;
  undefine wb_line;
  undefine wb_own;
  undefine wb_epoch;
  undefine wb_old;
endrule;

rule "L2 performs the oldest request"
  request_used > 0 & (requests[0].write | !staging_valid)
==>
begin
  if requests[0].write then
    memory_own[requests[0].line] := requests[0].own;
    writes_unacked := writes_unacked - 1;
  else
    staging_valid := true;
    staging_mshr := requests[0].mshr;
    staging_own := memory_own[requests[0].line];
    staging_remote := memory_remote[requests[0].line];
  endif;
  for q: queue_t do
    if q + 1 < request_used then
      requests[q] := requests[q + 1];
    endif;
  endfor;
  request_used := request_used - 1;
  undefine requests[request_used];
endrule;

ruleset l: line_t do
  rule "another tile writes and releases"
    memory_remote[l] = 0 & l != 2
  ==>
  begin
    memory_remote[l] := 1;
  endrule;
endruleset;

rule "programs finish and start again"
  quiescent()
==>
begin
  reset_all(scenario);
endrule;

-- checks

invariant "dirty frame in the fifo exactly once"
  forall w: way_t do
    (frames[w].valid & frames[w].dirty & !written_back(w))
    = exists f: fifo_t do f < fifo_used & fifo[f] = w endexists
  endforall
  & forall f: fifo_t do forall g: fifo_t do
    f < g & g < fifo_used -> fifo[f] != fifo[g]
  endforall endforall;

invariant "written-back flag only while the read is outstanding"
  forall m: mshr_t do
    mshrs[m].valid & mshrs[m].written_back
    -> mshrs[m].state = read_sent & frames[mshrs[m].way].pending & frames[mshrs[m].way].dirty
  endforall;

invariant "no two mshrs hold one line"
  forall m: mshr_t do forall n: mshr_t do
    m != n & mshrs[m].valid & mshrs[n].valid -> mshrs[m].line != mshrs[n].line
  endforall endforall;

invariant "pending frames and mshrs agree"
  forall w: way_t do
    frames[w].pending
    = exists m: mshr_t do mshrs[m].valid & mshrs[m].way = w & mshrs[m].line = frames[w].line endexists
  endforall;

invariant "credits never leak"
  mshrs_used() + mshr_reserved <= mshr_limit()
  & park_used + park_reserved <= park_count
  & fifo_used + fifo_reserved <= fifo_count
  & (wb_valid -> wb_reserved = 0) & wb_reserved <= wb_count
  & (quiescent() -> mshr_reserved = 0 & park_reserved = 0 & fifo_reserved = 0 & wb_reserved = 0);

liveness "every parked group replays and every program completes"
  quiescent();
