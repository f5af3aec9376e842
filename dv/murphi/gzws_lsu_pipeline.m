const
  NUM_WARPS: 2;
  NUM_LINES: 2;
  NUM_WAYS: 2;
  NUM_MSHRS: 2;
  MSHR_TARGETS: 2;
  BUFFER_DEPTH: 2;
  QUEUE_DEPTH: 2;
  MEMORY_DEPTH: 2;
  PROGRAM_LENGTH: 3;
  PROGRAM_TOTAL: 5;
  READ_ERRORS: true;

  -- cycles from the response accept to the install, counted from the accept cycle
  INSTALL_DELAY: 2;

  MAX_VERSION: NUM_WARPS * PROGRAM_LENGTH;
  MAX_REQUESTS: QUEUE_DEPTH + MEMORY_DEPTH + 2;

type
  warp_t: scalarset(NUM_WARPS);
  line_t: scalarset(NUM_LINES);
  way_t: 0..NUM_WAYS - 1;
  mshr_t: 0..NUM_MSHRS - 1;
  version_t: 0..MAX_VERSION;
  program_count_t: 0..PROGRAM_LENGTH;
  total_count_t: 0..PROGRAM_TOTAL;
  target_count_t: 0..MSHR_TARGETS;
  target_index_t: 0..MSHR_TARGETS - 1;
  buffer_count_t: 0..BUFFER_DEPTH;
  buffer_index_t: 0..BUFFER_DEPTH - 1;
  queue_count_t: 0..QUEUE_DEPTH;
  queue_index_t: 0..QUEUE_DEPTH - 1;
  memory_count_t: 0..MEMORY_DEPTH;
  memory_index_t: 0..MEMORY_DEPTH - 1;
  request_count_t: 0..MAX_REQUESTS;

  way_state_t: enum { INVALID, PENDING, VALID };
  mshr_state_t: enum { FREE, WAITING, SERVING };
  fill_phase_t: enum { LOADED, INSTALL, SERVE };
  outcome_t: enum { NONE, STALL, WAIT, LOAD_HIT, MERGE, PRIMARY_MISS, STORE_HIT, STORE_MISS, STORE_PENDING };

  -- a store carries its version, a load the oldest version it may return
  access_t: record
    warp: warp_t;
    store: boolean;
    line: line_t;
    version: version_t;
  end;

  target_t: record
    warp: warp_t;
    floor: version_t;
  end;

  way_entry_t: record
    state: way_state_t;
    line: line_t;
    mshr: mshr_t;
    data: version_t;
  end;

  mshr_entry_t: record
    state: mshr_state_t;
    line: line_t;
    way: way_t;
    no_install: boolean;
    count: target_count_t;
    targets: array [target_index_t] of target_t;
  end;

  -- a read carries the versions queued ahead of it, a write its own version
  request_t: record
    write: boolean;
    line: line_t;
    mshr: mshr_t;
    version: version_t;
    performed: boolean;
  end;

  response_t: record
    valid: boolean;
    write: boolean;
    mshr: mshr_t;
    data: version_t;
    failed: boolean;
  end;

  data_stage_t: record
    valid: boolean;
    access: access_t;
    way: way_t;
  end;

  fill_t: record
    valid: boolean;
    phase: fill_phase_t;
    mshr: mshr_t;
    data: version_t;
    failed: boolean;
  end;

  warp_entry_t: record
    count: program_count_t;
    at_barrier: boolean;
    in_flight: program_count_t;
    floor: array [line_t] of version_t;
  end;

