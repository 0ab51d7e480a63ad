-- bhr_ncache bank pipeline

const
  SLOT_COUNT: 2;
  LINE_COUNT: 2;
  WAY_COUNT: 2;
  MSHR_COUNT: 2;
  CTX_COUNT: 2;
  BEAT_COUNT: 2;
  VERSION_MAX: 1;
  WINDOW_CYCLES: 2;
  INSTALL_WAIT_MAX: 5;

type
  slot_t: scalarset(SLOT_COUNT);
  line_t: scalarset(LINE_COUNT);
  way_t: 0..WAY_COUNT-1;
  mshr_t: 0..MSHR_COUNT-1;
  mshr_ref_t: 0..MSHR_COUNT;
  ctx_t: scalarset(CTX_COUNT);
  version_t: 0..VERSION_MAX;
  beat_count_t: 0..BEAT_COUNT;
  window_t: 0..WINDOW_CYCLES;
  wait_t: 0..INSTALL_WAIT_MAX+1;
  ctx_mask_t: array [ctx_t] of boolean;

  way_rec_t: record
    valid: ctx_mask_t;
    tag: line_t;
    data_line: line_t;
    data_version: version_t;
  end;

  mshr_state_t: enum { M_FREE, M_FILL, M_FILLED, M_WINDOW };

  mshr_rec_t: record
    state: mshr_state_t;
    line: line_t;
    ctxs: ctx_mask_t;
    blocked: ctx_mask_t;
    head: slot_t;
    tail: slot_t;
    beats: beat_count_t;
    failed: boolean;
    version: version_t;
    window: window_t;
    wait: wait_t;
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

  action_t: enum { A_HIT, A_MERGE, A_ALLOC, A_HOLD };

  -- Hold the four stage registers: tag read, compare, MSHR search, data read
  tag_stage_t: record
    slot: slot_t;
  end;

  compare_stage_t: record
    slot: slot_t;
    tags: array [way_t] of line_t;
  end;

  search_stage_t: record
    slot: slot_t;
    hit: boolean;
    way: way_t;
  end;

  data_stage_t: record
    slot: slot_t;
    action: action_t;
    way: way_t;
    mshr: mshr_t;
  end;

var
  tag_stage: tag_stage_t;
  compare_stage: compare_stage_t;
  search_stage: search_stage_t;
  data_stage: data_stage_t;
  ways: array [way_t] of way_rec_t;
  victim: way_t;
  mshrs: array [mshr_t] of mshr_rec_t;
  reads: array [mshr_t] of read_rec_t;
  slots: array [slot_t] of slot_rec_t;
  next_slot: array [slot_t] of slot_t;
  replay_queue: queue_t;
  fault_queue: queue_t;
  hold_queue: queue_t;
  memory_version: version_t;
  ctx_version: array [ctx_t] of version_t;

-- Define the helpers

function way_present(w: way_t): boolean;
begin
  return exists c: ctx_t do ways[w].valid[c] end;
end;

function any_ctx(mask: ctx_mask_t): boolean;
begin
  return exists c: ctx_t do mask[c] end;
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

procedure mshr_release(m: mshr_t);
begin
  mshrs[m].state := M_FREE;
  undefine mshrs[m].line;
  undefine mshrs[m].ctxs;
  undefine mshrs[m].blocked;
  undefine mshrs[m].head;
  undefine mshrs[m].tail;
  undefine mshrs[m].beats;
  undefine mshrs[m].failed;
  undefine mshrs[m].version;
  undefine mshrs[m].window;
  undefine mshrs[m].wait;
end;

-- Hand the waiting list on and open the merge window
procedure mshr_complete(m: mshr_t; var q: queue_t);
begin
  queue_splice(q, mshrs[m].head, mshrs[m].tail);
  undefine mshrs[m].head;
  undefine mshrs[m].tail;
  mshrs[m].state := M_WINDOW;
  mshrs[m].window := WINDOW_CYCLES;
  undefine mshrs[m].wait;
end;

procedure slot_done(s: slot_t);
begin
  slots[s].busy := false;
  undefine slots[s].line;
  undefine slots[s].ctx;
  undefine slots[s].want;
end;

function stage_holds(s: slot_t): 0..4;
begin
  return ((!isundefined(tag_stage.slot) & tag_stage.slot = s) ? 1 : 0)
       + ((!isundefined(compare_stage.slot) & compare_stage.slot = s) ? 1 : 0)
       + ((!isundefined(search_stage.slot) & search_stage.slot = s) ? 1 : 0)
       + ((!isundefined(data_stage.slot) & data_stage.slot = s) ? 1 : 0);
end;

function waits_on_mshr(s: slot_t): boolean;
begin
  return exists m: mshr_t do mshrs[m].state != M_FREE & in_list(mshrs[m].head, s) end;
