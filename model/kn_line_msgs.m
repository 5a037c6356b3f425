-- Knighton-LLC slice line protocol: requests, MSHRs, write-back, write tracking and memory

-- The tag pipeline is one atomic step here (kn_tagpipe.m covers its cycles).
-- Two lines share one set of one way, so every miss evicts the other line, and a
-- miss that finds the way pending is served without allocation.

const
  NUM_LINES: 2;
  NUM_MSHRS: 2;
  LIST_DEPTH: 2;
  NUM_WRITE_BACKS: 2;
  NUM_TRACKERS: 2;
  NUM_SOURCES: 2;
  CORE_OPS: 2;
  IO_OPS: 3;
  OPS_PER_SOURCE: 3;
  NUM_VALUES: 6;

type
  line_t: scalarset(NUM_LINES);
  mshr_t: scalarset(NUM_MSHRS);
  write_back_t: scalarset(NUM_WRITE_BACKS);
  tracker_t: scalarset(NUM_TRACKERS);
  source_t: 0..NUM_SOURCES-1;
  op_index_t: 0..OPS_PER_SOURCE-1;
  op_count_t: 0..OPS_PER_SOURCE;
  value_t: 0..NUM_VALUES;
  granule_t: 0..1;
  data_t: array[granule_t] of value_t;
  strobe_t: array[granule_t] of boolean;
  list_index_t: 0..LIST_DEPTH-1;
  list_count_t: 0..LIST_DEPTH;

  -- Source 0 is a core port, source 1 an I/O port. A partial core write covers
  -- granule 0 and an I/O write granule 1, so merges and forwards can go wrong.
  kind_t: enum {
    READ,
    READ_NO_ALLOCATE,
    WRITE_FULL,
    WRITE_PARTIAL,
    WRITE_IO
  };

  request_status_t: enum { REQ_IDLE, REQ_INGRESS, REQ_ACCEPTED, REQ_DONE };

  request_t: record
    status: request_status_t;
    kind: kind_t;
    line: line_t;
  end;

  requester_t: record
    source: source_t;
    index: op_index_t;
  end;

  outcome_t: enum {
    OUT_WAIT,
    OUT_APPEND,
    OUT_HIT,
    OUT_WRITE_AROUND,
    OUT_ALLOCATE_NO_FETCH,
    OUT_MISS
  };

  way_t: record
    valid: boolean;
    line: line_t;
    dirty: boolean;
    data: data_t;
  end;

  mshr_state_t: enum {
    MSHR_FREE,
    MSHR_WAIT_FILL,
    MSHR_FORWARD,
    MSHR_FILLED,
    MSHR_MERGE,
    MSHR_INVALIDATE
  };

  mshr_entry_t: record
    state: mshr_state_t;
    line: line_t;
    allocate: boolean;
    count: list_count_t;
    list: array[list_index_t] of requester_t;
    position: list_count_t;
    data: data_t;
    failed: boolean;
    forward: write_back_t;
  end;

  write_back_entry_t: record
    valid: boolean;
    line: line_t;
    data: data_t;
    strobe: strobe_t;
    pinned: boolean;
    sent: boolean;
    tracker: tracker_t;
  end;

  tracker_state_t: enum { TRK_FREE, TRK_QUEUED, TRK_ISSUED, TRK_ACCEPTED };

  tracker_entry_t: record
    state: tracker_state_t;
    line: line_t;
    youngest: boolean;
    waits: boolean;
    predecessor: tracker_t;
    write_back: write_back_t;
  end;

var
  request: array[source_t] of array[op_index_t] of request_t;
  issued: array[source_t] of op_count_t;
  way: way_t;
  mshr: array[mshr_t] of mshr_entry_t;
  read_address: array[mshr_t] of boolean;
  write_back: array[write_back_t] of write_back_entry_t;
  tracker: array[tracker_t] of tracker_entry_t;
  write_response: array[tracker_t] of boolean;
  memory: array[line_t] of data_t;
  latest: array[line_t] of data_t;

-- Helpers

