-- two data lines of one page share a counter block, a table line holds the
-- policy, and every line is locked through one chained line-lock table

const
  Readers: 2;
  Writers: 2;
  UserEntries: 2;
  WalkEntry: 2;
  SweepEntry: 3;
  CommandEntry: 4;
  Entries: 5;

  MinorMax: 1;
  MajorMax: 4;
  LockWriteBudget: 2;
  MetaWriteBudget: 3;
  CommandBudget: 1;
  VersionMax: 3;

  TableLine: 2;

  -- when set, a failing operation frees its entry while it still waits,
  -- which is the fault that the wait for the grant prevents
  EarlyFailRelease: false;

type
  line_t: 0..2;
  data_line_t: 0..1;
  writer_t: 0..Writers - 1;
  reader_t: 0..Readers - 1;
  entry_t: 0..Entries - 1;
  readers_t: 0..Readers;
  rank_t: 0..Entries - 1;
  major_t: 0..MajorMax;
  source_t: 1..MajorMax + 1;
  minor_t: 0..MinorMax;
  version_t: 0..VersionMax;
  budget_t: 0..MetaWriteBudget;
  command_budget_t: 0..CommandBudget;
  count_t: 0..Entries;

  mode_t: enum { ModeLock, ModeMeta };

  client_t: enum { Walker, Sweeper, Commander, WriterZero, WriterOne, ReaderZero, ReaderOne };

  counter_t: record
    major: major_t;
    minor: minor_t;
  end;

  -- rank is the entry's age among the valid entries of its line, kept only
  -- for the order check
  entry_state_t: record
    valid: boolean;
    line: line_t;
    shared: boolean;
    youngest: boolean;
    readers: readers_t;
    waiting: boolean;
    has_successor: boolean;
    successor: entry_t;
    grant: boolean;
    rank: rank_t;
  end;

  hold_t: record
    entered: boolean;
    entry: entry_t;
    waiting: boolean;
  end;

  block_t: record
    major: major_t;
    minor: array [data_line_t] of minor_t;
  end;

  context_t: record
    active: boolean;
    old_major: major_t;
    old_minor: array [data_line_t] of minor_t;
    swept: array [data_line_t] of boolean;
  end;

  stage_two_t: record
    valid: boolean;
    client: client_t;
    block: block_t;
    context: context_t;
    result: counter_t;
    overflow: boolean;
  end;

  mshr_t: record
    busy: boolean;
    waiting: array [client_t] of boolean;
  end;

  writer_stage_t: enum { WIdle, WEnter, WPolicy, WFail, WMeta, WPark, WMiss, WCounter, WCommit, WWrite };

  writer_state_t: record
    stage: writer_stage_t;
    line: data_line_t;
    fail: boolean;
    counter: counter_t;
    version: version_t;
  end;

  reader_stage_t: enum { RIdle, REnter, RPolicy, RFail, RDrain, RMeta, RMiss, RCounter, RData };

  data_t: record
    version: version_t;
    counter: counter_t;
  end;

  reader_state_t: record
    stage: reader_stage_t;
    line: data_line_t;
    fail: boolean;
    counter: counter_t;
    have_data: boolean;
    data_counter: counter_t;
  end;

  sweeper_stage_t: enum { SIdle, SNext, SEnter, SReadWait, SMeta, SMiss, SCounter, SCommit, SWrite };

  sweeper_state_t: record
    stage: sweeper_stage_t;
    line: data_line_t;
    version: version_t;
    counter: counter_t;
  end;

  walker_stage_t: enum { KIdle, KEnter, KReadWait };
  commander_stage_t: enum { CIdle, CEnter, CCommit, CWrite };

  event_t: enum { ENone, ERead, EWriteDone, EFill, EEvict, ECommand };

