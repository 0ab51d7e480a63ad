-- bhr_ncache message protocol

const
  SLOT_COUNT: 2;
  LINE_COUNT: 2;
  WAY_COUNT: 2;
  MSHR_COUNT: 2;
  CTX_COUNT: 2;
  BEAT_COUNT: 2;
  VERSION_MAX: 2;

type
  slot_t: scalarset(SLOT_COUNT);
  line_t: scalarset(LINE_COUNT);
  way_t: 0..WAY_COUNT-1;
  mshr_t: scalarset(MSHR_COUNT);
  ctx_t: scalarset(CTX_COUNT);
  version_t: 0..VERSION_MAX;
  beat_count_t: 0..BEAT_COUNT;
  ctx_mask_t: array [ctx_t] of boolean;
  slot_mask_t: array [slot_t] of boolean;

  way_rec_t: record
    valid: ctx_mask_t;
    tag: line_t;
    data_line: line_t;
    data_version: version_t;
  end;

  mshr_state_t: enum { M_FREE, M_FILL, M_FILLED, M_WINDOW, M_FAILED };

  mshr_rec_t: record
    state: mshr_state_t;
    line: line_t;
    blocked: ctx_mask_t;
    head: slot_t;
    tail: slot_t;
    beats: beat_count_t;
    failed: boolean;
    version: version_t;
    window: slot_mask_t;
  end;

  read_rec_t: record
    beats_left: beat_count_t;
    version: version_t;
  end;

  phase_t: enum { P_NONE, P_HIT, P_MISS };

  slot_rec_t: record
    busy: boolean;
    line: line_t;
    ctx: ctx_t;
    phase: phase_t;
    way: way_t;
    want: version_t;
  end;

  queue_t: record
    head: slot_t;
    tail: slot_t;
  end;

var
  ways: array [way_t] of way_rec_t;
  victim: way_t;
  mshrs: array [mshr_t] of mshr_rec_t;
  reads: array [mshr_t] of read_rec_t;
  slots: array [slot_t] of slot_rec_t;
  next_slot: array [slot_t] of slot_t;
  replay_queue: queue_t;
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

function free_mshr_exists(): boolean;
begin
  return exists m: mshr_t do mshrs[m].state = M_FREE end;
end;

-- Match an MSHR that is filling, filled, or in its merge window; a failed one takes no merge
function mshr_matches(m: mshr_t; s: slot_t): boolean;
begin
  return mshrs[m].state != M_FREE & mshrs[m].state != M_FAILED
       & mshrs[m].line = slots[s].line
       & !mshrs[m].blocked[slots[s].ctx];
end;

function match_exists(s: slot_t): boolean;
begin
  return exists m: mshr_t do mshr_matches(m, s) end;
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

-- Splice a waiting list onto the tail of a queue in one step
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
  undefine mshrs[m].blocked;
  undefine mshrs[m].head;
  undefine mshrs[m].tail;
  undefine mshrs[m].beats;
  undefine mshrs[m].failed;
  undefine mshrs[m].version;
  for s: slot_t do mshrs[m].window[s] := false; end;
end;

procedure slot_done(s: slot_t);
begin
  slots[s].busy := false;
  slots[s].phase := P_NONE;
  undefine slots[s].line;
  undefine slots[s].ctx;
  undefine slots[s].way;
  undefine slots[s].want;
end;

-- Forget the tag and data of an empty way unless a hit in flight points at it.
-- The RAM keeps them, but no lookup can use them, and dropping them keeps the state space small.
procedure tidy_ways();
begin
  for w: way_t do
    if !way_present(w)
       & !(exists s: slot_t do slots[s].phase = P_HIT & slots[s].way = w end) then
      undefine ways[w].tag;
      undefine ways[w].data_line;
      undefine ways[w].data_version;
    end;
  end;
end;

-- Read the tags and the valid bits of the lookup's context
procedure tag_read(s: slot_t);
begin
  assert slots[s].busy & slots[s].phase = P_NONE "tag read of a slot without a request";
  slots[s].want := ctx_version[slots[s].ctx];
  slots[s].phase := P_MISS;
  for w: way_t do
    if ways[w].valid[slots[s].ctx] & ways[w].tag = slots[s].line then
      slots[s].phase := P_HIT;
      slots[s].way := w;
    end;
  end;