function budget(source: source_t): op_count_t;
begin
  return (source = 0) ? CORE_OPS : IO_OPS;
end;

function value_of(source: source_t; index: op_index_t): value_t;
begin
  return source * OPS_PER_SOURCE + index + 1;
end;

function is_write(kind: kind_t): boolean;
begin
  return kind = WRITE_FULL | kind = WRITE_PARTIAL | kind = WRITE_IO;
end;

function strobe_of(kind: kind_t): strobe_t;
var strobe: strobe_t;
begin
  strobe[0] := kind = WRITE_FULL | kind = WRITE_PARTIAL;
  strobe[1] := kind = WRITE_FULL | kind = WRITE_IO;
  return strobe;
end;

function writes_granule(kind: kind_t; g: granule_t): boolean;
begin
  return (g = 0 & (kind = WRITE_FULL | kind = WRITE_PARTIAL))
       | (g = 1 & (kind = WRITE_FULL | kind = WRITE_IO));
end;

function at_ingress(source: source_t): boolean;
begin
  return issued[source] > 0 & request[source][issued[source] - 1].status = REQ_INGRESS;
end;

function mshr_of_line(line: line_t): boolean;
begin
  return exists m: mshr_t do mshr[m].state != MSHR_FREE & mshr[m].line = line end;
end;

function way_pending(): boolean;
begin
  return way.valid & exists m: mshr_t do
    mshr[m].state != MSHR_FREE & mshr[m].allocate & mshr[m].line = way.line
  end;
end;

function free_mshr(): boolean;
begin
  return exists m: mshr_t do mshr[m].state = MSHR_FREE end;
end;

function free_write_slot(): boolean;
begin
  return (exists w: write_back_t do !write_back[w].valid end)
       & (exists t: tracker_t do tracker[t].state = TRK_FREE end);
end;

function tracked(line: line_t): boolean;
begin
  return exists t: tracker_t do tracker[t].state != TRK_FREE & tracker[t].line = line end;
end;

function full_strobe(strobe: strobe_t): boolean;
begin
  return strobe[0] & strobe[1];
end;

-- True when tracker older is a predecessor of tracker younger in the line's chain
function precedes(older: tracker_t; younger: tracker_t): boolean;
var current: tracker_t; steps: 0..NUM_TRACKERS;
begin
  current := younger;
  steps := 0;
  while steps < NUM_TRACKERS & tracker[current].waits do
    current := tracker[current].predecessor;
    if current = older then
      return true;
    end;
    steps := steps + 1;
  end;
  return false;
end;

function youngest_write_back(line: line_t; w: write_back_t): boolean;
begin
  return write_back[w].valid & write_back[w].line = line
       & !exists v: write_back_t do
            v != w & write_back[v].valid & write_back[v].line = line
            & precedes(write_back[w].tracker, write_back[v].tracker)
          end;
end;

function forwardable(line: line_t): boolean;
begin
  return exists w: write_back_t do
    youngest_write_back(line, w) & full_strobe(write_back[w].strobe)
  end;
end;

-- Ingress decision, the tag pipeline as one step
function decide(source: source_t): outcome_t;
var line: line_t; kind: kind_t;
begin
  line := request[source][issued[source] - 1].line;
  kind := request[source][issued[source] - 1].kind;

  -- pending line
  if mshr_of_line(line) then
    for m: mshr_t do
      if mshr[m].state != MSHR_FREE & mshr[m].line = line then
        -- a no-allocate MSHR has no memory write for merged bytes
        if (mshr[m].state = MSHR_WAIT_FILL | mshr[m].state = MSHR_FORWARD
            | mshr[m].state = MSHR_FILLED) & mshr[m].count < LIST_DEPTH
           & (mshr[m].allocate | !is_write(kind)) then
          return OUT_APPEND;
        end;
      end;
    end;
    return OUT_WAIT;
  end;

  -- hit
  if way.valid & way.line = line then
    return OUT_HIT;
  end;

  -- miss, written around when it cannot allocate
  if kind = WRITE_IO | (is_write(kind) & way_pending()) then
    if free_write_slot() then
      return OUT_WRITE_AROUND;
    end;
    return OUT_WAIT;
  end;
  if kind = WRITE_FULL then
    if way.valid & way.dirty & !free_write_slot() then
      return OUT_WAIT;
    end;
    return OUT_ALLOCATE_NO_FETCH;
  end;
  if !free_mshr() then
    return OUT_WAIT;
  end;
  if !forwardable(line) & tracked(line) then
    return OUT_WAIT;
  end;
  if kind != READ_NO_ALLOCATE & !way_pending() then
    if way.valid & way.dirty & !free_write_slot() then
      return OUT_WAIT;
    end;
  end;
  return OUT_MISS;
