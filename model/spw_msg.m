-- two tiles, lines D (0), F (1) and X (2), one byte per line

const
  tile_count: 2;
  line_count: 3;
  set_count: 2;
  way_count: 2;
  frame_count: 4;
  mshr_count: 3;
  park_count: 3;
  fifo_count: 1;
  wb_count: 2;
  queue_count: 4;
  program_length: 8;
  epoch_count: 4;
  scenario_count: 7;
  no_store: 3;

  -- set to false to get back the rules as first written
  keep_set_park_credits: true;
  replay_parked_stores: true;
  write_waits_on_capture_epoch: true;

type
  tile_t: 0..tile_count-1;
  line_t: 0..line_count-1;
  set_t: 0..set_count-1;
  way_t: 0..way_count-1;
  frame_index_t: 0..frame_count-1;
  mshr_t: 0..mshr_count-1;
  park_t: 0..park_count-1;
  park_used_t: 0..park_count;
  fifo_t: 0..fifo_count-1;
  fifo_used_t: 0..fifo_count;
  wb_t: 0..wb_count-1;
  queue_t: 0..queue_count-1;
  queue_used_t: 0..queue_count;
  epoch_t: 0..epoch_count-1;
  value_t: 0..2;
  pc_t: 0..program_length;
  slot_t: 0..program_length-1;
  scenario_t: 0..scenario_count-1;

  op_kind_t: enum { op_load, op_store, op_acquire, op_release, op_end };

  op_t: record
    kind: op_kind_t;
    line: line_t;
    value: value_t;
  end;

  frame_t: record
    valid: boolean;
    line: line_t;
    epoch: epoch_t;
    clean_valid: boolean;
    pending: boolean;
    dirty: boolean;
    value: value_t;
  end;

  group_t: record
    kind: op_kind_t;
    line: line_t;
    value: value_t;
    slot: slot_t;
    epoch: epoch_t;
    old: boolean;
    on_set: boolean;
    mshr: mshr_t;
  end;

  mshr_state_t: enum { read_wait, read_sent, filled };

  mshr_entry_t: record
    valid: boolean;
    line: line_t;
    way: frame_index_t;
    epoch: epoch_t;
    old: boolean;
    state: mshr_state_t;
    written_back: boolean;
    primary: slot_t;
  end;

  fifo_entry_t: record
    way: frame_index_t;
    line: line_t;
  end;

  wb_entry_t: record
    valid: boolean;
    line: line_t;
    value: value_t;
    epoch: epoch_t;
    old: boolean;
  end;

  message_kind_t: enum { msg_read, msg_write, msg_data, msg_ack };

  message_t: record
    kind: message_kind_t;
    line: line_t;
    value: value_t;
    mshr: mshr_t;
  end;

  tile_state_t: record
    pc: pc_t;
    regs: array [slot_t] of value_t;
    epoch: epoch_t;
    floor: epoch_t;
    sweep_active: boolean;
    sweep_start: epoch_t;
    sweep_set: set_t;
    frames: array [frame_index_t] of frame_t;
    mshrs: array [mshr_t] of mshr_entry_t;
    parks: array [park_t] of group_t;
    park_used: park_used_t;
    fifo: array [fifo_t] of fifo_entry_t;
    fifo_used: fifo_used_t;
    fifo_reserved: park_used_t;
    mshr_reserved: park_used_t;
    wb_reserved: park_used_t;
    wb: array [wb_t] of wb_entry_t;
    writes_unacked: 0..queue_count;
    release_active: boolean;
    requests: array [queue_t] of message_t;
    request_used: queue_used_t;
    responses: array [queue_t] of message_t;
    response_used: queue_used_t;
  end;

var
  scenario: scenario_t;
  memory: array [line_t] of value_t;
  tiles: array [tile_t] of tile_state_t;

-- programs

function make_op(kind: op_kind_t; line: line_t; value: value_t): op_t;
var op: op_t;
begin
  op.kind := kind;
  op.line := line;
  op.value := value;
  return op;
end;

