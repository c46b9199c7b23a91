-- three data lines of one page share a counter block, and a table line sits
-- in the same lock set

const
  UserWays: 2;
  MinorMax: 1;
  MajorMax: 4;
  WriteBudget: 3;
  CommandBudget: 1;
  VersionMax: 3;

  TableLine: 3;

type
  line_t: 0..3;
  data_line_t: 0..2;
  writer_t: 0..1;
  major_t: 0..MajorMax;
  source_t: 1..MajorMax + 1;
  minor_t: 0..MinorMax;
  version_t: 0..VersionMax;
  budget_t: 0..WriteBudget;
  command_budget_t: 0..CommandBudget;
  count_t: 0..3;

  client_t: enum { Walker, Sweeper, Commander, WriterZero, WriterOne, Reader };

  counter_t: record
    major: major_t;
    minor: minor_t;
  end;

  lock_t: record
    held: boolean;
    holder: client_t;
    exclusive: boolean;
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

  writer_stage_t: enum { WIdle, WLock, WPolicy, WMeta, WPark, WMiss, WCounter, WCommit, WWrite };

  writer_state_t: record
    stage: writer_stage_t;
    line: data_line_t;
    counter: counter_t;
    version: version_t;
  end;

  reader_stage_t: enum { RIdle, RLookup, RIssue, RDrop, RAfter, RPolicy, RMeta, RMiss, RCounter, RData };

  data_t: record
    version: version_t;
    counter: counter_t;
  end;

  reader_state_t: record
    stage: reader_stage_t;
    line: data_line_t;
    hit: boolean;
    expected: version_t;
    have_counter: boolean;
    counter: counter_t;
    have_data: boolean;
    data: data_t;
  end;

  sweeper_stage_t: enum { SIdle, SNext, SLock, SRead, SReadWait, SMeta, SMiss, SCounter, SCommit, SWrite };

  sweeper_state_t: record
    stage: sweeper_stage_t;
    line: data_line_t;
    version: version_t;
    counter: counter_t;
  end;

  walker_stage_t: enum { KIdle, KLock, KReadWait };
  commander_stage_t: enum { CIdle, CLock, CCommit, CWrite };

  event_t: enum {
    ENone,
    EReadReader, EReadSweeper, EReadWalker,
    EWriteDoneZero, EWriteDoneOne, EWriteDoneSweeper, EWriteDoneCommander,
    EFill, EEvict, ECommand
  };

var
  -- line-lock set, one entry per line, ways counted by client class
  lock: array [line_t] of lock_t;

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
  reader: reader_state_t;
  sweeper: sweeper_state_t;
  walker: walker_stage_t;
  commander: commander_stage_t;
  write_budget: budget_t;
  command_budget: command_budget_t;

  -- memory with one read slot and one write slot per client
  memory: array [data_line_t] of data_t;
  table_version: version_t;
  block_memory: block_t;
  read_pending: array [client_t] of boolean;
  write_pending: array [client_t] of boolean;
  write_data: array [client_t] of data_t;

  -- ghost state
  committed: array [line_t] of version_t;
  last_counter: array [data_line_t] of counter_t;

-- helpers

function WriterClient(index: writer_t): client_t;
begin
  if index = 0 then
    return WriterZero;
  endif;
  return WriterOne;
end;

function IsUser(client: client_t): boolean;
begin
  return client = WriterZero | client = WriterOne | client = Reader;
end;

function UserWaysUsed(): count_t;
var used: count_t;
begin
  used := 0;
  for line: line_t do
    if lock[line].held & IsUser(lock[line].holder) then
      used := used + 1;
    endif;
  endfor;
  return used;
end;

-- the walk, sweep and command ways are reserved, so only user clients can
-- find the set full
function CanAllocate(client: client_t): boolean;
begin
  return !IsUser(client) | UserWaysUsed() < UserWays;
end;

procedure Acquire(line: line_t; client: client_t; exclusive: boolean);
begin
  assert !lock[line].held "lock taken twice";
  lock[line].held := true;
  lock[line].holder := client;
  lock[line].exclusive := exclusive;
end;

procedure Release(line: line_t; client: client_t);
begin
  assert lock[line].held & lock[line].holder = client "lock released by a client that does not hold it";
  undefine lock[line];
  lock[line].held := false;
end;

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
    case Reader:
      return reader.stage = RMeta;
  else
    return false;
  endswitch;
end;

procedure SetMiss(client: client_t);
begin
  switch client
    case Sweeper:
      sweeper.stage := SMiss;
    case WriterZero:
      writer[0].stage := WMiss;
    case WriterOne:
      writer[1].stage := WMiss;
    case Reader:
      reader.stage := RMiss;
  endswitch;
