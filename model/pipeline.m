-- Slope-HN tracker and lookup pipeline, cycle by cycle: one filter set and one SLC set

const
  -- Cycles without an admission after each admission. The scheduler admits
  -- one transaction per 8-cycle slot, so any value up to 7 keeps every
  -- timing the design can produce. We run 1, the cheapest value we found.
  ADMIT_GAP: 1;

type
  Entry: scalarset(3);
  Line: scalarset(3);
  Cluster: scalarset(2);
  Way: 0..1;

  Op: enum { ReadShared, WriteBack };
  Phase: enum { Free, Wait, Ready, Pipe, Hold, Write, Retire };
  BiPhase: enum { NoBi, BiWait, BiRun };

  -- Predecessor in a line chain: an entry's own line work or its back-invalidation
  Link: record
    entry: Entry;
    bi: boolean;
  end;

  FilterWay: record
    valid: boolean;
    line: Line;
    present: array [Cluster] of boolean;
  end;

  TagWay: record
    valid: boolean;
    line: Line;
  end;

  SetView: record
    filter: array [Way] of FilterWay;
    slc: array [Way] of TagWay;
  end;

  Stage: record
    valid: boolean;
    entry: Entry;
    view: SetView;
  end;

  -- A line value held by an item, and whether it is still the newest
  Value: record
    valid: boolean;
    fresh: boolean;
  end;

  TrackerEntry: record
    phase: Phase;
    line: Line;
    op: Op;
    requester: Cluster;
    pred: Link;
    data: Value;
    slc_way: Way;
    met_bi: boolean;
    bi: BiPhase;
    bi_line: Line;
    bi_targets: array [Cluster] of boolean;
    bi_pred: Link;
    bi_way: Way;
    bi_data: Value;
  end;

  Admission: record
    valid: boolean;
    entry: Entry;
    line: Line;
    op: Op;
    requester: Cluster;
  end;

  Completion: record
    valid: boolean;
    entry: Entry;
    bi: boolean;
  end;

var
  tracker: array [Entry] of TrackerEntry;
  older: array [Entry] of array [Entry] of boolean;
  filter: array [Way] of FilterWay;
  slc: array [Way] of TagWay;
  stage0: Stage;
  stage1: Stage;
  stage2: Stage;
  holder: array [Line] of array [Cluster] of boolean;
  -- The SLC or DRAM holds the newest value of the line
  current: array [Line] of boolean;

  -- Inputs of the current cycle, cleared before the cycle ends
  admit: Admission;
  finish: Completion;
  written: Completion;
  since_admit: 0..ADMIT_GAP;

-- Tracker queries

function OwnLive(e: Entry): boolean;
begin
  return tracker[e].phase != Free & tracker[e].phase != Retire;
end;

-- Still on its chain but done with the line, waiting for its SLC write
function Writing(e: Entry): boolean;
begin
  return tracker[e].phase = Write;
end;

-- An older entry on the line still owes its SLC write
function WriteOwed(e: Entry; l: Line): boolean;
begin
  for f: Entry do
    if Writing(f) & tracker[f].line = l & older[f][e] then
      return true;
    end;
  end;
  return false;
end;

function BiLive(e: Entry): boolean;
begin
  return tracker[e].phase != Free & tracker[e].bi != NoBi;
end;

function Passed(e: Entry): boolean;
begin
  return tracker[e].phase = Hold;
end;

-- A write makes every other value of its line stale
procedure Supersede(l: Line);
begin
  current[l] := false;
  for f: Entry do
    if OwnLive(f) & tracker[f].line = l & tracker[f].data.valid then
      tracker[f].data.fresh := false;
    end;
    if BiLive(f) & tracker[f].bi_line = l & tracker[f].bi_data.valid then
      tracker[f].bi_data.fresh := false;
    end;
  end;
end;

function Points(p: Link; e: Entry; bi: boolean): boolean;
begin
  if isundefined(p.entry) then
    return false;
  end;
  return p.entry = e & p.bi = bi;