end;

-- Ghost serialization: one order per line, same-line order per source
procedure serialize(source: source_t; index: op_index_t; data: data_t; failed: boolean);
var line: line_t; kind: kind_t;
begin
  alias entry: request[source][index] do
    if entry.status != REQ_ACCEPTED then
      error "response to a request that is not waiting";
    end;
    line := entry.line;
    kind := entry.kind;
    for older: op_index_t do
      if older < index & request[source][older].status = REQ_ACCEPTED then
        if request[source][older].line = line then
          error "same-line order broken within a source";
        end;
      end;
    end;

    if !failed then
      if is_write(kind) then
        for g: granule_t do
          if writes_granule(kind, g) then
            latest[line][g] := value_of(source, index);
          end;
        end;
      else
        if data != latest[line] then
          error "read does not return the latest write";
        end;
      end;
    end;

    entry.status := REQ_DONE;
    undefine entry.kind;
    undefine entry.line;
  end;
end;

procedure allocate_write(line: line_t; data: data_t; strobe: strobe_t);
var placed: boolean; slot: write_back_t;
begin
  placed := false;
  for w: write_back_t do
    if !placed & !write_back[w].valid then
      placed := true;
      slot := w;
    end;
  end;
  assert placed "no free write-back entry";

  placed := false;
  for t: tracker_t do
    if !placed & tracker[t].state = TRK_FREE then
      placed := true;
      tracker[t].state := TRK_QUEUED;
      tracker[t].line := line;
      tracker[t].waits := false;
      tracker[t].write_back := slot;
      for older: tracker_t do
        if older != t & tracker[older].state != TRK_FREE & tracker[older].line = line
           & tracker[older].youngest then
          tracker[older].youngest := false;
          tracker[t].waits := true;
          tracker[t].predecessor := older;
        end;
      end;
      tracker[t].youngest := true;
      write_back[slot].valid := true;
      write_back[slot].line := line;
      write_back[slot].data := data;
      write_back[slot].strobe := strobe;
      write_back[slot].pinned := false;
      write_back[slot].sent := false;
      write_back[slot].tracker := t;
    end;
  end;
  assert placed "no free write-tracking entry";
end;

procedure evict_victim();
var strobe: strobe_t;
begin
  if way.valid & way.dirty then
    strobe[0] := true;
    strobe[1] := true;
    allocate_write(way.line, way.data, strobe);
  end;
end;

procedure clear_write_back(w: write_back_t);
begin
  write_back[w].valid := false;
  undefine write_back[w].line;
  undefine write_back[w].data;
  undefine write_back[w].strobe;
  undefine write_back[w].pinned;
  undefine write_back[w].sent;
  undefine write_back[w].tracker;
end;

procedure clear_tracker(t: tracker_t);
begin
  tracker[t].state := TRK_FREE;
  undefine tracker[t].line;
  undefine tracker[t].youngest;
  undefine tracker[t].waits;
  undefine tracker[t].predecessor;
  undefine tracker[t].write_back;
end;

procedure clear_mshr(m: mshr_t);
begin
  mshr[m].state := MSHR_FREE;
  undefine mshr[m].line;
  undefine mshr[m].allocate;
  mshr[m].count := 0;
  undefine mshr[m].list;
  undefine mshr[m].position;
  undefine mshr[m].data;
  undefine mshr[m].failed;
  undefine mshr[m].forward;
end;

