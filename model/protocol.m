-- two counter blocks under one level-1 node, under one level-2 node whose
-- counter sits in the on-chip root

const
  PageCount: 2;
  TreeWays: 3;
  MacWays: 1;
  MshrCount: 4;
  FailedSlots: 1;
  SourceMax: 6;
  MinorMax: 2;
  AttackMax: 1;
  ErrorMax: 4;

  NodeOne: 2;
  NodeTwo: 3;
  Root: 4;

type
  page_t: 0..PageCount - 1;
  line_t: 0..3;
  parent_t: 0..4;
  level_t: 0..2;
  slot_t: 0..1;
  counter_t: 0..SourceMax;
  source_t: 1..SourceMax + 1;
  minor_t: 0..MinorMax;
  count_t: 0..8;
  attack_t: 0..AttackMax;
  error_t: 0..ErrorMax;

  content_t: record
    minor: minor_t;
    counter: array [slot_t] of counter_t;
  end;

  -- a tag is valid for exactly one (line, content, parent counter)
  mac_t: record
    line: line_t;
    content: content_t;
    counter: counter_t;
  end;

  line_state_t: enum { TInvalid, TClean, TDirty, TFailed };
  fill_state_t: enum { FIdle, FWait, FGot };
  owner_t: enum { OwnWalk, OwnData };
  part_t: enum { PNone, PWait, PPend, POk, PErr };
  channel_t: enum { CIdle, CReq };
  request_t: enum { RNone, RRead, RWrite };
  mode_t: enum { ModeTraffic, ModeReplay, ModeFaults };

  tree_line_t: record
    state: line_state_t;
    content: content_t;
  end;

  mac_line_t: record
    state: line_state_t;
    mac: mac_t;
    honest: boolean;
  end;

  fill_t: record
    state: fill_state_t;
    content: content_t;
    mac: mac_t;
    honest: boolean;
  end;

  mac_fill_t: record
    state: fill_state_t;
    owner: owner_t;
    mac: mac_t;
    honest: boolean;
    hold: boolean;
    held: mac_t;
  end;

  walk_t: record
    active: boolean;
    low: level_t;
    high: level_t;
    top_counter: counter_t;
    need_mac: boolean;
    captured_mac: mac_t;
    captured_honest: boolean;
  end;

  write_back_t: record
    busy: boolean;
    content: content_t;
    mac: mac_t;
    data: part_t;
    tag: part_t;
    retried: boolean;
  end;

  mac_write_back_t: record
    busy: boolean;
    mac: mac_t;
    honest: boolean;
    data: part_t;
    retried: boolean;
    retry: boolean;
  end;

  mac_buffer_t: record
    valid: boolean;
    mac: mac_t;
    honest: boolean;
  end;

  memory_line_t: record
    content: content_t;
    mac: mac_t;
  end;

var
  mode: mode_t;

  -- engine
  root: counter_t;
  source: source_t;
  tree: array [line_t] of tree_line_t;
  mac_cache: array [page_t] of mac_line_t;
  fill: array [line_t] of fill_t;
  mac_fill: array [page_t] of mac_fill_t;
  walk: array [page_t] of walk_t;
  request: array [page_t] of request_t;
  write_back: array [line_t] of write_back_t;
  mac_write_back: array [page_t] of mac_write_back_t;
  mac_buffer: array [page_t] of mac_buffer_t;
  retry_pause: boolean;

  -- mshr reservation and admission claim
  asking: array [page_t] of boolean;
  reserved: boolean;
  reserve_owner: page_t;
  claimed: boolean;
  claimant: page_t;

  -- memory channels, one slot per line and kind
  tree_read: array [line_t] of channel_t;
  tree_write: array [line_t] of channel_t;
  mac_read: array [page_t] of channel_t;
  mac_write: array [page_t] of channel_t;
  mac_mask: array [page_t] of channel_t;

  -- memory, the counter block tags live in the mac lines
  memory: array [line_t] of memory_line_t;
  write_errors: error_t;

  -- attacker
  seen: array [line_t] of memory_line_t;
  attacks: attack_t;

  -- ghost state
  truth: array [line_t] of content_t;
  tampered_content: array [line_t] of boolean;
  tampered_mac: array [line_t] of boolean;
  lost: array [line_t] of boolean;
  lost_mac: array [page_t] of boolean;
  used_minor: array [page_t] of minor_t;
  last_counter: array [line_t] of counter_t;
  pad_used: array [line_t] of boolean;
  pad_counter: array [line_t] of counter_t;
  pad_content: array [line_t] of content_t;
  mac_truth: array [page_t] of mac_t;
  reserve_kept: boolean;

-- tree shape

function ParentOf(line: line_t): parent_t;
begin
  if line = NodeTwo then
    return Root;
  endif;
  if line = NodeOne then
    return NodeTwo;
  endif;
  return NodeOne;
end;

function SlotOf(line: line_t): slot_t;
begin
  if line = 1 then
    return 1;
  endif;
  return 0;
end;

function LineAt(page: page_t; level: level_t): line_t;
begin
  if level = 0 then
    return page;
  endif;
  if level = 1 then
    return NodeOne;
  endif;
  return NodeTwo;
end;

function IsBlock(line: line_t): boolean;
begin
  return line < NodeOne;
end;

function ZeroContent(): content_t;
var zero: content_t;
begin
  zero.minor := 0;
  for slot: slot_t do
    zero.counter[slot] := 0;
  endfor;
  return zero;
end;

-- cache queries

function Present(line: line_t): boolean;
begin
  return tree[line].state != TInvalid;
end;

function MacPresent(page: page_t): boolean;
begin
  return mac_cache[page].state != TInvalid;
end;

function ParentCounter(line: line_t): counter_t;
begin
  if line = NodeTwo then
    return root;
  endif;
  return tree[ParentOf(line)].content.counter[SlotOf(line)];
end;