var
  mode: mode_t;

  -- line-lock table, entries 0 and 1 for user operations and one entry each
  -- for walks, sweep lines and commands
  entry: array [entry_t] of entry_state_t;
  hold: array [client_t] of hold_t;

  -- metadata pipeline
  block_present: boolean;
  block: block_t;
  context: context_t;
  stage_two: stage_two_t;
  mshr: mshr_t;
  source: source_t;
  policy_valid: boolean;
  walk_wanted: boolean;

  -- clients
  writer: array [writer_t] of writer_state_t;
  reader: array [reader_t] of reader_state_t;
  sweeper: sweeper_state_t;
  walker: walker_stage_t;
  commander: commander_stage_t;
  write_budget: budget_t;
  command_budget: command_budget_t;

  -- memory, with one read slot and one write slot per client
  memory: array [data_line_t] of data_t;
  table_version: version_t;
  block_memory: block_t;
  read_pending: array [client_t] of boolean;
  read_early: array [client_t] of boolean;
  read_owed: array [client_t] of boolean;
  write_pending: array [client_t] of boolean;
  write_data: array [client_t] of data_t;

  -- ghost state
  committed: array [line_t] of version_t;
  last_counter: array [data_line_t] of counter_t;

-- client helpers

function IsWriter(client: client_t): boolean;
begin
  return client = WriterZero | client = WriterOne;
end;

function IsReader(client: client_t): boolean;
begin
  return client = ReaderZero | client = ReaderOne;
end;

function WriterClient(index: writer_t): client_t;
begin
  if index = 0 then
    return WriterZero;
  endif;
  return WriterOne;
end;

function ReaderClient(index: reader_t): client_t;
begin
  if index = 0 then
    return ReaderZero;
  endif;
  return ReaderOne;
end;

function WriterIndex(client: client_t): writer_t;
begin
  if client = WriterZero then
    return 0;
  endif;
  return 1;
end;

function ReaderIndex(client: client_t): reader_t;
begin
  if client = ReaderZero then
    return 0;
  endif;
  return 1;
end;

function ClientLine(client: client_t): line_t;
begin
  if IsWriter(client) then
    return writer[WriterIndex(client)].line;
  elsif IsReader(client) then
    return reader[ReaderIndex(client)].line;
  elsif client = Sweeper then
    return sweeper.line;
  endif;
  return TableLine;
end;

function Holds(client: client_t): boolean;
begin
  return hold[client].entered & !hold[client].waiting;
end;

function EntryStage(client: client_t): boolean;
begin
  switch client
    case Walker:
      return walker = KEnter;
    case Sweeper:
      return sweeper.stage = SEnter;
    case Commander:
      return commander = CEnter;
    case WriterZero:
      return writer[0].stage = WEnter;
    case WriterOne:
      return writer[1].stage = WEnter;
    case ReaderZero:
      return reader[0].stage = REnter;
    case ReaderOne:
      return reader[1].stage = REnter;
  endswitch;
  return false;
end;

-- line-lock table

function PoolFirst(client: client_t): entry_t;
begin
  switch client
    case Walker:
      return WalkEntry;
    case Sweeper:
      return SweepEntry;
    case Commander:
      return CommandEntry;
  endswitch;
  return 0;
end;

function PoolLast(client: client_t): entry_t;
begin
  switch client
    case Walker:
      return WalkEntry;
    case Sweeper:
      return SweepEntry;
    case Commander:
      return CommandEntry;
  endswitch;
  return UserEntries - 1;
end;

function UserEntriesUsed(): count_t;
var used: count_t;
begin
  used := 0;
  for index: entry_t do
    if index < UserEntries & entry[index].valid then
      used := used + 1;
    endif;
  endfor;
  return used;
end;

procedure Free(index: entry_t);
var
  line: line_t;
  rank: rank_t;
  next: entry_t;
begin
  line := entry[index].line;
  rank := entry[index].rank;

  -- the grant clears the successor's wait now and reaches its trackers a
  -- cycle later, and the successor can be gone only under the fault switch
  if entry[index].has_successor then
    next := entry[index].successor;
    if entry[next].valid then
      entry[next].waiting := false;
      entry[next].grant := true;
    endif;
  endif;

  undefine entry[index];
  entry[index].valid := false;
  for other: entry_t do
    if entry[other].valid & entry[other].line = line & entry[other].rank > rank then
      entry[other].rank := entry[other].rank - 1;
    endif;
  endfor;