function program(s: scenario_t; t: tile_t; pc: pc_t): op_t;
begin
  if s = 0 then
    if t = 0 then
      switch pc
        case 0: return make_op(op_store, 0, 1);
        case 1: return make_op(op_release, 0, 0);
        case 2: return make_op(op_store, 1, 1);
        case 3: return make_op(op_release, 0, 0);
      endswitch;
    else
      switch pc
        case 0: return make_op(op_load, 0, 0);
        case 1: return make_op(op_load, 1, 0);
        case 2: return make_op(op_acquire, 0, 0);
        case 3: return make_op(op_load, 0, 0);
      endswitch;
    endif;
  elsif s = 1 then
    if t = 0 then
      switch pc
        case 0: return make_op(op_store, 0, 1);
        case 1: return make_op(op_load, 1, 0);
        case 2: return make_op(op_load, 0, 0);
        case 3: return make_op(op_release, 0, 0);
        case 4: return make_op(op_store, 1, 1);
        case 5: return make_op(op_release, 0, 0);
      endswitch;
    else
      switch pc
        case 0: return make_op(op_load, 1, 0);
        case 1: return make_op(op_acquire, 0, 0);
        case 2: return make_op(op_load, 0, 0);
      endswitch;
    endif;
  elsif s = 2 then
    if t = 0 then
      switch pc
        case 0: return make_op(op_store, 0, 1);
        case 1: return make_op(op_load, 1, 0);
        case 2: return make_op(op_load, 0, 0);
        case 3: return make_op(op_acquire, 0, 0);
        case 4: return make_op(op_store, 0, 2);
        case 5: return make_op(op_release, 0, 0);
        case 6: return make_op(op_store, 1, 1);
        case 7: return make_op(op_release, 0, 0);
      endswitch;
    else
      switch pc
        case 0: return make_op(op_load, 1, 0);
        case 1: return make_op(op_acquire, 0, 0);
        case 2: return make_op(op_load, 0, 0);
      endswitch;
    endif;
  elsif s = 3 then
    if t = 0 then
      switch pc
        case 0: return make_op(op_store, 0, 1);
        case 1: return make_op(op_release, 0, 0);
        case 2: return make_op(op_store, 1, 1);
        case 3: return make_op(op_release, 0, 0);
      endswitch;
    else
      switch pc
        case 0: return make_op(op_load, 2, 0);
        case 1: return make_op(op_load, 1, 0);
        case 2: return make_op(op_acquire, 0, 0);
        case 3: return make_op(op_load, 0, 0);
      endswitch;
    endif;
  elsif s = 5 then
    if t = 0 then
      switch pc
        case 0: return make_op(op_load, 2, 0);
        case 1: return make_op(op_load, 0, 0);
        case 2: return make_op(op_acquire, 0, 0);
        case 3: return make_op(op_store, 0, 1);
        case 4: return make_op(op_load, 0, 0);
        case 5: return make_op(op_acquire, 0, 0);
        case 6: return make_op(op_release, 0, 0);
      endswitch;
    endif;
  elsif s = 6 then
    if t = 0 then
      switch pc
        case 0: return make_op(op_load, 0, 0);
        case 1: return make_op(op_store, 0, 1);
        case 2: return make_op(op_load, 0, 0);
        case 3: return make_op(op_release, 0, 0);
        case 4: return make_op(op_store, 1, 1);
        case 5: return make_op(op_release, 0, 0);
      endswitch;
    else
      switch pc
        case 0: return make_op(op_load, 1, 0);
        case 1: return make_op(op_acquire, 0, 0);
        case 2: return make_op(op_load, 0, 0);
      endswitch;
    endif;
  else
    if t = 0 then
      switch pc
        case 0: return make_op(op_store, 0, 1);
        case 1: return make_op(op_release, 0, 0);
        case 2: return make_op(op_store, 1, 1);
        case 3: return make_op(op_release, 0, 0);
      endswitch;
    else
      switch pc
        case 0: return make_op(op_load, 0, 0);
        case 1: return make_op(op_load, 1, 0);
        case 2: return make_op(op_acquire, 0, 0);
        case 3: return make_op(op_acquire, 0, 0);
        case 4: return make_op(op_acquire, 0, 0);
        case 5: return make_op(op_acquire, 0, 0);
        case 6: return make_op(op_load, 0, 0);
      endswitch;
    endif;
  endif;
  return make_op(op_end, 0, 0);
end;

function op_kind(s: scenario_t; t: tile_t; pc: pc_t): op_kind_t;
var op: op_t;
begin
  op := program(s, t, pc);
  return op.kind;
end;

function op_line(s: scenario_t; t: tile_t; pc: pc_t): line_t;
var op: op_t;
begin
  op := program(s, t, pc);
  return op.line;
end;

function op_value(s: scenario_t; t: tile_t; pc: pc_t): value_t;
var op: op_t;
begin
  op := program(s, t, pc);
  return op.value;
end;

-- a load must see the latest value its own tile stored before it
function own_store_before(s: scenario_t; t: tile_t; slot: slot_t; line: line_t): 0..no_store;
var value: 0..no_store;
begin
  value := no_store;
  for pc: slot_t do
    if pc < slot & op_kind(s, t, pc) = op_store & op_line(s, t, pc) = line then
      value := op_value(s, t, pc);
    endif;
  endfor;
  return value;
end;

-- consumer slots of the flag load and of the data load after the acquire
function flag_slot(): slot_t;
begin
  switch scenario
    case 0, 3, 4: return 1;
    else return 0;
  endswitch;
end;

function data_slot(): slot_t;
begin
  switch scenario
    case 0, 3: return 3;
    case 4: return 6;
    else return 2;
  endswitch;
end;

function memory_final(s: scenario_t): value_t;
begin
  if s = 2 then
    return 2;
  endif;
  return 1;
end;

-- epoch order

function age(t: tile_t; epoch: epoch_t): epoch_t;
begin
  return (tiles[t].epoch + epoch_count - epoch) % epoch_count;
end;

function older(t: tile_t; epoch_a: epoch_t; old_a: boolean; epoch_b: epoch_t; old_b: boolean): boolean;
begin
  if old_b then
    return old_a & age(t, epoch_a) > age(t, epoch_b);
  elsif old_a then
    return true;
  else
    return age(t, epoch_a) > age(t, epoch_b);
  endif;
end;

function same_epoch(epoch_a: epoch_t; old_a: boolean; epoch_b: epoch_t; old_b: boolean): boolean;
begin
  return epoch_a = epoch_b & old_a = old_b;
end;