function ParentPresent(line: line_t): boolean;
begin
  if line = NodeTwo then
    return true;
  endif;
  return Present(ParentOf(line));
end;

function Pinned(line: line_t): boolean;
begin
  for child: line_t do
    if ParentOf(child) = line then
      if tree[child].state = TDirty | write_back[child].busy then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function TreeWaysUsed(): count_t;
var used: count_t;
begin
  used := 0;
  for line: line_t do
    if tree[line].state = TClean | tree[line].state = TDirty then
      used := used + 1;
    endif;
  endfor;
  return used;
end;

function MacWaysUsed(): count_t;
var used: count_t;
begin
  used := 0;
  for page: page_t do
    if mac_cache[page].state = TClean | mac_cache[page].state = TDirty then
      used := used + 1;
    endif;
  endfor;
  return used;
end;

function MshrsUsed(): count_t;
var used: count_t;
begin
  used := 0;
  for line: line_t do
    if fill[line].state != FIdle then
      used := used + 1;
    endif;
  endfor;
  for page: page_t do
    if mac_fill[page].state != FIdle then
      used := used + 1;
    endif;
  endfor;
  return used;
end;

function FailedUsed(): count_t;
var used: count_t;
begin
  used := 0;
  for line: line_t do
    if tree[line].state = TFailed then
      used := used + 1;
    endif;
  endfor;
  for page: page_t do
    if mac_buffer[page].valid then
      used := used + 1;
    endif;
  endfor;
  return used;
end;

function MacWriteInFlight(page: page_t): boolean;
begin
  return mac_write_back[page].busy | mac_write[page] != CIdle | mac_mask[page] != CIdle;
end;

function RetryBusy(): boolean;
begin
  return exists page: page_t do mac_write_back[page].busy & mac_write_back[page].retry endexists;
end;

procedure FreeBuffered(page: page_t);
begin
  undefine mac_buffer[page];
  mac_buffer[page].valid := false;
end;

-- a line in the failed write-back buffer has been tagged under its parent's
-- current counter, so changing it takes a new counter as for a clean line
function Fresh(line: line_t): boolean;
begin
  return tree[line].state = TClean | tree[line].state = TFailed;
end;

-- walk planning

function ChainReady(page: page_t): boolean;
begin
  if !Fresh(page) then
    return true;
  endif;
  if !Present(NodeOne) then
    return false;
  endif;
  if !Fresh(NodeOne) then
    return true;
  endif;
  return Present(NodeTwo);
end;

-- ways taken by failed lines that move back into the cache on a write
function ChainWays(page: page_t): count_t;
var ways: count_t;
begin
  ways := 0;
  if tree[page].state = TFailed then
    ways := ways + 1;
  endif;
  if Fresh(page) then
    if tree[NodeOne].state = TFailed then
      ways := ways + 1;
    endif;
    if Fresh(NodeOne) & tree[NodeTwo].state = TFailed then
      ways := ways + 1;
    endif;
  endif;
  return ways;
end;

-- lowest path level a walk must fetch, 3 when none
function WalkLow(page: page_t): 0..3;
begin
  if !Present(page) then
    return 0;
  endif;
  if request[page] = RWrite & Fresh(page) then
    if !Present(NodeOne) then
      return 1;
    endif;
    if Fresh(NodeOne) & !Present(NodeTwo) then
      return 2;
    endif;
  endif;
  return 3;
end;

function WalkHigh(page: page_t; low: level_t): level_t;
var high: level_t;
begin
  high := low;
  while high < 2 do
    if Present(LineAt(page, high + 1)) then
      return high;
    endif;
    high := high + 1;
  endwhile;
  return high;
end;

function TopCounter(page: page_t; high: level_t): counter_t;
begin
  return ParentCounter(LineAt(page, high));
end;

function NeedMac(page: page_t; low: level_t; high: level_t): boolean;
begin
  return low = 0 & TopCounter(page, high) != 0 & !MacPresent(page) & !mac_buffer[page].valid;
end;

function MshrsNeeded(page: page_t; low: level_t; high: level_t): count_t;
begin
  if NeedMac(page, low, high) then
    return high - low + 2;
  endif;
  return high - low + 1;
end;

function PathFree(page: page_t; low: level_t; high: level_t): boolean;
var line: line_t;
begin
  for level: level_t do
    if level >= low & level <= high then
      line := LineAt(page, level);
      if fill[line].state != FIdle | write_back[line].busy | tree_write[line] != CIdle then
        return false;
      endif;
    endif;
  endfor;
  if NeedMac(page, low, high) then
    if mac_fill[page].state != FIdle | MacWriteInFlight(page) then
      return false;
    endif;
  endif;
  return true;
end;

-- the claimant's need, with one more while a read holds the reservation
function ClaimNeed(): count_t;
var
  low: 0..3;
  need: count_t;
begin
  low := WalkLow(claimant);
  if low = 3 then
    return 0;
  endif;
  need := MshrsNeeded(claimant, low, WalkHigh(claimant, low));
  if reserved then
    need := need + 1;
  endif;
  return need;
end;

function WalkRoom(page: page_t): boolean;
var
  low: level_t;
  need: count_t;
begin
  low := WalkLow(page);
  need := MshrsNeeded(page, low, WalkHigh(page, low));
  if reserved & MshrsUsed() + need + 1 > MshrCount then
    return false;
  endif;
  if claimed & claimant != page & MshrsUsed() + need + ClaimNeed() > MshrCount then
    return false;
  endif;
  return MshrsUsed() + need <= MshrCount;
end;

-- the reservation owner's fill is exempt from the claim
function FillRoom(page: page_t): boolean;
var owner: boolean;
begin
  owner := reserved & reserve_owner = page;
  if reserved & !owner & MshrsUsed() + 2 > MshrCount then
    return false;
  endif;
  if claimed & !owner & MshrsUsed() + 1 + ClaimNeed() + 1 > MshrCount then
    return false;
  endif;
  return MshrsUsed() < MshrCount;