end;

-- Forget the tag and data of an empty way unless a hit in flight points at it.
-- The RAM keeps them, but no lookup can use them, and dropping them keeps the state space small.
procedure tidy_ways();
begin
  for w: way_t do
    if !way_present(w)
       & !(!isundefined(search_stage.slot) & search_stage.hit & search_stage.way = w)
       & !(!isundefined(data_stage.slot) & data_stage.action = A_HIT & data_stage.way = w) then
      undefine ways[w].tag;
      undefine ways[w].data_line;
      undefine ways[w].data_version;
    end;
  end;
end;

-- Match an MSHR that is filling, or that completed in the previous cycle.
-- A merge is written one stage after the search, so the window takes merges for one cycle
-- and frees one cycle later.
function mshr_matches(m: mshr_t; l: line_t; c: ctx_t): boolean;
begin
  return (mshrs[m].state = M_FILL
          | mshrs[m].state = M_FILLED
          | (mshrs[m].state = M_WINDOW & mshrs[m].window = WINDOW_CYCLES))
       & mshrs[m].line = l
       & !mshrs[m].blocked[c];
end;

function allocating(m: mshr_t): boolean;
begin
  return !isundefined(data_stage.slot) & data_stage.action = A_ALLOC & data_stage.mshr = m;
end;

function install_pending(): boolean;
begin
  return exists m: mshr_t do mshrs[m].state = M_FILLED end;
end;

function free_mshr_exists(): boolean;
begin
  return exists m: mshr_t do mshrs[m].state = M_FREE & !allocating(m) end;
end;

-- Start a new lookup only when no install, replay or held miss is waiting.
-- An install blocks issue because a steady stream of hits to its set would otherwise hold it off for ever.
function bank_takes_new(): boolean;
begin
  return !install_pending()
       & isundefined(replay_queue.head)
       & isundefined(hold_queue.head);
end;

startstate
begin
  undefine tag_stage.slot;
  undefine compare_stage.slot;
  undefine compare_stage.tags;
  undefine search_stage.slot;
  undefine search_stage.hit;
  undefine search_stage.way;
  undefine data_stage.slot;
  undefine data_stage.action;
  undefine data_stage.way;
  undefine data_stage.mshr;
  for w: way_t do
    for c: ctx_t do ways[w].valid[c] := false; end;
    undefine ways[w].tag;
    undefine ways[w].data_line;
    undefine ways[w].data_version;
  end;
  victim := 0;
  for m: mshr_t do
    mshr_release(m);
    reads[m].beats_left := 0;
    undefine reads[m].version;
  end;
  for s: slot_t do
    slot_done(s);
    undefine next_slot[s];
  end;
  undefine replay_queue.head;
  undefine replay_queue.tail;
  undefine fault_queue.head;
  undefine fault_queue.tail;
  undefine hold_queue.head;
  undefine hold_queue.tail;
  memory_version := 0;
  for c: ctx_t do ctx_version[c] := 0; end;
end;

-- Run one clock cycle. A new lookup is added by the rule afterwards.
procedure cycle(beat_mshr: mshr_ref_t; beat_bad: boolean);
var
  next_compare: compare_stage_t;
  next_search: search_stage_t;
  next_data: data_stage_t;
  next_tag: slot_t;
  s: slot_t;
  d: slot_t;
  m: mshr_t;
  matched: boolean;
  target: way_t;
  found: boolean;
  keep: ctx_mask_t;
  install_ctxs: ctx_mask_t;
  blocked_by_lookup: boolean;
  installed: boolean;
  reissue_ok: boolean;
  issue_blocked: boolean;
  hold_waiting: boolean;
  replay_waiting: boolean;
  fault_waiting: boolean;