end;

function HasSuccessor(e: Entry; bi: boolean): boolean;
begin
  for f: Entry do
    if OwnLive(f) & Points(tracker[f].pred, e, bi) then
      return true;
    end;
    if BiLive(f) & Points(tracker[f].bi_pred, e, bi) then
      return true;
    end;
  end;
  return false;
end;

function Finishing(e: Entry; bi: boolean): boolean;
begin
  if !finish.valid then
    return false;
  end;
  return finish.entry = e & finish.bi = bi;
end;

function Pinned(w: Way): boolean;
begin
  for f: Entry do
    if OwnLive(f) & !isundefined(tracker[f].slc_way) then
      if tracker[f].slc_way = w then
        return true;
      end;
    end;
    if BiLive(f) & !isundefined(tracker[f].bi_way) then
      if tracker[f].bi_way = w then
        return true;
      end;
    end;
  end;
  return false;
end;

function HasWaiter(l: Line): boolean;
begin
  for f: Entry do
    if tracker[f].phase = Wait & tracker[f].line = l then
      return true;
    end;
  end;
  return false;
end;

-- Set comparison that ignores the fields of invalid ways

function SameFilterWay(a: FilterWay; b: FilterWay): boolean;
begin
  if a.valid != b.valid then
    return false;
  end;
  if !a.valid then
    return true;
  end;
  if a.line != b.line then
    return false;
  end;
  return forall d: Cluster do a.present[d] = b.present[d] end;
end;

function SameTagWay(a: TagWay; b: TagWay): boolean;
begin
  if a.valid != b.valid then
    return false;
  end;
  if !a.valid then
    return true;
  end;
  return a.line = b.line;
end;

function SameView(a: SetView; b: SetView): boolean;
begin
  return forall w: Way do
    SameFilterWay(a.filter[w], b.filter[w]) & SameTagWay(a.slc[w], b.slc[w])
  end;
end;

procedure FreeEntry(e: Entry);
begin
  undefine tracker[e];
  tracker[e].phase := Free;
  tracker[e].bi := NoBi;
  tracker[e].data.valid := false;
  tracker[e].bi_data.valid := false;
  for f: Entry do
    older[e][f] := false;
    older[f][e] := false;
  end;
end;

procedure ClearStage(var s: Stage);
begin
  undefine s;
  s.valid := false;
end;

procedure ClearInputs();
begin
  undefine admit;
  admit.valid := false;
  undefine finish;
  finish.valid := false;
  undefine written;
  written.valid := false;
end;

-- Fields that no rule reads again are cleared, so that states which differ
-- only in them merge. An entry past lookup is never ordered against an entry
-- of another line again, and an entry that only waits for its
-- back-invalidation is done with its own line.
procedure ClearDeadFields();
begin
  for e: Entry do
    if tracker[e].phase = Hold | tracker[e].phase = Write | tracker[e].phase = Retire then
      undefine tracker[e].met_bi;
      for f: Entry do
        if tracker[e].phase = Retire | tracker[f].phase = Free | tracker[f].phase = Retire then
          older[e][f] := false;
        elsif tracker[f].line != tracker[e].line then
          older[e][f] := false;
        end;
      end;
    end;
    if tracker[e].phase = Retire then
      undefine tracker[e].line;
      undefine tracker[e].op;
      undefine tracker[e].requester;
      undefine tracker[e].pred;
    end;
  end;
end;

-- One clock cycle. Every decision below is taken from the registers as they
-- stand at the start of the cycle, and all of them are written at its end.
procedure Cycle();
var
  e2: Entry;
  fw_valid: boolean;
  fw_way: Way;
  fw_value: FilterWay;
  sw_valid: boolean;
  sw_way: Way;
  sw_value: TagWay;
  hit: boolean;
  way: Way;
  found: boolean;
  slc_way: Way;
  victim_valid: boolean;
  victim: Line;
  targets: array [Cluster] of boolean;
  passed: Entry;
  bi_pred: Link;
  bi_way: Way;
  blocked: array [Way] of boolean;
  relink_valid: boolean;
  relink: Entry;
  release_own: array [Entry] of boolean;
  release_bi: array [Entry] of boolean;
  tail: Link;
  issue_valid: boolean;
  issue: Entry;
  before: SetView;
  drop0: boolean;
  drop1: boolean;
  n: Entry;