var
  buffer: array [buffer_index_t] of access_t;
  buffer_count: buffer_count_t;
  data_stage: data_stage_t;
  ways: array [way_t] of way_entry_t;
  replace_pointer: way_t;
  mshrs: array [mshr_t] of mshr_entry_t;
  fill: fill_t;
  queue: array [queue_index_t] of request_t;
  queue_count: queue_count_t;
  memory: array [memory_index_t] of request_t;
  memory_count: memory_count_t;
  response: response_t;
  writes_outstanding: request_count_t;
  warps: array [warp_t] of warp_entry_t;
  program_total: total_count_t;

  -- reference state
  last_version: array [line_t] of version_t;
  queued_version: array [line_t] of version_t;
  performed_version: array [line_t] of version_t;
  memory_data: array [line_t] of version_t;

-- helpers

function line_state(line: line_t): way_state_t;
begin
  for way: way_t do
    if ways[way].state != INVALID & ways[way].line = line then
      return ways[way].state;
    end;
  end;
  return INVALID;
end;

function line_way(line: line_t): way_t;
begin
  for way: way_t do
    if ways[way].state != INVALID & ways[way].line = line then
      return way;
    end;
  end;
  error "line not present";
end;

function free_mshr_exists(): boolean;
begin
  return exists mshr: mshr_t do mshrs[mshr].state = FREE endexists;
end;

function first_free_mshr(): mshr_t;
begin
  for mshr: mshr_t do
    if mshrs[mshr].state = FREE then
      return mshr;
    end;
  end;
  error "no free MSHR";
end;

function victim_exists(): boolean;
begin
  return exists way: way_t do ways[way].state != PENDING endexists;
end;

-- round robin from the pointer over the ways that are not pending
function victim_way(): way_t;
var
  way: way_t;
begin
  way := replace_pointer;
  for step: way_t do
    if ways[way].state != PENDING then
      return way;
    end;
    way := (way + 1) % NUM_WAYS;
  end;
  error "every way pending";
end;

procedure check_load(floor: version_t; data: version_t);
begin
  assert data >= floor "load returned data older than its floor";
end;

procedure clear_way(way: way_t);
begin
  ways[way].state := INVALID;
  undefine ways[way].line;
  undefine ways[way].mshr;
  undefine ways[way].data;
end;

procedure clear_mshr(mshr: mshr_t);
begin
  mshrs[mshr].state := FREE;
  undefine mshrs[mshr].line;
  undefine mshrs[mshr].way;
  undefine mshrs[mshr].targets;
  mshrs[mshr].no_install := false;
  mshrs[mshr].count := 0;
end;

procedure clear_fill();
begin
  fill.valid := false;
  undefine fill.phase;
  undefine fill.mshr;
  undefine fill.data;
  fill.failed := false;
end;

procedure clear_response();
begin
  response.valid := false;
  undefine response.write;
  undefine response.mshr;
  undefine response.data;
  response.failed := false;
end;

procedure push_read(line: line_t; mshr: mshr_t);
begin
  assert queue_count < QUEUE_DEPTH "request queue overflow";
  queue[queue_count].write := false;
  queue[queue_count].line := line;
  queue[queue_count].mshr := mshr;
  queue[queue_count].version := queued_version[line];
  queue[queue_count].performed := false;
  queue_count := queue_count + 1;
end;

procedure push_write(line: line_t; version: version_t);
begin
  assert queue_count < QUEUE_DEPTH "request queue overflow";
  queue[queue_count].write := true;
  queue[queue_count].line := line;
  undefine queue[queue_count].mshr;
  queue[queue_count].version := version;
  queue[queue_count].performed := false;
  queue_count := queue_count + 1;
  queued_version[line] := version;
  writes_outstanding := writes_outstanding + 1;
end;

procedure remove_memory(index: memory_index_t);
begin
  for later: memory_index_t do
    if later >= index & later + 1 < memory_count then
      memory[later] := memory[later + 1];
    end;
  end;
  memory_count := memory_count - 1;
  undefine memory[memory_count];
end;

procedure complete(warp: warp_t);
begin
  assert warps[warp].in_flight > 0 "access completed twice";
  warps[warp].in_flight := warps[warp].in_flight - 1;
end;

