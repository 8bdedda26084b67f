-- Slope-HN coherence protocol at message level: three clusters, two lines

const
  REQUESTS: 2;
  -- WriteCleanFull, CleanShared, MakeUnique and Evict are left out of the
  -- run that make model does, to shrink it. Set these to true for the full
  -- set of requests.
  WRITE_CLEAN: false;
  CLEAN_SHARED: false;
  MAKE_UNIQUE: false;
  EVICT: false;
  QUEUE_DEPTH: 2;
  DATA_DEPTH: 3;
  CHAIN_DEPTH: 4;

type
  Cluster: scalarset(3);
  Line: scalarset(2);

  CacheState: enum { I, SC, UC, UCE, SD, UD };
  Opcode: enum { ReadShared, ReadUnique, CleanUnique, MakeUnique,
                 WriteBackFull, WriteCleanFull, Evict, CleanShared,
                 BackInvalidate };
  SnoopOp: enum { SnpShared, SnpUnique, SnpCleanInvalid };
  GrantKind: enum { Comp, CompUnique, CompUniqueEmpty, CompClean };

  -- Channel messages
  Snoop: record
    op: SnoopOp;
    line: Line;
  end;

  ClusterResponse: record
    ack: boolean;
    op: SnoopOp;
    line: Line;
  end;

  ClusterData: record
    snoop: boolean;
    dirty: boolean;
    fresh: boolean;
    line: Line;
  end;

  Grant: record
    kind: GrantKind;
    state: CacheState;
    line: Line;
  end;

  HomeData: record
    state: CacheState;
    fresh: boolean;
    line: Line;
  end;

  SnoopQueue: record
    count: 0..QUEUE_DEPTH;
    entry: array [0..QUEUE_DEPTH-1] of Snoop;
  end;

  ClusterResponseQueue: record
    count: 0..QUEUE_DEPTH;
    entry: array [0..QUEUE_DEPTH-1] of ClusterResponse;
  end;

  ClusterDataQueue: record
    count: 0..DATA_DEPTH;
    entry: array [0..DATA_DEPTH-1] of ClusterData;
  end;

  HomeResponseQueue: record
    count: 0..QUEUE_DEPTH;
    entry: array [0..QUEUE_DEPTH-1] of Grant;
  end;

  HomeDataQueue: record
    count: 0..QUEUE_DEPTH;
    entry: array [0..QUEUE_DEPTH-1] of HomeData;
  end;

  -- Cluster side
  Copy: record
    state: CacheState;
    fresh: boolean;
  end;

  Outstanding: record
    op: Opcode;
    line: Line;
  end;

  -- Port adapter write-back line buffer
  LineBuffer: record
    held: boolean;
    op: Opcode;
    arrived: boolean;
    superseded: boolean;
    stale: boolean;
    fresh: boolean;
  end;

  -- Home
  FilterEntry: record
    valid: boolean;
    present: array [Cluster] of boolean;
    owner: Cluster;
  end;

  -- A line value passed along a chain at the hand-over
  Passed: record
    valid: boolean;
    fresh: boolean;
  end;

  Waiter: record
    op: Opcode;
    requester: Cluster;
    targets: array [Cluster] of boolean;
    line: Passed;
  end;

  Chain: record
    count: 0..CHAIN_DEPTH;
    entry: array [0..CHAIN_DEPTH-1] of Waiter;
  end;

  Transaction: record
    busy: boolean;
    acking: boolean;
    op: Opcode;
    requester: Cluster;
    waiting: array [Cluster] of boolean;
    grant: CacheState;
    has_data: boolean;
    dirty: boolean;
    fresh: boolean;
    line: Passed;
  end;

var
  cache: array [Cluster] of array [Line] of Copy;
  request: array [Cluster] of Outstanding;
  requests: 0..REQUESTS;
  snoops: array [Cluster] of SnoopQueue;
  cluster_response: array [Cluster] of ClusterResponseQueue;
  cluster_data: array [Cluster] of ClusterDataQueue;
  home_response: array [Cluster] of HomeResponseQueue;
  home_data: array [Cluster] of HomeDataQueue;
  buffer: array [Cluster] of array [Line] of LineBuffer;
  filter: array [Line] of FilterEntry;
  memory: array [Line] of boolean;
  chain: array [Line] of Chain;
  active: array [Line] of Transaction;

-- Queues

procedure PushSnoop(var q: SnoopQueue; op: SnoopOp; l: Line);
begin
  assert q.count < QUEUE_DEPTH "snoop queue overflow";
  q.entry[q.count].op := op;
  q.entry[q.count].line := l;
  q.count := q.count + 1;
end;