-- Quiescence and progress

function all_done(): boolean;
begin
  return (forall s: source_t do issued[s] = budget(s)
            & forall i: op_index_t do i < budget(s) -> request[s][i].status = REQ_DONE end end)
       & (forall m: mshr_t do mshr[m].state = MSHR_FREE end)
       & (forall t: tracker_t do tracker[t].state = TRK_FREE end)
       & (forall w: write_back_t do !write_back[w].valid end);
end;

function slice_busy(): boolean;
begin
  return (exists s: source_t do exists i: op_index_t do
            request[s][i].status = REQ_INGRESS | request[s][i].status = REQ_ACCEPTED end end)
       | (exists m: mshr_t do mshr[m].state != MSHR_FREE end)
       | (exists t: tracker_t do tracker[t].state != TRK_FREE end);
end;

function can_merge_step(m: mshr_t): boolean;
begin
  return mshr[m].state = MSHR_FILLED
       | mshr[m].state = MSHR_MERGE
       | mshr[m].state = MSHR_FORWARD
       | mshr[m].state = MSHR_INVALIDATE;
end;

function can_issue_write(t: tracker_t): boolean;
begin
  return tracker[t].state = TRK_QUEUED & !tracker[t].waits;
end;

function something_progresses(): boolean;
begin
  return (exists s: source_t do at_ingress(s) & decide(s) != OUT_WAIT end)
       | (exists m: mshr_t do read_address[m] | can_merge_step(m) end)
       | (exists t: tracker_t do
            can_issue_write(t) | tracker[t].state = TRK_ISSUED
            | write_response[t] end);
end;

-- Sources

ruleset source: source_t; kind: kind_t; line: line_t do
  rule "source issues a request"
    issued[source] < budget(source) & !at_ingress(source)
    & ((source = 0 & (kind = READ | kind = WRITE_FULL | kind = WRITE_PARTIAL))
       | (source = 1 & (kind = READ | kind = READ_NO_ALLOCATE | kind = WRITE_IO)))
  ==>
  begin
    alias entry: request[source][issued[source]] do
      entry.status := REQ_INGRESS;
      entry.kind := kind;
      entry.line := line;
    end;
    issued[source] := issued[source] + 1;
  end;
end;

-- Slice accepts the request at the head of a source

ruleset source: source_t do
  rule "slice accepts a request"
    at_ingress(source) & decide(source) != OUT_WAIT
  ==>
  var index: op_index_t; line: line_t; kind: kind_t; outcome: outcome_t;
      value: value_t; placed: boolean; data: data_t; strobe: strobe_t;
  begin
    index := issued[source] - 1;
    line := request[source][index].line;
    kind := request[source][index].kind;
    outcome := decide(source);
    value := value_of(source, index);
    request[source][index].status := REQ_ACCEPTED;

    switch outcome
    case OUT_APPEND:
      for m: mshr_t do
        if mshr[m].state != MSHR_FREE & mshr[m].line = line then
          mshr[m].list[mshr[m].count].source := source;
          mshr[m].list[mshr[m].count].index := index;
          mshr[m].count := mshr[m].count + 1;
          -- The pending way's tag must turn dirty with the appended write.
          if mshr[m].allocate & is_write(kind) then
            assert way.valid & way.line = line "pending way lost its tag";
            way.dirty := true;
          end;
        end;
      end;

    case OUT_HIT:
      if is_write(kind) then
        for g: granule_t do
          if writes_granule(kind, g) then
            way.data[g] := value;
          end;
        end;
        way.dirty := true;
        serialize(source, index, way.data, false);
      else
        serialize(source, index, way.data, false);
      end;

    case OUT_WRITE_AROUND:
      undefine data;
      for g: granule_t do
        if writes_granule(kind, g) then
          data[g] := value;
        end;
      end;
      allocate_write(line, data, strobe_of(kind));
      serialize(source, index, data, false);

    case OUT_ALLOCATE_NO_FETCH:
      evict_victim();
      way.valid := true;
      way.line := line;
      way.dirty := true;
      way.data[0] := value;
      way.data[1] := value;
      serialize(source, index, way.data, false);

    case OUT_MISS:
      placed := false;
      for m: mshr_t do
        if !placed & mshr[m].state = MSHR_FREE then
          placed := true;
          mshr[m].line := line;
          mshr[m].allocate := kind != READ_NO_ALLOCATE & !way_pending();
          mshr[m].count := 1;
          mshr[m].list[0].source := source;
          mshr[m].list[0].index := index;
          mshr[m].position := 0;
          mshr[m].failed := false;

          if mshr[m].allocate then
            evict_victim();
            way.valid := true;
            way.line := line;
            way.dirty := kind = WRITE_PARTIAL;
            undefine way.data;
          end;

          if forwardable(line) then
            for w: write_back_t do
              if youngest_write_back(line, w) then
                assert tracker[write_back[w].tracker].youngest
                  "forwarding from a write that is not the youngest to its line";
                write_back[w].pinned := true;
                mshr[m].forward := w;
              end;
            end;
            mshr[m].state := MSHR_FORWARD;
          else
            assert !tracked(line) "memory read while a write to the line is tracked";
            read_address[m] := true;
            mshr[m].state := MSHR_WAIT_FILL;
          end;
        end;
      end;
    end;
  end;