end;

function WalkWaiting(page: page_t): boolean;
begin
  return request[page] != RNone & !walk[page].active & WalkLow(page) < 3;
end;

function WalkDataIn(page: page_t): boolean;
begin
  for level: level_t do
    if level >= walk[page].low & level <= walk[page].high then
      if fill[LineAt(page, level)].state != FGot then
        return false;
      endif;
    endif;
  endfor;
  if walk[page].need_mac & mac_fill[page].state != FGot then
    return false;
  endif;
  return true;
end;

function WalkPasses(page: page_t): boolean;
var
  line: line_t;
  counter: counter_t;
  above: content_t;
  mac: mac_t;
  level: level_t;
begin
  level := walk[page].high;
  while true do
    line := LineAt(page, level);
    if level = walk[page].high then
      counter := walk[page].top_counter;
    else
      counter := above.counter[SlotOf(line)];
    endif;
    if counter = 0 then
      above := ZeroContent();
    else
      if IsBlock(line) then
        if walk[page].need_mac then
          mac := mac_fill[page].mac;
        else
          mac := walk[page].captured_mac;
        endif;
      else
        mac := fill[line].mac;
      endif;
      if !(mac.line = line & mac.content = fill[line].content & mac.counter = counter) then
        return false;
      endif;
      above := fill[line].content;
    endif;
    if level = walk[page].low then
      return true;
    endif;
    level := level - 1;
  endwhile;
  return true;
end;

function ChainCost(page: page_t): count_t;
begin
  if !Fresh(page) then
    return 0;
  endif;
  if !Fresh(NodeOne) then
    return 1;
  endif;
  if !Fresh(NodeTwo) then
    return 2;
  endif;
  return 3;
end;

function TreeRoomWanted(): boolean;
begin
  for page: page_t do
    if request[page] = RWrite & Present(page) & ChainReady(page) &
       TreeWaysUsed() + ChainWays(page) > TreeWays then
      return true;
    endif;
    if walk[page].active then
      if WalkDataIn(page) then
        if TreeWaysUsed() + walk[page].high - walk[page].low + 1 > TreeWays then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function MacRoomWanted(): boolean;
begin
  if MacWaysUsed() < MacWays then
    return false;
  endif;
  for page: page_t do
    if mac_fill[page].state = FGot then
      return true;
    endif;
  endfor;
  return false;
end;

-- counter advance on dirtying

procedure Advance(line: line_t);
var
  current: line_t;
  parent: parent_t;
  value: counter_t;
  finished: boolean;
begin
  current := line;
  finished := false;
  while !finished do
    parent := ParentOf(current);
    value := source;
    assert value > last_counter[current] "counter value repeated for a line";
    last_counter[current] := value;
    source := source + 1;
    if parent = Root then
      root := value;
      finished := true;
    else
      assert Present(parent) "dirtying without the parent cached";
      tree[parent].content.counter[SlotOf(current)] := value;
      truth[parent].counter[SlotOf(current)] := value;
      if Fresh(parent) then
        cover tree[parent].state = TFailed "failed node moves back into the cache";
        tree[parent].state := TDirty;
        current := parent;
      else
        finished := true;
      endif;
    endif;
  endwhile;
end;

procedure Increment(page: page_t);
var minor: minor_t;
begin
  minor := tree[page].content.minor + 1;
  assert minor > used_minor[page] "minor counter value repeated";
  used_minor[page] := minor;
  tree[page].content.minor := minor;
  truth[page].minor := minor;
  if Fresh(page) then
    cover tree[page].state = TFailed "failed counter block moves back into the cache";
    tree[page].state := TDirty;
    Advance(page);
  endif;
end;

-- memory requests

procedure CheckPad(line: line_t; content: content_t; counter: counter_t);
begin
  if pad_used[line] & pad_counter[line] = counter then
    assert pad_content[line] = content "two contents tagged under one counter";
  endif;
  pad_used[line] := true;
  pad_counter[line] := counter;
  pad_content[line] := content;
end;

procedure IssueTreeWrite(line: line_t);
begin
  assert tree_write[line] = CIdle "second write to a line in flight";
  tree_write[line] := CReq;
  write_back[line].data := PPend;
end;

procedure IssueMacMask(page: page_t);
begin
  assert mac_mask[page] = CIdle "second masked write to a mac line in flight";
  mac_mask[page] := CReq;
  write_back[page].tag := PPend;
end;

-- the block tag goes to the cached mac line, into a fill in flight, or out
-- as a masked write
procedure PlaceBlockTag(page: page_t);
begin
  if MacWriteInFlight(page) & !MacPresent(page) & mac_fill[page].state = FIdle then
    write_back[page].tag := PWait;
    return;
  endif;

  -- the tag takes the buffered fields dirty, so the entry is freed
  if mac_buffer[page].valid then
    cover true "block tag takes the buffered mac line";
    FreeBuffered(page);
  endif;
  mac_truth[page] := write_back[page].mac;
  if MacPresent(page) then
    mac_cache[page].mac := write_back[page].mac;
    mac_cache[page].honest := true;
    if mac_cache[page].state = TClean then
      mac_cache[page].state := TDirty;
    endif;
    write_back[page].tag := POk;
  elsif mac_fill[page].state != FIdle then
    mac_fill[page].hold := true;
    mac_fill[page].held := write_back[page].mac;
    write_back[page].tag := POk;
  else
    IssueMacMask(page);
  endif;
end;

procedure ResolveWriteBack(line: line_t);
begin
  if write_back[line].data != PErr & write_back[line].tag != PErr then
    undefine write_back[line];
    write_back[line].busy := false;
  elsif !write_back[line].retried then
    write_back[line].retried := true;
    if write_back[line].data = PErr then
      IssueTreeWrite(line);
    endif;
    if write_back[line].tag = PErr then
      PlaceBlockTag(line);
    endif;
  else
    if FailedUsed() < FailedSlots then
      tree[line].state := TFailed;
      tree[line].content := write_back[line].content;
    else
      cover true "write-back dropped with the failed buffer full";
      lost[line] := true;
      if IsBlock(line) then
        lost_mac[line] := true;
      endif;
    endif;
    undefine write_back[line];
    write_back[line].busy := false;
  endif;