begin
  fw_valid := false;
  sw_valid := false;
  victim_valid := false;
  relink_valid := false;
  undefine passed;
  for w: Way do
    before.filter[w] := filter[w];
    before.slc[w] := slc[w];
  end;

  -- Stage 2: compare, choose victims and compute the new set state
  if stage2.valid then
    e2 := stage2.entry;
    alias t: tracker[e2]; l: tracker[e2].line; r: tracker[e2].requester do

    if !SameView(stage2.view, before) then
      error "lookup used an old copy of the set";
    end;
    if !isundefined(t.pred.entry) then
      error "lookup of an entry that still waits";
    end;
    for f: Entry do
      if f != e2 & OwnLive(f) & !Writing(f) & tracker[f].line = l then
        if Passed(f) then
          error "two entries on one line past lookup";
        elsif older[f][e2] then
          error "lookup out of admission order";
        end;
      end;
      if BiLive(f) & tracker[f].bi_line = l then
        error "access to a line ahead of its back-invalidation";
      end;
    end;

    -- Filter
    hit := false;
    for w: Way do
      if filter[w].valid & filter[w].line = l then
        hit := true;
        way := w;
      end;
    end;

    if hit then
      fw_valid := true;
      fw_way := way;
      fw_value := filter[way];
      fw_value.present[r] := (t.op = ReadShared);
      if forall d: Cluster do !fw_value.present[d] end then
        undefine fw_value;
        fw_value.valid := false;
        for d: Cluster do
          fw_value.present[d] := false;
        end;
      end;
    elsif t.op = ReadShared then
      -- First invalid way, else the first way in replacement order whose line
      -- has no waiting entry
      found := false;
      for w: Way do
        if !found & !filter[w].valid then
          found := true;
          way := w;
        end;
      end;
      for w: Way do
        if !found & !HasWaiter(filter[w].line) then
          found := true;
          way := w;
          victim_valid := true;
          victim := filter[w].line;
          for d: Cluster do
            targets[d] := filter[w].present[d];
          end;
        end;
      end;
      assert found "no filter way can be replaced";
      fw_valid := true;
      fw_way := way;
      fw_value.valid := true;
      fw_value.line := l;
      for d: Cluster do
        fw_value.present[d] := (d = r);
      end;
    end;

    -- The back-invalidation may write the victim line into its SLC way, so
    -- that way is pinned from this lookup and the fill below must not take it.
    undefine bi_way;
    if victim_valid then
      for w: Way do
        if slc[w].valid & slc[w].line = victim then
          bi_way := w;
        end;
      end;
    end;

    -- SLC: a hit pins its way, and a miss fills an unpinned way if one is left
    hit := false;
    for w: Way do
      if slc[w].valid & slc[w].line = l then
        hit := true;
        way := w;
      end;
    end;
    for w: Way do
      blocked[w] := Pinned(w);
    end;
    if !isundefined(bi_way) then
      blocked[bi_way] := true;
    end;
    if hit then
      slc_way := way;
    else
      found := false;
      for w: Way do
        if !found & !slc[w].valid & !blocked[w] then
          found := true;
          way := w;
        end;
      end;
      for w: Way do
        if !found & !blocked[w] then
          found := true;
          way := w;
        end;
      end;
      if found then
        sw_valid := true;
        sw_way := way;
        sw_value.valid := true;
        sw_value.line := l;
        slc_way := way;
      else
        undefine slc_way;
      end;
    end;

    -- Back-invalidation of the victim line. It goes behind the entry on that
    -- line that has passed lookup, unless that entry finishes in this cycle.
    if victim_valid then
      undefine bi_pred;
      for f: Entry do
        if Passed(f) & tracker[f].line = victim then
          passed := f;
          if !Finishing(f, false) then
            bi_pred.entry := f;
            bi_pred.bi := false;
          end;
        end;
      end;

      -- The entry that follows on the victim line has not passed lookup and
      -- is sent back to wait behind the back-invalidation.
      for f: Entry do
        if OwnLive(f) & !Passed(f) & !Writing(f) & tracker[f].line = victim then
          if isundefined(passed) then
            if isundefined(tracker[f].pred.entry) then
              relink_valid := true;
              relink := f;
            end;
          elsif Points(tracker[f].pred, passed, false) then
            relink_valid := true;
            relink := f;
          end;
        end;
      end;
    end;

    end;
  end;

  -- Completions release their successors
  for f: Entry do
    release_own[f] := false;
    release_bi[f] := false;
  end;
  if finish.valid then
    for f: Entry do
      if OwnLive(f) & Points(tracker[f].pred, finish.entry, finish.bi) then
        release_own[f] := true;
      end;
      if BiLive(f) & Points(tracker[f].bi_pred, finish.entry, finish.bi) then
        release_bi[f] := true;
      end;
    end;
  end;

  -- Admission compare against every live line and back-invalidation line.
  -- An item that finishes with the line in this cycle releases only the
  -- successors it already has, so the compare must not match it.
  undefine tail;
  if admit.valid then
    for f: Entry do
      if OwnLive(f) & !Writing(f) & tracker[f].line = admit.line
         & !HasSuccessor(f, false) & !Finishing(f, false) then
        tail.entry := f;
        tail.bi := false;
      end;
      if BiLive(f) & tracker[f].bi_line = admit.line & !HasSuccessor(f, true)
         & !Finishing(f, true) then
        tail.entry := f;
        tail.bi := true;
      end;
    end;

    -- A new entry on the line that stage 2 evicts in this same cycle goes
    -- behind the new back-invalidation, which the compare cannot see yet.
    if victim_valid then
      if admit.line = victim & exists d: Cluster do targets[d] end then
        if isundefined(tail.entry) then
          tail.entry := e2;
          tail.bi := true;
        elsif !isundefined(passed) then
          if Points(tail, passed, false) then
            tail.entry := e2;
            tail.bi := true;
          end;
        end;
      end;
    end;
  end;

  -- Oldest released entry goes into stage 0
  issue_valid := false;
  for f: Entry do
    if tracker[f].phase = Ready then
      if !issue_valid then
        issue_valid := true;
        issue := f;
      elsif older[f][issue] then
        issue := f;
      end;
    end;
  end;

  -- End of cycle: completions. A finishing item passes the line it holds to
  -- the items it releases, and an item that gets nothing keeps its own.
  if finish.valid then
    alias t: tracker[finish.entry] do
    if !finish.bi & t.op = ReadShared then
      if t.data.valid then
        if !t.data.fresh then
          error "an entry answered with a stale passed line";
        end;
      else
        if !current[t.line] then
          error "an entry read a stale line from the SLC or DRAM";
        end;
        t.data.valid := true;
        t.data.fresh := true;
      end;
    end;
    for f: Entry do
      if finish.bi then
        if t.bi_data.valid then
          if release_own[f] then
            tracker[f].data := t.bi_data;
          end;
          if release_bi[f] then
            tracker[f].bi_data := t.bi_data;
          end;
        end;
      elsif t.data.valid then
        if release_own[f] then
          tracker[f].data := t.data;
        end;
        if release_bi[f] then
          tracker[f].bi_data := t.data;
        end;
      end;
    end;
    if finish.bi then
      if !isundefined(t.bi_way) then
        if !(slc[t.bi_way].valid & slc[t.bi_way].line = t.bi_line) then
          error "back-invalidation data would land in another line's way";
        end;
      end;
      for d: Cluster do
        if t.bi_targets[d] then
          holder[t.bi_line][d] := false;
        end;
      end;
      t.bi := NoBi;
      undefine t.bi_line;
      undefine t.bi_targets;
      undefine t.bi_pred;
      undefine t.bi_way;
      undefine t.bi_data;
      t.bi_data.valid := false;
    elsif t.op = WriteBack then
      t.phase := Write;
    else
      holder[t.line][t.requester] := true;
      t.phase := Retire;
      undefine t.slc_way;
      undefine t.data;
      t.data.valid := false;
    end;
    end;
  end;

  -- A write-back's SLC write lands after its hand-over, in chain order
  if written.valid then
    alias t: tracker[written.entry] do
    if !isundefined(t.slc_way) then
      if !(slc[t.slc_way].valid & slc[t.slc_way].line = t.line) then
        error "entry data would land in another line's way";
      end;
    end;
    current[t.line] := t.data.fresh;
    t.phase := Retire;
    undefine t.slc_way;
    undefine t.data;
    t.data.valid := false;
    end;
  end;

  for f: Entry do
    if release_own[f] then
      tracker[f].phase := Ready;
      undefine tracker[f].pred;
    end;
    if release_bi[f] then
      tracker[f].bi := BiRun;
      undefine tracker[f].bi_pred;
    end;
  end;

  -- End of cycle: admission
  if admit.valid then
    n := admit.entry;
    tracker[n].line := admit.line;
    tracker[n].op := admit.op;
    tracker[n].requester := admit.requester;
    tracker[n].bi := NoBi;
    undefine tracker[n].data;
    tracker[n].data.valid := false;
    undefine tracker[n].bi_data;
    tracker[n].bi_data.valid := false;
    if isundefined(tail.entry) then
      tracker[n].phase := Ready;
      tracker[n].met_bi := false;
    else
      tracker[n].phase := Wait;
      tracker[n].pred := tail;
      tracker[n].met_bi := tail.bi;
    end;
    for f: Entry do
      older[f][n] := f != n & tracker[f].phase != Free;
      older[n][f] := false;
    end;
    if admit.op = WriteBack then
      holder[admit.line][admit.requester] := false;
    end;
  end;

  -- End of cycle: stage 2 results
  if fw_valid then
    filter[fw_way] := fw_value;
  end;
  if sw_valid then
    slc[sw_way] := sw_value;
  end;

  drop0 := false;
  drop1 := false;
  if stage2.valid then
    alias t: tracker[e2] do
    t.phase := Hold;
    if t.op = WriteBack then
      Supersede(t.line);
      t.data.valid := true;
      t.data.fresh := true;
    end;
    if !isundefined(slc_way) then
      t.slc_way := slc_way;
    end;
    if victim_valid & exists d: Cluster do targets[d] end then
      t.bi_line := victim;
      for d: Cluster do
        t.bi_targets[d] := targets[d];
      end;
      if isundefined(bi_pred.entry) then
        t.bi := BiRun;
      else
        t.bi := BiWait;
        t.bi_pred := bi_pred;
      end;
      if !isundefined(bi_way) then
        t.bi_way := bi_way;
      end;
      if relink_valid then
        assert !tracker[relink].met_bi "a transaction met two back-invalidations";
        tracker[relink].met_bi := true;
        tracker[relink].phase := Wait;
        tracker[relink].pred.entry := e2;
        tracker[relink].pred.bi := true;
        drop0 := stage0.valid & stage0.entry = relink;
        drop1 := stage1.valid & stage1.entry = relink;
      end;
    end;
    end;
  end;

  -- Pipeline advance, forwarding the stage 2 write to both later lookups
  if stage1.valid & !drop1 then
    stage2 := stage1;
  else
    ClearStage(stage2);
  end;
  if stage0.valid & !drop0 then
    stage1.valid := true;
    stage1.entry := stage0.entry;
    stage1.view := before;
  else
    ClearStage(stage1);
  end;
  if fw_valid then
    if stage1.valid then
      stage1.view.filter[fw_way] := fw_value;
    end;
    if stage2.valid then
      stage2.view.filter[fw_way] := fw_value;
    end;
  end;
  if sw_valid then
    if stage1.valid then
      stage1.view.slc[sw_way] := sw_value;
    end;
    if stage2.valid then
      stage2.view.slc[sw_way] := sw_value;
    end;
  end;

  -- The re-wait compare also covers the entry chosen for stage 0 in this
  -- cycle, whose issue is then dropped.
  if issue_valid & relink_valid then
    if issue = relink then
      issue_valid := false;
    end;
  end;
  if issue_valid then
    stage0.valid := true;
    stage0.entry := issue;
    undefine stage0.view;
    tracker[issue].phase := Pipe;
  else
    ClearStage(stage0);
  end;

  if admit.valid then
    since_admit := 0;
  elsif since_admit < ADMIT_GAP then
    since_admit := since_admit + 1;
  end;

  ClearDeadFields();

  -- Retire entries that are done with their line and their back-invalidation
  for f: Entry do
    if tracker[f].phase = Retire & tracker[f].bi = NoBi then
      FreeEntry(f);
    end;
  end;

  ClearInputs();
