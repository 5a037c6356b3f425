-- Knighton-LLC slice tag pipeline, cycle by cycle

-- One rule is one clock cycle. Its parameters are what the outside world does in
-- that cycle: whether ingress offers a new request (and what it is), whether
-- memory returns the fill (data or error), accepts the write or returns B, and
-- whether the port drains the response FIFO. Two lines share one set of one way,
-- and a miss that finds the way pending is served without allocation.
-- A third line sits in another set of the same bank. It stays resident and is
-- only read, so its hits meet a fill merge at the response FIFO and use the bank
-- beside a read-modify-write.

-- Requests form one stream in age order, so every pair of requests to a line
-- must keep its order, which is stricter than per-ID order.

const
  NUM_OPS: 4;
  LIST_DEPTH: 2;
  QUEUE_DEPTH: 3;
  BANK_DEPTH: 3;
  FIFO_DEPTH: 2;
  RMW_CYCLES: 2;
  REPLAY_LIMIT: 4;

type
  line_t: scalarset(2);
  op_t: 0..NUM_OPS-1;
  op_count_t: 0..NUM_OPS;
  value_t: 0..NUM_OPS;
  list_index_t: 0..LIST_DEPTH-1;
  list_count_t: 0..LIST_DEPTH;
  queue_index_t: 0..QUEUE_DEPTH-1;
  queue_count_t: 0..QUEUE_DEPTH;
  bank_index_t: 0..BANK_DEPTH-1;
  bank_count_t: 0..BANK_DEPTH;
  fifo_count_t: 0..FIFO_DEPTH;
  rmw_count_t: 0..RMW_CYCLES;
  streak_t: 0..REPLAY_LIMIT;

  kind_t: enum { READ, WRITE_FULL, WRITE_PARTIAL, READ_FAR };

  fill_t: enum { FILL_NONE, FILL_DATA, FILL_ERROR };

  request_status_t: enum { REQ_IDLE, REQ_PICKED, REQ_COMMITTED, REQ_DONE };

  request_t: record
    status: request_status_t;
    kind: kind_t;
    line: line_t;
    expect: value_t;
  end;

  -- T2 lookups, carried into T3
  lookup_t: record
    hit: boolean;
    pending: boolean;
    no_allocate: boolean;
    open: boolean;
    list_full: boolean;
    victim_valid: boolean;
    victim_dirty: boolean;
    victim_pending: boolean;
    forward: boolean;
    tracked: boolean;
    rmw: boolean;
    behind: boolean;
  end;

  decision_t: enum {
    DEC_REPLAY,
    DEC_APPEND,
    DEC_HIT_READ,
    DEC_HIT_WRITE,
    DEC_HIT_RMW,
    DEC_ALLOCATE_WRITE,
    DEC_MISS,
    DEC_MISS_FORWARD,
    DEC_WRITE_AROUND,
    DEC_INVALIDATE
  };

  cause_t: enum {
    CAUSE_BEHIND,
    CAUSE_MSHR_FULL,
    CAUSE_LIST_FULL,
    CAUSE_IN_MERGE,
    CAUSE_WRITE_BACK_FULL,
    CAUSE_RESPONSE_FULL,
    CAUSE_RMW,
    CAUSE_NO_WRITE_ENTRY,
    CAUSE_TRACKED
  };

  -- An injected invalidation has no op. Its line is the MSHR's.
  early_stage_t: record
    valid: boolean;
    invalidate: boolean;
    op: op_t;
    poisoned: boolean;
  end;

  decide_stage_t: record
    valid: boolean;
    invalidate: boolean;
    op: op_t;
    poisoned: boolean;
    lookup: lookup_t;
  end;

  commit_stage_t: record
    valid: boolean;
    op: op_t;
    far: boolean;
    line: line_t;
    decision: decision_t;
    cause: cause_t;
    allocate: boolean;
    evicts: boolean;
  end;

  queue_entry_t: record
    valid: boolean;
    op: op_t;
    cause: cause_t;
  end;

  way_t: record
    valid: boolean;
    line: line_t;
    dirty: boolean;
  end;

  mshr_state_t: enum {
    MSHR_FREE,
    MSHR_ISSUE,
    MSHR_WAIT_FILL,
    MSHR_FORWARD,
    MSHR_MERGE,
    MSHR_FILL_WRITE,
    MSHR_INVALIDATE,
    MSHR_INVALIDATE_SENT
  };

  mshr_entry_t: record
    state: mshr_state_t;
    line: line_t;
    allocate: boolean;
    count: list_count_t;
    list: array[list_index_t] of op_t;
    position: list_count_t;
    data: value_t;
    failed: boolean;
  end;

  write_back_state_t: enum { WB_FREE, WB_WAIT_DATA, WB_HELD, WB_SENT };

  write_back_entry_t: record
    state: write_back_state_t;
    line: line_t;
    data: value_t;
    full: boolean;
  end;

  tracker_state_t: enum { TRK_FREE, TRK_WAIT_W, TRK_WAIT_B };

  tracker_entry_t: record
    state: tracker_state_t;
    line: line_t;
  end;

  bank_access_kind_t: enum { BANK_READ, BANK_WRITE, BANK_RMW, BANK_VICTIM_READ };

  bank_access_t: record
    kind: bank_access_kind_t;
    op: op_t;
    far: boolean;
    line: line_t;
  end;

  rmw_t: record
    busy: boolean;
    op: op_t;
    line: line_t;
    countdown: rmw_count_t;
  end;

