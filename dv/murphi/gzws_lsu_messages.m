const
  NUM_WARPS: 2;
  NUM_LINES: 2;
  NUM_WAYS: 2;
  NUM_MSHRS: 2;
  MSHR_TARGETS: 2;
  QUEUE_DEPTH: 2;
  MEMORY_DEPTH: 3;
  PROGRAM_LENGTH: 3;
  PROGRAM_TOTAL: 4;
  INVALIDATIONS: 1;
  READ_ERRORS: true;
  WRITE_ERRORS: true;

  MAX_VERSION: NUM_WARPS * PROGRAM_LENGTH;
  MAX_REQUESTS: QUEUE_DEPTH + MEMORY_DEPTH;

type
  warp_t: scalarset(NUM_WARPS);
  line_t: scalarset(NUM_LINES);
  way_t: scalarset(NUM_WAYS);
  mshr_t: scalarset(NUM_MSHRS);
  version_t: 0..MAX_VERSION;
  program_count_t: 0..PROGRAM_LENGTH;
  total_count_t: 0..PROGRAM_TOTAL;
  load_count_t: 0..PROGRAM_LENGTH;
  target_count_t: 0..MSHR_TARGETS;
  target_index_t: 0..MSHR_TARGETS - 1;
  queue_count_t: 0..QUEUE_DEPTH;
  queue_index_t: 0..QUEUE_DEPTH - 1;
  memory_count_t: 0..MEMORY_DEPTH;
  memory_index_t: 0..MEMORY_DEPTH - 1;
  request_count_t: 0..MAX_REQUESTS;
  invalidation_count_t: 0..INVALIDATIONS;

  way_state_t: enum { INVALID, PENDING, VALID };
  mshr_state_t: enum { FREE, WAITING, SERVING };

  -- floor is the oldest version the load may return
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
    failed: boolean;
  end;

  access_t: record
    valid: boolean;
    warp: warp_t;
    store: boolean;
    line: line_t;
  end;

  fill_t: record
    valid: boolean;
    installed: boolean;
    mshr: mshr_t;
    data: version_t;
    failed: boolean;
  end;

  warp_entry_t: record
    count: program_count_t;
    at_barrier: boolean;
    loads: load_count_t;
    floor: array [line_t] of version_t;
  end;

var
  ways: array [way_t] of way_entry_t;
  mshrs: array [mshr_t] of mshr_entry_t;
  queue: array [queue_index_t] of request_t;
  queue_count: queue_count_t;
  memory: array [memory_index_t] of request_t;
  memory_count: memory_count_t;
  writes_outstanding: request_count_t;
  fill: fill_t;
  tag_access: access_t;
  warps: array [warp_t] of warp_entry_t;
  invalidating: boolean;
  invalidations_left: invalidation_count_t;
  program_total: total_count_t;

  -- reference state
  last_version: array [line_t] of version_t;
  performed_version: array [line_t] of version_t;
  memory_data: array [line_t] of version_t;
  write_lost: array [line_t] of boolean;

-- helpers

function line_present(line: line_t): boolean;
begin
  return exists way: way_t do
    ways[way].state != INVALID & ways[way].line = line
  endexists;
end;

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

procedure check_load(line: line_t; floor: version_t; data: version_t);
begin
  if !write_lost[line] then
    assert data >= floor "load returned data older than its floor";
  end;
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
  fill.installed := false;
  undefine fill.mshr;
  undefine fill.data;
  fill.failed := false;
end;

procedure clear_access();
begin
  tag_access.valid := false;
  undefine tag_access.warp;
  undefine tag_access.store;
  undefine tag_access.line;
end;

procedure push_read(line: line_t; mshr: mshr_t);
begin
  assert queue_count < QUEUE_DEPTH "request queue overflow";
  queue[queue_count].write := false;
  queue[queue_count].line := line;
  queue[queue_count].mshr := mshr;
  queue[queue_count].version := last_version[line];
  queue[queue_count].performed := false;
  queue[queue_count].failed := false;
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
  queue[queue_count].failed := false;
  queue_count := queue_count + 1;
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

function new_store_version(line: line_t): version_t;
begin
  return last_version[line] + 1;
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
  if fill.valid & !fill.installed then
    count := count + 1;
  end;
  return count;
end;

function writes_queued(): request_count_t;
var
  count: request_count_t;
begin
  count := 0;
  for index: queue_index_t do
    if index < queue_count & queue[index].write then
      count := count + 1;
    end;
  end;
  for index: memory_index_t do
    if index < memory_count & memory[index].write then
      count := count + 1;
    end;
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

function targets_of(warp: warp_t): load_count_t;
var
  count: load_count_t;
begin
  count := 0;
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