end;

-- Memory read channel

ruleset m: mshr_t do
  rule "memory returns fill data"
    read_address[m]
  ==>
  begin
    if mshr[m].state != MSHR_WAIT_FILL then
      error "fill for an MSHR that is not waiting for one";
    end;
    read_address[m] := false;
    mshr[m].data := memory[mshr[m].line];
    mshr[m].failed := false;
    mshr[m].state := MSHR_FILLED;
  end;

  rule "memory returns a fill error"
    read_address[m]
  ==>
  begin
    if mshr[m].state != MSHR_WAIT_FILL then
      error "fill for an MSHR that is not waiting for one";
    end;
    read_address[m] := false;
    mshr[m].failed := true;
    mshr[m].state := MSHR_FILLED;
  end;
end;

-- Fill merge

ruleset m: mshr_t do
  rule "forward copy from the write-back entry"
    mshr[m].state = MSHR_FORWARD
  ==>
  var w: write_back_t;
  begin
    w := mshr[m].forward;
    if !write_back[w].valid | !write_back[w].pinned | write_back[w].line != mshr[m].line then
      error "forward copy from an entry that moved";
    end;
    mshr[m].data := write_back[w].data;
    write_back[w].pinned := false;
    if write_back[w].sent then
      clear_write_back(w);
    end;
    undefine mshr[m].forward;
    mshr[m].state := MSHR_FILLED;
  end;

  rule "fill merge starts and closes the list"
    mshr[m].state = MSHR_FILLED
  ==>
  begin
    mshr[m].state := MSHR_MERGE;
  end;

  rule "fill merge step"
    mshr[m].state = MSHR_MERGE
  ==>
  var source: source_t; index: op_index_t; kind: kind_t; value: value_t;
  begin
    if mshr[m].position < mshr[m].count then
      source := mshr[m].list[mshr[m].position].source;
      index := mshr[m].list[mshr[m].position].index;
      kind := request[source][index].kind;
      value := value_of(source, index);
      if mshr[m].failed then
        serialize(source, index, mshr[m].data, true);
      else
        if is_write(kind) then
          assert mshr[m].allocate "write merged into a no-allocate MSHR";
          for g: granule_t do
            if writes_granule(kind, g) then
              mshr[m].data[g] := value;
            end;
          end;
        end;
        serialize(source, index, mshr[m].data, false);
      end;
      mshr[m].position := mshr[m].position + 1;
    else
      if mshr[m].failed then
        if mshr[m].allocate then
          mshr[m].state := MSHR_INVALIDATE;
        else
          clear_mshr(m);
        end;
      elsif mshr[m].allocate then
        assert way.valid & way.line = mshr[m].line "fill for a way that changed";
        way.data := mshr[m].data;
        clear_mshr(m);
      else
        clear_mshr(m);
      end;
    end;
  end;

  rule "injected invalidation after a fill error"
    mshr[m].state = MSHR_INVALIDATE
  ==>
  begin
    assert way.valid & way.line = mshr[m].line "invalidation of a way that changed";
    way.valid := false;
    undefine way.line;
    undefine way.dirty;
    undefine way.data;
    clear_mshr(m);
  end;