var
  request: array[op_t] of request_t;
  issued: op_count_t;

  t1: early_stage_t;
  t2: early_stage_t;
  t3: decide_stage_t;
  t4: commit_stage_t;
  t5: commit_stage_t;

  queue: array[queue_index_t] of queue_entry_t;
  mshr_owner: op_t;
  write_back_owner: op_t;

  way: way_t;
  row: value_t;
  mshr: mshr_entry_t;
  read_outstanding: boolean;
  write_back: write_back_entry_t;
  tracker: tracker_entry_t;

  bank_count: bank_count_t;
  bank: array[bank_index_t] of bank_access_t;
  rmw: rmw_t;

  fifo_reserved: fifo_count_t;
  fifo_ready: fifo_count_t;

  memory: array[line_t] of value_t;
  latest: array[line_t] of value_t;
  intake_open: boolean;
  replay_streak: streak_t;
  finished: boolean;

-- Helpers

function value_of(op: op_t): value_t;
begin
  return op + 1;
end;

function line_of(op: op_t): line_t;
begin
  return request[op].line;
end;

function is_write(op: op_t): boolean;
begin
  return request[op].kind = WRITE_FULL | request[op].kind = WRITE_PARTIAL;
end;

function is_far(op: op_t): boolean;
begin
  return request[op].kind = READ_FAR;
end;

function same_line(a: op_t; b: op_t): boolean;
begin
  if is_far(a) | is_far(b) then
    return is_far(a) & is_far(b);
  end;
  return line_of(a) = line_of(b);
end;

function fifo_free(): fifo_count_t;
begin
  return FIFO_DEPTH - fifo_reserved - fifo_ready;
end;

function queue_used(): queue_count_t;
var used: queue_count_t;
begin
  used := 0;
  for q: queue_index_t do
    if queue[q].valid then
      used := used + 1;
    end;
  end;
  return used;
end;

-- Operations that can still enter the replay queue
function pipe_used(): 0..4;
var used: 0..4;
begin
  used := 0;
  if t1.valid then if !t1.invalidate then used := used + 1; end; end;
  if t2.valid then if !t2.invalidate then used := used + 1; end; end;
  if t3.valid then if !t3.invalidate then used := used + 1; end; end;
  if t4.valid then if t4.decision != DEC_INVALIDATE then used := used + 1; end; end;
  return used;
end;

-- A real op in an early stage, younger than op and on its line
function younger_same_line(stage: early_stage_t; op: op_t): boolean;
begin
  if stage.valid then
    if !stage.invalidate then
      return same_line(stage.op, op) & stage.op > op;
    end;
  end;
  return false;
end;

function mshr_of(line: line_t): boolean;
begin
  return mshr.state != MSHR_FREE & mshr.line = line;
end;

function mshr_open(): boolean;
begin
  return mshr.state = MSHR_ISSUE | mshr.state = MSHR_WAIT_FILL | mshr.state = MSHR_FORWARD;
end;

function fill_accepted(): boolean;
begin
  return mshr.state = MSHR_MERGE | mshr.state = MSHR_FILL_WRITE
       | mshr.state = MSHR_INVALIDATE | mshr.state = MSHR_INVALIDATE_SENT;
end;

function way_pending(): boolean;
begin
  return way.valid & mshr_of(way.line) & mshr.allocate;
end;

function rmw_on(line: line_t): boolean;
begin
  if rmw.busy then
    if rmw.line = line then
      return true;
    end;
  end;
  for b: bank_index_t do
    if b < bank_count then
      if bank[b].kind = BANK_RMW then
        if bank[b].line = line then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function older_entry_queued(op: op_t): boolean;
begin
  for q: queue_index_t do
    if queue[q].valid then
      if same_line(queue[q].op, op) & queue[q].op < op then
        return true;
      end;
    end;
  end;
  return false;
end;

function write_back_holds(line: line_t): boolean;
begin
  return write_back.state != WB_FREE & write_back.line = line;
end;

-- only an entry with the whole line can forward
function write_back_forwards(line: line_t): boolean;
begin
  return write_back_holds(line) & write_back.full;
end;

-- The write-back entry is pinned from the T2 match until the forward copy.
function write_back_pinned(): boolean;
begin
  if t2.valid then
    if !t2.invalidate then
      if !is_far(t2.op) then
        if write_back_forwards(line_of(t2.op)) then
          return true;
        end;
      end;
    end;
  end;
  if t3.valid then
    if !t3.invalidate then
      if t3.lookup.forward then
        return true;
      end;
    end;
  end;
  if t4.valid then
    if t4.decision = DEC_MISS_FORWARD then
      return true;
    end;
  end;
  if t5.valid then
    if t5.decision = DEC_MISS_FORWARD then
      return true;
    end;
  end;
  return mshr.state = MSHR_FORWARD;
end;