end;

procedure Release(client: client_t);
var index: entry_t;
begin
  assert hold[client].entered "release without an entry";
  index := hold[client].entry;
  if entry[index].shared & entry[index].readers > 1 then
    entry[index].readers := entry[index].readers - 1;
  else
    Free(index);
  endif;
  undefine hold[client];
  hold[client].entered := false;
  read_owed[client] := false;
end;

-- a read leaves in the cycle its operation enters, and one sent while the
-- operation waits is dropped and sent again once the grant is seen
procedure SendRead(client: client_t);
begin
  assert !read_pending[client] "second read in flight from one client";
  read_pending[client] := true;
  read_early[client] := hold[client].waiting;
  read_owed[client] := hold[client].waiting;
end;

procedure Resend(client: client_t);
begin
  if read_owed[client] & Holds(client) & !read_pending[client] then
    read_owed[client] := false;
    read_pending[client] := true;
    read_early[client] := false;
  endif;
end;

procedure Entered(client: client_t);
begin
  switch client
    case Walker:
      SendRead(client);
      walker := KReadWait;
    case Sweeper:
      SendRead(client);
      sweeper.stage := SReadWait;
    case Commander:
      commander := CCommit;
    case WriterZero, WriterOne:
      writer[WriterIndex(client)].stage := WPolicy;
    case ReaderZero, ReaderOne:
      SendRead(client);
      reader[ReaderIndex(client)].stage := RPolicy;
  endswitch;
end;

-- entries freed in this cycle are already invalid here, and an entry
-- granted in this cycle still shows as waiting to a joining read
procedure Enter(client: client_t);
var
  line: line_t;
  found: boolean;
  match: entry_t;
  free_found: boolean;
  fresh: entry_t;
  rank: rank_t;
begin
  line := ClientLine(client);
  found := false;
  for index: entry_t do
    if entry[index].valid & entry[index].youngest & entry[index].line = line then
      assert !found "two youngest entries of a line";
      found := true;
      match := index;
    endif;
  endfor;

  -- join an open user-read entry
  if IsReader(client) & found then
    if entry[match].shared then
      cover entry[match].waiting "read joins an entry that waits";
      entry[match].readers := entry[match].readers + 1;
      hold[client].entered := true;
      hold[client].entry := match;
      hold[client].waiting := entry[match].waiting | entry[match].grant;
      Entered(client);
      return;
    endif;
  endif;

  free_found := false;
  for index: entry_t do
    if !free_found & index >= PoolFirst(client) & index <= PoolLast(client) & !entry[index].valid then
      free_found := true;
      fresh := index;
    endif;
  endfor;
  if !free_found then
    cover IsWriter(client) | IsReader(client) "user operation stalled on a full pool";
    return;
  endif;

  rank := 0;
  for index: entry_t do
    if entry[index].valid & entry[index].line = line then
      rank := rank + 1;
    endif;
  endfor;

  entry[fresh].valid := true;
  entry[fresh].line := line;
  entry[fresh].shared := IsReader(client);
  if IsReader(client) then
    entry[fresh].readers := 1;
  endif;
  entry[fresh].youngest := true;
  entry[fresh].waiting := found;
  entry[fresh].has_successor := false;
  entry[fresh].grant := false;
  entry[fresh].rank := rank;

  if found then
    cover entry[match].has_successor = false & rank = 2 "three entries chained on one line";
    entry[match].youngest := false;
    entry[match].has_successor := true;
    entry[match].successor := fresh;
  endif;

  hold[client].entered := true;
  hold[client].entry := fresh;
  hold[client].waiting := found;
  Entered(client);
end;

-- trackers see the grants of the previous cycle and send their owed reads
procedure SeeGrants();
begin
  for client: client_t do
    if hold[client].entered then
      if hold[client].waiting & entry[hold[client].entry].grant then
        hold[client].waiting := false;
        Resend(client);
      endif;
    endif;
  endfor;
  for index: entry_t do
    if entry[index].valid then
      entry[index].grant := false;
    endif;
  endfor;