end;

procedure WriteBackAnswered(line: line_t);
begin
  if write_back[line].data != PPend & write_back[line].tag != PPend & write_back[line].tag != PWait then
    ResolveWriteBack(line);
  endif;
end;

procedure ResolveMacWriteBack(page: page_t);
begin
  if mac_write_back[page].data = POk then
    if mac_write_back[page].retry & mac_buffer[page].valid then
      cover true "buffered mac line leaves at a retried write";
      FreeBuffered(page);
    endif;
  elsif mac_write_back[page].retry & !mac_buffer[page].valid then
    -- a store took the buffered fields, so the slot writes nothing more
    cover true "retry ends after a store took the buffered mac line";
  elsif !mac_write_back[page].retried then
    mac_write_back[page].retried := true;
    mac_write_back[page].data := PPend;
    assert mac_write[page] = CIdle "second write to a mac line in flight";
    mac_write[page] := CReq;
    return;
  elsif mac_write_back[page].retry then
    cover true "retry fails twice and pauses";
    retry_pause := true;
  else
    assert !MacPresent(page) "mac line cached while its write-back is in flight";
    if FailedUsed() < FailedSlots then
      mac_buffer[page].valid := true;
      mac_buffer[page].mac := mac_write_back[page].mac;
      mac_buffer[page].honest := mac_write_back[page].honest;
    else
      cover true "mac line dropped with the failed buffer full";
      lost_mac[page] := true;
    endif;
  endif;
  undefine mac_write_back[page];
  mac_write_back[page].busy := false;
end;

procedure NoteFree();
begin
  if reserved & MshrsUsed() < MshrCount then
    reserve_kept := true;
  endif;
end;

-- with two pages the round robin passes the reservation to the other page
procedure EndReservation();
var owner: page_t;
begin
  owner := reserve_owner;
  reserved := false;
  undefine reserve_owner;
  reserve_kept := false;
  for page: page_t do
    if page != owner & asking[page] then
      reserved := true;
      reserve_owner := page;
      NoteFree();
    endif;
  endfor;
end;

-- a read that finds its mac line cached or filling stops asking
procedure MacLineFound(page: page_t);
begin
  if asking[page] then
    asking[page] := false;
    if reserved & reserve_owner = page then
      EndReservation();
    endif;
  endif;
end;

procedure EndClaim();
begin
  claimed := false;
  undefine claimant;
end;

procedure CheckClaim();
begin
  if claimed & !WalkWaiting(claimant) then
    EndClaim();
  endif;
end;

procedure ClearWalk(page: page_t);
var line: line_t;
begin
  for level: level_t do
    if level >= walk[page].low & level <= walk[page].high then
      line := LineAt(page, level);
      if fill[line].state != FIdle then
        undefine fill[line];
        fill[line].state := FIdle;
      endif;
    endif;
  endfor;
  if walk[page].need_mac then
    undefine mac_fill[page];
    mac_fill[page].state := FIdle;
  endif;
  undefine walk[page];
  walk[page].active := false;
  NoteFree();
end;

procedure AnswerTreeRead(line: line_t);
begin
  if fill[line].state != FWait then
    error "unexpected read response";
  endif;
  fill[line].state := FGot;
  fill[line].content := memory[line].content;
  if IsBlock(line) then
    fill[line].honest := !tampered_content[line];
  else
    fill[line].mac := memory[line].mac;
    fill[line].honest := !tampered_content[line] & !tampered_mac[line];
  endif;
  tree_read[line] := CIdle;
end;

procedure AnswerMacRead(page: page_t);
begin
  if mac_fill[page].state != FWait then
    error "unexpected mac read response";
  endif;
  mac_fill[page].state := FGot;
  mac_fill[page].mac := memory[page].mac;
  mac_fill[page].honest := !tampered_mac[page];
  mac_read[page] := CIdle;
end;

procedure Initialize(start: mode_t);
begin
  mode := start;
  root := 0;
  source := 1;
  attacks := 0;
  write_errors := 0;
  for line: line_t do
    undefine tree[line];
    tree[line].state := TInvalid;
    undefine fill[line];
    fill[line].state := FIdle;
    undefine write_back[line];
    write_back[line].busy := false;
    tree_read[line] := CIdle;
    tree_write[line] := CIdle;
    memory[line].content := ZeroContent();
    memory[line].mac.line := line;
    memory[line].mac.content := ZeroContent();
    memory[line].mac.counter := 0;
    if start = ModeReplay then
      seen[line] := memory[line];
    else
      undefine seen[line];
    endif;
    truth[line] := ZeroContent();
    tampered_content[line] := false;
    tampered_mac[line] := false;
    lost[line] := false;
    last_counter[line] := 0;
    pad_used[line] := false;
    undefine pad_counter[line];
    undefine pad_content[line];
  endfor;
  for page: page_t do
    undefine mac_cache[page];
    mac_cache[page].state := TInvalid;
    undefine mac_fill[page];
    mac_fill[page].state := FIdle;
    undefine walk[page];
    walk[page].active := false;
    request[page] := RNone;
    undefine mac_write_back[page];
    mac_write_back[page].busy := false;
    mac_read[page] := CIdle;
    mac_write[page] := CIdle;
    mac_mask[page] := CIdle;
    lost_mac[page] := false;
    used_minor[page] := 0;
    undefine mac_buffer[page];
    mac_buffer[page].valid := false;
    asking[page] := false;
    mac_truth[page] := memory[page].mac;
  endfor;
  retry_pause := false;
  reserved := false;
  undefine reserve_owner;
  reserve_kept := false;
  claimed := false;
  undefine claimant;