end;

startstate
begin
  for e: Entry do
    FreeEntry(e);
  end;
  for w: Way do
    undefine filter[w];
    filter[w].valid := false;
    for d: Cluster do
      filter[w].present[d] := false;
    end;
    undefine slc[w];
    slc[w].valid := false;
  end;
  ClearStage(stage0);
  ClearStage(stage1);
  ClearStage(stage2);
  for l: Line do
    for d: Cluster do
      holder[l][d] := false;
    end;
    current[l] := true;
  end;
  since_admit := ADMIT_GAP;
  ClearInputs();
end;

-- Inputs of one cycle: at most one admission and at most one completion

function CanAdmit(n: Entry; l: Line; op: Op; r: Cluster): boolean;
begin
  if tracker[n].phase != Free | since_admit < ADMIT_GAP then
    return false;
  end;
  for f: Entry do
    if OwnLive(f) & tracker[f].line = l & tracker[f].requester = r then
      return false;
    end;
  end;
  if op = WriteBack then
    return holder[l][r];
  end;
  return !holder[l][r];
end;

function CanFinish(e: Entry; bi: boolean): boolean;
begin
  if bi then
    return tracker[e].phase != Free & tracker[e].bi = BiRun;
  end;
  if tracker[e].phase != Hold then
    return false;
  end;

  -- A read with no passed line reads the SLC only after the owed writes
  return tracker[e].op = WriteBack | tracker[e].data.valid
         | !WriteOwed(e, tracker[e].line);