end;

procedure SetWaitingResult(client: client_t);
begin
  switch client
    case Sweeper:
      sweeper.stage := SCounter;
    case WriterZero:
      writer[0].stage := WCounter;
    case WriterOne:
      writer[1].stage := WCounter;
    case Reader:
      reader.stage := RCounter;
  endswitch;
end;

procedure Replay(client: client_t);
begin
  switch client
    case Sweeper:
      sweeper.stage := SMeta;
    case WriterZero:
      writer[0].stage := WMeta;
    case WriterOne:
      writer[1].stage := WMeta;
    case Reader:
      reader.stage := RMeta;
  endswitch;
end;

-- first stage, reading the block and the sweep context

procedure StageOne(client: client_t);
var
  next: stage_two_t;
  line: data_line_t;
begin
  switch client
    case Reader:
      line := reader.line;
    case Sweeper:
      line := sweeper.line;
    case WriterZero:
      line := writer[0].line;
    case WriterOne:
      line := writer[1].line;
  endswitch;
  assert lock[line].held & lock[line].holder = client "counter operation before its hazards cleared";

  -- misses to the block merge in its one mshr
  if !block_present then
    mshr.busy := true;
    mshr.waiting[client] := true;
    SetMiss(client);
    return;
  endif;

  next.valid := true;
  next.client := client;
  next.block := block;
  next.context := context;
  next.overflow := false;

  switch client
    case Reader:
      next.result := DataCounter(line);

    -- the sweep rewrites a line under the new major and its cleared minor
    case Sweeper:
      assert context.active & !context.swept[line] "sweep of a line that is already swept";
      assert block.minor[line] = 0 "unswept line with a minor under the new major";
      next.context.swept[line] := true;
      next.result.major := block.major;
      next.result.minor := 0;

    case WriterZero, WriterOne:
      if context.active & !context.swept[line] then
        cover true "user write sweeps a line";
        next.block.minor[line] := block.minor[line] + 1;
        next.context.swept[line] := true;
      elsif block.minor[line] = MinorMax then
        -- an overflow waits while the context is in use, which lasts until
        -- the response to the sweep's last write, and it waits off the
        -- pipeline so that it cannot starve the reads the sweep waits for
        if context.active | sweeper.stage != SIdle then
          if client = WriterZero then
            writer[0].stage := WPark;
          else
            writer[1].stage := WPark;
          endif;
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
  endswitch;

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
  switch client
    case Sweeper:
      sweeper.counter := stage_two.result;
      sweeper.stage := SCommit;
    case WriterZero:
      writer[0].counter := stage_two.result;
      writer[0].stage := WCommit;
    case WriterOne:
      writer[1].counter := stage_two.result;
      writer[1].stage := WCommit;
    case Reader:
      reader.counter := stage_two.result;
      reader.have_counter := true;
      reader.stage := RData;
  endswitch;
  if stage_two.overflow then
    assert sweeper.stage = SIdle "second sweep context";
    sweeper.stage := SNext;
  endif;
  undefine stage_two;
  stage_two.valid := false;
end;

-- external events, at most one a cycle

function EventEnabled(event: event_t): boolean;
begin
  switch event
    case ENone:
      return true;
    case EReadReader:
      return read_pending[Reader];
    case EReadSweeper:
      return read_pending[Sweeper];
    case EReadWalker:
      return read_pending[Walker];
    case EWriteDoneZero:
      return write_pending[WriterZero];
    case EWriteDoneOne:
      return write_pending[WriterOne];
    case EWriteDoneSweeper:
      return write_pending[Sweeper];
    case EWriteDoneCommander:
      return write_pending[Commander];
    case EFill:
      return mshr.busy;
    case EEvict:
      return block_present & !stage_two.valid & !mshr.busy;
    case ECommand:
      return commander = CIdle & command_budget > 0;
  endswitch;
  return false;
end;

procedure StartWrite(index: writer_t; line: data_line_t);
begin
  write_budget := write_budget - 1;
  writer[index].stage := WLock;
  writer[index].line := line;
end;

procedure StartRead(line: data_line_t);
begin
  reader.stage := RLookup;
  reader.line := line;
  reader.have_counter := false;
  reader.have_data := false;
end;

procedure WriteDone(index: writer_t);
begin
  ApplyWrite(WriterClient(index), writer[index].line);
  Release(writer[index].line, WriterClient(index));
  undefine writer[index];
  writer[index].stage := WIdle;
end;