begin
  reissue_ok := free_mshr_exists();
  issue_blocked := install_pending();
  hold_waiting := !isundefined(hold_queue.head);
  replay_waiting := !isundefined(replay_queue.head);
  fault_waiting := !isundefined(fault_queue.head);

  -- Search the MSHR table, bypassing the allocation in the data stage
  undefine next_data.slot;
  undefine next_data.action;
  undefine next_data.way;
  undefine next_data.mshr;
  if !isundefined(search_stage.slot) then
    s := search_stage.slot;
    next_data.slot := s;
    if search_stage.hit then
      next_data.action := A_HIT;
      next_data.way := search_stage.way;
    else
      matched := false;
      for n: mshr_t do
        if !matched
           & (mshr_matches(n, slots[s].line, slots[s].ctx)
              | (allocating(n) & slots[data_stage.slot].line = slots[s].line)) then
          matched := true;
          next_data.action := A_MERGE;
          next_data.mshr := n;
        end;
      end;
      if !matched then
        for n: mshr_t do
          if !matched & mshrs[n].state = M_FREE & !allocating(n) then
            matched := true;
            next_data.action := A_ALLOC;
            next_data.mshr := n;
          end;
        end;
      end;
      if !matched then
        next_data.action := A_HOLD;
      end;
    end;
  end;

  -- Compare the tags read last cycle with the valid bits of this cycle
  undefine next_search.slot;
  undefine next_search.hit;
  undefine next_search.way;
  if !isundefined(compare_stage.slot) then
    s := compare_stage.slot;
    next_search.slot := s;
    next_search.hit := false;
    for w: way_t do
      if !isundefined(compare_stage.tags[w])
         & compare_stage.tags[w] = slots[s].line
         & ways[w].valid[slots[s].ctx] then
        next_search.hit := true;
        next_search.way := w;
      end;
    end;
  end;

  -- Read the tags
  undefine next_compare.slot;
  undefine next_compare.tags;
  if !isundefined(tag_stage.slot) then
    next_compare.slot := tag_stage.slot;
    for w: way_t do
      if !isundefined(ways[w].tag) then
        next_compare.tags[w] := ways[w].tag;
      end;
    end;
  end;

  -- Block the install while a lookup is between tag read and data read
  blocked_by_lookup :=
      !isundefined(tag_stage.slot)
    | (!isundefined(next_search.slot) & next_search.hit)
    | (!isundefined(search_stage.slot) & search_stage.hit)
    | (!isundefined(data_stage.slot) & data_stage.action = A_HIT);

  -- Read the hit data, or write the merge, allocation or hold
  if !isundefined(data_stage.slot) then
    d := data_stage.slot;
    switch data_stage.action
    case A_HIT:
      assert !isundefined(ways[data_stage.way].data_line) "hit read an empty way";
      assert ways[data_stage.way].data_line = slots[d].line "hit read the data of another line";
      assert ways[data_stage.way].data_version >= slots[d].want
        "hit read a line fetched before its context's commit";
      slot_done(d);
    case A_MERGE:
      m := data_stage.mshr;
      assert mshrs[m].state != M_FREE "merge into a released MSHR";
      assert mshrs[m].line = slots[d].line "merge into an MSHR reallocated to another line";
      if mshrs[m].state = M_WINDOW then
        queue_push(replay_queue, d);
      else
        if isundefined(mshrs[m].head) then
          mshrs[m].head := d;
        else
          next_slot[mshrs[m].tail] := d;
        end;
        mshrs[m].tail := d;
        mshrs[m].ctxs[slots[d].ctx] := true;
      end;
    case A_ALLOC:
      m := data_stage.mshr;
      assert mshrs[m].state = M_FREE & reads[m].beats_left = 0 "allocation of a busy MSHR";
      assert !(exists n: mshr_t do n != m & mshr_matches(n, slots[d].line, slots[d].ctx) end)
        "second MSHR for a line that is still open for merging";
      assert !(exists w: way_t do
                 ways[w].valid[slots[d].ctx] & ways[w].tag = slots[d].line end)
        "second fetch of a line that is valid for the context";
      mshrs[m].state := M_FILL;
      mshrs[m].line := slots[d].line;
      for c: ctx_t do
        mshrs[m].ctxs[c] := (c = slots[d].ctx);
        mshrs[m].blocked[c] := false;
      end;
      mshrs[m].head := d;
      mshrs[m].tail := d;
      mshrs[m].beats := 0;
      mshrs[m].failed := false;
      reads[m].beats_left := BEAT_COUNT;
      reads[m].version := memory_version;
    case A_HOLD:
      queue_push(hold_queue, d);
    end;
  end;

  -- Count down the windows opened in earlier cycles
  for n: mshr_t do
    if mshrs[n].state = M_WINDOW then
      mshrs[n].window := mshrs[n].window - 1;
      if mshrs[n].window = 0 then
        mshr_release(n);
      end;
    end;
  end;

  -- Install the lowest filled MSHR
  installed := false;
  for n: mshr_t do
    if mshrs[n].state = M_FILLED then
      if !installed & !blocked_by_lookup then
        installed := true;
        for c: ctx_t do
          install_ctxs[c] := mshrs[n].ctxs[c] & !mshrs[n].blocked[c];
        end;
        if any_ctx(install_ctxs) then
          found := false;
          for w: way_t do
            if way_present(w) & ways[w].tag = mshrs[n].line then
              assert !found "line present in two ways";
              found := true;
              target := w;
            end;
          end;
          if found then
            keep := ways[target].valid;
          else
            target := victim;
            victim := (victim + 1) % WAY_COUNT;
            for c: ctx_t do keep[c] := false; end;
          end;
          for c: ctx_t do
            ways[target].valid[c] := (install_ctxs[c] | keep[c]) & !mshrs[n].blocked[c];
          end;
          ways[target].tag := mshrs[n].line;
          ways[target].data_line := mshrs[n].line;
          ways[target].data_version := mshrs[n].version;
        end;
        mshr_complete(n, replay_queue);
      else
        assert mshrs[n].wait < INSTALL_WAIT_MAX "install waits without bound";
        mshrs[n].wait := mshrs[n].wait + 1;
      end;
    end;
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
      if mshrs[m].failed then
        mshr_complete(m, fault_queue);
      else
        mshrs[m].state := M_FILLED;
        mshrs[m].wait := 0;
      end;
    end;
  end;

  -- Return one fault to the scheduler
  if fault_waiting then
    s := queue_pop(fault_queue);
    assert slots[s].busy & stage_holds(s) = 0 "fault for a slot that is not waiting";
    slot_done(s);
  end;

  -- Issue a held miss, else a replay, else a new lookup
  undefine next_tag;
  if !issue_blocked then
    if hold_waiting then
      if reissue_ok then
        next_tag := queue_pop(hold_queue);
      end;
    elsif replay_waiting then
      next_tag := queue_pop(replay_queue);
    end;
  end;
  if !isundefined(next_tag) then
    assert slots[next_tag].busy "issue for an idle slot";
    slots[next_tag].want := ctx_version[slots[next_tag].ctx];
  end;

  if isundefined(next_tag) then
    undefine tag_stage.slot;
  else
    tag_stage.slot := next_tag;
  end;
  compare_stage := next_compare;
  search_stage := next_search;
  data_stage := next_data;