-- T2 lookup against the tables as they stand in this cycle. The op in T1 may
-- have just left the replay queue, so it counts as a queued entry.
function lookup(op: op_t): lookup_t;
var result: lookup_t; line: line_t;
begin
  if is_far(op) then
    result.hit := true;
    result.pending := false;
    result.no_allocate := false;
    result.open := false;
    result.list_full := false;
    result.victim_valid := false;
    result.victim_dirty := false;
    result.victim_pending := false;
    result.forward := false;
    result.tracked := false;
    result.rmw := false;
    result.behind := older_entry_queued(op);
    if t1.valid then
      if !t1.invalidate then
        if is_far(t1.op) & t1.op < op then
          result.behind := true;
        end;
      end;
    end;
    return result;
  end;

  line := line_of(op);
  result.hit := way.valid & way.line = line;
  result.pending := mshr_of(line);
  result.no_allocate := result.pending & !mshr.allocate;
  result.open := result.pending & mshr_open();
  result.list_full := result.pending & mshr.count = LIST_DEPTH;
  result.victim_valid := way.valid;
  result.victim_dirty := way.valid & way.dirty;
  result.victim_pending := way_pending();
  result.forward := write_back_forwards(line);
  result.tracked := tracker.state != TRK_FREE & tracker.line = line;
  result.rmw := rmw_on(line);
  result.behind := older_entry_queued(op);
  if t1.valid then
    if !t1.invalidate then
      if same_line(t1.op, op) & t1.op < op then
        result.behind := true;
      end;
    end;
  end;
  return result;
end;

-- T3 correction: the op in T5 committed after the T2 lookup, the op in T4
-- commits in this cycle. Written for a list depth of two.
function correct(result: lookup_t; op: op_t; ahead: commit_stage_t): lookup_t;
var fixed: lookup_t; line: line_t;
begin
  fixed := result;
  if !ahead.valid then
    return fixed;
  end;

  -- the other set only matters to its own line
  if ahead.far | is_far(op) then
    if ahead.far & is_far(op) & ahead.decision = DEC_REPLAY & ahead.op < op then
      fixed.behind := true;
    end;
    return fixed;
  end;
  line := line_of(op);

  switch ahead.decision
  case DEC_REPLAY:
    if ahead.line = line & ahead.op < op then
      fixed.behind := true;
    end;

  case DEC_APPEND:
    if ahead.line = line then
      fixed.list_full := true;
    end;

  case DEC_HIT_WRITE, DEC_HIT_RMW:
    if ahead.line = line then
      fixed.rmw := fixed.rmw | ahead.decision = DEC_HIT_RMW;
    else
      fixed.victim_dirty := true;
    end;

  case DEC_WRITE_AROUND:
    if ahead.line = line then
      fixed.tracked := true;
      fixed.forward := false;
    end;

  case DEC_MISS, DEC_MISS_FORWARD:
    if !ahead.allocate then
      if ahead.line = line then
        fixed.pending := true;
        fixed.no_allocate := true;
        fixed.open := true;
        fixed.list_full := false;
      end;
      return fixed;
    end;
    if ahead.line = line then
      fixed.hit := true;
      fixed.pending := true;
      fixed.no_allocate := false;
      fixed.open := true;
      fixed.list_full := false;
    else
      -- our line, if it was in the way, is the victim
      if fixed.hit & ahead.evicts then
        fixed.tracked := true;
        fixed.forward := false;
      end;
      fixed.hit := false;
      fixed.victim_valid := true;
      fixed.victim_dirty := request[ahead.op].kind = WRITE_PARTIAL;
      fixed.victim_pending := true;
    end;

  case DEC_ALLOCATE_WRITE:
    if ahead.line = line then
      fixed.hit := true;
    else
      if fixed.hit & ahead.evicts then
        fixed.tracked := true;
        fixed.forward := false;
      end;
      fixed.hit := false;
      fixed.victim_valid := true;
      fixed.victim_dirty := true;
      fixed.victim_pending := false;
    end;

  case DEC_INVALIDATE:
    if ahead.line = line then
      fixed.hit := false;
      fixed.pending := false;
      fixed.open := false;
      fixed.list_full := false;
    else
      fixed.victim_valid := false;
      fixed.victim_dirty := false;
      fixed.victim_pending := false;
    end;

  else
  end;
  return fixed;
end;

function decide(op: op_t; poisoned: boolean; seen: lookup_t): commit_stage_t;
var result: commit_stage_t; kind: kind_t;
begin
  result.valid := true;
  result.op := op;
  result.far := is_far(op);
  if result.far then
    undefine result.line;
  else
    result.line := line_of(op);
  end;
  result.decision := DEC_REPLAY;
  result.allocate := true;
  result.evicts := false;
  kind := request[op].kind;

  if poisoned | seen.behind then
    result.cause := CAUSE_BEHIND;
  elsif seen.pending then
    if seen.no_allocate & is_write(op) then
      result.cause := CAUSE_NO_WRITE_ENTRY;
    elsif !seen.open then
      result.cause := CAUSE_IN_MERGE;
    elsif seen.list_full then
      result.cause := CAUSE_LIST_FULL;
    else
      result.decision := DEC_APPEND;
    end;
  elsif seen.hit then
    if seen.rmw then
      result.cause := CAUSE_RMW;
    elsif kind = READ | kind = READ_FAR then
      result.decision := DEC_HIT_READ;
    elsif kind = WRITE_FULL then
      result.decision := DEC_HIT_WRITE;
    else
      result.decision := DEC_HIT_RMW;
    end;
  elsif seen.victim_pending & is_write(op) then
    -- no candidate way: served without allocation
    result.decision := DEC_WRITE_AROUND;
  elsif kind = WRITE_FULL then
    result.decision := DEC_ALLOCATE_WRITE;
    result.evicts := seen.victim_dirty;
  elsif seen.forward then
    result.decision := DEC_MISS_FORWARD;
    result.allocate := !seen.victim_pending;
    result.evicts := !seen.victim_pending & seen.victim_dirty;
  elsif seen.tracked then
    result.cause := CAUSE_TRACKED;
  else
    result.decision := DEC_MISS;
    result.allocate := !seen.victim_pending;
    result.evicts := !seen.victim_pending & seen.victim_dirty;
  end;

  if result.decision != DEC_REPLAY then
    undefine result.cause;
  end;
  return result;