end;

-- memory and counters

function Later(newer: counter_t; older: counter_t): boolean;
begin
  return newer.major > older.major | (newer.major = older.major & newer.minor > older.minor);
end;

procedure UseCounter(line: data_line_t; counter: counter_t);
begin
  assert Later(counter, last_counter[line]) "counter value repeated for a line";
  last_counter[line] := counter;
end;

procedure ApplyWrite(client: client_t; line: line_t);
begin
  if line = TableLine then
    assert write_data[client].version > table_version "table writes out of order";
    table_version := write_data[client].version;
  else
    assert write_data[client].version >= memory[line].version &
           Later(write_data[client].counter, memory[line].counter) "writes to a line out of order";
    memory[line] := write_data[client];
  endif;
  write_pending[client] := false;
  undefine write_data[client];
end;

procedure IssueWrite(client: client_t; version: version_t; counter: counter_t);
begin
  assert !write_pending[client] "second write in flight from one client";
  write_pending[client] := true;
  write_data[client].version := version;
  write_data[client].counter := counter;
end;

function DataCounter(line: data_line_t): counter_t;
var counter: counter_t;
begin
  if context.active & !context.swept[line] then
    counter.major := context.old_major;
    counter.minor := context.old_minor[line];
  else
    counter.major := block.major;
    counter.minor := block.minor[line];
  endif;
  return counter;
end;

function AllSwept(swept: array [data_line_t] of boolean): boolean;
begin
  return forall line: data_line_t do swept[line] endforall;
end;

-- metadata requests waiting for the first stage

function MetaReady(client: client_t): boolean;
begin
  switch client
    case Sweeper:
      return sweeper.stage = SMeta;
    case WriterZero:
      return writer[0].stage = WMeta;
    case WriterOne:
      return writer[1].stage = WMeta;
    case ReaderZero:
      return reader[0].stage = RMeta;
    case ReaderOne:
      return reader[1].stage = RMeta;
  endswitch;
  return false;
end;

procedure SetMiss(client: client_t);
begin
  if IsWriter(client) then
    writer[WriterIndex(client)].stage := WMiss;
  elsif IsReader(client) then
    reader[ReaderIndex(client)].stage := RMiss;
  else
    sweeper.stage := SMiss;
  endif;
end;

procedure SetWaitingResult(client: client_t);
begin
  if IsWriter(client) then
    writer[WriterIndex(client)].stage := WCounter;
  elsif IsReader(client) then
    reader[ReaderIndex(client)].stage := RCounter;
  else
    sweeper.stage := SCounter;
  endif;
end;

procedure SetMeta(client: client_t);
begin
  if IsWriter(client) then
    writer[WriterIndex(client)].stage := WMeta;
  elsif IsReader(client) then
    reader[ReaderIndex(client)].stage := RMeta;
  else
    sweeper.stage := SMeta;
  endif;
end;

-- first stage, reading the block and the sweep context

procedure StageOne(client: client_t);
var
  next: stage_two_t;
  line: data_line_t;
  index: writer_t;