procedure PopSnoop(var q: SnoopQueue);
begin
  for i: 0..QUEUE_DEPTH-2 do
    if i + 1 < q.count then
      q.entry[i] := q.entry[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.entry[q.count];
end;

procedure PushClusterResponse(var q: ClusterResponseQueue; ack: boolean; op: SnoopOp; l: Line);
begin
  assert q.count < QUEUE_DEPTH "response queue overflow";
  q.entry[q.count].ack := ack;
  if !ack then
    q.entry[q.count].op := op;
  end;
  q.entry[q.count].line := l;
  q.count := q.count + 1;
end;

procedure PopClusterResponse(var q: ClusterResponseQueue);
begin
  for i: 0..QUEUE_DEPTH-2 do
    if i + 1 < q.count then
      q.entry[i] := q.entry[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.entry[q.count];
end;

procedure PushClusterData(var q: ClusterDataQueue; snoop: boolean; dirty: boolean; fresh: boolean; l: Line);
begin
  assert q.count < DATA_DEPTH "data queue overflow";
  q.entry[q.count].snoop := snoop;
  q.entry[q.count].dirty := dirty;
  q.entry[q.count].fresh := fresh;
  q.entry[q.count].line := l;
  q.count := q.count + 1;
end;

procedure PopClusterData(var q: ClusterDataQueue);
begin
  for i: 0..DATA_DEPTH-2 do
    if i + 1 < q.count then
      q.entry[i] := q.entry[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.entry[q.count];
end;

procedure PushGrant(var q: HomeResponseQueue; kind: GrantKind; state: CacheState; l: Line);
begin
  assert q.count < QUEUE_DEPTH "grant queue overflow";
  q.entry[q.count].kind := kind;
  q.entry[q.count].state := state;
  q.entry[q.count].line := l;
  q.count := q.count + 1;
end;

procedure PopGrant(var q: HomeResponseQueue);
begin
  for i: 0..QUEUE_DEPTH-2 do
    if i + 1 < q.count then
      q.entry[i] := q.entry[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.entry[q.count];
end;

procedure PushHomeData(var q: HomeDataQueue; state: CacheState; fresh: boolean; l: Line);
begin
  assert q.count < QUEUE_DEPTH "data queue overflow";
  q.entry[q.count].state := state;
  q.entry[q.count].fresh := fresh;
  q.entry[q.count].line := l;
  q.count := q.count + 1;
end;

procedure PopHomeData(var q: HomeDataQueue);
begin
  for i: 0..QUEUE_DEPTH-2 do
    if i + 1 < q.count then
      q.entry[i] := q.entry[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.entry[q.count];
end;

-- State classes

function Dirty(s: CacheState): boolean;
begin
  return s = SD | s = UD;
end;

function HasData(s: CacheState): boolean;
begin
  return s = SC | s = UC | s = SD | s = UD;
end;

-- Data versions

-- A store makes every other copy of the line stale, wherever it is held.
procedure Store(c: Cluster; l: Line);
begin
  for d: Cluster do
    if HasData(cache[d][l].state) then
      cache[d][l].fresh := false;
    end;
    if buffer[d][l].held & buffer[d][l].arrived & !buffer[d][l].superseded
       & !buffer[d][l].stale then
      buffer[d][l].fresh := false;
    end;
    for i: 0..DATA_DEPTH-1 do
      if i < cluster_data[d].count then
        if cluster_data[d].entry[i].line = l then
          cluster_data[d].entry[i].fresh := false;
        end;
      end;
    end;
    for i: 0..QUEUE_DEPTH-1 do
      if i < home_data[d].count then
        if home_data[d].entry[i].line = l then
          home_data[d].entry[i].fresh := false;
        end;
      end;
    end;
  end;
  memory[l] := false;
  if active[l].has_data then
    active[l].fresh := false;
  end;
  if active[l].busy & active[l].line.valid then
    active[l].line.fresh := false;
  end;
  for i: 0..CHAIN_DEPTH-1 do
    if i < chain[l].count then
      if chain[l].entry[i].line.valid then
        chain[l].entry[i].line.fresh := false;
      end;
    end;
  end;
  cache[c][l].state := UD;
  cache[c][l].fresh := true;
end;

-- Tracker chains

procedure Join(l: Line; op: Opcode; c: Cluster);
begin
  assert chain[l].count < CHAIN_DEPTH "chain overflow";
  chain[l].entry[chain[l].count].op := op;
  chain[l].entry[chain[l].count].requester := c;
  for d: Cluster do
    chain[l].entry[chain[l].count].targets[d] := false;
  end;
  chain[l].entry[chain[l].count].line.valid := false;
  chain[l].count := chain[l].count + 1;
end;

procedure PopChain(l: Line);
begin
  for i: 0..CHAIN_DEPTH-2 do
    if i + 1 < chain[l].count then
      chain[l].entry[i] := chain[l].entry[i + 1];
    end;
  end;
  chain[l].count := chain[l].count - 1;
  undefine chain[l].entry[chain[l].count];
end;

-- Cluster requests

-- A request without data needs nothing more from the port, so it is
-- admitted and joins its line's chain at once.
procedure Issue(c: Cluster; l: Line; op: Opcode);
begin
  request[c].op := op;
  request[c].line := l;
  requests := requests + 1;
  Join(l, op, c);
end;

procedure IssueWriteBack(c: Cluster; l: Line; op: Opcode; next: CacheState);
begin
  PushClusterData(cluster_data[c], false, true, cache[c][l].fresh, l);
  buffer[c][l].held := true;
  buffer[c][l].op := op;
  buffer[c][l].arrived := false;
  buffer[c][l].superseded := false;
  buffer[c][l].stale := false;
  cache[c][l].state := next;
  if next = I then
    undefine cache[c][l].fresh;
  end;
  request[c].op := op;
  request[c].line := l;
  requests := requests + 1;
end;

-- Filter

function Others(l: Line; c: Cluster): boolean;
begin
  for d: Cluster do
    if d != c & filter[l].present[d] then
      return true;
    end;
  end;
  return false;
end;

function IsOwner(l: Line; c: Cluster): boolean;
begin
  if !filter[l].valid | isundefined(filter[l].owner) then
    return false;
  end;
  return filter[l].owner = c;
end;

procedure FreeIfEmpty(l: Line);
var any: boolean;
begin
  any := false;
  for d: Cluster do
    if filter[l].present[d] then
      any := true;
    end;
  end;
  if !any then
    filter[l].valid := false;
    undefine filter[l].owner;
  end;
end;

procedure Remove(l: Line; c: Cluster);
begin
  if filter[l].valid then
    filter[l].present[c] := false;
    if IsOwner(l, c) then
      undefine filter[l].owner;
    end;
    FreeIfEmpty(l);
  end;
end;

procedure MakeSoleOwner(l: Line; r: Cluster);
begin
  for d: Cluster do
    filter[l].present[d] := (d = r);
  end;
  filter[l].owner := r;
end;

-- The filter holds one entry, so an allocation evicts the other line. The
-- back-invalidation goes behind the entry that has already passed lookup on
-- that line (the active one) and ahead of every entry still waiting.
procedure PlaceBackInvalidation(v: Line);
var any: boolean;
begin
  any := false;
  for d: Cluster do
    if filter[v].present[d] then
      any := true;
    end;
  end;
  if any then
    assert chain[v].count < CHAIN_DEPTH "chain overflow";
    for i := CHAIN_DEPTH-1 to 1 by -1 do
      if i <= chain[v].count then
        chain[v].entry[i] := chain[v].entry[i - 1];
      end;
    end;
    chain[v].entry[0].op := BackInvalidate;
    undefine chain[v].entry[0].requester;
    undefine chain[v].entry[0].line;
    chain[v].entry[0].line.valid := false;
    for d: Cluster do
      chain[v].entry[0].targets[d] := filter[v].present[d];
    end;
    chain[v].count := chain[v].count + 1;
  end;
  filter[v].valid := false;
  for d: Cluster do
    filter[v].present[d] := false;
  end;
  undefine filter[v].owner;
end;

procedure Allocate(l: Line);
begin
  if !filter[l].valid then
    for v: Line do
      if v != l & filter[v].valid then
        PlaceBackInvalidation(v);
      end;
    end;
    filter[l].valid := true;
  end;
end;

-- Home transactions

-- At the hand-over the entry offers the newest line it holds to the entry
-- behind. An entry that offers nothing leaves the one behind with whatever
-- it already took, which happens when a back-invalidation with no line was
-- placed ahead of an entry that had been handed a line.
procedure Finish(l: Line);
begin
  if active[l].busy & chain[l].count > 0 then
    if active[l].line.valid then
      chain[l].entry[0].line := active[l].line;
    end;
  end;
  undefine active[l];
  active[l].busy := false;
  active[l].acking := false;
  active[l].has_data := false;
  active[l].line.valid := false;
  for d: Cluster do
    active[l].waiting[d] := false;
  end;
end;

procedure SendSnoop(l: Line; d: Cluster; op: SnoopOp);
begin
  PushSnoop(snoops[d], op, l);
  active[l].waiting[d] := true;
end;

-- Runs once the last snoop response of the round is in, so a unique grant
-- never leaves before every invalidation is answered.
procedure Respond(l: Line);
var r: Cluster;
    fresh: boolean;
begin
  if active[l].op = BackInvalidate then
    if active[l].has_data then
      memory[l] := active[l].fresh;
    end;
    Finish(l);
    return;
  end;

  -- Own round data, else the passed line, else the SLC or DRAM
  r := active[l].requester;
  if active[l].has_data then
    fresh := active[l].fresh;
  elsif active[l].line.valid then
    fresh := active[l].line.fresh;
  else
    fresh := memory[l];
  end;

  switch active[l].op
  case ReadShared:
    PushHomeData(home_data[r], active[l].grant, fresh, l);
  case ReadUnique:
    if active[l].has_data & active[l].dirty then
      PushHomeData(home_data[r], UD, fresh, l);
    else
      PushHomeData(home_data[r], UC, fresh, l);
    end;
  case CleanUnique:
    if active[l].has_data then
      memory[l] := fresh;
    end;
    PushGrant(home_response[r], CompUnique, active[l].grant, l);
  case MakeUnique:
    if active[l].has_data then
      memory[l] := fresh;
    end;
    PushGrant(home_response[r], CompUniqueEmpty, UCE, l);
  case CleanShared:
    if active[l].has_data then
      memory[l] := fresh;
    end;
    PushGrant(home_response[r], Comp, I, l);
  case WriteCleanFull:
    if isundefined(active[l].grant) then
      PushGrant(home_response[r], Comp, I, l);
    else
      PushGrant(home_response[r], CompClean, active[l].grant, l);
    end;
  else
    PushGrant(home_response[r], Comp, I, l);
  end;

  -- A read passes on the line it answered with
  if active[l].op = ReadShared | active[l].op = ReadUnique then
    active[l].line.valid := true;
    active[l].line.fresh := fresh;
  end;

  switch active[l].op
  case ReadShared, ReadUnique, CleanUnique, MakeUnique:
    active[l].acking := true;
    active[l].has_data := false;
    undefine active[l].dirty;
    undefine active[l].fresh;
    undefine active[l].grant;
  else
    Finish(l);
  end;
end;

procedure Lookup(l: Line);
var r: Cluster;
    op: Opcode;
    owner: Cluster;
begin
  op := chain[l].entry[0].op;
  active[l].busy := true;
  active[l].acking := false;
  active[l].has_data := false;
  active[l].line := chain[l].entry[0].line;
  for d: Cluster do
    active[l].waiting[d] := false;
  end;

  if op = BackInvalidate then
    active[l].op := op;
    for d: Cluster do
      if chain[l].entry[0].targets[d] then
        SendSnoop(l, d, SnpCleanInvalid);
      end;
    end;
  else
    r := chain[l].entry[0].requester;
    active[l].requester := r;

    -- Lost copy
    if op = CleanUnique & !(filter[l].valid & filter[l].present[r]) then
      op := ReadUnique;
    end;
    active[l].op := op;

    switch op
    case ReadShared:
      Allocate(l);
      if !isundefined(filter[l].owner) then
        owner := filter[l].owner;
        if owner != r then
          SendSnoop(l, owner, SnpShared);
        end;
      end;
      if Others(l, r) then
        active[l].grant := SC;
      else
        active[l].grant := UC;
        filter[l].owner := r;
      end;
      filter[l].present[r] := true;

    case ReadUnique, CleanUnique, MakeUnique:
      if op = CleanUnique then
        if IsOwner(l, r) then
          active[l].grant := UD;
        else
          active[l].grant := UC;
        end;
      end;
      Allocate(l);
      for d: Cluster do
        if d != r & filter[l].present[d] then
          if op = ReadUnique then
            SendSnoop(l, d, SnpUnique);
          else
            SendSnoop(l, d, SnpCleanInvalid);
          end;
        end;
      end;
      MakeSoleOwner(l, r);

    -- A superseded write-back writes nothing and leaves the filter alone
    case WriteBackFull, WriteCleanFull:
      assert buffer[r][l].held & buffer[r][l].arrived "write-back without data";
      if !buffer[r][l].superseded then
        if !buffer[r][l].stale then
          memory[l] := buffer[r][l].fresh;
          active[l].line.valid := true;
          active[l].line.fresh := buffer[r][l].fresh;
        end;
        if op = WriteBackFull then
          Remove(l, r);
        elsif !(filter[l].valid & filter[l].present[r]) then
          active[l].grant := I;
        elsif Others(l, r) then
          active[l].grant := SC;
        else
          active[l].grant := UC;
        end;
      end;
      undefine buffer[r][l];
      buffer[r][l].held := false;

    case Evict:
      Remove(l, r);

    case CleanShared:
      if filter[l].valid & !isundefined(filter[l].owner) then
        owner := filter[l].owner;
        if owner != r then
          SendSnoop(l, owner, SnpCleanInvalid);
          filter[l].present[owner] := false;
        end;
        undefine filter[l].owner;
        FreeIfEmpty(l);
      end;
    end;
  end;

  PopChain(l);
  if forall d: Cluster do !active[l].waiting[d] end then
    Respond(l);
  end;
end;

-- Port adapter

procedure Collect(l: Line; dirty: boolean; fresh: boolean);
begin
  assert !active[l].has_data "two data responses in one snoop round";
  active[l].has_data := true;
  active[l].dirty := dirty;
  active[l].fresh := fresh;
  active[l].line.valid := true;
  active[l].line.fresh := fresh;
end;

procedure Answered(l: Line; c: Cluster);
begin
  active[l].waiting[c] := false;
  if forall d: Cluster do !active[l].waiting[d] end then
    Respond(l);
  end;
end;

procedure SnoopResponse(c: Cluster; l: Line; op: SnoopOp; admitted: boolean);
begin
  if !(active[l].busy & active[l].waiting[c]) then
    error "unexpected snoop response";
  end;

  -- Write-back crossing. The write-back joined its chain when its data
  -- arrived, but the port sees it as admitted only once its slot came, and
  -- either may be the case at the answer. Only one not yet admitted is
  -- superseded. An admitted one keeps its place and updates the filter, but
  -- its data is stale from here on and is never written.
  if buffer[c][l].held & !buffer[c][l].superseded & !buffer[c][l].stale then
    assert buffer[c][l].arrived "crossing checked before the write data was in";
    if op = SnpShared then
      Collect(l, false, buffer[c][l].fresh);
    else
      Collect(l, true, buffer[c][l].fresh);
      if admitted then
        buffer[c][l].stale := true;
      else
        buffer[c][l].superseded := true;
      end;
      undefine buffer[c][l].fresh;
    end;
  end;

  Answered(l, c);
end;

procedure SnoopData(c: Cluster; l: Line; dirty: boolean; fresh: boolean);
begin
  if !(active[l].busy & active[l].waiting[c]) then
    error "unexpected snoop data";
  end;
  assert !(buffer[c][l].held & !buffer[c][l].superseded) "snoop data beside a live write-back";
  Collect(l, dirty, fresh);
  Answered(l, c);
end;

procedure CompAck(c: Cluster; l: Line);
begin
  if !(active[l].busy & active[l].acking) then
    error "unexpected CompAck";
  elsif active[l].requester != c then
    error "CompAck from the wrong cluster";
  end;
  Finish(l);
end;

-- Messages of different lines commute at the home, so a message only has to
-- queue behind one of its own line. Everything else goes straight through,
-- which keeps the state count down without losing any order that matters.
function ResponseQueued(c: Cluster; l: Line): boolean;
begin
  for i: 0..QUEUE_DEPTH-1 do
    if i < cluster_response[c].count then
      if cluster_response[c].entry[i].line = l then
        return true;
      end;
    end;
  end;
  return false;
end;

function DataQueued(c: Cluster; l: Line): boolean;
begin
  for i: 0..DATA_DEPTH-1 do
    if i < cluster_data[c].count then
      if cluster_data[c].entry[i].line = l then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure SendCompAck(c: Cluster; l: Line);
begin
  if !ResponseQueued(c, l) then
    CompAck(c, l);
  else
    PushClusterResponse(cluster_response[c], true, SnpShared, l);
  end;
end;

-- A response without data waits while a write-back of the same line from
-- that cluster is still short of its data beats.
function Held(c: Cluster; l: Line): boolean;
begin
  return buffer[c][l].held & !buffer[c][l].superseded & !buffer[c][l].arrived;
end;

-- Checks

-- Progress: every request is queued, active or answered, and every message
-- the home waits for is on its way. Each channel always drains, so with this
-- nothing can wait for ever.

function InChain(l: Line; c: Cluster): boolean;
begin
  for i: 0..CHAIN_DEPTH-1 do
    if i < chain[l].count then
      if chain[l].entry[i].op != BackInvalidate then
        if chain[l].entry[i].requester = c then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function ToCluster(c: Cluster; l: Line): boolean;
begin
  for i: 0..QUEUE_DEPTH-1 do
    if i < home_response[c].count then
      if home_response[c].entry[i].line = l then
        return true;
      end;
    end;
    if i < home_data[c].count then
      if home_data[c].entry[i].line = l then
        return true;
      end;
    end;
  end;
  return false;
end;

function SnoopPending(c: Cluster; l: Line): boolean;
begin
  for i: 0..QUEUE_DEPTH-1 do
    if i < snoops[c].count then
      if snoops[c].entry[i].line = l then
        return true;
      end;
    end;
  end;
  return ResponseQueued(c, l) | DataQueued(c, l);
end;

function Accounted(c: Cluster): boolean;
var l: Line;
begin
  if isundefined(request[c].op) then
    return true;
  end;
  l := request[c].line;
  if InChain(l, c) | ToCluster(c, l) then
    return true;
  end;
  if active[l].busy then
    if active[l].op != BackInvalidate then
      if active[l].requester = c then
        return true;
      end;
    end;
  end;
  return buffer[c][l].held & !buffer[c][l].arrived & DataQueued(c, l);
end;

function Awaited(l: Line): boolean;
var r: Cluster;
begin
  if !active[l].busy then
    return true;
  end;
  if active[l].acking then
    r := active[l].requester;
    return ToCluster(r, l) | ResponseQueued(r, l);
  end;
  for c: Cluster do
    if active[l].waiting[c] & !SnoopPending(c, l) then
      return false;
    end;
  end;
  return true;
end;

-- A copy that is still accountable for the latest data
function Custodian(l: Line): boolean;
begin
  for c: Cluster do
    if Dirty(cache[c][l].state) & cache[c][l].fresh then
      return true;
    end;
    if buffer[c][l].held & buffer[c][l].arrived & !buffer[c][l].superseded
       & !buffer[c][l].stale then
      if buffer[c][l].fresh then
        return true;
      end;
    end;
    for i: 0..DATA_DEPTH-1 do
      if i < cluster_data[c].count then
        if cluster_data[c].entry[i].line = l & cluster_data[c].entry[i].dirty
           & cluster_data[c].entry[i].fresh then
          return true;
        end;
      end;
    end;
    for i: 0..QUEUE_DEPTH-1 do
      if i < home_data[c].count then
        if home_data[c].entry[i].line = l & home_data[c].entry[i].state = UD
           & home_data[c].entry[i].fresh then
          return true;
        end;
      end;
    end;
  end;
  if active[l].has_data then
    if active[l].dirty & active[l].fresh then
      return true;
    end;
  end;
  return false;
end;

function BackInvalidateTarget(c: Cluster; l: Line): boolean;
begin
  for i: 0..CHAIN_DEPTH-1 do
    if i < chain[l].count then
      if chain[l].entry[i].op = BackInvalidate & chain[l].entry[i].targets[c] then
        return true;
      end;
    end;
  end;
  return false;
end;

function Tracked(c: Cluster; l: Line): boolean;
begin
  if filter[l].valid & filter[l].present[c] then
    return true;
  end;
  if active[l].waiting[c] then
    return true;
  end;
  return BackInvalidateTarget(c, l);
end;

function RecordedOwner(c: Cluster; l: Line): boolean;
begin
  if IsOwner(l, c) | active[l].waiting[c] then
    return true;
  end;
  return BackInvalidateTarget(c, l);
end;

startstate
begin
  requests := 0;
  for c: Cluster do
    for l: Line do
      cache[c][l].state := I;
      undefine cache[c][l].fresh;
      undefine buffer[c][l];
      buffer[c][l].held := false;
    end;
    undefine request[c];
    undefine snoops[c];
    snoops[c].count := 0;
    undefine cluster_response[c];
    cluster_response[c].count := 0;
    undefine cluster_data[c];
    cluster_data[c].count := 0;
    undefine home_response[c];
    home_response[c].count := 0;
    undefine home_data[c];
    home_data[c].count := 0;
  end;
  for l: Line do
    filter[l].valid := false;
    for c: Cluster do
      filter[l].present[c] := false;
    end;
    undefine filter[l].owner;
    memory[l] := true;
    undefine chain[l];
    chain[l].count := 0;
    active[l].busy := false;
    Finish(l);
  end;
end;

-- Cluster requests and local actions

function Idle(c: Cluster): boolean;
begin
  return isundefined(request[c].op);
end;

-- One request per cluster and two in the whole system keep the run inside
-- five minutes. A back-invalidation can still run beside both.
function CanRequest(c: Cluster): boolean;
begin
  return requests < REQUESTS & Idle(c);
end;

function Pending(c: Cluster; l: Line; op: Opcode): boolean;
begin
  if isundefined(request[c].op) then
    return false;
  end;
  return request[c].op = op & request[c].line = l;
end;

function Expects(c: Cluster; l: Line): boolean;
begin
  if isundefined(request[c].op) then
    return false;
  end;
  return request[c].line = l;
end;

ruleset c: Cluster; l: Line do
  alias line: cache[c][l] do

  rule "ReadShared"
    CanRequest(c) & line.state = I
  ==>
  begin
    Issue(c, l, ReadShared);
  end;

  rule "ReadUnique"
    CanRequest(c) & line.state = I
  ==>
  begin
    Issue(c, l, ReadUnique);
  end;

  rule "CleanUnique"
    CanRequest(c) & (line.state = SC | line.state = SD)
  ==>
  begin
    Issue(c, l, CleanUnique);
  end;

  -- A cluster holding the line SD or UD uses CleanUnique instead. The home
  -- treats an SC requester like one in I, so only I is tried here.
  rule "MakeUnique"
    MAKE_UNIQUE & CanRequest(c) & line.state = I
  ==>
  begin
    Issue(c, l, MakeUnique);
  end;

  rule "WriteBackFull"
    CanRequest(c) & Dirty(line.state)
  ==>
  begin
    IssueWriteBack(c, l, WriteBackFull, I);
  end;

  rule "WriteCleanFull"
    WRITE_CLEAN & CanRequest(c) & Dirty(line.state)
  ==>
  begin
    if line.state = UD then
      IssueWriteBack(c, l, WriteCleanFull, UC);
    else
      IssueWriteBack(c, l, WriteCleanFull, SC);
    end;
  end;

  rule "Evict"
    EVICT & CanRequest(c) & (line.state = UC | line.state = SC)
  ==>
  begin
    line.state := I;
    undefine line.fresh;
    Issue(c, l, Evict);
  end;

  -- Issued from SC only, because the home treats a requester in I the same
  rule "CleanShared"
    CLEAN_SHARED & CanRequest(c) & line.state = SC
  ==>
  begin
    Issue(c, l, CleanShared);
  end;

  rule "silent eviction"
    Idle(c) & (line.state = UC | line.state = SC | line.state = UCE)
  ==>
  begin
    line.state := I;
    undefine line.fresh;
  end;

  rule "store"
    Idle(c) & (line.state = UC | line.state = UCE | line.state = UD)
  ==>
  begin
    Store(c, l);
  end;

  end;
end;

-- Cluster receives

ruleset c: Cluster do

  -- A crossing answer may find its write-back admitted or not
  ruleset admitted: boolean do
    rule "snoop"
      snoops[c].count > 0
    ==>
    var l: Line;
        op: SnoopOp;
        s: CacheState;
        fresh: boolean;
        data: boolean;
        dirty: boolean;
    begin
      l := snoops[c].entry[0].line;
      op := snoops[c].entry[0].op;
      s := cache[c][l].state;
      PopSnoop(snoops[c]);

      for i: 0..QUEUE_DEPTH-1 do
        if i < home_response[c].count then
          if home_response[c].entry[i].line = l
             & (home_response[c].entry[i].kind = CompUnique | home_response[c].entry[i].kind = CompUniqueEmpty) then
            error "snoop overtook a dataless grant";
          end;
        end;
        if i < home_data[c].count then
          if home_data[c].entry[i].line = l then
            error "snoop overtook a data grant";
          end;
        end;
      end;

      -- Answer and next state
      dirty := Dirty(s) & op != SnpShared;
      data := Dirty(s) | (s = UC & op != SnpCleanInvalid);
      if HasData(s) then
        fresh := cache[c][l].fresh;
      end;
      if op != SnpShared | s = UCE | s = I then
        cache[c][l].state := I;
        undefine cache[c][l].fresh;
      elsif Dirty(s) then
        cache[c][l].state := SD;
      elsif s = UC then
        cache[c][l].state := SC;
      end;

      -- While its write-back of the line is in flight the cluster answers
      -- without data, and the port supplies the buffered line instead.
      if Pending(c, l, WriteBackFull) | Pending(c, l, WriteCleanFull) then
        data := false;
      end;

      if data then
        if !DataQueued(c, l) then
          SnoopData(c, l, dirty, fresh);
        else
          PushClusterData(cluster_data[c], true, dirty, fresh, l);
        end;
      else
        if !ResponseQueued(c, l) & !Held(c, l) then
          SnoopResponse(c, l, op, admitted);
        else
          PushClusterResponse(cluster_response[c], false, op, l);
        end;
      end;
    end;
  end;

  rule "grant"
    home_response[c].count > 0
  ==>
  var l: Line;
      kind: GrantKind;
      state: CacheState;
      op: Opcode;
  begin
    l := home_response[c].entry[0].line;
    kind := home_response[c].entry[0].kind;
    state := home_response[c].entry[0].state;
    PopGrant(home_response[c]);
    if !Expects(c, l) then
      error "grant with no request";
    end;
    op := request[c].op;
    alias line: cache[c][l] do
      switch kind
      case Comp:
        if op != WriteBackFull & op != WriteCleanFull & op != Evict & op != CleanShared then
          error "Comp for a request that needs a grant";
        end;
      -- A later snoop can overtake this response, so it may only lower the
      -- state the cluster holds now.
      case CompClean:
        if op != WriteCleanFull then
          error "WriteCleanFull grant for the wrong request";
        end;
        if state = I | line.state = I then
          line.state := I;
          undefine line.fresh;
        elsif state = SC then
          line.state := SC;
        end;
      case CompUnique:
        if op != CleanUnique then
          error "unique grant for the wrong request";
        elsif line.state != SC & line.state != SD then
          error "dataless unique grant to a cluster without the line";
        elsif line.state = SD & state != UD then
          error "dataless grant of UC to a dirty copy";
        end;
        line.state := state;
        SendCompAck(c, l);
      case CompUniqueEmpty:
        if op != MakeUnique then
          error "UCE grant for the wrong request";
        elsif line.state != I & line.state != SC then
          error "UCE grant to a cluster holding the line";
        end;
        line.state := UCE;
        undefine line.fresh;
        SendCompAck(c, l);
      end;
    end;
    undefine request[c];
    requests := requests - 1;
  end;

  rule "data"
    home_data[c].count > 0
  ==>
  var l: Line;
  begin
    l := home_data[c].entry[0].line;
    if !Expects(c, l) then
      error "data with no request";
    elsif request[c].op != ReadShared & request[c].op != ReadUnique
          & request[c].op != CleanUnique then
      error "data for a dataless request";
    elsif cache[c][l].state != I then
      error "data to a cluster that still holds the line";
    end;
    cache[c][l].state := home_data[c].entry[0].state;
    cache[c][l].fresh := home_data[c].entry[0].fresh;
    undefine request[c];
    requests := requests - 1;
    SendCompAck(c, l);
    PopHomeData(home_data[c]);
  end;

end;

-- Port adapter and home

ruleset c: Cluster do

  -- A write-back joins its line's chain once its data is in the buffer
  rule "write data arrives"
    cluster_data[c].count > 0 & !cluster_data[c].entry[0].snoop
  ==>
  var l: Line;
  begin
    l := cluster_data[c].entry[0].line;
    assert buffer[c][l].held & !buffer[c][l].arrived "write data without a write-back";
    buffer[c][l].arrived := true;
    buffer[c][l].fresh := cluster_data[c].entry[0].fresh;
    Join(l, buffer[c][l].op, c);
    PopClusterData(cluster_data[c]);
  end;

  rule "snoop data arrives"
    cluster_data[c].count > 0 & cluster_data[c].entry[0].snoop
  ==>
  var l: Line;
      dirty: boolean;
      fresh: boolean;
  begin
    l := cluster_data[c].entry[0].line;
    dirty := cluster_data[c].entry[0].dirty;
    fresh := cluster_data[c].entry[0].fresh;
    PopClusterData(cluster_data[c]);
    SnoopData(c, l, dirty, fresh);
  end;

  -- A crossing answer may find its write-back admitted or not
  ruleset admitted: boolean do
    rule "snoop response arrives"
      cluster_response[c].count > 0 & !cluster_response[c].entry[0].ack
      & !Held(c, cluster_response[c].entry[0].line)
    ==>
    var l: Line;
        op: SnoopOp;
    begin
      l := cluster_response[c].entry[0].line;
      op := cluster_response[c].entry[0].op;
      PopClusterResponse(cluster_response[c]);
      SnoopResponse(c, l, op, admitted);
    end;
  end;

  rule "CompAck arrives"
    cluster_response[c].count > 0 & cluster_response[c].entry[0].ack
  ==>
  var l: Line;
  begin
    l := cluster_response[c].entry[0].line;
    PopClusterResponse(cluster_response[c]);
    CompAck(c, l);
  end;

end;

ruleset l: Line do
  rule "lookup"
    !active[l].busy & chain[l].count > 0
  ==>
  begin
    Lookup(l);
  end;
end;

-- Properties

-- One pass over the copies of a line, so the check stays cheap per state
function Coherent(l: Line): boolean;
var copies: 0..3;
    unique: 0..3;
    dirty: 0..3;
    s: CacheState;
begin
  copies := 0;
  unique := 0;
  dirty := 0;
  for c: Cluster do
    s := cache[c][l].state;
    if s != I then
      copies := copies + 1;
      if s = UD | s = UC | s = UCE then
        unique := unique + 1;
      end;
      if Dirty(s) then
        dirty := dirty + 1;
      end;
      if !Tracked(c, l) then
        error "filter presence does not cover a copy";
      end;
      if s != SC & !RecordedOwner(c, l) then
        error "a unique or dirty copy is not the recorded owner";
      end;
      if HasData(s) & !cache[c][l].fresh then
        error "a readable copy is stale";
      end;
    end;
  end;
  if unique > 0 & copies > 1 then
    error "a unique copy is not the only copy";
  end;
  if dirty > 1 then
    error "two dirty owners";
  end;
  if !memory[l] & !Custodian(l) then
    error "the latest data is lost";
  end;
  return true;
end;

invariant "single writer or many readers, one dirty owner, presence covers copies, latest data kept"
  forall l: Line do Coherent(l) end;

invariant "nothing anyone waits for is lost"
  forall c: Cluster do Accounted(c) end
  & forall l: Line do Awaited(l) end;

-- Races the run must reach

cover "WriteBackFull superseded by a snoop"
  exists c: Cluster do exists l: Line do
    buffer[c][l].held & buffer[c][l].superseded & buffer[c][l].op = WriteBackFull
  end end;

-- The two covers of left-out requests are met at once when those are off
cover "WriteCleanFull superseded by a snoop"
  !WRITE_CLEAN | exists c: Cluster do exists l: Line do
    buffer[c][l].held & buffer[c][l].superseded & buffer[c][l].op = WriteCleanFull
  end end;

cover "SnpShared meets a live write-back"
  exists c: Cluster do exists l: Line do
    snoops[c].count > 0 & snoops[c].entry[0].op = SnpShared
    & snoops[c].entry[0].line = l & buffer[c][l].held & !buffer[c][l].superseded
  end end;

cover "snoop response held for write data"
  exists c: Cluster do cluster_response[c].count > 0 end;

cover "CleanUnique served as ReadUnique"
  exists l: Line do
    active[l].busy & active[l].op = ReadUnique & Pending(active[l].requester, l, CleanUnique)
  end;

cover "CleanShared invalidates a cluster with a CleanUnique"
  !CLEAN_SHARED | exists l: Line do
    active[l].busy & active[l].op = CleanShared
    & exists c: Cluster do active[l].waiting[c] & Pending(c, l, CleanUnique) end
  end;

cover "back-invalidation of a cluster with a CleanUnique"
  exists l: Line do
    active[l].busy & active[l].op = BackInvalidate
    & exists c: Cluster do active[l].waiting[c] & Pending(c, l, CleanUnique) end
  end;

cover "back-invalidation waits behind an active entry"
  exists l: Line do
    active[l].busy & chain[l].count > 0 & chain[l].entry[0].op = BackInvalidate
  end;

cover "invalidating snoop meets an admitted write-back"
  exists c: Cluster do exists l: Line do
    buffer[c][l].held & buffer[c][l].stale
  end end;

cover "line handed to a waiting entry"
  exists l: Line do chain[l].count > 0 & chain[l].entry[0].line.valid end;

cover "back-invalidation holds the line of the entry ahead"
  exists l: Line do
    active[l].busy & active[l].op = BackInvalidate & active[l].line.valid & !active[l].has_data
  end;

cover "snoop round open beside a passed line"
  exists l: Line do
    active[l].busy & active[l].op != BackInvalidate & active[l].line.valid
    & !active[l].has_data & !active[l].acking
    & exists c: Cluster do active[l].waiting[c] end
  end;

cover "admitted write-back crossed by a back-invalidation"
  exists c: Cluster do exists l: Line do
    active[l].busy & active[l].op = BackInvalidate & buffer[c][l].held & buffer[c][l].stale
  end end;