end;

-- Close the search of a slot and release the windows it held open
procedure search_passed(s: slot_t);
begin
  slots[s].phase := P_NONE;
  for m: mshr_t do
    if mshrs[m].state = M_WINDOW then
      mshrs[m].window[s] := false;
      if !(exists t: slot_t do mshrs[m].window[t] end) then
        mshr_release(m);
      end;
    end;
  end;
end;

function bank_takes_new(): boolean;
begin
  return isundefined(replay_queue.head) & isundefined(hold_queue.head);
end;

startstate
begin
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
  undefine hold_queue.head;
  undefine hold_queue.tail;
  memory_version := 0;
  for c: ctx_t do ctx_version[c] := 0; end;
end;

-- Accept a new lookup from the scheduler
ruleset s: slot_t; l: line_t; c: ctx_t do
  rule "issue"
    !slots[s].busy & bank_takes_new()
  ==>
  begin
    slots[s].busy := true;
    slots[s].line := l;
    slots[s].ctx := c;
    tag_read(s);
  end;
end;

-- Replay ahead of new lookups
rule "replay"
  !isundefined(replay_queue.head) & isundefined(hold_queue.head)
==>
var s: slot_t;
begin
  s := queue_pop(replay_queue);
  tag_read(s);
end;

-- Reissue a held miss once an MSHR is free
rule "reissue held miss"
  !isundefined(hold_queue.head) & free_mshr_exists()
==>
var s: slot_t;
begin
  s := queue_pop(hold_queue);
  tag_read(s);
end;

-- Read the data of the way the hit matched
ruleset s: slot_t do
  rule "data read"
    slots[s].phase = P_HIT
  ==>
  begin
    assert !isundefined(ways[slots[s].way].data_line) "hit read an empty way";
    assert ways[slots[s].way].data_line = slots[s].line "hit read the data of another line";
    assert ways[slots[s].way].data_version >= slots[s].want
      "hit read a line fetched before its context's commit";
    slot_done(s);
    tidy_ways();
  end;
end;

-- Merge a miss into a matching MSHR
ruleset s: slot_t; m: mshr_t do
  rule "merge"
    slots[s].phase = P_MISS & mshr_matches(m, s)
  ==>
  begin
    if mshrs[m].state = M_WINDOW then
      queue_push(replay_queue, s);
    else
      if isundefined(mshrs[m].head) then
        mshrs[m].head := s;
      else
        next_slot[mshrs[m].tail] := s;
      end;
      mshrs[m].tail := s;
    end;
    search_passed(s);
  end;
end;

-- Allocate a free MSHR and send the read
ruleset s: slot_t; m: mshr_t do
  rule "allocate"
    slots[s].phase = P_MISS & !match_exists(s) & mshrs[m].state = M_FREE
  ==>
  begin
    assert reads[m].beats_left = 0 "MSHR reallocated with its read outstanding";
    assert !(exists w: way_t do
               ways[w].valid[slots[s].ctx] & ways[w].tag = slots[s].line end)
      "second fetch of a line that is valid for the context";
    mshrs[m].state := M_FILL;
    mshrs[m].line := slots[s].line;
    for c: ctx_t do
      mshrs[m].blocked[c] := false;
    end;
    mshrs[m].head := s;
    mshrs[m].tail := s;
    mshrs[m].beats := 0;
    mshrs[m].failed := false;
    reads[m].beats_left := BEAT_COUNT;
    reads[m].version := memory_version;
    search_passed(s);
  end;
end;

-- Hold a miss that finds no match and no free MSHR at the head of the bank
ruleset s: slot_t do
  rule "hold"
    slots[s].phase = P_MISS & !match_exists(s) & !free_mshr_exists()
  ==>
  begin
    queue_push(hold_queue, s);
    search_passed(s);
  end;
end;