begin
  line := ClientLine(client);
  assert Holds(client) "counter operation before its hazards cleared";

  -- misses to the block merge in its one mshr
  if !block_present then
    cover mshr.busy "two operations wait on one block miss";
    mshr.busy := true;
    mshr.waiting[client] := true;
    SetMiss(client);
    return;
  endif;

  -- a sweep line whose line a user write swept while it waited is dropped
  if client = Sweeper & !(context.active & !context.swept[line]) then
    cover true "sweep line dropped";
    Release(Sweeper);
    sweeper.stage := SNext;
    return;
  endif;

  next.valid := true;
  next.client := client;
  next.block := block;
  next.context := context;
  next.overflow := false;

  if IsReader(client) then
    next.result := DataCounter(line);

  -- the sweep rewrites a line under the new major and its cleared minor
  elsif client = Sweeper then
    assert block.minor[line] = 0 "unswept line with a minor under the new major";
    next.context.swept[line] := true;
    next.result.major := block.major;
    next.result.minor := 0;

  else
    index := WriterIndex(client);
    if context.active & !context.swept[line] then
      cover true "user write sweeps a line";
      next.block.minor[line] := block.minor[line] + 1;
      next.context.swept[line] := true;
    elsif block.minor[line] = MinorMax then
      -- an overflow waits while the context is in use, which lasts until
      -- the response to the sweep's last write, and it waits off the
      -- pipeline so that it cannot starve the reads the sweep waits for
      if context.active | sweeper.stage != SIdle then
        writer[index].stage := WPark;
        return;
      endif;
      next.overflow := true;
      next.context.active := true;
      next.context.old_major := block.major;
      next.context.old_minor := block.minor;
      for other: data_line_t do
        next.context.swept[other] := other = line;
        next.block.minor[other] := 0;
      endfor;
      next.block.major := source;
      source := source + 1;
      next.block.minor[line] := 1;
    else
      next.block.minor[line] := block.minor[line] + 1;
    endif;
    next.result.major := next.block.major;
    next.result.minor := next.block.minor[line];
  endif;

  if next.context.active & AllSwept(next.context.swept) then
    undefine next.context;
    next.context.active := false;
  endif;

  stage_two := next;
  SetWaitingResult(client);
end;

-- second stage, writing the block and returning the counter

procedure StageTwo();
var client: client_t;
begin
  if !stage_two.valid then
    return;
  endif;
  block := stage_two.block;
  context := stage_two.context;
  client := stage_two.client;
  if IsWriter(client) then
    writer[WriterIndex(client)].counter := stage_two.result;
    writer[WriterIndex(client)].stage := WCommit;
  elsif IsReader(client) then
    reader[ReaderIndex(client)].counter := stage_two.result;
    reader[ReaderIndex(client)].stage := RData;
  else
    sweeper.counter := stage_two.result;
    sweeper.stage := SCommit;
  endif;
  if stage_two.overflow then
    assert sweeper.stage = SIdle "second sweep context";
    sweeper.stage := SNext;
  endif;
  undefine stage_two;
  stage_two.valid := false;
end;

-- external events, at most one a cycle

function EventEnabled(event: event_t; client: client_t): boolean;
begin
  switch event
    case ERead:
      return read_pending[client];
    case EWriteDone:
      return write_pending[client];
  endswitch;
  if client != Walker then
    return false;
  endif;
  switch event
    case ENone:
      return true;
    case EFill:
      return mshr.busy;
    case EEvict:
      return block_present & !stage_two.valid & !mshr.busy;
    case ECommand:
      return mode = ModeMeta & commander = CIdle & command_budget > 0;
  endswitch;
  return false;
end;

procedure ReadAnswer(client: client_t);
var
  index: reader_t;
  early: boolean;
begin
  read_pending[client] := false;
  early := read_early[client];
  read_early[client] := false;
  if IsReader(client) then
    index := ReaderIndex(client);
    if reader[index].stage = RDrain then
      undefine reader[index];
      reader[index].stage := RIdle;
      return;
    endif;
  endif;

  -- data of a read sent while waiting is dropped
  if early then
    Resend(client);
    return;
  endif;

  if IsReader(client) then
    if reader[index].stage != RFail then
      assert Holds(client) & reader[index].stage != RIdle & reader[index].stage != REnter "unexpected read data";
      assert memory[reader[index].line].version = committed[reader[index].line] "read returns a value other than the last committed one";
      reader[index].have_data := true;
      reader[index].data_counter := memory[reader[index].line].counter;
    endif;

  elsif client = Sweeper then
    assert sweeper.stage = SReadWait & Holds(Sweeper) "unexpected sweep read data";
    if context.active & !context.swept[sweeper.line] then
      assert memory[sweeper.line].counter = DataCounter(sweeper.line) "sweep read fails its check";
    endif;
    assert memory[sweeper.line].version = committed[sweeper.line] "sweep read returns stale data";
    sweeper.version := memory[sweeper.line].version;
    sweeper.stage := SMeta;

  else
    assert walker = KReadWait & Holds(Walker) "unexpected table read data";
    assert table_version = committed[TableLine] "table read returns stale data";
    policy_valid := true;
    walk_wanted := false;
    Release(Walker);
    walker := KIdle;
  endif;
