-- bhr_ncache bank pipeline

const
  SLOT_COUNT: 2;
  LINE_COUNT: 2;
  WAY_COUNT: 2;
  MSHR_COUNT: 2;
  CTX_COUNT: 2;
  BEAT_COUNT: 2;
  VERSION_MAX: 1;
  HOLD_DEPTH: 4;

type
  slot_t: scalarset(SLOT_COUNT);
  line_t: scalarset(LINE_COUNT);
  way_t: 0..WAY_COUNT-1;
  mshr_t: 0..MSHR_COUNT-1;
  mshr_ref_t: 0..MSHR_COUNT;
  mshr_count_t: 0..MSHR_COUNT;
  ctx_t: scalarset(CTX_COUNT);
  version_t: 0..VERSION_MAX;
  beat_count_t: 0..BEAT_COUNT;
  ctx_mask_t: array [ctx_t] of boolean;
  tags_t: array [way_t] of line_t;

  -- Tag and data arrays hold the line and the version of its read; valid bits are flops
  way_rec_t: record
    valid: ctx_mask_t;
    tag: line_t;
    data_line: line_t;
    data_version: version_t;
  end;

  -- An MSHR is filling, complete and waiting for its install, or failed and faulting its waiters
  mshr_state_t: enum { M_FREE, M_FILL, M_INSTALL, M_FAILED };

  mshr_rec_t: record
    state: mshr_state_t;
    line: line_t;
    blocked: ctx_mask_t;
    head: slot_t;
    tail: slot_t;
    beats: beat_count_t;
    failed: boolean;
    version: version_t;
  end;

  read_rec_t: record
    beats_left: beat_count_t;
    version: version_t;
  end;

  slot_rec_t: record
    busy: boolean;
    line: line_t;
    ctx: ctx_t;
    want: version_t;
  end;

  queue_t: record
    head: slot_t;
    tail: slot_t;
  end;

  mshr_queue_t: record
    entries: array [mshr_t] of mshr_t;
    count: mshr_count_t;
  end;

  op_kind_t: enum { K_LOOKUP, K_REISSUE, K_INSTALL };

  -- The issue stage reads the tags; compare and data (with the MSHR search) are registered
  op_t: record
    kind: op_kind_t;
    slot: slot_t;
    mshr: mshr_t;
  end;

  compare_stage_t: record
    valid: boolean;
    op: op_t;
    tags: tags_t;
  end;

  data_stage_t: record
    valid: boolean;
    op: op_t;
    hit: boolean;
    way: way_t;
    write: boolean;
    tags: tags_t;
  end;

var
  issue_valid: boolean;
  issue_op: op_t;
  compare_stage: compare_stage_t;
  data_stage: data_stage_t;
  ways: array [way_t] of way_rec_t;
  plru: array [way_t] of boolean;
  mshrs: array [mshr_t] of mshr_rec_t;
  reads: array [mshr_t] of read_rec_t;
  slots: array [slot_t] of slot_rec_t;
  next_slot: array [slot_t] of slot_t;
  replay_queue: queue_t;
  hold_queue: queue_t;
  install_queue: mshr_queue_t;
  fault_queue: mshr_queue_t;
  fault_active: boolean;
  fault_mshr: mshr_t;
  reserve_active: boolean;
  memory_version: version_t;
  ctx_version: array [ctx_t] of version_t;

-- Define the helpers

function way_present(w: way_t): boolean;
begin
  return exists c: ctx_t do ways[w].valid[c] end;
end;

function in_list(var head: slot_t; s: slot_t): boolean;
var p: slot_t; n: 0..SLOT_COUNT+1;
begin
  if isundefined(head) then return false; end;
  p := head;
  n := 0;
  while n <= SLOT_COUNT do
    if p = s then return true; end;
    if isundefined(next_slot[p]) then return false; end;
    n := n + 1;
    p := next_slot[p];
  end;
  return false;
end;