procedure External(event: event_t);
begin
  switch event
    case ENone:

    case EReadReader:
      read_pending[Reader] := false;
      if reader.stage = RDrop then
        reader.stage := RAfter;
      else
        assert reader.stage = RPolicy | reader.stage = RMeta | reader.stage = RMiss |
               reader.stage = RCounter | reader.stage = RData "unexpected read data";
        reader.have_data := true;
        reader.data := memory[reader.line];
      endif;

    case EReadSweeper:
      read_pending[Sweeper] := false;
      assert sweeper.stage = SReadWait "unexpected sweep read data";
      assert memory[sweeper.line].counter = DataCounter(sweeper.line) "sweep read fails its check";
      assert memory[sweeper.line].version = committed[sweeper.line] "sweep read returns stale data";
      sweeper.version := memory[sweeper.line].version;
      sweeper.stage := SMeta;

    case EReadWalker:
      read_pending[Walker] := false;
      assert walker = KReadWait "unexpected table read data";
      assert table_version = committed[TableLine] "table read returns stale data";
      policy_valid := true;
      walk_wanted := false;
      Release(TableLine, Walker);
      walker := KIdle;

    case EWriteDoneZero:
      assert writer[0].stage = WWrite "unexpected write response";
      WriteDone(0);

    case EWriteDoneOne:
      assert writer[1].stage = WWrite "unexpected write response";
      WriteDone(1);

    case EWriteDoneSweeper:
      assert sweeper.stage = SWrite "unexpected sweep write response";
      ApplyWrite(Sweeper, sweeper.line);
      Release(sweeper.line, Sweeper);
      sweeper.stage := SNext;

    case EWriteDoneCommander:
      assert commander = CWrite "unexpected table write response";
      ApplyWrite(Commander, TableLine);
      Release(TableLine, Commander);
      commander := CIdle;

    case EFill:
      assert !block_present "fill of a cached block";
      block := block_memory;
      block_present := true;
      for client: client_t do
        if mshr.waiting[client] then
          Replay(client);
        endif;
      endfor;
      undefine mshr;
      mshr.busy := false;
      for client: client_t do
        mshr.waiting[client] := false;
      endfor;

    case EEvict:
      block_memory := block;
      undefine block;
      block_present := false;

    case ECommand:
      command_budget := command_budget - 1;
      commander := CLock;
  endswitch;
end;

-- tracker and client stages, each advancing at most once a cycle

procedure WriterStep(index: writer_t);
var
  client: client_t;
  line: data_line_t;
begin
  if writer[index].stage = WIdle then
    return;
  endif;
  client := WriterClient(index);
  line := writer[index].line;
  switch writer[index].stage
    case WLock:
      if !lock[line].held & CanAllocate(client) then
        Acquire(line, client, true);
        writer[index].stage := WPolicy;
      endif;

    case WPolicy:
      if policy_valid then
        writer[index].stage := WMeta;
      else
        walk_wanted := true;
      endif;

    case WPark:
      if !context.active & sweeper.stage = SIdle then
        writer[index].stage := WMeta;
      endif;

    case WCommit:
      UseCounter(line, writer[index].counter);
      writer[index].version := committed[line] + 1;
      committed[line] := writer[index].version;
      IssueWrite(client, writer[index].version, writer[index].counter);
      writer[index].stage := WWrite;
  endswitch;
end;

procedure ReaderStep();
var line: data_line_t;
begin
  if reader.stage = RIdle then
    return;
  endif;
  line := reader.line;
  switch reader.stage
    -- the hazard result is known only after the read has gone out, so a hit
    -- still issues the read and drops its data
    case RLookup:
      if lock[line].held & lock[line].exclusive then
        reader.hit := true;
        reader.stage := RIssue;
      elsif !lock[line].held & CanAllocate(Reader) then
        Acquire(line, Reader, false);
        reader.hit := false;
        reader.expected := committed[line];
        reader.stage := RIssue;
      endif;

    case RIssue:
      read_pending[Reader] := true;
      if reader.hit then
        reader.stage := RDrop;
      else
        reader.stage := RPolicy;
      endif;

    case RPolicy:
      if policy_valid then
        reader.stage := RMeta;
      else
        walk_wanted := true;
      endif;

    case RAfter:
      if !(lock[line].held & lock[line].exclusive) then
        reader.stage := RLookup;
      endif;

    case RData:
      if reader.have_data then
        assert reader.data.counter = reader.counter "integrity error on honest memory";
        assert reader.data.version = reader.expected "read returns a value other than the last committed one";
        Release(line, Reader);
        undefine reader;
        reader.stage := RIdle;
      endif;
  endswitch;
end;