function unit_idle(): boolean;
begin
  return !tag_access.valid
    & !fill.valid
    & (forall warp: warp_t do warps[warp].loads = 0 endforall)
    & (forall mshr: mshr_t do mshrs[mshr].state = FREE endforall);
end;

function program_ended(warp: warp_t): boolean;
begin
  return warps[warp].count = PROGRAM_LENGTH | program_total = PROGRAM_TOTAL;
end;

procedure count_operation(warp: warp_t);
begin
  warps[warp].count := warps[warp].count + 1;
  program_total := program_total + 1;
end;

function all_done(): boolean;
begin
  return unit_idle()
    & !invalidating
    & queue_count = 0
    & memory_count = 0
    & (forall warp: warp_t do
         program_ended(warp) & !warps[warp].at_barrier
       endforall);
end;

-- the cache may start empty or holding one line from an earlier kernel
ruleset preload: boolean do
startstate "reset"
begin
  for way: way_t do
    clear_way(way);
  end;
  for mshr: mshr_t do
    clear_mshr(mshr);
  end;
  undefine queue;
  queue_count := 0;
  undefine memory;
  memory_count := 0;
  writes_outstanding := 0;
  clear_fill();
  clear_access();
  for warp: warp_t do
    warps[warp].count := 0;
    warps[warp].at_barrier := false;
    warps[warp].loads := 0;
    for line: line_t do
      warps[warp].floor[line] := 0;
    end;
  end;
  invalidating := false;
  invalidations_left := INVALIDATIONS;
  program_total := 0;
  for line: line_t do
    last_version[line] := 0;
    performed_version[line] := 0;
    memory_data[line] := 0;
    write_lost[line] := false;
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

-- warp programs

ruleset warp: warp_t; line: line_t; store: boolean do
  rule "dispatch access"
    !tag_access.valid
    & !invalidating
    & !warps[warp].at_barrier
    & !program_ended(warp)
  ==>
  begin
    tag_access.valid := true;
    tag_access.warp := warp;
    tag_access.store := store;
    tag_access.line := line;
    count_operation(warp);
  end;
end;

ruleset warp: warp_t do
  rule "arrive at barrier"
    !warps[warp].at_barrier
    & !program_ended(warp)
  ==>
  begin
    warps[warp].at_barrier := true;
    count_operation(warp);
  end;
end;