end;

rule "idle cycle"
  true
==>
begin
  Cycle();
end;

ruleset n: Entry; l: Line; op: Op; r: Cluster do
  rule "admit"
    CanAdmit(n, l, op, r)
  ==>
  begin
    admit.valid := true;
    admit.entry := n;
    admit.line := l;
    admit.op := op;
    admit.requester := r;
    Cycle();
  end;
end;

ruleset e: Entry do
  rule "SLC write done"
    Writing(e) & !WriteOwed(e, tracker[e].line)
  ==>
  begin
    written.valid := true;
    written.entry := e;
    Cycle();
  end;
end;

ruleset e: Entry; bi: boolean do
  rule "finish"
    CanFinish(e, bi)
  ==>
  begin
    finish.valid := true;
    finish.entry := e;
    finish.bi := bi;
    Cycle();
  end;

  ruleset n: Entry; l: Line; op: Op; r: Cluster do
    rule "admit and finish"
      CanFinish(e, bi) & CanAdmit(n, l, op, r)
    ==>
    begin
      admit.valid := true;
      admit.entry := n;
      admit.line := l;
      admit.op := op;
      admit.requester := r;
      finish.valid := true;
      finish.entry := e;
      finish.bi := bi;
      Cycle();
    end;
  end;
end;

-- Properties