-- rule 3, read half
function older_load_unanswered(t: tile_t; epoch: epoch_t; old: boolean): boolean;
begin
  for m: mshr_t do
    if tiles[t].mshrs[m].valid & tiles[t].mshrs[m].state != filled
       & older(t, tiles[t].mshrs[m].epoch, tiles[t].mshrs[m].old, epoch, old) then
      return true;
    endif;
  endfor;
  for p: park_t do
    if p < tiles[t].park_used & tiles[t].parks[p].kind = op_load
       & older(t, tiles[t].parks[p].epoch, tiles[t].parks[p].old, epoch, old) then
      return true;
    endif;
  endfor;
  return false;
end;

function group_read_sent(t: tile_t; p: park_t): boolean;
var m: mshr_t;
begin
  if tiles[t].parks[p].on_set then
    return false;
  endif;
  m := tiles[t].parks[p].mshr;
  return tiles[t].mshrs[m].state != read_wait
         & same_epoch(tiles[t].parks[p].epoch, tiles[t].parks[p].old,
                      tiles[t].mshrs[m].epoch, tiles[t].mshrs[m].old);
end;

-- rule 3, write half
function older_read_unsent(t: tile_t; epoch: epoch_t; old: boolean): boolean;
begin
  for m: mshr_t do
    if tiles[t].mshrs[m].valid & tiles[t].mshrs[m].state = read_wait
       & older(t, tiles[t].mshrs[m].epoch, tiles[t].mshrs[m].old, epoch, old) then
      return true;
    endif;
  endfor;
  for p: park_t do
    if p < tiles[t].park_used & tiles[t].parks[p].kind = op_load & !group_read_sent(t, p)
       & older(t, tiles[t].parks[p].epoch, tiles[t].parks[p].old, epoch, old) then
      return true;
    endif;
  endfor;
  return false;
end;

function write_held(t: tile_t; w: wb_t): boolean;
begin
  if write_waits_on_capture_epoch then
    return older_read_unsent(t, tiles[t].wb[w].epoch, tiles[t].wb[w].old);
  endif;
  return older_read_unsent(t, tiles[t].epoch, false);
end;

-- rule 4
function release_may_complete(t: tile_t): boolean;
begin
  for m: mshr_t do
    if tiles[t].mshrs[m].valid & tiles[t].mshrs[m].state = read_wait then
      return false;
    endif;
  endfor;
  for p: park_t do
    if p < tiles[t].park_used then
      if tiles[t].parks[p].kind = op_store | !group_read_sent(t, p) then
        return false;
      endif;
    endif;
  endfor;
  for w: wb_t do
    if tiles[t].wb[w].valid then
      return false;
    endif;
  endfor;
  return tiles[t].fifo_used = 0 & tiles[t].writes_unacked = 0;
end;

-- lookups

function carved(): 1..way_count;
begin
  if scenario = 4 then
    return 2;
  endif;
  return 1;
end;

function set_of(line: line_t): set_t;
begin
  if (scenario = 3 | scenario = 5) & line = 0 then
    return 1;
  endif;
  return 0;
end;

function frame_of(set: set_t; way: way_t): frame_index_t;
begin
  return set * way_count + way;
end;

function find_frame(t: tile_t; line: line_t): 0..frame_count;
begin
  for way: way_t do
    if way < carved() then
      if tiles[t].frames[frame_of(set_of(line), way)].valid
         & tiles[t].frames[frame_of(set_of(line), way)].line = line then
        return frame_of(set_of(line), way);
      endif;
    endif;
  endfor;
  return frame_count;
end;

function find_victim(t: tile_t; set: set_t): 0..frame_count;
begin
  for way: way_t do
    if way < carved() & !tiles[t].frames[frame_of(set, way)].valid then
      return frame_of(set, way);
    endif;
  endfor;
  for way: way_t do
    if way < carved() & !tiles[t].frames[frame_of(set, way)].pending then
      return frame_of(set, way);
    endif;
  endfor;
  return frame_count;
end;

function find_mshr(t: tile_t; way: frame_index_t): mshr_t;
begin
  for m: mshr_t do
    if tiles[t].mshrs[m].valid & tiles[t].mshrs[m].way = way then
      return m;
    endif;
  endfor;
  error "pending frame without an mshr";
end;

function written_back(t: tile_t; way: frame_index_t): boolean;
begin
  for m: mshr_t do
    if tiles[t].mshrs[m].valid & tiles[t].mshrs[m].way = way & tiles[t].mshrs[m].written_back then
      return true;
    endif;
  endfor;
  return false;
end;

function free_mshr(t: tile_t): 0..mshr_count;
begin
  for m: mshr_t do
    if !tiles[t].mshrs[m].valid then
      return m;
    endif;
  endfor;
  return mshr_count;
end;

function mshrs_used(t: tile_t): 0..mshr_count;
var count: 0..mshr_count;
begin
  count := 0;
  for m: mshr_t do
    if tiles[t].mshrs[m].valid then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function wb_used(t: tile_t): 0..wb_count;
var count: 0..wb_count;
begin
  count := 0;
  for w: wb_t do
    if tiles[t].wb[w].valid then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function set_parked(t: tile_t; set: set_t): boolean;
begin
  for p: park_t do
    if p < tiles[t].park_used & tiles[t].parks[p].on_set & set_of(tiles[t].parks[p].line) = set then
      return true;
    endif;
  endfor;
  return false;
end;