end;

ruleset start_mode: mode_t do
  startstate
  begin
    Initialize(start_mode);
  end;
end;

-- user requests

ruleset page: page_t do

  rule "read request"
    request[page] = RNone & !Present(page)
  ==>
  begin
    request[page] := RRead;
  end;

  -- one write a page, and in the fault mode a second one to the first page
  -- while its counter block sits in the failed write-back buffer
  rule "write request"
    request[page] = RNone &
    (used_minor[page] = 0 |
     mode = ModeFaults & page = 0 & tree[page].state = TFailed & used_minor[page] < MinorMax)
  ==>
  begin
    request[page] := RWrite;
  end;

  rule "read served"
    request[page] = RRead & Present(page)
  ==>
  begin
    request[page] := RNone;
    CheckClaim();
  end;

  rule "write served"
    request[page] = RWrite & Present(page) & ChainReady(page) & !walk[page].active &
    TreeWaysUsed() + ChainWays(page) <= TreeWays &
    source + ChainCost(page) <= SourceMax + 1
  ==>
  begin
    Increment(page);
    request[page] := RNone;
    CheckClaim();
  end;

  -- the counter source is bounded only to keep the state space finite
  rule "write dropped at the counter bound"
    request[page] = RWrite & Present(page) & ChainReady(page) & !walk[page].active &
    source + ChainCost(page) > SourceMax + 1
  ==>
  begin
    request[page] := RNone;
    CheckClaim();
  end;

end;

-- verify walks

ruleset page: page_t do

  rule "walk admitted"
    request[page] != RNone &
    !walk[page].active &
    WalkLow(page) < 3 &
    PathFree(page, WalkLow(page), WalkHigh(page, WalkLow(page))) &
    WalkRoom(page)
  ==>
  var
    low: level_t;
    high: level_t;
    line: line_t;
  begin
    low := WalkLow(page);
    high := WalkHigh(page, low);
    walk[page].active := true;
    walk[page].low := low;
    walk[page].high := high;
    walk[page].top_counter := TopCounter(page, high);
    walk[page].need_mac := NeedMac(page, low, high);
    if low = 0 & walk[page].top_counter != 0 & !walk[page].need_mac then
      if MacPresent(page) then
        walk[page].captured_mac := mac_cache[page].mac;
        walk[page].captured_honest := mac_cache[page].honest;
      else
        cover true "walk takes the block tag from the failed buffer";
        walk[page].captured_mac := mac_buffer[page].mac;
        walk[page].captured_honest := mac_buffer[page].honest;
      endif;
    endif;
    if claimed & claimant = page then
      cover true "claimant admitted";
      EndClaim();
    elsif claimed then
      cover true "walk admitted beside the claim";
    endif;

    -- a zero counter means the path was never written back, so nothing is
    -- fetched, but its mshrs are still held to keep other walks off the path
    for level: level_t do
      if level >= low & level <= high then
        line := LineAt(page, level);
        if walk[page].top_counter = 0 then
          fill[line].state := FGot;
          fill[line].content := ZeroContent();
          fill[line].honest := true;
        else
          fill[line].state := FWait;
          tree_read[line] := CReq;
        endif;
      endif;
    endfor;
    if walk[page].top_counter != 0 then
      if walk[page].need_mac then
        if reserved & reserve_owner = page then
          cover true "reservation owner joins a walk's fill of its mac line";
        endif;
        mac_fill[page].state := FWait;
        mac_fill[page].owner := OwnWalk;
        mac_fill[page].hold := false;
        mac_read[page] := CReq;
        MacLineFound(page);
      endif;
    endif;
  end;

  rule "walk verified"
    walk[page].active &
    WalkDataIn(page) &
    (!WalkPasses(page) | TreeWaysUsed() + walk[page].high - walk[page].low + 1 <= TreeWays)
  ==>
  var
    line: line_t;
    counter: counter_t;
    above: content_t;
    mac: mac_t;
    honest: boolean;
    level: level_t;
    finished: boolean;
    caught: boolean;
  begin
    level := walk[page].high;
    finished := false;
    caught := false;
    while !finished do
      line := LineAt(page, level);
      if level = walk[page].high then
        counter := walk[page].top_counter;
      else
        counter := above.counter[SlotOf(line)];
      endif;
      if counter = 0 then
        above := ZeroContent();
      else
        honest := fill[line].honest;
        if IsBlock(line) then
          if walk[page].need_mac then
            mac := mac_fill[page].mac;
            honest := honest & mac_fill[page].honest;
          else
            mac := walk[page].captured_mac;
            honest := honest & walk[page].captured_honest;
          endif;
        else
          mac := fill[line].mac;
        endif;
        if !(mac.line = line & mac.content = fill[line].content & mac.counter = counter) then
          assert !honest | lost[line] | (IsBlock(line) & lost_mac[page]) "integrity error on honest memory";
          caught := true;
          finished := true;
        else
          above := fill[line].content;
        endif;
      endif;
      if !finished then
        assert above = truth[line] "stale line accepted";
        tree[line].state := TClean;
        tree[line].content := above;
        if level = walk[page].low then
          finished := true;
        else
          level := level - 1;
        endif;
      endif;
    endwhile;

    -- what follows a caught replay is failure handling, which is not modeled,
    -- so the replay run starts over
    if caught & mode = ModeReplay then
      cover true "replay caught";
      Initialize(ModeReplay);
      return;
    endif;

    -- a failed walk leaves its lines out, so drop what it installed
    if caught then
      for level: level_t do
        if level >= walk[page].low & level <= walk[page].high then
          undefine tree[LineAt(page, level)];
          tree[LineAt(page, level)].state := TInvalid;
        endif;
      endfor;
      request[page] := RNone;
    else
      if request[page] = RRead then
        request[page] := RNone;
      endif;
      if walk[page].need_mac & MacWaysUsed() < MacWays then
        assert !mac_buffer[page].valid "walk fetched a buffered mac line";
        mac_cache[page].state := TClean;
        mac_cache[page].mac := mac_fill[page].mac;
        mac_cache[page].honest := mac_fill[page].honest;
      endif;
    endif;
    ClearWalk(page);
    CheckClaim();
  end;