-- A waiting item must hang from a live item on its line, and its chain must
-- end at an item that can move (released, in the pipeline, holding the line
-- or back-invalidating). Together with the clock this rules out a hang.
function Anchored(e: Entry; bi: boolean): boolean;
var at: Link;
    next: Link;
    line: Line;
begin
  at.entry := e;
  at.bi := bi;
  for step: 0..5 do
    if at.bi then
      if !BiLive(at.entry) then
        return false;
      elsif tracker[at.entry].bi = BiRun then
        return true;
      end;
      line := tracker[at.entry].bi_line;
      next := tracker[at.entry].bi_pred;
    else
      if !OwnLive(at.entry) then
        return false;
      elsif tracker[at.entry].phase != Wait then
        return true;
      end;
      line := tracker[at.entry].line;
      next := tracker[at.entry].pred;
    end;

    if isundefined(next.entry) then
      return false;
    elsif next.bi then
      if !BiLive(next.entry) | tracker[next.entry].bi_line != line then
        return false;
      end;
    elsif !OwnLive(next.entry) | tracker[next.entry].line != line then
      return false;
    end;
    at := next;
  end;
  return false;
end;

invariant "every waiting entry can still be released"
  forall e: Entry do
    (tracker[e].phase = Wait -> Anchored(e, false))
    & (tracker[e].phase != Free & tracker[e].bi = BiWait -> Anchored(e, true))
  end;