function wb_holds(t: tile_t; line: line_t): boolean;
begin
  for w: wb_t do
    if tiles[t].wb[w].valid & tiles[t].wb[w].line = line then
      return true;
    endif;
  endfor;
  return false;
end;

function first_set_parked(t: tile_t; set: set_t): park_t;
begin
  for p: park_t do
    if p < tiles[t].park_used & tiles[t].parks[p].on_set & set_of(tiles[t].parks[p].line) = set then
      return p;
    endif;
  endfor;
  error "no set-parked group";
end;

-- without kept credits, a set-parked group takes them again before it replays
function set_replay_ready(t: tile_t; set: set_t): boolean;
var group: group_t;
begin
  group := tiles[t].parks[first_set_parked(t, set)];
  if find_frame(t, group.line) = frame_count & find_victim(t, set) = frame_count then
    return false;
  endif;
  if keep_set_park_credits then
    return true;
  endif;
  if wb_used(t) + tiles[t].wb_reserved >= wb_count then
    return false;
  endif;
  return group.kind = op_store | mshrs_used(t) + tiles[t].mshr_reserved < mshr_count;
end;

-- credits taken at D by an op of this kind
function credits_free(t: tile_t; kind: op_kind_t): boolean;
begin
  if tiles[t].park_used = park_count then
    return false;
  endif;
  if wb_used(t) + tiles[t].wb_reserved >= wb_count then
    return false;
  endif;
  if kind = op_load then
    return mshrs_used(t) + tiles[t].mshr_reserved < mshr_count;
  else
    return tiles[t].fifo_used + tiles[t].fifo_reserved < fifo_count;
  endif;
end;

-- a claim of a pending frame waits until L2 has accepted its read and every re-request
function claim_may_capture(t: tile_t; w: frame_index_t): boolean;
var m: mshr_t;
begin
  if !tiles[t].frames[w].pending then
    return true;
  endif;
  m := find_mshr(t, w);
  if tiles[t].mshrs[m].state = read_wait then
    return false;
  endif;
  for p: park_t do
    if p < tiles[t].park_used & tiles[t].parks[p].kind = op_load & !tiles[t].parks[p].on_set
       & tiles[t].parks[p].mshr = m
       & !same_epoch(tiles[t].parks[p].epoch, tiles[t].parks[p].old, tiles[t].mshrs[m].epoch, tiles[t].mshrs[m].old) then
      return false;
    endif;
  endfor;
  return true;
end;

-- state updates

procedure answer(t: tile_t; slot: slot_t; value: value_t);
var own: 0..no_store;
begin
  own := own_store_before(scenario, t, slot, op_line(scenario, t, slot));
  if own != no_store then
    assert value = own "load returned a value older than its own store";
  endif;
  tiles[t].regs[slot] := value;
end;

procedure park(t: tile_t; group: group_t);
begin
  assert tiles[t].park_used < park_count "park pool overflow";
  tiles[t].parks[tiles[t].park_used] := group;
  tiles[t].park_used := tiles[t].park_used + 1;
end;

procedure unpark(t: tile_t; p: park_t);
begin
  for q: park_t do
    if q >= p & q + 1 < tiles[t].park_used then
      tiles[t].parks[q] := tiles[t].parks[q + 1];
    endif;
  endfor;
  tiles[t].park_used := tiles[t].park_used - 1;
  undefine tiles[t].parks[tiles[t].park_used];
end;

procedure fifo_push(t: tile_t; way: frame_index_t; line: line_t);
begin
  assert tiles[t].fifo_used < fifo_count "fifo overflow";
  tiles[t].fifo[tiles[t].fifo_used].way := way;
  tiles[t].fifo[tiles[t].fifo_used].line := line;
  tiles[t].fifo_used := tiles[t].fifo_used + 1;
end;

procedure fifo_remove(t: tile_t; f: fifo_t);
begin
  for q: fifo_t do
    if q >= f & q + 1 < tiles[t].fifo_used then
      tiles[t].fifo[q] := tiles[t].fifo[q + 1];
    endif;
  endfor;
  tiles[t].fifo_used := tiles[t].fifo_used - 1;
  undefine tiles[t].fifo[tiles[t].fifo_used];
end;

procedure fifo_remove_way(t: tile_t; way: frame_index_t);
var found: 0..fifo_count;
begin
  found := fifo_count;
  for f: fifo_t do
    if f < tiles[t].fifo_used & tiles[t].fifo[f].way = way then
      found := f;
    endif;
  endfor;
  assert found < fifo_count "dirty frame missing from the fifo";
  fifo_remove(t, found);
end;

procedure wb_capture(t: tile_t; line: line_t; value: value_t);
var placed: boolean;
begin
  placed := false;
  for w: wb_t do
    if !placed & !tiles[t].wb[w].valid then
      tiles[t].wb[w].valid := true;
      tiles[t].wb[w].line := line;
      tiles[t].wb[w].value := value;
      tiles[t].wb[w].epoch := tiles[t].epoch;
      tiles[t].wb[w].old := false;
      placed := true;
    endif;
  endfor;
  assert placed "write-back buffer overflow";
end;

procedure clear_clean(t: tile_t; w: frame_index_t);
begin
  tiles[t].frames[w].clean_valid := false;
  undefine tiles[t].frames[w].epoch;
  if !tiles[t].frames[w].dirty then
    undefine tiles[t].frames[w].value;
  endif;