function list_length(var head: slot_t): 0..SLOT_COUNT+1;
var p: slot_t; n: 0..SLOT_COUNT+1;
begin
  if isundefined(head) then return 0; end;
  p := head;
  n := 1;
  while n <= SLOT_COUNT & !isundefined(next_slot[p]) do
    n := n + 1;
    p := next_slot[p];
  end;
  return n;
end;

procedure queue_push(var q: queue_t; s: slot_t);
begin
  assert isundefined(next_slot[s]) "slot already linked";
  if isundefined(q.head) then
    q.head := s;
  else
    next_slot[q.tail] := s;
  end;
  q.tail := s;
end;

function queue_pop(var q: queue_t): slot_t;
var s: slot_t;
begin
  s := q.head;
  if isundefined(next_slot[s]) then
    undefine q.head;
  else
    q.head := next_slot[s];
  end;
  undefine next_slot[s];
  if isundefined(q.head) then
    undefine q.tail;
  end;
  return s;
end;

procedure queue_splice(var q: queue_t; var head: slot_t; var tail: slot_t);
begin
  if !isundefined(head) then
    if isundefined(q.head) then
      q.head := head;
    else
      next_slot[q.tail] := head;
    end;
    q.tail := tail;
  end;
end;

procedure mshr_queue_push(var q: mshr_queue_t; m: mshr_t);
begin
  assert q.count < MSHR_COUNT "MSHR queue overflow";
  q.entries[q.count] := m;
  q.count := q.count + 1;
end;