function program_ended(warp: warp_t): boolean;
begin
  return warps[warp].count = PROGRAM_LENGTH | program_total = PROGRAM_TOTAL;
end;

function reads_outstanding(): request_count_t;
var
  count: request_count_t;
begin
  count := 0;
  for index: queue_index_t do
    if index < queue_count & !queue[index].write then
      count := count + 1;
    end;
  end;
  for index: memory_index_t do
    if index < memory_count & !memory[index].write then
      count := count + 1;
    end;
  end;
  if response.valid & !response.write then
    count := count + 1;
  end;
  if fill.valid & fill.phase != SERVE then
    count := count + 1;
  end;
  return count;
end;

function waiting_mshrs(): request_count_t;
var
  count: request_count_t;
begin
  count := 0;
  for mshr: mshr_t do
    if mshrs[mshr].state = WAITING then
      count := count + 1;
    end;
  end;
  return count;
end;

function held_by(warp: warp_t): request_count_t;
var
  count: request_count_t;
begin
  count := 0;
  for index: buffer_index_t do
    if index < buffer_count & buffer[index].warp = warp then
      count := count + 1;
    end;
  end;
  if data_stage.valid & !data_stage.access.store & data_stage.access.warp = warp then
    count := count + 1;
  end;
  for mshr: mshr_t do
    for index: target_index_t do
      if mshrs[mshr].state != FREE & index < mshrs[mshr].count then
        if mshrs[mshr].targets[index].warp = warp then
          count := count + 1;
        end;
      end;
    end;
  end;
  return count;
end;

function all_done(): boolean;
begin
  return buffer_count = 0
    & !data_stage.valid
    & !fill.valid
    & !response.valid
    & queue_count = 0
    & memory_count = 0
    & (forall warp: warp_t do
         program_ended(warp) & !warps[warp].at_barrier & warps[warp].in_flight = 0
       endforall);
end;

-- tag stage decision, from the state at the start of the cycle

function install_now(): boolean;
begin
  return fill.valid & fill.phase = INSTALL;
end;

-- the fill holds D in the next cycle to install or to serve a target still listed
function fill_owns_data_next(): boolean;
begin
  if !fill.valid then
    return false;
  end;
  if fill.phase = LOADED then
    return true;
  end;
  return mshrs[fill.mshr].count > 1;
end;

function tag_outcome(): outcome_t;
var
  access: access_t;
  state: way_state_t;
  mshr: mshr_t;
  installing: boolean;
begin
  if buffer_count = 0 then
    return NONE;
  end;
  access := buffer[0];
  state := line_state(access.line);
  installing := install_now() & mshrs[fill.mshr].line = access.line;

  if access.store then
    if installing then
      return WAIT;
    end;
    if queue_count = QUEUE_DEPTH then
      return STALL;
    end;
    switch state
    case VALID:
      if fill_owns_data_next() then
        return STALL;
      end;
      return STORE_HIT;
    case PENDING:
      return STORE_PENDING;
    else
      return STORE_MISS;
    end;
  end;

  switch state
  case VALID:
    if fill_owns_data_next() then
      return STALL;
    end;
    return LOAD_HIT;
  case PENDING:
    mshr := ways[line_way(access.line)].mshr;
    if installing & mshrs[mshr].no_install then
      return WAIT;
    end;
    if mshrs[mshr].no_install | mshrs[mshr].count = MSHR_TARGETS then
      return STALL;
    end;
    return MERGE;
  else
    if !free_mshr_exists() | !victim_exists() | queue_count = QUEUE_DEPTH then
      return STALL;
    end;
    return PRIMARY_MISS;
  end;
end;

-- one clock cycle

procedure clock(offer: boolean; warp: warp_t; store: boolean; line: line_t);
var
  outcome: outcome_t;
  access: access_t;
  installing: boolean;
  fill_uses_data: boolean;
  response_ready: boolean;
  tag_way: way_t;
  pending_mshr: mshr_t;
  mshr: mshr_t;
  way: way_t;
  index: target_index_t;
  served: target_t;
  new_access: access_t;