end;

procedure WriteAnswer(client: client_t);
begin
  if IsWriter(client) then
    assert writer[WriterIndex(client)].stage = WWrite "unexpected write response";
    ApplyWrite(client, writer[WriterIndex(client)].line);
    Release(client);
    undefine writer[WriterIndex(client)];
    writer[WriterIndex(client)].stage := WIdle;
  elsif client = Sweeper then
    assert sweeper.stage = SWrite "unexpected sweep write response";
    ApplyWrite(Sweeper, sweeper.line);
    Release(Sweeper);
    sweeper.stage := SNext;
  else
    assert commander = CWrite "unexpected table write response";
    ApplyWrite(Commander, TableLine);
    Release(Commander);
    commander := CIdle;
  endif;
end;

procedure External(event: event_t; client: client_t);
begin
  switch event
    case ENone:

    case ERead:
      ReadAnswer(client);

    case EWriteDone:
      WriteAnswer(client);

    case EFill:
      assert !block_present "fill of a cached block";
      block := block_memory;
      block_present := true;
      for waiting: client_t do
        if mshr.waiting[waiting] then
          SetMeta(waiting);
        endif;
      endfor;
      undefine mshr;
      mshr.busy := false;
      for waiting: client_t do
        mshr.waiting[waiting] := false;
      endfor;

    case EEvict:
      block_memory := block;
      undefine block;
      block_present := false;

    case ECommand:
      command_budget := command_budget - 1;
      commander := CEnter;
  endswitch;
end;

procedure StartWrite(index: writer_t; line: data_line_t; fail: boolean);
begin
  if !fail then
    write_budget := write_budget - 1;
  endif;
  writer[index].stage := WEnter;
  writer[index].line := line;
  writer[index].fail := fail;
end;

procedure StartRead(index: reader_t; line: data_line_t; fail: boolean);
begin
  reader[index].stage := REnter;
  reader[index].line := line;
  reader[index].fail := fail;
  reader[index].have_data := false;
end;

-- a failing operation still waits for its grant before it frees its entry
function MayFail(client: client_t): boolean;
begin
  return Holds(client) | EarlyFailRelease;
end;

-- tracker and client stages, each advancing at most once a cycle

-- a user operation fails once its policy is known, or goes on to the
-- metadata pipeline once its policy is known and its lock granted
procedure PolicyStep(client: client_t; fail: boolean);
begin
  if !policy_valid then
    walk_wanted := true;
  elsif fail then
    if IsWriter(client) then
      writer[WriterIndex(client)].stage := WFail;
    else
      reader[ReaderIndex(client)].stage := RFail;
    endif;
  elsif Holds(client) then
    SetMeta(client);
  endif;
end;

procedure WriterStep(index: writer_t);
var client: client_t;
begin
  client := WriterClient(index);
  switch writer[index].stage
    case WPolicy:
      PolicyStep(client, writer[index].fail);

    case WFail:
      cover hold[client].waiting "failing operation waits for its grant";
      if MayFail(client) then
        Release(client);
        undefine writer[index];
        writer[index].stage := WIdle;
      endif;

    case WPark:
      if !context.active & sweeper.stage = SIdle then
        writer[index].stage := WMeta;
      endif;

    case WCommit:
      UseCounter(writer[index].line, writer[index].counter);
      writer[index].version := committed[writer[index].line] + 1;
      committed[writer[index].line] := writer[index].version;
      IssueWrite(client, writer[index].version, writer[index].counter);
      writer[index].stage := WWrite;
  endswitch;
end;