function mshr_queue_pop(var q: mshr_queue_t): mshr_t;
var m: mshr_t;
begin
  m := q.entries[0];
  for i: mshr_t do
    if i + 1 < q.count then
      q.entries[i] := q.entries[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.entries[q.count];
  return m;
end;

procedure mshr_release(m: mshr_t);
begin
  mshrs[m].state := M_FREE;
  undefine mshrs[m].line;
  undefine mshrs[m].blocked;
  undefine mshrs[m].head;
  undefine mshrs[m].tail;
  undefine mshrs[m].beats;
  undefine mshrs[m].failed;
  undefine mshrs[m].version;
end;

procedure slot_done(s: slot_t);
begin
  slots[s].busy := false;
  undefine slots[s].line;
  undefine slots[s].ctx;
  undefine slots[s].want;
end;

function op_holds(valid: boolean; var op: op_t; s: slot_t): boolean;
begin
  return valid & op.kind != K_INSTALL & op.slot = s;
end;

function stage_holds(s: slot_t): 0..3;
begin
  return (op_holds(issue_valid, issue_op, s) ? 1 : 0)
       + (op_holds(compare_stage.valid, compare_stage.op, s) ? 1 : 0)
       + (op_holds(data_stage.valid, data_stage.op, s) ? 1 : 0);
end;

function waits_on_mshr(s: slot_t): boolean;
begin
  return exists m: mshr_t do mshrs[m].state != M_FREE & in_list(mshrs[m].head, s) end;
end;

-- An MSHR stays busy from its allocation until its install reaches the search stage, or until its
-- last waiter is faulted. It takes merges until it completes, and none once its read failed.
function busy(m: mshr_t): boolean;
begin
  return mshrs[m].state != M_FREE;
end;

function mshr_matches(m: mshr_t; l: line_t; c: ctx_t): boolean;
begin
  return (mshrs[m].state = M_FILL | mshrs[m].state = M_INSTALL)
       & mshrs[m].line = l
       & !mshrs[m].blocked[c];
end;

function free_count(): mshr_count_t;
var n: mshr_count_t;
begin
  n := 0;
  for m: mshr_t do
    if !busy(m) then n := n + 1; end;
  end;
  return n;
end;

-- Forget the tag and data of an empty way unless a hit in the data stage reads it.
-- The arrays keep them, but no lookup can use them, and dropping them keeps the state space small.
procedure tidy_ways();
begin
  for w: way_t do
    if !way_present(w)
       & !(data_stage.valid & data_stage.op.kind != K_INSTALL & data_stage.hit
           & data_stage.way = w) then
      undefine ways[w].tag;
      undefine ways[w].data_line;
      undefine ways[w].data_version;
    end;
  end;
end;

-- Tree pseudo-LRU with the ways as leaves of a heap: node n has children 2n and 2n+1, way w is
-- leaf WAY_COUNT+w, and a set node bit points at the upper child. Entry 0 is unused.
function plru_victim(): way_t;
var n: 1..2*WAY_COUNT;
begin
  n := 1;
  while n < WAY_COUNT do
    n := 2 * n + (plru[n] ? 1 : 0);
  end;
  return n - WAY_COUNT;
end;

procedure plru_touch(w: way_t);
var n: 1..2*WAY_COUNT;
begin
  n := WAY_COUNT + w;
  while n > 1 do
    plru[n / 2] := (n % 2 = 0);
    n := n / 2;
  end;
end;

-- Take a new lookup only when no install, held miss or replay is waiting
function bank_takes_new(): boolean;
begin
  return install_queue.count = 0
       & isundefined(hold_queue.head)
       & isundefined(replay_queue.head);
end;

startstate
begin
  issue_valid := false;
  undefine issue_op;
  compare_stage.valid := false;
  undefine compare_stage.op;
  undefine compare_stage.tags;
  data_stage.valid := false;
  undefine data_stage.op;
  undefine data_stage.hit;
  undefine data_stage.way;
  undefine data_stage.write;
  undefine data_stage.tags;
  for w: way_t do
    for c: ctx_t do ways[w].valid[c] := false; end;
    undefine ways[w].tag;
    undefine ways[w].data_line;
    undefine ways[w].data_version;
  end;
  for w: way_t do plru[w] := false; end;
  for m: mshr_t do
    mshr_release(m);
    reads[m].beats_left := 0;
    undefine reads[m].version;
  end;
  for s: slot_t do
    slot_done(s);
    undefine next_slot[s];
  end;
  undefine replay_queue;
  undefine hold_queue;
  undefine install_queue.entries;
  install_queue.count := 0;
  undefine fault_queue.entries;
  fault_queue.count := 0;
  fault_active := false;
  undefine fault_mshr;
  reserve_active := false;
  memory_version := 0;
  for c: ctx_t do ctx_version[c] := 0; end;
end;

-- Run one clock cycle from the registered state. A new lookup offered by the rule waits in the
-- issue variables, and a commit is applied by the rule afterwards.
procedure cycle(beat_mshr: mshr_ref_t; beat_bad: boolean);
var
  read_tags: tags_t;
  next_compare: compare_stage_t;
  next_data: data_stage_t;
  s: slot_t;
  m: mshr_t;
  matched: boolean;
  match: mshr_t;
  reserved_here: boolean;
  hold_back: boolean;
  avail: mshr_count_t;
  frees: mshr_count_t;
  tags: tags_t;
  present: boolean;
  empty: boolean;
  target: way_t;
  write: boolean;
  fault_was_active: boolean;
  fault_tail: slot_t;
  reissue_ok: boolean;
  hold_valid: boolean;
begin
  frees := free_count();
  reissue_ok := !reserve_active & frees != 0;
  hold_valid := !isundefined(hold_queue.head);
  fault_was_active := fault_active;
  if fault_active then
    fault_tail := mshrs[fault_mshr].tail;
  end;
  for w: way_t do
    if isundefined(ways[w].tag) then
      undefine read_tags[w];
    else
      read_tags[w] := ways[w].tag;
    end;
  end;

  -- Issue an install, else a held miss while an MSHR is free, else a replay, else the new lookup
  if install_queue.count != 0 then
    assert !issue_valid "new lookup taken while an install waits";
    issue_valid := true;
    issue_op.kind := K_INSTALL;
    issue_op.mshr := mshr_queue_pop(install_queue);
  elsif hold_valid then
    assert !issue_valid "new lookup taken while a miss is held";
    if reissue_ok then
      issue_valid := true;
      issue_op.kind := K_REISSUE;
      issue_op.slot := queue_pop(hold_queue);
    end;
  elsif !isundefined(replay_queue.head) then
    assert !issue_valid "new lookup taken while a replay waits";
    issue_valid := true;
    issue_op.kind := K_LOOKUP;
    issue_op.slot := queue_pop(replay_queue);
  end;
  if issue_valid & issue_op.kind != K_INSTALL then
    assert slots[issue_op.slot].busy "issue for an idle slot";
    slots[issue_op.slot].want := ctx_version[slots[issue_op.slot].ctx];
  end;

  -- Search and data stage
  reserved_here := reserve_active & data_stage.valid & data_stage.op.kind = K_REISSUE;
  if data_stage.valid then
    if data_stage.op.kind = K_INSTALL then
      -- Write the fill and hand the waiters to the replay list
      m := data_stage.op.mshr;
      assert mshrs[m].state = M_INSTALL "install of an MSHR that is not complete";
      if data_stage.write then
        ways[data_stage.way].data_line := mshrs[m].line;
        ways[data_stage.way].data_version := mshrs[m].version;
      end;
      queue_splice(replay_queue, mshrs[m].head, mshrs[m].tail);
      mshr_release(m);
    elsif data_stage.hit then
      s := data_stage.op.slot;
      assert !isundefined(ways[data_stage.way].data_line) "hit read an empty way";
      assert ways[data_stage.way].data_line = slots[s].line "hit read the data of another line";
      assert ways[data_stage.way].data_version >= slots[s].want
        "hit read a line fetched before its context's commit";
      slot_done(s);
    else
      s := data_stage.op.slot;
      matched := false;
      for n: mshr_t do
        if !matched & mshr_matches(n, slots[s].line, slots[s].ctx) then
          matched := true;
          match := n;
        end;
      end;
      if matched then
        -- Merge at the tail
        next_slot[mshrs[match].tail] := s;
        mshrs[match].tail := s;
      else
        hold_back := reserve_active ? !reserved_here : hold_valid;
        avail := frees;
        if hold_back & frees != 0 then avail := avail - 1; end;
        if avail != 0 then
          -- Allocate the lowest free MSHR and send its read
          matched := false;
          for n: mshr_t do
            if !matched & !busy(n) then
              matched := true;
              m := n;
            end;
          end;
          assert reads[m].beats_left = 0 "allocation of an MSHR with its read outstanding";
          assert !(exists w: way_t do
                     ways[w].valid[slots[s].ctx] & ways[w].tag = slots[s].line end)
            "second fetch of a line that is valid for the context";
          assert !(exists n: mshr_t do
                     mshrs[n].state = M_INSTALL & mshrs[n].line = slots[s].line
                     & !mshrs[n].blocked[slots[s].ctx] end)
            "second fetch of a line whose fill waits for its install";
          mshrs[m].state := M_FILL;
          mshrs[m].line := slots[s].line;
          for c: ctx_t do mshrs[m].blocked[c] := false; end;
          mshrs[m].head := s;
          mshrs[m].tail := s;
          mshrs[m].beats := 0;
          mshrs[m].failed := false;
          reads[m].beats_left := BEAT_COUNT;
          reads[m].version := memory_version;
        else
          assert list_length(hold_queue.head) < HOLD_DEPTH "miss finds the hold queue full";
          queue_push(hold_queue, s);
        end;
      end;
    end;
  end;

  -- Compare stage, with the tags that an install one stage ahead wrote at this op's tag read
  undefine next_data;
  next_data.valid := compare_stage.valid;
  if compare_stage.valid then
    next_data.op := compare_stage.op;
    if data_stage.valid & data_stage.op.kind = K_INSTALL & data_stage.write then
      tags := data_stage.tags;
    else
      tags := compare_stage.tags;
    end;
    if compare_stage.op.kind = K_INSTALL then
      -- Reuse the way that holds the line for any context, else take the lowest empty way, else
      -- the pseudo-LRU way
      m := compare_stage.op.mshr;
      present := false;
      for w: way_t do
        if !isundefined(tags[w]) & tags[w] = mshrs[m].line & way_present(w) then
          assert !present "line present in two ways";
          present := true;
          target := w;
        end;
      end;
      if !present then
        empty := false;
        for w: way_t do
          if !empty & !way_present(w) then
            empty := true;
            target := w;
          end;
        end;
        if !empty then target := plru_victim(); end;
      end;
      write := exists c: ctx_t do !mshrs[m].blocked[c] end;
      next_data.write := write;
      next_data.hit := false;
      if write then
        next_data.way := target;
        tags[target] := mshrs[m].line;
        next_data.tags := tags;
        ways[target].tag := mshrs[m].line;
        for c: ctx_t do ways[target].valid[c] := !mshrs[m].blocked[c]; end;
        plru_touch(target);
      end;
    else
      s := compare_stage.op.slot;
      next_data.hit := false;
      for w: way_t do
        if !isundefined(tags[w]) & tags[w] = slots[s].line & ways[w].valid[slots[s].ctx] then
          next_data.hit := true;
          next_data.way := w;
        end;
      end;
      if next_data.hit then plru_touch(next_data.way); end;
    end;
  end;

  -- Read the tags of the issued op; the array returns them as they were before this cycle's write
  undefine next_compare;
  next_compare.valid := issue_valid;
  if issue_valid then
    next_compare.op := issue_op;
    next_compare.tags := read_tags;
  end;

  -- Fault the head of the failed MSHR's list and free the MSHR after its last waiter, judged by
  -- the registered tail. The next failed MSHR starts in the same cycle, and one that fails in this
  -- cycle waits for the next.
  if fault_was_active then
    m := fault_mshr;
    s := mshrs[m].head;
    assert slots[s].busy & stage_holds(s) = 0 "fault for a slot that is not waiting";
    if s = fault_tail then
      undefine next_slot[s];
      mshr_release(m);
      fault_active := false;
      undefine fault_mshr;
    else
      mshrs[m].head := next_slot[s];
      undefine next_slot[s];
    end;
    slot_done(s);
  end;
  if !fault_active & fault_queue.count != 0 then
    fault_active := true;
    fault_mshr := mshr_queue_pop(fault_queue);
  end;

  -- Take a read beat
  if beat_mshr != MSHR_COUNT then
    m := beat_mshr;
    assert mshrs[m].state = M_FILL "beat for an MSHR that is not filling";
    assert mshrs[m].beats < BEAT_COUNT "beat beyond the end of the line";
    mshrs[m].beats := mshrs[m].beats + 1;
    mshrs[m].failed := mshrs[m].failed | beat_bad;
    mshrs[m].version := reads[m].version;
    reads[m].beats_left := reads[m].beats_left - 1;
    if reads[m].beats_left = 0 then
      undefine reads[m].version;
      undefine mshrs[m].beats;
      if mshrs[m].failed then
        mshrs[m].state := M_FAILED;
        mshr_queue_push(fault_queue, m);
      else
        mshrs[m].state := M_INSTALL;
        mshr_queue_push(install_queue, m);
      end;
    end;
  end;

  -- Keep one MSHR back from the issue of a held miss until its search
  if issue_valid & issue_op.kind = K_REISSUE then
    reserve_active := true;
  elsif reserved_here then
    reserve_active := false;
  end;

  -- Advance the stages
  issue_valid := false;
  undefine issue_op;
  data_stage := next_data;
  compare_stage := next_compare;
end;

-- Offer a new lookup to the issue stage of the coming cycle
procedure offer_new(s: slot_t; l: line_t; x: ctx_t);
begin
  slots[s].busy := true;
  slots[s].line := l;
  slots[s].ctx := x;
  issue_valid := true;
  issue_op.kind := K_LOOKUP;
  issue_op.slot := s;
end;

-- Apply a commit after the cycle, so it also blocks an MSHR allocated in that cycle and clears the
-- bit that an install of that cycle set. A lookup issued in the commit cycle reads the valid bits
-- after it, so it must see the new version.
procedure commit(c: ctx_t);
begin
  memory_version := memory_version + 1;
  ctx_version[c] := memory_version;
  if compare_stage.valid & compare_stage.op.kind != K_INSTALL then
    if slots[compare_stage.op.slot].ctx = c then
      slots[compare_stage.op.slot].want := memory_version;
    end;
  end;
  for w: way_t do ways[w].valid[c] := false; end;
  for n: mshr_t do
    if busy(n) then
      mshrs[n].blocked[c] := true;
    end;
  end;
end;

function beat_allowed(beat_mshr: mshr_ref_t; beat_bad: boolean): boolean;
begin
  return beat_mshr = MSHR_COUNT ? !beat_bad : reads[beat_mshr].beats_left > 0;
end;

-- Step the clock with a read beat or none, and with or without a new lookup and a commit
ruleset beat_mshr: mshr_ref_t; beat_bad: boolean do
  rule "cycle"
    beat_allowed(beat_mshr, beat_bad)
  ==>
  begin
    cycle(beat_mshr, beat_bad);
    tidy_ways();
  end;

  ruleset c: ctx_t do
    rule "cycle with commit"
      beat_allowed(beat_mshr, beat_bad) & memory_version < VERSION_MAX
    ==>
    begin
      cycle(beat_mshr, beat_bad);
      commit(c);
      tidy_ways();
    end;
  end;

  ruleset s: slot_t; l: line_t; x: ctx_t do
    rule "cycle with new lookup"
      beat_allowed(beat_mshr, beat_bad) & !slots[s].busy & bank_takes_new()
    ==>
    begin
      offer_new(s, l, x);
      cycle(beat_mshr, beat_bad);
      tidy_ways();
    end;

    ruleset c: ctx_t do
      rule "cycle with new lookup and commit"
        beat_allowed(beat_mshr, beat_bad) & !slots[s].busy & bank_takes_new()
        & memory_version < VERSION_MAX
      ==>
      begin
        offer_new(s, l, x);
        cycle(beat_mshr, beat_bad);
        commit(c);
        tidy_ways();
      end;
    end;
  end;
end;

-- Check the properties

invariant "line valid in two ways"
  forall v: way_t do forall w: way_t do
    (v != w & way_present(v) & way_present(w)) -> ways[v].tag != ways[w].tag
  end end;

invariant "valid line is not fresh for its context"
  forall w: way_t do forall c: ctx_t do
    -- The data of an install lands one cycle after its tag and valid bits
    (ways[w].valid[c]
     & !(data_stage.valid & data_stage.op.kind = K_INSTALL & data_stage.write
         & data_stage.way = w))
      -> (ways[w].data_line = ways[w].tag & ways[w].data_version >= ctx_version[c])
  end end;

invariant "slot held in more or fewer than one place"
  forall s: slot_t do
    (slots[s].busy
       -> (stage_holds(s)
           + (in_list(replay_queue.head, s) ? 1 : 0)
           + (in_list(hold_queue.head, s) ? 1 : 0)
           + (waits_on_mshr(s) ? 1 : 0)) = 1)
    & (!slots[s].busy
       -> (stage_holds(s) = 0
           & !in_list(replay_queue.head, s)
           & !in_list(hold_queue.head, s)
           & !waits_on_mshr(s)))
  end;

invariant "slot on two MSHR lists"
  forall s: slot_t do forall m: mshr_t do forall n: mshr_t do
    (m != n & busy(m) & busy(n))
      -> !(in_list(mshrs[m].head, s) & in_list(mshrs[n].head, s))
  end end end;

invariant "list longer than the slot count"
  list_length(replay_queue.head) <= SLOT_COUNT
  & list_length(hold_queue.head) <= SLOT_COUNT
  & forall m: mshr_t do list_length(mshrs[m].head) <= SLOT_COUNT end;

invariant "read outstanding for an MSHR that is not filling"
  forall m: mshr_t do
    reads[m].beats_left > 0 -> mshrs[m].state = M_FILL
  end;

invariant "busy MSHR without a waiter"
  forall m: mshr_t do
    busy(m) -> !isundefined(mshrs[m].head)
  end;

liveness "every ray finishes"
  forall s: slot_t do !slots[s].busy end
  & !compare_stage.valid
  & !data_stage.valid;