end;

procedure store_into(t: tile_t; w: frame_index_t; value: value_t);
begin
  assert !written_back(t, w) "store onto a written-back pending frame";
  if !tiles[t].frames[w].dirty then
    fifo_push(t, w, tiles[t].frames[w].line);
  endif;
  tiles[t].frames[w].dirty := true;
  tiles[t].frames[w].value := value;
end;

procedure allocate_mshr(t: tile_t; w: frame_index_t; group: group_t);
var m: 0..mshr_count;
begin
  m := free_mshr(t);
  assert m < mshr_count "mshr credit lost";
  tiles[t].mshrs[m].valid := true;
  tiles[t].mshrs[m].line := group.line;
  tiles[t].mshrs[m].way := w;
  tiles[t].mshrs[m].epoch := group.epoch;
  tiles[t].mshrs[m].old := group.old;
  tiles[t].mshrs[m].state := read_wait;
  tiles[t].mshrs[m].written_back := false;
  tiles[t].mshrs[m].primary := group.slot;
  tiles[t].frames[w].pending := true;
  clear_clean(t, w);
end;

procedure park_on_set(t: tile_t; group: group_t);
var parked: group_t;
begin
  parked := group;
  parked.on_set := true;
  undefine parked.mshr;
  park(t, parked);
  if group.kind = op_store then
    tiles[t].fifo_reserved := tiles[t].fifo_reserved + 1;
  elsif keep_set_park_credits then
    tiles[t].mshr_reserved := tiles[t].mshr_reserved + 1;
  endif;
  if keep_set_park_credits then
    tiles[t].wb_reserved := tiles[t].wb_reserved + 1;
  endif;
end;

-- a load or store at T, credits already held
procedure perform(t: tile_t; group: group_t);
var w: 0..frame_count;
var parked: group_t;
begin
  w := find_frame(t, group.line);
  parked := group;

  -- park on the line
  if w < frame_count then
    if tiles[t].frames[w].pending then
      parked.on_set := false;
      parked.mshr := find_mshr(t, w);
      park(t, parked);
      if group.kind = op_store then
        tiles[t].fifo_reserved := tiles[t].fifo_reserved + 1;
      endif;
      return;
    endif;
  endif;

  -- park on the set
  if w = frame_count then
    w := find_victim(t, set_of(group.line));
    if w = frame_count then
      park_on_set(t, group);
      return;
    endif;

    -- allocate, evicting a dirty victim
    if tiles[t].frames[w].valid & tiles[t].frames[w].dirty then
      wb_capture(t, tiles[t].frames[w].line, tiles[t].frames[w].value);
      fifo_remove_way(t, w);
    endif;
    tiles[t].frames[w].valid := true;
    tiles[t].frames[w].line := group.line;
    tiles[t].frames[w].pending := false;
    tiles[t].frames[w].dirty := false;
    clear_clean(t, w);
  endif;

  -- hit or miss on a present frame
  if group.kind = op_store then
    store_into(t, w, group.value);
  elsif tiles[t].frames[w].dirty
        | (tiles[t].frames[w].clean_valid & !group.old & tiles[t].frames[w].epoch = group.epoch) then
    answer(t, group.slot, tiles[t].frames[w].value);
  else
    allocate_mshr(t, w, group);
  endif;
end;

procedure mark_old(t: tile_t; epoch: epoch_t);
begin
  for m: mshr_t do
    if tiles[t].mshrs[m].valid & tiles[t].mshrs[m].epoch = epoch then
      tiles[t].mshrs[m].old := true;
    endif;
  endfor;
  for p: park_t do
    if p < tiles[t].park_used & tiles[t].parks[p].epoch = epoch then
      tiles[t].parks[p].old := true;
    endif;
  endfor;
  for w: wb_t do
    if tiles[t].wb[w].valid & tiles[t].wb[w].epoch = epoch then
      tiles[t].wb[w].old := true;
    endif;
  endfor;
  for w: frame_index_t do
    if tiles[t].frames[w].valid & tiles[t].frames[w].clean_valid & !tiles[t].frames[w].pending then
      assert tiles[t].frames[w].epoch != epoch "clean frame survives into a reused epoch";
    endif;
  endfor;
end;

procedure send(t: tile_t; message: message_t);
begin
  assert tiles[t].request_used < queue_count "request queue overflow";
  tiles[t].requests[tiles[t].request_used] := message;
  tiles[t].request_used := tiles[t].request_used + 1;
end;

procedure reset_tile(t: tile_t);
begin
  undefine tiles[t];
  tiles[t].pc := 0;
  tiles[t].epoch := 0;
  tiles[t].floor := 0;
  tiles[t].sweep_active := false;
  for w: frame_index_t do
    tiles[t].frames[w].valid := false;
    tiles[t].frames[w].pending := false;
    tiles[t].frames[w].dirty := false;
    tiles[t].frames[w].clean_valid := false;
  endfor;
  for m: mshr_t do
    tiles[t].mshrs[m].valid := false;
  endfor;
  for w: wb_t do
    tiles[t].wb[w].valid := false;
  endfor;
  tiles[t].park_used := 0;
  tiles[t].fifo_used := 0;
  tiles[t].fifo_reserved := 0;
  tiles[t].mshr_reserved := 0;
  tiles[t].wb_reserved := 0;
  tiles[t].writes_unacked := 0;
  tiles[t].release_active := false;
  tiles[t].request_used := 0;
  tiles[t].response_used := 0;