procedure ReaderStep(index: reader_t);
var client: client_t;
begin
  client := ReaderClient(index);
  switch reader[index].stage
    case RPolicy:
      PolicyStep(client, reader[index].fail);

    case RFail:
      cover hold[client].waiting "failing read waits for its grant";
      if MayFail(client) then
        Release(client);
        if read_pending[client] then
          reader[index].stage := RDrain;
        else
          undefine reader[index];
          reader[index].stage := RIdle;
        endif;
      endif;

    case RData:
      if reader[index].have_data then
        assert reader[index].data_counter = reader[index].counter "integrity error on honest memory";
        Release(client);
        undefine reader[index];
        reader[index].stage := RIdle;
      endif;
  endswitch;
end;

procedure SweeperStep();
begin
  switch sweeper.stage
    case SNext:
      if !context.active then
        undefine sweeper;
        sweeper.stage := SIdle;
      else
        for candidate: data_line_t do
          if sweeper.stage = SNext & !context.swept[candidate] then
            sweeper.line := candidate;
            sweeper.stage := SEnter;
          endif;
        endfor;
      endif;

    case SEnter:
      if !context.active then
        sweeper.stage := SNext;
      elsif context.swept[sweeper.line] then
        sweeper.stage := SNext;
      endif;

    case SCommit:
      UseCounter(sweeper.line, sweeper.counter);
      IssueWrite(Sweeper, sweeper.version, sweeper.counter);
      sweeper.stage := SWrite;
  endswitch;
end;

procedure WalkerStep();
begin
  if walker = KIdle & walk_wanted & !policy_valid then
    walker := KEnter;
  endif;
end;

-- the cached policy is dropped at commit, and the walker cannot refetch the
-- table line until this write's response frees the command's entry
procedure CommanderStep();
var counter: counter_t;
begin
  if commander = CCommit & Holds(Commander) then
    committed[TableLine] := committed[TableLine] + 1;
    counter.major := 0;
    counter.minor := 0;
    IssueWrite(Commander, committed[TableLine], counter);
    policy_valid := false;
    commander := CWrite;
  endif;
end;

-- one clock cycle, with at most one outside event or arrival, and one
-- operation entering the lock table

procedure Cycle(pick: client_t);
var granted: boolean;
begin
  SeeGrants();

  -- the second stage writes before the first stage reads, which is the
  -- bypass that keeps back-to-back increments of one block atomic
  StageTwo();

  granted := false;
  for client: client_t do
    if !granted & MetaReady(client) then
      granted := true;
      StageOne(client);
    endif;
  endfor;

  WalkerStep();
  SweeperStep();
  CommanderStep();
  for index: writer_t do
    WriterStep(index);
  endfor;
  for index: reader_t do
    ReaderStep(index);
  endfor;

  if EntryStage(pick) then
    Enter(pick);
  endif;
end;

-- any waiting operation can win the intake, and Walker stands for no pick
function PickEnabled(pick: client_t): boolean;
begin
  return EntryStage(pick) | (pick = Walker & !exists client: client_t do EntryStage(client) endexists);
end;

ruleset event: event_t; client: client_t; pick: client_t do
  rule "cycle"
    EventEnabled(event, client) & PickEnabled(pick)
  ==>
  begin
    External(event, client);
    Cycle(pick);
  end;
end;

ruleset index: writer_t; line: data_line_t; fail: boolean; pick: client_t do
  rule "cycle with a write arriving"
    (index = 0 | mode = ModeMeta) & (!fail | mode = ModeLock) &
    writer[index].stage = WIdle & (fail | write_budget > 0) & PickEnabled(pick)
  ==>
  begin
    StartWrite(index, line, fail);
    Cycle(pick);
  end;
end;

ruleset index: reader_t; line: data_line_t; fail: boolean; pick: client_t do
  rule "cycle with a read arriving"
    (index = 0 | mode = ModeLock) & (!fail | mode = ModeLock) &
    reader[index].stage = RIdle & PickEnabled(pick)
  ==>
  begin
    StartRead(index, line, fail);
    Cycle(pick);
  end;
end;