begin
  outcome := tag_outcome();
  installing := install_now();
  fill_uses_data := fill.valid & (installing | fill.phase = SERVE);
  if fill.valid & fill.phase = LOADED then
    fill.phase := INSTALL;
  end;
  response_ready := !fill.valid;
  undefine access;
  undefine tag_way;
  undefine pending_mshr;
  if outcome != NONE then
    access := buffer[0];
    if line_state(access.line) != INVALID then
      tag_way := line_way(access.line);
    end;
    if line_state(access.line) = PENDING then
      pending_mshr := ways[tag_way].mshr;
    end;
  end;

  -- data array
  if data_stage.valid then
    if fill_uses_data then
      error "fill and an access hold D in one cycle";
    end;
    way := data_stage.way;
    assert ways[way].state = VALID & ways[way].line = data_stage.access.line "D access to a way that lost its line";
    if data_stage.access.store then
      ways[way].data := data_stage.access.version;
    else
      check_load(data_stage.access.version, ways[way].data);
      complete(data_stage.access.warp);
    end;
  end;

  -- fill install and target serve
  if fill_uses_data then
    mshr := fill.mshr;
    if installing then
      way := mshrs[mshr].way;
      assert mshrs[mshr].state = WAITING "install for an MSHR that is not waiting";
      assert ways[way].state = PENDING & ways[way].mshr = mshr "install into a way the MSHR does not own";
      if fill.failed | mshrs[mshr].no_install then
        clear_way(way);
      else
        ways[way].state := VALID;
        ways[way].data := fill.data;
        undefine ways[way].mshr;
      end;
      if mshrs[mshr].no_install then
        assert ways[way].state != VALID "no-install fill left its way valid";
      end;
      mshrs[mshr].state := SERVING;
    end;
    assert mshrs[mshr].state = SERVING & mshrs[mshr].count > 0 "fill serves an empty target list";
    served := mshrs[mshr].targets[0];
    if !fill.failed then
      check_load(served.floor, fill.data);
    end;
    complete(served.warp);
    for index: target_index_t do
      if index + 1 < mshrs[mshr].count then
        mshrs[mshr].targets[index] := mshrs[mshr].targets[index + 1];
      end;
    end;
    mshrs[mshr].count := mshrs[mshr].count - 1;
    undefine mshrs[mshr].targets[mshrs[mshr].count];
    fill.phase := SERVE;
  end;
  data_stage.valid := false;
  undefine data_stage.access;
  undefine data_stage.way;

  -- tag stage outcome
  switch outcome
  case LOAD_HIT, STORE_HIT:
    data_stage.valid := true;
    data_stage.access := access;
    data_stage.way := tag_way;
    if outcome = STORE_HIT then
      push_write(access.line, access.version);
      complete(access.warp);
    end;
  case MERGE:
    mshr := pending_mshr;
    assert mshrs[mshr].state = WAITING | (installing & fill.mshr = mshr) "merge into an MSHR that is not waiting";
    index := mshrs[mshr].count;
    mshrs[mshr].targets[index].warp := access.warp;
    mshrs[mshr].targets[index].floor := access.version;
    mshrs[mshr].count := mshrs[mshr].count + 1;
  case PRIMARY_MISS:
    mshr := first_free_mshr();
    way := victim_way();
    replace_pointer := (way + 1) % NUM_WAYS;
    ways[way].state := PENDING;
    ways[way].line := access.line;
    ways[way].mshr := mshr;
    undefine ways[way].data;
    mshrs[mshr].state := WAITING;
    mshrs[mshr].line := access.line;
    mshrs[mshr].way := way;
    mshrs[mshr].no_install := false;
    mshrs[mshr].count := 1;
    mshrs[mshr].targets[0].warp := access.warp;
    mshrs[mshr].targets[0].floor := access.version;
    push_read(access.line, mshr);
  case STORE_MISS:
    push_write(access.line, access.version);
    complete(access.warp);
  case STORE_PENDING:
    mshr := pending_mshr;
    mshrs[mshr].no_install := true;
    push_write(access.line, access.version);
    complete(access.warp);
  else
  end;

  -- fill done once its list is empty
  if fill.valid & fill.phase = SERVE then
    if mshrs[fill.mshr].count = 0 then
      clear_mshr(fill.mshr);
      clear_fill();
    end;
  end;

  -- response accepted into the fill register when it was free at the start of the cycle
  if response.valid & response_ready then
    if response.write then
      if writes_outstanding = 0 then
        error "write acknowledge with no write outstanding";
      end;
      writes_outstanding := writes_outstanding - 1;
    else
      if mshrs[response.mshr].state != WAITING then
        error "read response for an MSHR that is not waiting";
      end;
      fill.valid := true;
      fill.phase := (INSTALL_DELAY = 1 ? INSTALL : LOADED);
      fill.mshr := response.mshr;
      fill.failed := response.failed;
      if response.failed then
        undefine fill.data;
      else
        fill.data := response.data;
      end;
    end;
    clear_response();
  end;

  -- buffer before T
  if outcome != NONE & outcome != STALL & outcome != WAIT then
    for index: buffer_index_t do
      if index + 1 < buffer_count then
        buffer[index] := buffer[index + 1];
      end;
    end;
    buffer_count := buffer_count - 1;
    undefine buffer[buffer_count];
  end;
  if offer then
    new_access.warp := warp;
    new_access.store := store;
    new_access.line := line;
    if store then
      last_version[line] := last_version[line] + 1;
      new_access.version := last_version[line];
      warps[warp].floor[line] := new_access.version;
    else
      new_access.version := warps[warp].floor[line];
    end;
    buffer[buffer_count] := new_access;
    buffer_count := buffer_count + 1;
    warps[warp].count := warps[warp].count + 1;
    warps[warp].in_flight := warps[warp].in_flight + 1;
    program_total := program_total + 1;
  end;