end;

-- data traffic on the mac lines

ruleset page: page_t do

  -- in the fault mode only buffered mac lines are read, to keep the state
  -- space small
  rule "data mac fill"
    (mode = ModeTraffic | mode = ModeFaults & mac_buffer[page].valid) &
    !MacPresent(page) &
    mac_fill[page].state = FIdle &
    !MacWriteInFlight(page) &
    FillRoom(page)
  ==>
  begin
    if reserved & reserve_owner = page then
      cover true "reservation owner takes a freed mshr";
    endif;
    mac_fill[page].state := FWait;
    mac_fill[page].owner := OwnData;
    mac_fill[page].hold := false;
    mac_read[page] := CReq;
    MacLineFound(page);
  end;

  -- a read whose fill finds no mshr asks for the reservation, and keeps
  -- asking until it allocates or finds its mac line cached or filling
  rule "read finds no mshr for its mac line"
    mode = ModeTraffic &
    !asking[page] &
    !MacPresent(page) &
    mac_fill[page].state = FIdle &
    !MacWriteInFlight(page) &
    !FillRoom(page)
  ==>
  begin
    asking[page] := true;
    if !reserved then
      reserved := true;
      reserve_owner := page;
      NoteFree();
    endif;
  end;

  rule "data mac fill installed"
    mac_fill[page].state = FGot &
    mac_fill[page].owner = OwnData &
    MacWaysUsed() < MacWays
  ==>
  begin
    if mac_fill[page].hold then
      assert !mac_buffer[page].valid "held tag beside a buffered mac line";
      mac_cache[page].state := TDirty;
      mac_cache[page].mac := mac_fill[page].held;
      mac_cache[page].honest := true;
    elsif mac_buffer[page].valid then
      cover true "fill takes the buffered mac line";
      mac_cache[page].state := TClean;
      mac_cache[page].mac := mac_buffer[page].mac;
      mac_cache[page].honest := mac_buffer[page].honest;
    else
      mac_cache[page].state := TClean;
      mac_cache[page].mac := mac_fill[page].mac;
      mac_cache[page].honest := mac_fill[page].honest;
    endif;
    undefine mac_fill[page];
    mac_fill[page].state := FIdle;
    NoteFree();
  end;

  rule "data mac write"
    mac_cache[page].state = TClean
  ==>
  begin
    if mac_buffer[page].valid then
      cover true "store takes the buffered mac line";
      FreeBuffered(page);
    endif;
    mac_cache[page].state := TDirty;
  end;

  rule "mac line evicted clean"
    mac_cache[page].state = TClean & MacRoomWanted()
  ==>
  begin
    undefine mac_cache[page];
    mac_cache[page].state := TInvalid;
  end;

  -- a dirty line waits for a retried write of it that is still in flight
  rule "mac line written back"
    mac_cache[page].state = TDirty & !MacWriteInFlight(page)
  ==>
  begin
    assert mac_write[page] = CIdle "second write to a mac line in flight";
    mac_write_back[page].busy := true;
    mac_write_back[page].mac := mac_cache[page].mac;
    mac_write_back[page].honest := mac_cache[page].honest;
    mac_write_back[page].data := PPend;
    mac_write_back[page].retried := false;
    mac_write_back[page].retry := false;
    mac_write[page] := CReq;
    undefine mac_cache[page];
    mac_cache[page].state := TInvalid;
  end;

  -- one retry at a time, and none during the pause after a retry that
  -- failed twice, which is not timed here and can end at any point
  rule "buffered mac line retried"
    mac_buffer[page].valid &
    !retry_pause &
    !RetryBusy() &
    !MacWriteInFlight(page) &
    mac_fill[page].state = FIdle
  ==>
  begin
    mac_write_back[page].busy := true;
    mac_write_back[page].mac := mac_buffer[page].mac;
    mac_write_back[page].honest := mac_buffer[page].honest;
    mac_write_back[page].data := PPend;
    mac_write_back[page].retried := false;
    mac_write_back[page].retry := true;
    mac_write[page] := CReq;
  end;

  -- the claim is taken only in the traffic mode, where fills compete with
  -- walks for the mshrs
  rule "walk takes the admission claim"
    mode = ModeTraffic &
    !claimed &
    WalkWaiting(page) &
    !(PathFree(page, WalkLow(page), WalkHigh(page, WalkLow(page))) & WalkRoom(page))
  ==>
  begin
    claimed := true;
    claimant := page;
  end;


end;

rule "retry pause ends"
  retry_pause
==>
begin
  retry_pause := false;
end;

-- tree line eviction and write-back

ruleset line: line_t do

  -- clean victims are taken only when a walk or a write needs the room
  rule "tree line evicted clean"
    tree[line].state = TClean & TreeRoomWanted()
  ==>
  begin
    assert !Pinned(line) "clean line pinned";
    undefine tree[line];
    tree[line].state := TInvalid;
  end;

  rule "tree line written back"
    tree[line].state = TDirty & !Pinned(line)
  ==>
  var counter: counter_t;
  begin
    assert ParentPresent(line) "write-back needs a fill of its parent";
    counter := ParentCounter(line);
    CheckPad(line, tree[line].content, counter);
    write_back[line].busy := true;
    write_back[line].retried := false;
    write_back[line].content := tree[line].content;
    write_back[line].mac.line := line;
    write_back[line].mac.content := tree[line].content;
    write_back[line].mac.counter := counter;
    undefine tree[line];
    tree[line].state := TInvalid;
    IssueTreeWrite(line);
    if IsBlock(line) then
      PlaceBlockTag(line);
    else
      write_back[line].tag := PNone;
    endif;
  end;

  -- a masked tag write never overtakes the mac line's own write-back, because
  -- memory may complete the two in either order
  rule "block tag placed"
    IsBlock(line) & write_back[line].busy & write_back[line].tag = PWait &
    !MacWriteInFlight(line)
  ==>
  begin
    PlaceBlockTag(line);
    WriteBackAnswered(line);
  end;