end;

-- Issue a new lookup into the tag stage the cycle has left empty
procedure issue_new(s: slot_t; l: line_t; x: ctx_t);
begin
  assert isundefined(tag_stage.slot) "new lookup while the bank issues another";
  slots[s].busy := true;
  slots[s].line := l;
  slots[s].ctx := x;
  slots[s].want := ctx_version[x];
  tag_stage.slot := s;
end;

-- Apply a commit after the cycle, so it also blocks an MSHR allocated in that cycle
procedure commit(c: ctx_t);
begin
  memory_version := memory_version + 1;
  ctx_version[c] := memory_version;
  for w: way_t do ways[w].valid[c] := false; end;
  for n: mshr_t do
    if mshrs[n].state != M_FREE then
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
      cycle(beat_mshr, beat_bad);
      issue_new(s, l, x);
      tidy_ways();
    end;

    ruleset c: ctx_t do
      rule "cycle with new lookup and commit"
        beat_allowed(beat_mshr, beat_bad) & !slots[s].busy & bank_takes_new()
        & memory_version < VERSION_MAX
      ==>
      begin
        cycle(beat_mshr, beat_bad);
        issue_new(s, l, x);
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
    ways[w].valid[c] -> (ways[w].data_line = ways[w].tag
                         & ways[w].data_version >= ctx_version[c])
  end end;

invariant "slot held in more or fewer than one place"
  forall s: slot_t do
    (slots[s].busy
       -> (stage_holds(s)
           + (in_list(replay_queue.head, s) ? 1 : 0)
           + (in_list(fault_queue.head, s) ? 1 : 0)
           + (in_list(hold_queue.head, s) ? 1 : 0)
           + (waits_on_mshr(s) ? 1 : 0)) = 1)
    & (!slots[s].busy
       -> (stage_holds(s) = 0
           & !in_list(replay_queue.head, s)
           & !in_list(fault_queue.head, s)
           & !in_list(hold_queue.head, s)
           & !waits_on_mshr(s)))
  end;

invariant "slot on two MSHR lists"
  forall s: slot_t do forall m: mshr_t do forall n: mshr_t do
    (m != n & mshrs[m].state != M_FREE & mshrs[n].state != M_FREE)
      -> !(in_list(mshrs[m].head, s) & in_list(mshrs[n].head, s))
  end end end;

invariant "list longer than the slot count"
  list_length(replay_queue.head) <= SLOT_COUNT
  & list_length(fault_queue.head) <= SLOT_COUNT
  & list_length(hold_queue.head) <= SLOT_COUNT
  & forall m: mshr_t do list_length(mshrs[m].head) <= SLOT_COUNT end;

invariant "read outstanding for an MSHR that is not filling"
  forall m: mshr_t do
    reads[m].beats_left > 0 -> mshrs[m].state = M_FILL
  end;

invariant "filling MSHR without a waiter"
  forall m: mshr_t do
    (mshrs[m].state = M_FILL | mshrs[m].state = M_FILLED) -> !isundefined(mshrs[m].head)
  end;

liveness "every ray finishes"
  forall s: slot_t do !slots[s].busy end
  & isundefined(tag_stage.slot)
  & isundefined(compare_stage.slot)
  & isundefined(search_stage.slot)
  & isundefined(data_stage.slot);