invariant "a line is never in two filter ways"
  !(filter[0].valid & filter[1].valid & filter[0].line = filter[1].line);

invariant "a line is never in two SLC ways"
  !(slc[0].valid & slc[1].valid & slc[0].line = slc[1].line);

invariant "filter presence covers every copy"
  forall l: Line do
    forall d: Cluster do
      holder[l][d]
      -> (exists w: Way do filter[w].valid & filter[w].line = l & filter[w].present[d] end
          | exists f: Entry do
              BiLive(f) & tracker[f].bi_line = l & tracker[f].bi_targets[d]
            end)
    end
  end;

-- Cases the run must reach

cover "entry waits behind a back-invalidation"
  exists e: Entry do tracker[e].phase = Wait & tracker[e].pred.bi end;

cover "back-invalidation waits behind an entry"
  exists e: Entry do tracker[e].phase != Free & tracker[e].bi = BiWait end;

cover "older entry sent back behind a back-invalidation"
  exists e: Entry do
    tracker[e].phase = Wait & tracker[e].pred.bi & older[e][tracker[e].pred.entry]
  end;

cover "victim way skipped because its line has a waiting entry"
  filter[0].valid & filter[1].valid & HasWaiter(filter[0].line)
  & stage2.valid & tracker[stage2.entry].op = ReadShared
  & !(filter[0].line = tracker[stage2.entry].line | filter[1].line = tracker[stage2.entry].line);

cover "SLC way pinned for a back-invalidation"
  exists e: Entry do BiLive(e) & !isundefined(tracker[e].bi_way) end;

cover "lookup finds no SLC way to fill"
  exists e: Entry do tracker[e].phase = Hold & isundefined(tracker[e].slc_way) end;

cover "three lookups in flight"
  stage0.valid & stage1.valid & stage2.valid;

cover "lookup of an entry that holds a passed line"
  stage2.valid & tracker[stage2.entry].data.valid;

cover "back-invalidation took the line of the entry ahead"
  exists e: Entry do BiLive(e) & tracker[e].bi_data.valid end;

cover "entry sent back behind a back-invalidation keeps its line"
  exists e: Entry do tracker[e].phase = Wait & tracker[e].pred.bi & tracker[e].data.valid end;

cover "read waits for an owed SLC write"
  exists e: Entry do
    tracker[e].phase = Hold & tracker[e].op = ReadShared & !tracker[e].data.valid
    & WriteOwed(e, tracker[e].line)
  end;