end;

-- Replay-queue readiness: ages first, then the wake condition as a level
function entry_ready(q: queue_index_t): boolean;
var op: op_t; line: line_t;
begin
  op := queue[q].op;
  if older_entry_queued(op) then
    return false;
  end;
  if !is_far(op) then
    line := line_of(op);
  end;
  switch queue[q].cause
  case CAUSE_BEHIND:
    return true;
  case CAUSE_MSHR_FULL:
    return (mshr.state = MSHR_FREE | fill_accepted())
         & (isundefined(mshr_owner) | mshr_owner = op);
  case CAUSE_LIST_FULL, CAUSE_IN_MERGE:
    return !mshr_of(line) | (mshr_open() & mshr.count < LIST_DEPTH);
  case CAUSE_WRITE_BACK_FULL:
    return write_back.state = WB_FREE & tracker.state = TRK_FREE
         & (isundefined(write_back_owner) | write_back_owner = op);
  case CAUSE_RESPONSE_FULL:
    return fifo_free() > 0;
  case CAUSE_RMW:
    return !rmw_on(line);
  case CAUSE_NO_WRITE_ENTRY:
    return !mshr_of(line) | mshr.allocate;
  case CAUSE_TRACKED:
    return !(tracker.state != TRK_FREE & tracker.line = line)
         | ((write_back.state = WB_HELD | write_back.state = WB_SENT) & write_back.line = line
            & write_back.full);
  end;
  return false;
end;

-- Replay rule 4: the oldest queued op waiting on the cause, NUM_OPS if none
function oldest_waiter(cause: cause_t): op_count_t;
var best_age: op_count_t;
begin
  best_age := NUM_OPS;
  for q: queue_index_t do
    if queue[q].valid then
      if queue[q].cause = cause & queue[q].op < best_age then
        best_age := queue[q].op;
      end;
    end;
  end;
  return best_age;
end;

function ready_entry_exists(): boolean;
begin
  return exists q: queue_index_t do queue[q].valid & entry_ready(q) end;
end;

-- Replay rule 3, counted exactly: a free entry for every op that can still replay
function admission_open(): boolean;
begin
  return QUEUE_DEPTH - queue_used() >= pipe_used() + 1;
end;

function merge_wants_entry(): boolean;
begin
  return mshr.state = MSHR_MERGE & mshr.position < mshr.count;
end;

function all_done(): boolean;
begin
  return (forall o: op_t do request[o].status = REQ_DONE end)
       & !t1.valid & !t2.valid & !t3.valid & !t4.valid & !t5.valid
       & (forall q: queue_index_t do !queue[q].valid end)
       & mshr.state = MSHR_FREE & write_back.state = WB_FREE & tracker.state = TRK_FREE
       & bank_count = 0 & !rmw.busy & fifo_reserved = 0 & fifo_ready = 0;
end;

-- Responses and the ghost order

procedure answer(op: op_t; data: value_t; from_merge: boolean; failed: boolean);
var line: line_t;
begin
  if request[op].status != REQ_COMMITTED then
    error "response for a request that is not waiting";
  end;
  if is_far(op) then
    if data != 0 then
      error "read of the other set returns a wrong value";
    end;
  elsif !failed then
    line := line_of(op);
    if is_write(op) then
      if from_merge then
        latest[line] := value_of(op);
      end;
    else
      if from_merge then
        if data != latest[line] then
          error "read from the fill merge does not return the latest write";
        end;
      else
        if data != request[op].expect then
          error "read hit does not return the latest write";
        end;
      end;
    end;
  end;
  request[op].status := REQ_DONE;
  undefine request[op].kind;
  undefine request[op].line;
  undefine request[op].expect;
end;

procedure check_order(op: op_t);
begin
  for older: op_t do
    if older < op then
      if request[older].status = REQ_PICKED then
        if same_line(older, op) then
          error "same-line order broken";
        end;
      end;
    end;
  end;
end;

procedure push_bank(kind: bank_access_kind_t; stage: commit_stage_t);
begin
  if bank_count = BANK_DEPTH then
    error "bank queue overflow";
  end;
  bank[bank_count].kind := kind;
  bank[bank_count].op := stage.op;
  bank[bank_count].far := stage.far;
  if stage.far then
    undefine bank[bank_count].line;
  else
    bank[bank_count].line := stage.line;
  end;
  bank_count := bank_count + 1;
end;

procedure pop_bank();
begin
  for b: bank_index_t do
    if b + 1 < bank_count then
      bank[b] := bank[b + 1];
    end;
  end;
  bank_count := bank_count - 1;
  undefine bank[bank_count];
end;

procedure clear_stage(var stage: commit_stage_t);
begin
  stage.valid := false;
  undefine stage.op;
  undefine stage.far;
  undefine stage.line;
  undefine stage.decision;
  undefine stage.cause;
  undefine stage.allocate;
  undefine stage.evicts;
end;

procedure clear_mshr();
begin
  mshr.state := MSHR_FREE;
  undefine mshr.line;
  mshr.count := 0;
  undefine mshr.list;
  undefine mshr.position;
  undefine mshr.data;
  undefine mshr.failed;
  undefine mshr.allocate;
end;

-- One clock cycle