end;

-- memory answers each request slot in any order, and every answer is
-- checked against what the engine expects

ruleset line: line_t do

  rule "tree write answered okay"
    tree_write[line] = CReq
  ==>
  begin
    if !write_back[line].busy | write_back[line].data != PPend then
      error "unexpected write response";
    endif;
    if mode = ModeReplay then
      seen[line].content := memory[line].content;
    endif;
    memory[line].content := write_back[line].content;
    tampered_content[line] := false;
    if !IsBlock(line) then
      if mode = ModeReplay then
        seen[line].mac := memory[line].mac;
      endif;
      memory[line].mac := write_back[line].mac;
      tampered_mac[line] := false;
    endif;
    write_back[line].data := POk;
    tree_write[line] := CIdle;
    WriteBackAnswered(line);
  end;

  rule "tree write answered with error"
    tree_write[line] = CReq & mode = ModeFaults & write_errors < ErrorMax
  ==>
  begin
    write_errors := write_errors + 1;
    if !write_back[line].busy | write_back[line].data != PPend then
      error "unexpected write response";
    endif;
    write_back[line].data := PErr;
    tree_write[line] := CIdle;
    WriteBackAnswered(line);
  end;

end;

ruleset page: page_t do

  rule "mac read answered"
    mac_read[page] = CReq & mac_fill[page].owner = OwnData
  ==>
  begin
    AnswerMacRead(page);
  end;

  -- the reads of one walk are answered together, since nothing but the
  -- attacker can write the lines of an admitted walk
  rule "walk reads answered"
    walk[page].active & walk[page].top_counter != 0 & fill[LineAt(page, walk[page].high)].state = FWait
  ==>
  begin
    for level: level_t do
      if level >= walk[page].low & level <= walk[page].high then
        AnswerTreeRead(LineAt(page, level));
      endif;
    endfor;
    if walk[page].need_mac then
      AnswerMacRead(page);
    endif;
  end;

  rule "mac write answered okay"
    mac_write[page] = CReq
  ==>
  begin
    if !mac_write_back[page].busy | mac_write_back[page].data != PPend then
      error "unexpected mac write response";
    endif;
    if mode = ModeReplay then
      seen[page].mac := memory[page].mac;
    endif;
    memory[page].mac := mac_write_back[page].mac;
    tampered_mac[page] := !mac_write_back[page].honest;
    mac_write_back[page].data := POk;
    mac_write[page] := CIdle;
    ResolveMacWriteBack(page);
  end;

  rule "mac write answered with error"
    mac_write[page] = CReq & mode = ModeFaults & write_errors < ErrorMax
  ==>
  begin
    write_errors := write_errors + 1;
    if !mac_write_back[page].busy | mac_write_back[page].data != PPend then
      error "unexpected mac write response";
    endif;
    mac_write_back[page].data := PErr;
    mac_write[page] := CIdle;
    ResolveMacWriteBack(page);
  end;

  rule "masked write answered okay"
    mac_mask[page] = CReq
  ==>
  begin
    if !write_back[page].busy | write_back[page].tag != PPend then
      error "unexpected masked write response";
    endif;
    if mode = ModeReplay then
      seen[page].mac := memory[page].mac;
    endif;
    memory[page].mac := write_back[page].mac;
    tampered_mac[page] := false;
    write_back[page].tag := POk;
    mac_mask[page] := CIdle;
    WriteBackAnswered(page);
  end;

  rule "masked write answered with error"
    mac_mask[page] = CReq & mode = ModeFaults & write_errors < ErrorMax
  ==>
  begin
    write_errors := write_errors + 1;
    if !write_back[page].busy | write_back[page].tag != PPend then
      error "unexpected masked write response";
    endif;
    write_back[page].tag := PErr;
    mac_mask[page] := CIdle;
    WriteBackAnswered(page);
  end;

end;

-- attacker, which keeps the value each line held before its last write and
-- can put it back at any time

-- a line with a read or write in flight is left alone, because acting just
-- before the request is answered or just after reaches the same states
function AtRest(line: line_t): boolean;
begin
  if tree_read[line] != CIdle | tree_write[line] != CIdle then
    return false;
  endif;
  if IsBlock(line) then
    return mac_read[line] = CIdle & mac_write[line] = CIdle & mac_mask[line] = CIdle;
  endif;
  return true;
end;

procedure Restore(line: line_t);
begin
  if memory[line].content != seen[line].content then
    tampered_content[line] := true;
  endif;
  if memory[line].mac != seen[line].mac then
    tampered_mac[line] := true;
  endif;
  memory[line] := seen[line];
end;

ruleset line: line_t do

  rule "attacker restores old content"
    mode = ModeReplay & attacks < AttackMax & AtRest(line) &
    memory[line].content != seen[line].content
  ==>
  begin
    attacks := attacks + 1;
    memory[line].content := seen[line].content;
    tampered_content[line] := true;
  end;

  rule "attacker restores old tag"
    mode = ModeReplay & attacks < AttackMax & AtRest(line) &
    memory[line].mac != seen[line].mac
  ==>
  begin
    attacks := attacks + 1;
    memory[line].mac := seen[line].mac;
    tampered_mac[line] := true;
  end;

  rule "attacker restores old line and tag"
    mode = ModeReplay & attacks < AttackMax & AtRest(line) &
    memory[line] != seen[line]
  ==>
  begin
    attacks := attacks + 1;
    Restore(line);
  end;

end;