end;

-- Memory write channel

ruleset t: tracker_t do
  rule "write issues AW and W"
    can_issue_write(t)
  ==>
  begin
    assert !exists m: mshr_t do read_address[m] & mshr[m].line = tracker[t].line end
      "write issued while a read of the line is outstanding";
    tracker[t].state := TRK_ISSUED;
  end;

  rule "memory accepts W"
    tracker[t].state = TRK_ISSUED
  ==>
  var w: write_back_t;
  begin
    w := tracker[t].write_back;
    for g: granule_t do
      if write_back[w].strobe[g] then
        memory[tracker[t].line][g] := write_back[w].data[g];
      end;
    end;
    write_back[w].sent := true;
    if !write_back[w].pinned then
      clear_write_back(w);
    end;
    undefine tracker[t].write_back;
    tracker[t].state := TRK_ACCEPTED;
    write_response[t] := true;
  end;

  rule "memory returns B"
    write_response[t]
  ==>
  begin
    if tracker[t].state != TRK_ACCEPTED then
      error "B for a write that is not outstanding";
    end;
    write_response[t] := false;
    for younger: tracker_t do
      if tracker[younger].state != TRK_FREE & tracker[younger].waits
         & tracker[younger].predecessor = t then
        tracker[younger].waits := false;
        undefine tracker[younger].predecessor;
      end;
    end;
    clear_tracker(t);
  end;
end;

-- Quiescent state

rule "drained"
  all_done()
==>
begin
end;

startstate
begin
  for s: source_t do
    issued[s] := 0;
    for i: op_index_t do
      request[s][i].status := REQ_IDLE;
      undefine request[s][i].kind;
      undefine request[s][i].line;
    end;
  end;

  way.valid := false;
  undefine way.line;
  undefine way.dirty;
  undefine way.data;

  for m: mshr_t do
    clear_mshr(m);
    read_address[m] := false;
  end;

  for w: write_back_t do
    clear_write_back(w);
  end;

  for t: tracker_t do
    clear_tracker(t);
    write_response[t] := false;
  end;

  for l: line_t do
    for g: granule_t do
      memory[l][g] := 0;
      latest[l][g] := 0;
    end;
  end;
end;

-- Properties

invariant "one MSHR per line"
  forall a: mshr_t do forall b: mshr_t do
    (a != b & mshr[a].state != MSHR_FREE & mshr[b].state != MSHR_FREE)
      -> mshr[a].line != mshr[b].line
  end end;

invariant "a line is in at most one place in the set"
  way.valid -> forall m: mshr_t do
    (mshr[m].state != MSHR_FREE & mshr[m].line = way.line) -> mshr[m].allocate
  end;

invariant "at most one memory transaction per line"
  forall l: line_t do
    (exists m: mshr_t do read_address[m] & mshr[m].line = l end)
      -> !exists t: tracker_t do
           (tracker[t].state = TRK_ISSUED | tracker[t].state = TRK_ACCEPTED)
           & tracker[t].line = l end
  end
  &
  forall a: tracker_t do forall b: tracker_t do
    (a != b & (tracker[a].state = TRK_ISSUED | tracker[a].state = TRK_ACCEPTED)
            & (tracker[b].state = TRK_ISSUED | tracker[b].state = TRK_ACCEPTED))
      -> tracker[a].line != tracker[b].line
  end end;

invariant "memory and cache hold the latest value once drained"
  all_done() ->
    forall l: line_t do
      (way.valid & way.line = l)
        ? (way.data = latest[l] & (!way.dirty -> memory[l] = latest[l]))
        : memory[l] = latest[l]
    end;

invariant "something can progress while work remains"
  slice_busy() -> something_progresses();