end;

-- the cache may start empty or holding one line from an earlier kernel
ruleset preload: boolean do
startstate "reset"
begin
  undefine buffer;
  buffer_count := 0;
  data_stage.valid := false;
  undefine data_stage.access;
  undefine data_stage.way;
  for way: way_t do
    clear_way(way);
  end;
  replace_pointer := 0;
  for mshr: mshr_t do
    clear_mshr(mshr);
  end;
  clear_fill();
  undefine queue;
  queue_count := 0;
  undefine memory;
  memory_count := 0;
  clear_response();
  writes_outstanding := 0;
  for warp: warp_t do
    warps[warp].count := 0;
    warps[warp].at_barrier := false;
    warps[warp].in_flight := 0;
    for line: line_t do
      warps[warp].floor[line] := 0;
    end;
  end;
  program_total := 0;
  for line: line_t do
    last_version[line] := 0;
    queued_version[line] := 0;
    performed_version[line] := 0;
    memory_data[line] := 0;
  end;
  if preload then
    for line: line_t do
      for way: way_t do
        if !(exists other: way_t do ways[other].state != INVALID endexists) then
          ways[way].state := VALID;
          ways[way].line := line;
          ways[way].data := 0;
        end;
      end;
    end;
  end;
end;
end;

-- a cycle in which C hands the buffer an access of one warp, or nothing

ruleset warp: warp_t; line: line_t; store: boolean do
  rule "cycle with an access from C"
    buffer_count < BUFFER_DEPTH
    & !warps[warp].at_barrier
    & !program_ended(warp)
  ==>
  begin
    clock(true, warp, store, line);
  end;
end;

rule "cycle without an access from C"
  !all_done()
==>
var
  warp: warp_t;
  line: line_t;
begin
  undefine warp;
  undefine line;
  clock(false, warp, false, line);