ruleset offer: boolean; kind: kind_t; line: line_t;
        fill: fill_t; write_event: boolean; drain: boolean do
  rule "clock"
    (fill = FILL_NONE | read_outstanding)
    & (!write_event | (tracker.state = TRK_WAIT_W & write_back.state = WB_HELD)
                    | tracker.state = TRK_WAIT_B)
    & (!drain | fifo_ready > 0)
    & (offer | kind = READ)
    & (!offer | (intake_open & issued < NUM_OPS))
  ==>
  var
    seen: lookup_t;
    next_t3: decide_stage_t;
    next_t4: commit_stage_t;
    commit: commit_stage_t;
    replay: boolean;
    cause: cause_t;
    merge_takes: boolean;
    merge_waits: boolean;
    fifo_left: fifo_count_t;
    t4_line: line_t;
    t4_op: op_t;
    picked: boolean;
    from_queue: boolean;
    inject: boolean;
    picked_op: op_t;
    pick_index: queue_index_t;
    best_age: op_count_t;
    placed: boolean;
    head: bank_access_t;
    op: op_t;
    pinned: boolean;
    write_accept: boolean;
    write_response: boolean;
    rmw_writes: boolean;
    head_runs: boolean;
    cooperative: boolean;
    progress: boolean;
  begin
    pinned := write_back_pinned();
    -- an injected invalidation moving down the pipe is progress
    progress := (t1.valid & t1.invalidate) | (t2.valid & t2.invalidate)
              | (t3.valid & t3.invalidate);
    cooperative := (fill != FILL_NONE) = read_outstanding
                 & write_event = ((tracker.state = TRK_WAIT_W & write_back.state = WB_HELD)
                                  | tracker.state = TRK_WAIT_B)
                 & drain = (fifo_ready > 0);

    -- Ingress pick from the state at the start of the cycle: ready replays
    -- (oldest first), then an injected invalidation, then a new request
    picked := false;
    from_queue := false;
    inject := false;
    best_age := NUM_OPS;
    for q: queue_index_t do
      if queue[q].valid then
        if entry_ready(q) & queue[q].op < best_age then
          best_age := queue[q].op;
          pick_index := q;
          picked := true;
          from_queue := true;
        end;
      end;
    end;
    if picked then
      picked_op := queue[pick_index].op;
    elsif mshr.state = MSHR_INVALIDATE then
      inject := true;
    elsif offer then
      picked := true;
      progress := true;
      picked_op := issued;
    end;

    -- T2 lookup
    if t2.valid then
      next_t3.valid := true;
      next_t3.invalidate := t2.invalidate;
      if t2.invalidate then
        undefine next_t3.op;
        undefine next_t3.poisoned;
        undefine next_t3.lookup;
      else
        next_t3.op := t2.op;
        next_t3.poisoned := t2.poisoned;
        next_t3.lookup := lookup(t2.op);
      end;
    else
      next_t3.valid := false;
      undefine next_t3.invalidate;
      undefine next_t3.op;
      undefine next_t3.poisoned;
      undefine next_t3.lookup;
    end;

    -- T3 decision
    if t3.valid then
      if t3.invalidate then
        next_t4.valid := true;
        undefine next_t4.op;
        next_t4.far := false;
        next_t4.line := mshr.line;
        next_t4.decision := DEC_INVALIDATE;
        undefine next_t4.cause;
        next_t4.allocate := false;
        next_t4.evicts := false;
      else
        seen := correct(t3.lookup, t3.op, t5);
        seen := correct(seen, t3.op, t4);
        next_t4 := decide(t3.op, t3.poisoned, seen);
      end;
    else
      clear_stage(next_t4);
    end;

    -- The fill merge takes a response entry ahead of T4
    merge_takes := merge_wants_entry() & fifo_free() > 0;
    merge_waits := merge_wants_entry() & fifo_free() = 0;
    fifo_left := fifo_free();
    if merge_takes then
      fifo_left := fifo_left - 1;
    end;

    -- T4 commit or replay, against the state of this cycle
    clear_stage(commit);
    if t4.valid then
      replay := false;
      if t4.decision = DEC_REPLAY then
        replay := true;
        cause := t4.cause;
      elsif t4.decision != DEC_INVALIDATE then
        t4_op := t4.op;
        if !t4.far then
          t4_line := line_of(t4_op);
        end;
        switch t4.decision
        case DEC_APPEND:
          if !mshr_of(t4_line) | !mshr_open() then
            replay := true;
            cause := CAUSE_IN_MERGE;
          elsif !mshr.allocate & is_write(t4_op) then
            replay := true;
            cause := CAUSE_NO_WRITE_ENTRY;
          elsif mshr.count = LIST_DEPTH then
            replay := true;
            cause := CAUSE_LIST_FULL;
          end;
        case DEC_HIT_READ, DEC_HIT_WRITE, DEC_HIT_RMW:
          if merge_waits | fifo_left = 0 then
            replay := true;
            cause := CAUSE_RESPONSE_FULL;
          end;
        case DEC_ALLOCATE_WRITE, DEC_WRITE_AROUND:
          if merge_waits | fifo_left = 0 then
            replay := true;
            cause := CAUSE_RESPONSE_FULL;
          elsif (t4.evicts | t4.decision = DEC_WRITE_AROUND)
                & (write_back.state != WB_FREE | tracker.state != TRK_FREE
                   | !(isundefined(write_back_owner) | write_back_owner = t4_op)) then
            replay := true;
            cause := CAUSE_WRITE_BACK_FULL;
          end;
        case DEC_MISS, DEC_MISS_FORWARD:
          if mshr.state != MSHR_FREE
             | !(isundefined(mshr_owner) | mshr_owner = t4_op) then
            replay := true;
            cause := CAUSE_MSHR_FULL;
          elsif t4.evicts & (write_back.state != WB_FREE | tracker.state != TRK_FREE
                 | !(isundefined(write_back_owner) | write_back_owner = t4_op)) then
            replay := true;
            cause := CAUSE_WRITE_BACK_FULL;
          end;
        end;
      end;

      commit := t4;
      if replay then
        commit.decision := DEC_REPLAY;
        commit.cause := cause;
        commit.evicts := false;
      else
        undefine commit.cause;
        progress := true;
      end;
    end;

    -- Asynchronous side, from the state at the start of the cycle

    -- bank: the RMW write, else the oldest tagpipe access (which waits while
    -- its row has an RMW pending), else a fill write
    rmw_writes := false;
    if rmw.busy then
      progress := true;
      if rmw.countdown = 0 then
        rmw_writes := true;
        row := value_of(rmw.op);
        rmw.busy := false;
        undefine rmw.op;
        undefine rmw.line;
        undefine rmw.countdown;
      else
        rmw.countdown := rmw.countdown - 1;
      end;
    end;
    head_runs := false;
    if !rmw_writes & bank_count > 0 then
      head_runs := !rmw.busy | bank[0].far;
    end;
    if head_runs then
      progress := true;
      head := bank[0];
      pop_bank();
      switch head.kind
      case BANK_READ:
        fifo_reserved := fifo_reserved - 1;
        fifo_ready := fifo_ready + 1;
        if head.far then
          answer(head.op, 0, false, false);
        else
          answer(head.op, row, false, false);
        end;
      case BANK_WRITE:
        row := value_of(head.op);
      case BANK_RMW:
        -- acknowledged after the ECC check of the read
        fifo_reserved := fifo_reserved - 1;
        fifo_ready := fifo_ready + 1;
        answer(head.op, row, false, false);
        rmw.busy := true;
        rmw.op := head.op;
        rmw.line := head.line;
        rmw.countdown := RMW_CYCLES - 1;
      case BANK_VICTIM_READ:
        if write_back.state != WB_WAIT_DATA then
          error "victim read without a waiting write-back entry";
        end;
        write_back.data := row;
        write_back.state := WB_HELD;
      end;
    elsif !rmw_writes & !rmw.busy & bank_count = 0 & mshr.state = MSHR_FILL_WRITE then
      progress := true;
      if !way.valid | way.line != mshr.line then
        error "fill write to a way that changed";
      end;
      row := mshr.data;
      clear_mshr();
    end;

    -- fill merge, one list entry per cycle
    if mshr.state = MSHR_MERGE then
      if mshr.position < mshr.count then
        if merge_takes then
          progress := true;
          op := mshr.list[mshr.position];
          if is_write(op) & !mshr.allocate then
            error "write merged into a no-allocate MSHR";
          end;
          if is_write(op) & !mshr.failed then
            mshr.data := value_of(op);
          end;
          fifo_ready := fifo_ready + 1;
          if mshr.failed then
            answer(op, 0, true, true);
          else
            answer(op, mshr.data, true, false);
          end;
          mshr.position := mshr.position + 1;
        end;
      else
        progress := true;
        if !mshr.allocate then
          clear_mshr();
        elsif mshr.failed then
          mshr.state := MSHR_INVALIDATE;
          undefine mshr.data;
        else
          mshr.state := MSHR_FILL_WRITE;
        end;
      end;
    end;

    -- forward copy
    if mshr.state = MSHR_FORWARD & write_back.state != WB_WAIT_DATA then
      progress := true;
      if write_back.state = WB_FREE | write_back.line != mshr.line then
        error "forward copy from an entry that moved";
      end;
      mshr.data := write_back.data;
      mshr.failed := false;
      mshr.state := MSHR_MERGE;
      mshr.position := 0;
    end;

    -- memory
    if fill != FILL_NONE then
      progress := true;
      if mshr.state != MSHR_WAIT_FILL then
        error "fill for an MSHR that is not waiting for one";
      end;
      read_outstanding := false;
      if fill = FILL_DATA then
        mshr.data := memory[mshr.line];
        mshr.failed := false;
      else
        mshr.failed := true;
      end;
      mshr.state := MSHR_MERGE;
      mshr.position := 0;
    end;

    -- With one tracking entry, W acceptance and B never fall in one cycle.
    write_accept := write_event & tracker.state = TRK_WAIT_W;
    write_response := write_event & tracker.state = TRK_WAIT_B;

    if write_accept then
      progress := true;
      if read_outstanding & mshr.line = tracker.line then
        error "write sent while a read of the line is outstanding";
      end;
      memory[write_back.line] := write_back.data;
      tracker.state := TRK_WAIT_B;
      if pinned then
        write_back.state := WB_SENT;
      else
        write_back.state := WB_FREE;
        undefine write_back.line;
        undefine write_back.data;
        undefine write_back.full;
      end;
    elsif write_back.state = WB_SENT & !pinned then
      write_back.state := WB_FREE;
      undefine write_back.line;
      undefine write_back.data;
      undefine write_back.full;
    end;

    if write_response then
      progress := true;
      tracker.state := TRK_FREE;
      undefine tracker.line;
    end;

    if drain then
      progress := true;
      fifo_ready := fifo_ready - 1;
    end;

    -- T5 issue of the op committed last cycle
    if t5.valid & t5.decision != DEC_INVALIDATE then
      op := t5.op;
      switch t5.decision
      case DEC_HIT_READ:
        push_bank(BANK_READ, t5);
      case DEC_HIT_WRITE:
        push_bank(BANK_WRITE, t5);
      case DEC_HIT_RMW:
        push_bank(BANK_RMW, t5);
      case DEC_ALLOCATE_WRITE:
        if t5.evicts then
          push_bank(BANK_VICTIM_READ, t5);
        end;
        push_bank(BANK_WRITE, t5);
      case DEC_MISS:
        if t5.evicts then
          push_bank(BANK_VICTIM_READ, t5);
        end;
        if mshr.state != MSHR_ISSUE then
          error "memory read for an MSHR that is not allocated";
        end;
        if tracker.state != TRK_FREE & tracker.line = t5.line then
          error "memory read while a write to the line is tracked";
        end;
        read_outstanding := true;
        mshr.state := MSHR_WAIT_FILL;
      case DEC_MISS_FORWARD:
        if t5.evicts then
          push_bank(BANK_VICTIM_READ, t5);
        end;
      else
      end;
    end;

    -- T4 effects
    if commit.valid then
      if commit.decision = DEC_REPLAY then
        op := commit.op;
        placed := false;
        for q: queue_index_t do
          if !placed & !queue[q].valid then
            placed := true;
            queue[q].valid := true;
            queue[q].op := op;
            queue[q].cause := commit.cause;
          end;
        end;
        if !placed then
          error "replay queue overflow";
        end;

        -- replay rule 1
        if younger_same_line(t1, op) then
          t1.poisoned := true;
        end;
        if younger_same_line(t2, op) then
          next_t3.poisoned := true;
        end;
        -- The op in T3 corrected its lookup assuming this op commits, so it is
        -- replayed too when it is in the same set and T4 has just overturned
        -- this op's decision to commit.
        if t3.valid & t4.decision != DEC_REPLAY then
          if !t3.invalidate & next_t4.far = commit.far then
            next_t4.decision := DEC_REPLAY;
            next_t4.cause := CAUSE_BEHIND;
            next_t4.evicts := false;
          end;
        end;

        -- replay watchdog, counted only while memory and the port never hold back
        if cooperative & !progress then
          if replay_streak = REPLAY_LIMIT then
            error "replays without progress (livelock)";
          end;
          replay_streak := replay_streak + 1;
        end;

      elsif commit.decision = DEC_INVALIDATE then
        if mshr.state != MSHR_INVALIDATE_SENT | !way.valid | way.line != mshr.line then
          error "injected invalidation finds the way changed";
        end;
        way.valid := false;
        undefine way.line;
        undefine way.dirty;
        clear_mshr();

      else
        op := commit.op;
        check_order(op);
        request[op].status := REQ_COMMITTED;
        if !isundefined(mshr_owner) then
          if mshr_owner = op then
            undefine mshr_owner;
          end;
        end;
        if !isundefined(write_back_owner) then
          if write_back_owner = op then
            undefine write_back_owner;
          end;
        end;

        if commit.evicts then
          if !way.valid | !way.dirty then
            error "eviction of a clean or empty way";
          end;
          write_back.state := WB_WAIT_DATA;
          write_back.line := way.line;
          undefine write_back.data;
          write_back.full := true;
          tracker.state := TRK_WAIT_W;
          tracker.line := way.line;
        end;

        switch commit.decision
        case DEC_APPEND:
          mshr.list[mshr.count] := op;
          mshr.count := mshr.count + 1;
          if is_write(op) then
            way.dirty := true;
          end;

        case DEC_HIT_READ:
          if commit.far then
            request[op].expect := 0;
          else
            if !way.valid | way.line != line_of(op) | way_pending() then
              error "read hit on a way that does not hold the line";
            end;
            request[op].expect := latest[line_of(op)];
          end;
          fifo_reserved := fifo_reserved + 1;

        case DEC_HIT_WRITE:
          if !way.valid | way.line != line_of(op) | way_pending() then
            error "write hit on a way that does not hold the line";
          end;
          latest[line_of(op)] := value_of(op);
          way.dirty := true;
          fifo_ready := fifo_ready + 1;
          answer(op, 0, false, false);

        case DEC_HIT_RMW:
          if !way.valid | way.line != line_of(op) | way_pending() then
            error "partial write hit on a way that does not hold the line";
          end;
          latest[line_of(op)] := value_of(op);
          way.dirty := true;
          fifo_reserved := fifo_reserved + 1;

        case DEC_ALLOCATE_WRITE:
          if way_pending() then
            error "allocation evicts a pending way";
          end;
          if mshr_of(line_of(op)) | (way.valid & way.line = line_of(op)) then
            error "line allocated twice";
          end;
          way.valid := true;
          way.line := line_of(op);
          way.dirty := true;
          latest[line_of(op)] := value_of(op);
          fifo_ready := fifo_ready + 1;
          answer(op, 0, false, false);

        case DEC_WRITE_AROUND:
          if mshr_of(line_of(op)) | (way.valid & way.line = line_of(op)) then
            error "write-around of a line that the cache holds";
          end;
          write_back.state := WB_HELD;
          write_back.line := line_of(op);
          write_back.data := value_of(op);
          write_back.full := request[op].kind = WRITE_FULL;
          tracker.state := TRK_WAIT_W;
          tracker.line := line_of(op);
          latest[line_of(op)] := value_of(op);
          fifo_ready := fifo_ready + 1;
          answer(op, 0, false, false);

        case DEC_MISS, DEC_MISS_FORWARD:
          if commit.allocate & way_pending() then
            error "allocation evicts a pending way";
          end;
          if mshr_of(line_of(op)) | (way.valid & way.line = line_of(op)) then
            error "line allocated twice";
          end;
          if mshr.state != MSHR_FREE then
            error "allocation of a busy MSHR";
          end;
          if commit.allocate then
            way.valid := true;
            way.line := line_of(op);
            way.dirty := request[op].kind = WRITE_PARTIAL;
          end;
          mshr.allocate := commit.allocate;
          mshr.line := line_of(op);
          mshr.count := 1;
          mshr.list[0] := op;
          if commit.decision = DEC_MISS then
            mshr.state := MSHR_ISSUE;
          else
            if !write_back_forwards(line_of(op)) then
              error "forwarding from an entry that moved";
            end;
            mshr.state := MSHR_FORWARD;
          end;
        end;
      end;
    end;

    if progress then
      replay_streak := 0;
    end;

    -- Ingress pick
    if from_queue then
      queue[pick_index].valid := false;
      undefine queue[pick_index].op;
      undefine queue[pick_index].cause;
    elsif inject then
      mshr.state := MSHR_INVALIDATE_SENT;
    elsif picked then
      issued := issued + 1;
      request[picked_op].status := REQ_PICKED;
      request[picked_op].kind := kind;
      if kind = READ_FAR then
        undefine request[picked_op].line;
      else
        request[picked_op].line := line;
      end;
    end;

    -- Replay rule 4: a freed MSHR or write-back entry is kept for the oldest waiter
    if isundefined(mshr_owner) & mshr.state = MSHR_FREE then
      best_age := oldest_waiter(CAUSE_MSHR_FULL);
      if best_age < NUM_OPS then
        mshr_owner := best_age;
      end;
    end;
    if isundefined(write_back_owner) & write_back.state = WB_FREE & tracker.state = TRK_FREE then
      best_age := oldest_waiter(CAUSE_WRITE_BACK_FULL);
      if best_age < NUM_OPS then
        write_back_owner := best_age;
      end;
    end;

    -- Shift
    if commit.valid & commit.decision != DEC_REPLAY then
      t5 := commit;
    else
      clear_stage(t5);
    end;
    t4 := next_t4;
    t3 := next_t3;
    t2 := t1;
    if picked | inject then
      t1.valid := true;
      t1.invalidate := inject;
      if inject then
        undefine t1.op;
        undefine t1.poisoned;
      else
        t1.op := picked_op;
        t1.poisoned := false;
      end;
    else
      t1.valid := false;
      undefine t1.invalidate;
      undefine t1.op;
      undefine t1.poisoned;
    end;

    intake_open := !ready_entry_exists() & mshr.state != MSHR_INVALIDATE & admission_open();
  end;