-- a warp whose program has ended counts as arrived, as an exited warp does
rule "release barrier"
  (exists warp: warp_t do warps[warp].at_barrier endexists)
  & (forall warp: warp_t do
       (warps[warp].at_barrier | program_ended(warp))
       & warps[warp].loads = 0
       & !(tag_access.valid & tag_access.warp = warp)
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

-- tag stage outcomes

rule "load hit"
  tag_access.valid
  & !tag_access.store
  & line_state(tag_access.line) = VALID
==>
var
  way: way_t;
begin
  way := line_way(tag_access.line);
  check_load(tag_access.line, warps[tag_access.warp].floor[tag_access.line], ways[way].data);
  clear_access();
end;

rule "load merge"
  tag_access.valid
  & !tag_access.store
  & line_state(tag_access.line) = PENDING
  & !mshrs[ways[line_way(tag_access.line)].mshr].no_install
  & mshrs[ways[line_way(tag_access.line)].mshr].count < MSHR_TARGETS
==>
var
  mshr: mshr_t;
  index: target_index_t;
begin
  mshr := ways[line_way(tag_access.line)].mshr;
  assert mshrs[mshr].state = WAITING "merge into an MSHR that is not waiting";
  index := mshrs[mshr].count;
  mshrs[mshr].targets[index].warp := tag_access.warp;
  mshrs[mshr].targets[index].floor := warps[tag_access.warp].floor[tag_access.line];
  mshrs[mshr].count := mshrs[mshr].count + 1;
  warps[tag_access.warp].loads := warps[tag_access.warp].loads + 1;
  clear_access();
end;

ruleset mshr: mshr_t; victim: way_t do
  rule "load primary miss"
    tag_access.valid
    & !tag_access.store
    & !line_present(tag_access.line)
    & mshrs[mshr].state = FREE
    & ways[victim].state != PENDING
    & queue_count < QUEUE_DEPTH
  ==>
  begin
    ways[victim].state := PENDING;
    ways[victim].line := tag_access.line;
    ways[victim].mshr := mshr;
    undefine ways[victim].data;
    mshrs[mshr].state := WAITING;
    mshrs[mshr].line := tag_access.line;
    mshrs[mshr].way := victim;
    mshrs[mshr].no_install := false;
    mshrs[mshr].count := 1;
    mshrs[mshr].targets[0].warp := tag_access.warp;
    mshrs[mshr].targets[0].floor := warps[tag_access.warp].floor[tag_access.line];
    push_read(tag_access.line, mshr);
    warps[tag_access.warp].loads := warps[tag_access.warp].loads + 1;
    clear_access();
  end;
end;

rule "store"
  tag_access.valid
  & tag_access.store
  & queue_count < QUEUE_DEPTH
==>
var
  line: line_t;
  version: version_t;
  way: way_t;
begin
  line := tag_access.line;
  version := new_store_version(line);
  last_version[line] := version;
  warps[tag_access.warp].floor[line] := version;
  push_write(line, version);
  switch line_state(line)
  case VALID:
    way := line_way(line);
    ways[way].data := version;
  case PENDING:
    way := line_way(line);
    mshrs[ways[way].mshr].no_install := true;
  case INVALID:
  end;
  clear_access();
end;

-- memory side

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

ruleset index: memory_index_t; failed: boolean do
  rule "memory performs request"
    index < memory_count
    & !memory[index].performed
    & (failed -> (memory[index].write & WRITE_ERRORS))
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
      if failed then
        write_lost[line] := true;
      else
        memory_data[line] := memory[index].version;
      end;
      memory[index].failed := failed;
    else
      assert performed_version[line] = memory[index].version "read performed out of order with the writes to its line";
      memory[index].version := memory_data[line];
    end;
    memory[index].performed := true;
  end;
end;

ruleset index: memory_index_t; failed: boolean do
  rule "read response"
    index < memory_count
    & memory[index].performed
    & !memory[index].write
    & (failed -> READ_ERRORS)
    & !fill.valid
  ==>
  begin
    if mshrs[memory[index].mshr].state != WAITING then
      error "read response for an MSHR that is not waiting";
    end;
    fill.valid := true;
    fill.installed := false;
    fill.mshr := memory[index].mshr;
    fill.failed := failed;
    if failed then
      undefine fill.data;
    else
      fill.data := memory[index].version;
    end;
    remove_memory(index);
  end;
end;

ruleset index: memory_index_t do
  rule "write acknowledge"
    index < memory_count
    & memory[index].performed
    & memory[index].write
  ==>
  begin
    if writes_outstanding = 0 then
      error "write acknowledge with no write outstanding";
    end;
    writes_outstanding := writes_outstanding - 1;
    remove_memory(index);
  end;
end;

-- fill

rule "fill install"
  fill.valid & !fill.installed
==>
var
  mshr: mshr_t;
  way: way_t;
begin
  mshr := fill.mshr;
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
  fill.installed := true;
end;

rule "fill serves target"
  fill.valid & fill.installed
==>
var
  mshr: mshr_t;
  warp: warp_t;
begin
  mshr := fill.mshr;
  assert mshrs[mshr].state = SERVING & mshrs[mshr].count > 0 "serve with no target";
  warp := mshrs[mshr].targets[0].warp;
  if !fill.failed then
    check_load(mshrs[mshr].line, mshrs[mshr].targets[0].floor, fill.data);
  end;
  assert warps[warp].loads > 0 "target served twice";
  warps[warp].loads := warps[warp].loads - 1;
  for index: target_index_t do
    if index + 1 < mshrs[mshr].count then
      mshrs[mshr].targets[index] := mshrs[mshr].targets[index + 1];
    end;
  end;
  mshrs[mshr].count := mshrs[mshr].count - 1;
  undefine mshrs[mshr].targets[mshrs[mshr].count];
  if mshrs[mshr].count = 0 then
    clear_mshr(mshr);
    clear_fill();
  end;
end;

-- invalidation

rule "invalidate command"
  invalidations_left > 0 & !invalidating
==>
begin
  invalidating := true;
  invalidations_left := invalidations_left - 1;
end;

rule "invalidate clears valid bits"
  invalidating & unit_idle()
==>
begin
  for way: way_t do
    assert ways[way].state != PENDING "pending way at invalidation";
    clear_way(way);
  end;
  invalidating := false;
end;

rule "every access complete"
  all_done()
==>
begin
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

invariant "writes outstanding counted"
  writes_outstanding = writes_queued();

invariant "line in at most one way"
  forall way: way_t do
    forall other: way_t do
      (way != other & ways[way].state != INVALID & ways[other].state != INVALID)
        -> ways[way].line != ways[other].line
    endforall
  endforall;

invariant "every load held by exactly one target"
  forall warp: warp_t do
    warps[warp].loads = targets_of(warp)
  endforall;

-- data

invariant "valid line equals memory once its writes are performed"
  forall way: way_t do
    (ways[way].state = VALID
     & !write_lost[ways[way].line]
     & performed_version[ways[way].line] = last_version[ways[way].line])
      -> ways[way].data = memory_data[ways[way].line]
  endforall;

invariant "drained means every store performed"
  (unit_idle() & writes_outstanding = 0)
    -> forall line: line_t do performed_version[line] = last_version[line] endforall;

-- progress

liveness "every access completes"
  all_done();