end;

rule "every access complete"
  all_done()
==>
begin
end;

-- barriers, between cycles

ruleset warp: warp_t do
  rule "arrive at barrier"
    !warps[warp].at_barrier & !program_ended(warp)
  ==>
  begin
    warps[warp].at_barrier := true;
    warps[warp].count := warps[warp].count + 1;
    program_total := program_total + 1;
  end;
end;

rule "release barrier"
  (exists warp: warp_t do warps[warp].at_barrier endexists)
  & (forall warp: warp_t do
       (warps[warp].at_barrier | program_ended(warp)) & warps[warp].in_flight = 0
     endforall)
==>
begin
  for warp: warp_t do
    warps[warp].at_barrier := false;
    for line: line_t do
      warps[warp].floor[line] := last_version[line];
    end;
  end;
end;

-- memory side, between cycles

rule "memory accepts request"
  queue_count > 0 & memory_count < MEMORY_DEPTH
==>
begin
  memory[memory_count] := queue[0];
  memory_count := memory_count + 1;
  for index: queue_index_t do
    if index + 1 < queue_count then
      queue[index] := queue[index + 1];
    end;
  end;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
end;

ruleset index: memory_index_t do
  rule "memory performs request"
    index < memory_count
    & !memory[index].performed
    & !(exists older: memory_index_t do
          older < index & !memory[older].performed & memory[older].line = memory[index].line
        endexists)
  ==>
  var
    line: line_t;
  begin
    line := memory[index].line;
    if memory[index].write then
      assert performed_version[line] + 1 = memory[index].version "writes to one line performed out of order";
      performed_version[line] := memory[index].version;
      memory_data[line] := memory[index].version;
    else
      assert performed_version[line] = memory[index].version "read performed out of order with the writes to its line";
      memory[index].version := memory_data[line];
    end;
    memory[index].performed := true;
  end;
end;

ruleset index: memory_index_t; failed: boolean do
  rule "memory presents response"
    index < memory_count
    & memory[index].performed
    & !response.valid
    & (failed -> (READ_ERRORS & !memory[index].write))
  ==>
  begin
    response.valid := true;
    response.write := memory[index].write;
    response.failed := failed;
    if memory[index].write then
      undefine response.mshr;
      undefine response.data;
    else
      response.mshr := memory[index].mshr;
      if failed then
        undefine response.data;
      else
        response.data := memory[index].version;
      end;
    end;
    remove_memory(index);
  end;
end;

-- ownership

invariant "pending way owned by one waiting MSHR"
  forall way: way_t do
    ways[way].state = PENDING ->
      (mshrs[ways[way].mshr].state = WAITING
       & mshrs[ways[way].mshr].way = way
       & mshrs[ways[way].mshr].line = ways[way].line)
  endforall;

invariant "waiting MSHR owns one pending way"
  forall mshr: mshr_t do
    mshrs[mshr].state = WAITING ->
      (ways[mshrs[mshr].way].state = PENDING & ways[mshrs[mshr].way].mshr = mshr)
  endforall;

invariant "reads outstanding equal waiting MSHRs"
  reads_outstanding() = waiting_mshrs();

invariant "line in at most one way"
  forall way: way_t do
    forall other: way_t do
      (way != other & ways[way].state != INVALID & ways[other].state != INVALID)
        -> ways[way].line != ways[other].line
    endforall
  endforall;

invariant "every access held once until it completes"
  forall warp: warp_t do
    warps[warp].in_flight = held_by(warp)
  endforall;

-- data

invariant "valid line equals memory once its writes are performed"
  forall way: way_t do
    (ways[way].state = VALID
     & performed_version[ways[way].line] = last_version[ways[way].line]
     & !(data_stage.valid & data_stage.access.store & data_stage.way = way))
      -> ways[way].data = memory_data[ways[way].line]
  endforall;

-- progress

liveness "every access completes"
  all_done();