end;

-- Quiescent state, toggled so that only a real deadlock shows as stuttering

rule "drained"
  all_done()
==>
begin
  finished := !finished;
end;

startstate
begin
  for o: op_t do
    request[o].status := REQ_IDLE;
    undefine request[o].kind;
    undefine request[o].line;
    undefine request[o].expect;
  end;
  issued := 0;

  t1.valid := false;
  undefine t1.invalidate;
  undefine t1.op;
  undefine t1.poisoned;
  t2.valid := false;
  undefine t2.invalidate;
  undefine t2.op;
  undefine t2.poisoned;
  t3.valid := false;
  undefine t3.invalidate;
  undefine t3.op;
  undefine t3.poisoned;
  undefine t3.lookup;
  clear_stage(t4);
  clear_stage(t5);

  for q: queue_index_t do
    queue[q].valid := false;
    undefine queue[q].op;
    undefine queue[q].cause;
  end;
  undefine mshr_owner;
  undefine write_back_owner;

  way.valid := false;
  undefine way.line;
  undefine way.dirty;
  undefine row;

  clear_mshr();
  read_outstanding := false;

  write_back.state := WB_FREE;
  undefine write_back.line;
  undefine write_back.data;
  undefine write_back.full;
  tracker.state := TRK_FREE;
  undefine tracker.line;

  bank_count := 0;
  undefine bank;
  rmw.busy := false;
  undefine rmw.op;
  undefine rmw.line;
  undefine rmw.countdown;

  fifo_reserved := 0;
  fifo_ready := 0;

  for l: line_t do
    memory[l] := 0;
    latest[l] := 0;
  end;
  intake_open := true;
  replay_streak := 0;
  finished := false;
end;

-- Properties

invariant "a pending line is owned by its MSHR and its way"
  (mshr.state != MSHR_FREE & mshr.allocate) -> (way.valid & way.line = mshr.line);

invariant "a no-allocate MSHR is for a line outside the cache"
  (mshr.state != MSHR_FREE & !mshr.allocate) -> !(way.valid & way.line = mshr.line);

invariant "response FIFO within its size"
  fifo_reserved + fifo_ready <= FIFO_DEPTH;

invariant "memory and cache hold the latest value once drained"
  all_done() ->
    forall l: line_t do
      (way.valid & way.line = l)
        ? (row = latest[l] & (!way.dirty -> memory[l] = latest[l]))
        : memory[l] = latest[l]
    end;