-- Take a read beat, OKAY or SLVERR, in any order of IDs
ruleset m: mshr_t; bad: boolean do
  rule "read beat"
    reads[m].beats_left > 0
  ==>
  begin
    assert mshrs[m].state = M_FILL "beat for an MSHR that is not filling";
    assert mshrs[m].beats < BEAT_COUNT "beat beyond the end of the line";
    mshrs[m].beats := mshrs[m].beats + 1;
    mshrs[m].failed := mshrs[m].failed | bad;
    mshrs[m].version := reads[m].version;
    reads[m].beats_left := reads[m].beats_left - 1;
    if reads[m].beats_left = 0 then
      undefine reads[m].version;
      if mshrs[m].failed then
        mshrs[m].state := M_FAILED;
      else
        mshrs[m].state := M_FILLED;
      end;
    end;
  end;
end;

-- Install once no lookup of the set is between tag read and data read
ruleset m: mshr_t do
  rule "install"
    mshrs[m].state = M_FILLED
    & !(exists s: slot_t do slots[s].phase = P_HIT end)
  ==>
  var target: way_t; found: boolean; install_ctxs: ctx_mask_t;
  begin
    for c: ctx_t do
      install_ctxs[c] := !mshrs[m].blocked[c];
    end;
    if any_ctx(install_ctxs) then
      found := false;
      for w: way_t do
        if way_present(w) & ways[w].tag = mshrs[m].line then
          assert !found "line present in two ways";
          found := true;
          target := w;
        end;
      end;
      if !found then
        target := victim;
        victim := (victim + 1) % WAY_COUNT;
      end;
      for c: ctx_t do
        ways[target].valid[c] := install_ctxs[c];
      end;
      ways[target].tag := mshrs[m].line;
      ways[target].data_line := mshrs[m].line;
      ways[target].data_version := mshrs[m].version;
    end;
    queue_splice(replay_queue, mshrs[m].head, mshrs[m].tail);
    undefine mshrs[m].head;
    undefine mshrs[m].tail;
    mshrs[m].state := M_WINDOW;
    for s: slot_t do
      mshrs[m].window[s] := (slots[s].phase = P_MISS);
    end;
    if !(exists s: slot_t do mshrs[m].window[s] end) then
      mshr_release(m);
    end;
    tidy_ways();
  end;
end;

-- Return the waiters of a failed read to the scheduler one at a time, and free the MSHR after the
-- last of them
ruleset m: mshr_t do
  rule "fault"
    mshrs[m].state = M_FAILED
  ==>
  var s: slot_t;
  begin
    s := mshrs[m].head;
    assert slots[s].busy & slots[s].phase = P_NONE "fault for a slot that is not waiting";
    if s = mshrs[m].tail then
      mshr_release(m);
    else
      mshrs[m].head := next_slot[s];
    end;
    undefine next_slot[s];
    slot_done(s);
  end;
end;

-- Clear the context's valid bits on a commit and block its open MSHRs
ruleset c: ctx_t do
  rule "commit"
    memory_version < VERSION_MAX
  ==>
  begin
    memory_version := memory_version + 1;
    ctx_version[c] := memory_version;
    for w: way_t do ways[w].valid[c] := false; end;
    for m: mshr_t do
      if mshrs[m].state != M_FREE then
        mshrs[m].blocked[c] := true;
      end;
    end;
    tidy_ways();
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
       -> ((slots[s].phase != P_NONE ? 1 : 0)
           + (in_list(replay_queue.head, s) ? 1 : 0)
           + (in_list(hold_queue.head, s) ? 1 : 0)
           + (exists m: mshr_t do mshrs[m].state != M_FREE & in_list(mshrs[m].head, s) end ? 1 : 0)) = 1)
    & (!slots[s].busy
       -> (slots[s].phase = P_NONE
           & !in_list(replay_queue.head, s)
           & !in_list(hold_queue.head, s)
           & !(exists m: mshr_t do mshrs[m].state != M_FREE & in_list(mshrs[m].head, s) end)))
  end;

invariant "slot on two MSHR lists"
  forall s: slot_t do forall m: mshr_t do forall n: mshr_t do
    (m != n & mshrs[m].state != M_FREE & mshrs[n].state != M_FREE)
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

invariant "filling MSHR without a waiter"
  forall m: mshr_t do
    (mshrs[m].state = M_FILL | mshrs[m].state = M_FILLED | mshrs[m].state = M_FAILED)
      -> !isundefined(mshrs[m].head)
  end;

liveness "every ray finishes"
  forall s: slot_t do !slots[s].busy end;