end;

procedure reset_all(s: scenario_t);
begin
  scenario := s;
  for l: line_t do
    memory[l] := 0;
  endfor;
  for t: tile_t do
    reset_tile(t);
  endfor;
end;

function quiescent(): boolean;
begin
  for t: tile_t do
    if op_kind(scenario, t, tiles[t].pc) != op_end
       | tiles[t].park_used != 0 | tiles[t].request_used != 0 | tiles[t].response_used != 0
       | mshrs_used(t) != 0 | wb_used(t) != 0 | tiles[t].writes_unacked != 0 then
      return false;
    endif;
  endfor;
  return true;
end;

ruleset s: scenario_t do
  startstate "reset"
    reset_all(s);
  endstartstate;
endruleset;

ruleset t: tile_t do

  -- front end

  rule "issue load or store"
    (op_kind(scenario, t, tiles[t].pc) = op_load | op_kind(scenario, t, tiles[t].pc) = op_store)
    & credits_free(t, op_kind(scenario, t, tiles[t].pc))
  ==>
  var op: op_t;
  var group: group_t;
  begin
    op := program(scenario, t, tiles[t].pc);
    group.kind := op.kind;
    group.line := op.line;
    group.value := op.value;
    if op.kind = op_load then
      undefine group.value;
    endif;
    group.slot := tiles[t].pc;
    group.epoch := tiles[t].epoch;
    group.old := false;
    group.on_set := true;
    undefine group.mshr;
    if set_parked(t, set_of(op.line)) then
      park_on_set(t, group);
    else
      perform(t, group);
    endif;
    tiles[t].pc := tiles[t].pc + 1;
  endrule;

  rule "acquire"
    op_kind(scenario, t, tiles[t].pc) = op_acquire
    & (tiles[t].epoch + 1) % epoch_count != tiles[t].floor
  ==>
  begin
    tiles[t].epoch := (tiles[t].epoch + 1) % epoch_count;
    mark_old(t, tiles[t].epoch);
    tiles[t].pc := tiles[t].pc + 1;
  endrule;

  rule "release starts"
    op_kind(scenario, t, tiles[t].pc) = op_release & !tiles[t].release_active
  ==>
  begin
    cover "release starts while rule 3 holds the read of a dirty pending line"
      exists m: mshr_t do
        tiles[t].mshrs[m].valid & tiles[t].mshrs[m].state = read_wait
        & tiles[t].frames[tiles[t].mshrs[m].way].dirty
        & older_load_unanswered(t, tiles[t].mshrs[m].epoch, tiles[t].mshrs[m].old)
        & older(t, tiles[t].mshrs[m].epoch, tiles[t].mshrs[m].old, tiles[t].epoch, false)
      endexists;
    tiles[t].release_active := true;
  endrule;

  rule "release completes"
    tiles[t].release_active & release_may_complete(t)
  ==>
  begin
    for pc: slot_t do
      if pc < tiles[t].pc & op_kind(scenario, t, pc) = op_store then
        assert memory[op_line(scenario, t, pc)]
               = own_store_before(scenario, t, tiles[t].pc, op_line(scenario, t, pc))
               "completed release not reflected in L2";
      endif;
    endfor;
    tiles[t].release_active := false;
    tiles[t].pc := tiles[t].pc + 1;
  endrule;

  -- sweep

  rule "sweep starts"
    !tiles[t].sweep_active & tiles[t].epoch != tiles[t].floor
  ==>
  begin
    tiles[t].sweep_active := true;
    tiles[t].sweep_start := tiles[t].epoch;
    tiles[t].sweep_set := 0;
  endrule;

  rule "sweep op"
    tiles[t].sweep_active
  ==>
  var w: frame_index_t;
  begin
    for way: way_t do
      w := frame_of(tiles[t].sweep_set, way);
      if tiles[t].frames[w].valid & tiles[t].frames[w].clean_valid & !tiles[t].frames[w].pending
         & tiles[t].frames[w].epoch != tiles[t].epoch then
        clear_clean(t, w);
      endif;
    endfor;
    if tiles[t].sweep_set = set_count - 1 then
      tiles[t].floor := tiles[t].sweep_start;
      tiles[t].sweep_active := false;
      undefine tiles[t].sweep_start;
      undefine tiles[t].sweep_set;
    else
      tiles[t].sweep_set := tiles[t].sweep_set + 1;
    endif;
  endrule;

  -- write-back engine

  rule "claim"
    tiles[t].fifo_used > 0
    & wb_used(t) + tiles[t].wb_reserved < wb_count
    & (tiles[t].release_active
       | tiles[t].fifo_used = fifo_count
       | (op_kind(scenario, t, tiles[t].pc) = op_store
          & tiles[t].fifo_used + tiles[t].fifo_reserved = fifo_count))
    & !set_parked(t, set_of(tiles[t].fifo[0].line))
    & (claim_may_capture(t, tiles[t].fifo[0].way)
       | (tiles[t].release_active & tiles[t].fifo_used > 1))
  ==>
  var w: frame_index_t;
  var m: mshr_t;
  var entry: fifo_entry_t;
  begin
    w := tiles[t].fifo[0].way;
    if !claim_may_capture(t, w) then
      -- a drain moves the line to the tail
      entry := tiles[t].fifo[0];
      fifo_remove(t, 0);
      fifo_push(t, entry.way, entry.line);
    elsif tiles[t].frames[w].pending & tiles[t].mshrs[find_mshr(t, w)].state = read_sent then
      -- the fill still merges under the mask, so only the fifo entry goes
      m := find_mshr(t, w);
      cover "claim writes back a pending frame" true;
      wb_capture(t, tiles[t].frames[w].line, tiles[t].frames[w].value);
      tiles[t].mshrs[m].written_back := true;
      fifo_remove(t, 0);
    else
      cover "claim of a frame pending for its replays" tiles[t].frames[w].pending;
      wb_capture(t, tiles[t].frames[w].line, tiles[t].frames[w].value);
      tiles[t].frames[w].dirty := false;
      if !tiles[t].frames[w].clean_valid then
        undefine tiles[t].frames[w].value;
      endif;
      fifo_remove(t, 0);
    endif;
  endrule;

  ruleset w: wb_t do
    rule "send write"
      tiles[t].wb[w].valid & tiles[t].request_used < queue_count
      & !write_held(t, w)
    ==>
    var message: message_t;
    begin
      message.kind := msg_write;
      message.line := tiles[t].wb[w].line;
      message.value := tiles[t].wb[w].value;
      undefine message.mshr;
      send(t, message);
      tiles[t].writes_unacked := tiles[t].writes_unacked + 1;
      undefine tiles[t].wb[w];
      tiles[t].wb[w].valid := false;
    endrule;
  endruleset;

  -- mshr file

  ruleset m: mshr_t do
    rule "send read"
      tiles[t].mshrs[m].valid & tiles[t].mshrs[m].state = read_wait
      & tiles[t].request_used < queue_count
      & !wb_holds(t, tiles[t].mshrs[m].line)
      & !older_load_unanswered(t, tiles[t].mshrs[m].epoch, tiles[t].mshrs[m].old)
    ==>
    var message: message_t;
    var w: frame_index_t;
    begin
      w := tiles[t].mshrs[m].way;
      cover "read of a dirty line sent after an acquire, during a drain"
        tiles[t].frames[w].dirty & tiles[t].release_active
        & older(t, tiles[t].mshrs[m].epoch, tiles[t].mshrs[m].old, tiles[t].epoch, false);
      message.kind := msg_read;
      message.line := tiles[t].mshrs[m].line;
      undefine message.value;
      message.mshr := m;
      send(t, message);
      tiles[t].mshrs[m].state := read_sent;
    endrule;

    rule "replay or free"
      tiles[t].mshrs[m].valid & tiles[t].mshrs[m].state = filled
    ==>
    var next: 0..park_count;
    var group: group_t;
    var w: frame_index_t;
    begin
      w := tiles[t].mshrs[m].way;
      next := park_count;
      for p: park_t do
        if next = park_count & p < tiles[t].park_used then
          if !tiles[t].parks[p].on_set & tiles[t].parks[p].mshr = m then
            next := p;
          endif;
        endif;
      endfor;

      if next = park_count then
        -- leave pending
        assert !tiles[t].mshrs[m].written_back "mshr freed with its line written back";
        tiles[t].frames[w].pending := false;
        if tiles[t].frames[w].clean_valid then
          if tiles[t].mshrs[m].old | tiles[t].frames[w].epoch != tiles[t].epoch then
            clear_clean(t, w);
          endif;
        endif;
        undefine tiles[t].mshrs[m];
        tiles[t].mshrs[m].valid := false;
      else
        group := tiles[t].parks[next];
        unpark(t, next);
        if group.kind = op_store then
          assert replay_parked_stores | same_epoch(group.epoch, group.old, tiles[t].mshrs[m].epoch, tiles[t].mshrs[m].old)
                 "parked store dropped across an acquire";
          tiles[t].fifo_reserved := tiles[t].fifo_reserved - 1;
          store_into(t, w, group.value);
        elsif same_epoch(group.epoch, group.old, tiles[t].mshrs[m].epoch, tiles[t].mshrs[m].old) then
          assert tiles[t].frames[w].dirty | tiles[t].frames[w].clean_valid "replay misses";
          answer(t, group.slot, tiles[t].frames[w].value);
        else
          -- new read with the group's epoch, the group becomes primary
          assert !tiles[t].mshrs[m].written_back "re-request of a written-back line";
          tiles[t].mshrs[m].epoch := group.epoch;
          tiles[t].mshrs[m].old := group.old;
          tiles[t].mshrs[m].state := read_wait;
          tiles[t].mshrs[m].primary := group.slot;
          clear_clean(t, w);
        endif;
      endif;
    endrule;
  endruleset;

  ruleset set: set_t do
  rule "set-parked group replays"
    set_parked(t, set) & set_replay_ready(t, set)
  ==>
  var first: park_t;
  var group: group_t;
  begin
    first := first_set_parked(t, set);
    group := tiles[t].parks[first];
    unpark(t, first);
    if group.kind = op_store then
      tiles[t].fifo_reserved := tiles[t].fifo_reserved - 1;
    elsif keep_set_park_credits then
      tiles[t].mshr_reserved := tiles[t].mshr_reserved - 1;
    endif;
    if keep_set_park_credits then
      tiles[t].wb_reserved := tiles[t].wb_reserved - 1;
    endif;
    perform(t, group);
  endrule;
  endruleset;

  -- responses

  ruleset r: queue_t do
    rule "response arrives"
      r < tiles[t].response_used
    ==>
    var message: message_t;
    var m: mshr_t;
    var w: frame_index_t;
    begin
      message := tiles[t].responses[r];
      for q: queue_t do
        if q >= r & q + 1 < tiles[t].response_used then
          tiles[t].responses[q] := tiles[t].responses[q + 1];
        endif;
      endfor;
      tiles[t].response_used := tiles[t].response_used - 1;
      undefine tiles[t].responses[tiles[t].response_used];

      if message.kind = msg_ack then
        assert tiles[t].writes_unacked > 0 "unexpected write ack";
        tiles[t].writes_unacked := tiles[t].writes_unacked - 1;
      else
        m := message.mshr;
        assert tiles[t].mshrs[m].valid & tiles[t].mshrs[m].state = read_sent
               & tiles[t].mshrs[m].line = message.line "unexpected read data";
        w := tiles[t].mshrs[m].way;

        -- fill under the dirty mask, answer the primary
        if !tiles[t].frames[w].dirty then
          tiles[t].frames[w].value := message.value;
        endif;
        tiles[t].frames[w].clean_valid := true;
        tiles[t].frames[w].epoch := tiles[t].mshrs[m].epoch;
        answer(t, tiles[t].mshrs[m].primary, tiles[t].frames[w].value);
        if tiles[t].mshrs[m].written_back then
          cover "fill clears a written-back mask" true;
          tiles[t].frames[w].dirty := false;
          tiles[t].mshrs[m].written_back := false;
        endif;
        tiles[t].mshrs[m].state := filled;
        undefine tiles[t].mshrs[m].primary;
      endif;
    endrule;
  endruleset;

  -- shared L2, in order per block

  ruleset q: queue_t do
    rule "L2 performs a request"
      q < tiles[t].request_used & tiles[t].response_used < queue_count
      & !exists p: queue_t do p < q & tiles[t].requests[p].line = tiles[t].requests[q].line endexists
    ==>
    var message: message_t;
    var response: message_t;
    begin
      message := tiles[t].requests[q];
      for p: queue_t do
        if p >= q & p + 1 < tiles[t].request_used then
          tiles[t].requests[p] := tiles[t].requests[p + 1];
        endif;
      endfor;
      tiles[t].request_used := tiles[t].request_used - 1;
      undefine tiles[t].requests[tiles[t].request_used];

      response := message;
      if message.kind = msg_read then
        response.kind := msg_data;
        response.value := memory[message.line];
      else
        memory[message.line] := message.value;
        response.kind := msg_ack;
        undefine response.value;
      endif;
      tiles[t].responses[tiles[t].response_used] := response;
      tiles[t].response_used := tiles[t].response_used + 1;
    endrule;
  endruleset;