-- the lock mode has two readers, one writer and failing user operations,
-- and the metadata mode two writers, one reader, the table write and the
-- second overflow
ruleset start_mode: mode_t do
startstate
begin
  mode := start_mode;
  for index: entry_t do
    undefine entry[index];
    entry[index].valid := false;
  endfor;
  for line: line_t do
    committed[line] := 0;
  endfor;

  block_present := false;
  undefine block;
  block_memory.major := 1;
  for line: data_line_t do
    block_memory.minor[line] := 0;
    memory[line].version := 0;
    memory[line].counter.major := 1;
    memory[line].counter.minor := 0;
    last_counter[line] := memory[line].counter;
  endfor;
  table_version := 0;
  undefine context;
  context.active := false;
  undefine stage_two;
  stage_two.valid := false;
  undefine mshr;
  mshr.busy := false;
  for client: client_t do
    undefine hold[client];
    hold[client].entered := false;
    mshr.waiting[client] := false;
    read_pending[client] := false;
    read_early[client] := false;
    read_owed[client] := false;
    write_pending[client] := false;
    undefine write_data[client];
  endfor;
  source := 2;
  policy_valid := false;
  walk_wanted := false;

  for index: writer_t do
    undefine writer[index];
    writer[index].stage := WIdle;
  endfor;
  for index: reader_t do
    undefine reader[index];
    reader[index].stage := RIdle;
  endfor;
  undefine sweeper;
  sweeper.stage := SIdle;
  walker := KIdle;
  commander := CIdle;
  if start_mode = ModeLock then
    write_budget := LockWriteBudget;
  else
    write_budget := MetaWriteBudget;
  endif;
  command_budget := CommandBudget;
end;
end;

-- properties

invariant "two granted holders of a line"
  forall first: client_t do
    forall second: client_t do
      (first != second & Holds(first) & Holds(second)) ->
        (ClientLine(first) != ClientLine(second) |
         (IsReader(first) & IsReader(second) & hold[first].entry = hold[second].entry))
    endforall
  endforall;

invariant "holder granted out of entry order"
  forall index: entry_t do
    (entry[index].valid & !entry[index].waiting) -> entry[index].rank = 0
  endforall;

invariant "oldest entry of a line waits"
  forall index: entry_t do
    (entry[index].valid & entry[index].waiting) -> entry[index].rank != 0
  endforall;

invariant "write in flight without its line"
  forall client: client_t do
    write_pending[client] -> Holds(client)
  endforall;

invariant "second stage only on a cached block"
  block_present | !stage_two.valid;

liveness "quiescent"
  (forall index: writer_t do writer[index].stage = WIdle endforall) &
  (forall index: reader_t do reader[index].stage = RIdle endforall) &
  sweeper.stage = SIdle & walker = KIdle & commander = CIdle &
  (forall client: client_t do !read_pending[client] endforall) &
  (forall index: entry_t do !entry[index].valid endforall) &
  !mshr.busy & !stage_two.valid & !context.active & !walk_wanted;

cover "read dropped while its operation waits"
  exists index: reader_t do hold[ReaderClient(index)].entered & hold[ReaderClient(index)].waiting &
    read_pending[ReaderClient(index)] & read_early[ReaderClient(index)]
  endexists;

cover "walk holds the table line while the user entries are full"
  walker = KReadWait & Holds(Walker) & UserEntriesUsed() = UserEntries;

cover "walk waits behind a table write"
  walker = KReadWait & hold[Walker].waiting;

cover "user write waits behind a sweep line"
  entry[SweepEntry].valid & entry[SweepEntry].has_successor &
  exists index: writer_t do
    hold[WriterClient(index)].entered & hold[WriterClient(index)].entry = entry[SweepEntry].successor
  endexists;

cover "sweep line waits behind a user operation"
  sweeper.stage = SReadWait & hold[Sweeper].waiting;

cover "write parked behind a sweep"
  exists index: writer_t do writer[index].stage = WPark endexists;

cover "second overflow of the page"
  source = 4;

cover "increment behind another in the second stage"
  stage_two.valid & IsWriter(stage_two.client) &
  exists index: writer_t do writer[index].stage = WMeta & Holds(WriterClient(index)) endexists;

cover "read behind an increment in the second stage"
  stage_two.valid & IsWriter(stage_two.client) &
  exists index: reader_t do reader[index].stage = RMeta endexists;