procedure SweeperStep();
var line: data_line_t;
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
            sweeper.stage := SLock;
          endif;
        endfor;
      endif;

    case SLock:
      line := sweeper.line;
      if !context.active | context.swept[line] then
        sweeper.stage := SNext;
      elsif !lock[line].held & CanAllocate(Sweeper) then
        Acquire(line, Sweeper, true);
        sweeper.stage := SRead;
      endif;

    case SRead:
      read_pending[Sweeper] := true;
      sweeper.stage := SReadWait;

    case SCommit:
      UseCounter(sweeper.line, sweeper.counter);
      IssueWrite(Sweeper, sweeper.version, sweeper.counter);
      sweeper.stage := SWrite;
  endswitch;
end;

procedure WalkerStep();
begin
  switch walker
    case KIdle:
      if walk_wanted & !policy_valid then
        walker := KLock;
      endif;

    case KLock:
      if !lock[TableLine].held & CanAllocate(Walker) then
        Acquire(TableLine, Walker, false);
        read_pending[Walker] := true;
        walker := KReadWait;
      endif;
  endswitch;
end;

procedure CommanderStep();
var counter: counter_t;
begin
  switch commander
    case CLock:
      if !lock[TableLine].held & CanAllocate(Commander) then
        Acquire(TableLine, Commander, true);
        commander := CCommit;
      endif;

    -- the cached policy is dropped at commit, and the walker cannot refetch
    -- the table line until this write's response releases it
    case CCommit:
      committed[TableLine] := committed[TableLine] + 1;
      counter.major := 0;
      counter.minor := 0;
      IssueWrite(Commander, committed[TableLine], counter);
      policy_valid := false;
      commander := CWrite;
  endswitch;
end;

-- one clock cycle, with at most one external event or arrival

procedure Cycle();
var granted: boolean;
begin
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
  ReaderStep();
end;

ruleset event: event_t do
  rule "cycle"
    EventEnabled(event)
  ==>
  begin
    External(event);
    Cycle();
  end;
end;

ruleset index: writer_t; line: data_line_t do
  rule "cycle with a write arriving"
    writer[index].stage = WIdle & write_budget > 0
  ==>
  begin
    StartWrite(index, line);
    Cycle();
  end;
end;

ruleset line: data_line_t do
  rule "cycle with a read arriving"
    reader.stage = RIdle
  ==>
  begin
    StartRead(line);
    Cycle();
  end;
end;

startstate
begin
  for line: line_t do
    undefine lock[line];
    lock[line].held := false;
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
    mshr.waiting[client] := false;
    read_pending[client] := false;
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
  undefine reader;
  reader.stage := RIdle;
  undefine sweeper;
  sweeper.stage := SIdle;
  walker := KIdle;
  commander := CIdle;
  write_budget := WriteBudget;
  command_budget := CommandBudget;
end;

-- properties

invariant "one writer per line"
  forall line: data_line_t do
    (write_pending[WriterZero] & writer[0].line = line ->
       lock[line].held & lock[line].holder = WriterZero & lock[line].exclusive) &
    (write_pending[WriterOne] & writer[1].line = line ->
       lock[line].held & lock[line].holder = WriterOne & lock[line].exclusive) &
    (write_pending[Sweeper] & sweeper.line = line ->
       lock[line].held & lock[line].holder = Sweeper & lock[line].exclusive)
  endforall &
  (write_pending[Commander] ->
     lock[TableLine].held & lock[TableLine].holder = Commander & lock[TableLine].exclusive);

invariant "user ways"
  UserWaysUsed() <= UserWays;

invariant "second stage only on a cached block"
  block_present | !stage_two.valid;

liveness "quiescent"
  writer[0].stage = WIdle & writer[1].stage = WIdle & reader.stage = RIdle &
  sweeper.stage = SIdle & walker = KIdle & commander = CIdle &
  !mshr.busy & !stage_two.valid & !context.active & !walk_wanted;

cover "two writes wait on one block miss"
  mshr.waiting[WriterZero] & mshr.waiting[WriterOne];

cover "read issued on a hazard hit and dropped"
  reader.stage = RDrop;

cover "read stalled by a full set"
  reader.stage = RLookup & !lock[reader.line].held & UserWaysUsed() = UserWays;

cover "walk in its reserved way while the user ways are full"
  walker = KReadWait & UserWaysUsed() = UserWays;

cover "increment behind another in the second stage"
  stage_two.valid & (writer[0].stage = WMeta | writer[1].stage = WMeta);

cover "user write waits behind the sweep lock"
  exists index: writer_t do
    writer[index].stage = WLock & lock[writer[index].line].held & lock[writer[index].line].holder = Sweeper
  endexists;

cover "sweep waits behind a user lock"
  sweeper.stage = SLock & lock[sweeper.line].held & lock[sweeper.line].holder != Sweeper;

cover "write parked behind a sweep"
  writer[0].stage = WPark | writer[1].stage = WPark;

cover "second overflow of the page"
  source = 4;