endruleset;

rule "programs finish and start again"
  quiescent()
==>
begin
  reset_all(scenario);
endrule;

-- checks

invariant "no forbidden message-passing outcome"
  !(!isundefined(tiles[1].regs[flag_slot()]) & !isundefined(tiles[1].regs[data_slot()])
    & tiles[1].regs[flag_slot()] = 1 & tiles[1].regs[data_slot()] != memory_final(scenario));

invariant "dirty frame in the fifo exactly once"
  forall t: tile_t do forall w: frame_index_t do
    (tiles[t].frames[w].valid & tiles[t].frames[w].dirty & !written_back(t, w))
    = exists f: fifo_t do f < tiles[t].fifo_used & tiles[t].fifo[f].way = w endexists
  endforall endforall
  & forall t: tile_t do forall f: fifo_t do forall g: fifo_t do
    f < g & g < tiles[t].fifo_used -> tiles[t].fifo[f].way != tiles[t].fifo[g].way
  endforall endforall endforall;

invariant "written-back flag only while the read is outstanding"
  forall t: tile_t do forall m: mshr_t do
    tiles[t].mshrs[m].valid & tiles[t].mshrs[m].written_back
    -> tiles[t].mshrs[m].state = read_sent
       & tiles[t].frames[tiles[t].mshrs[m].way].pending & tiles[t].frames[tiles[t].mshrs[m].way].dirty
  endforall endforall;

invariant "no two mshrs hold one line"
  forall t: tile_t do forall m: mshr_t do forall n: mshr_t do
    m != n & tiles[t].mshrs[m].valid & tiles[t].mshrs[n].valid
    -> tiles[t].mshrs[m].line != tiles[t].mshrs[n].line
  endforall endforall endforall;

invariant "pending frames and mshrs agree"
  forall t: tile_t do forall w: frame_index_t do
    tiles[t].frames[w].pending
    = exists m: mshr_t do tiles[t].mshrs[m].valid & tiles[t].mshrs[m].way = w
                          & tiles[t].mshrs[m].line = tiles[t].frames[w].line endexists
  endforall endforall;

invariant "credits within bounds"
  forall t: tile_t do
    tiles[t].fifo_used + tiles[t].fifo_reserved <= fifo_count
    & mshrs_used(t) + tiles[t].mshr_reserved <= mshr_count
    & wb_used(t) + tiles[t].wb_reserved <= wb_count
  endforall;

liveness "every program and release completes"
  quiescent();