ruleset top: NodeOne..NodeTwo do

  rule "attacker restores old subtree"
    mode = ModeReplay & attacks < AttackMax &
    memory[top] != seen[top] &
    forall line: line_t do line > top | AtRest(line) endforall
  ==>
  begin
    attacks := attacks + 1;
    for line: line_t do
      if line <= top then
        Restore(line);
      endif;
    endfor;
  end;

end;

-- properties

invariant "cached lines hold the true content"
  forall line: line_t do
    tree[line].state = TInvalid | tree[line].content = truth[line]
  endforall;

invariant "every dirty line has its parent cached"
  forall line: line_t do
    (tree[line].state != TDirty & !write_back[line].busy) |
    ParentPresent(line)
  endforall;

invariant "tree ways"
  TreeWaysUsed() <= TreeWays;

invariant "mac ways"
  MacWaysUsed() <= MacWays;

invariant "mshrs"
  MshrsUsed() <= MshrCount;

invariant "failed write-back slots"
  FailedUsed() <= FailedSlots;

function OnPath(page: page_t; line: line_t): boolean;
begin
  return walk[page].active &
         exists level: level_t do
           level >= walk[page].low & level <= walk[page].high & LineAt(page, level) = line
         endexists;
end;

invariant "no fill lost or duplicated"
  forall line: line_t do
    (tree_read[line] = CReq) = (fill[line].state = FWait) &
    (fill[line].state = FIdle |
     exists page: page_t do
       OnPath(page, line) & forall other: page_t do other = page | !OnPath(other, line) endforall
     endexists)
  endforall &
  forall page: page_t do
    (mac_read[page] = CReq) = (mac_fill[page].state = FWait) &
    (mac_fill[page].state = FIdle | mac_fill[page].owner = OwnData | walk[page].active & walk[page].need_mac) &
    (!walk[page].active | !walk[page].need_mac | mac_fill[page].owner = OwnWalk)
  endforall;

-- the attacker's lines and dropped lines are exempt
invariant "mac lines hold the true content"
  forall page: page_t do
    lost_mac[page] |
    (!mac_buffer[page].valid | !mac_buffer[page].honest | mac_buffer[page].mac = mac_truth[page]) &
    (mac_cache[page].state = TInvalid | !mac_cache[page].honest | mac_cache[page].mac = mac_truth[page])
  endforall;

invariant "reservation owner's mshr is not taken"
  !reserve_kept | reserved & MshrsUsed() < MshrCount;

invariant "one retry at a time"
  forall page: page_t do
    forall other: page_t do
      other = page | !(mac_write_back[page].busy & mac_write_back[page].retry &
                       mac_write_back[other].busy & mac_write_back[other].retry)
    endforall
  endforall;

invariant "reservation owner asks"
  !reserved | asking[reserve_owner];

invariant "claimant waits in admission"
  !claimed | WalkWaiting(claimant);

liveness "quiescent"
  forall page: page_t do
    request[page] = RNone & !walk[page].active & mac_fill[page].state = FIdle &
    !mac_write_back[page].busy & mac_read[page] = CIdle &
    mac_write[page] = CIdle & mac_mask[page] = CIdle
  endforall &
  forall line: line_t do
    fill[line].state = FIdle & !write_back[line].busy &
    tree_read[line] = CIdle & tree_write[line] = CIdle
  endforall &
  !reserved & !claimed &
  forall page: page_t do !mac_buffer[page].valid endforall;

cover "walk waits for mshrs for its whole path"
  exists page: page_t do
    request[page] != RNone & !walk[page].active & WalkLow(page) < 3 &
    MshrsUsed() + MshrsNeeded(page, WalkLow(page), WalkHigh(page, WalkLow(page))) > MshrCount
  endexists;

cover "walk fetches a whole path and its mac line"
  exists page: page_t do
    walk[page].active & walk[page].low = 0 & walk[page].high = 2 & walk[page].need_mac &
    walk[page].top_counter != 0
  endexists;

cover "parent pinned by a child write-back in flight"
  tree[NodeOne].state = TDirty & (write_back[0].busy | write_back[1].busy);

cover "block tag held in a mac line fill"
  exists page: page_t do mac_fill[page].state != FIdle & mac_fill[page].hold endexists;

cover "block tag waits for the mac line write-back"
  exists page: page_t do write_back[page].busy & write_back[page].tag = PWait endexists;

cover "masked tag write in flight"
  exists page: page_t do mac_mask[page] = CReq endexists;

cover "write-back retried"
  exists line: line_t do write_back[line].busy & write_back[line].retried endexists;

cover "line in the failed write-back buffer"
  exists line: line_t do tree[line].state = TFailed endexists;

cover "failed line outlives its parent in the cache"
  exists line: line_t do tree[line].state = TFailed & !ParentPresent(line) endexists;

cover "read asks while another read holds the reservation"
  exists page: page_t do asking[page] & reserved & reserve_owner != page endexists;

cover "reservation held while an mshr is kept free"
  reserve_kept;

cover "reservation owner waits behind a walk"
  reserved & exists page: page_t do walk[page].active endexists & MshrsUsed() = MshrCount;

cover "admission claim held"
  claimed;

cover "admission claim and reservation held together"
  claimed & reserved;

cover "buffered mac line written again"
  exists page: page_t do mac_write_back[page].busy & mac_write_back[page].retry endexists;

cover "retried write sent again after an error"
  exists page: page_t do
    mac_write_back[page].busy & mac_write_back[page].retry & mac_write_back[page].retried
  endexists;

cover "buffered mac line cached clean"
  exists page: page_t do mac_buffer[page].valid & mac_cache[page].state = TClean endexists;

cover "retry pause with a line buffered"
  retry_pause & exists page: page_t do mac_buffer[page].valid endexists;

cover "block and its tag replayed together"
  exists page: page_t do tampered_content[page] & tampered_mac[page] endexists;

cover "old subtree in memory"
  tampered_content[NodeOne] & tampered_mac[NodeOne] & (tampered_content[0] | tampered_content[1]);
