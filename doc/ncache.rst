Node cache protocol
===================

``bhr_ncache`` keeps the lines that traversal reads (box nodes, triangle records and instance records, 64
bytes each) in 32 KB. It has two banks, chosen by bit 6 of the line address, each with 64 sets of 4 ways,
and each bank starts one lookup per cycle. The cache is non-blocking. A lookup that misses leaves its ray
waiting on one of 32 miss status holding registers (MSHRs), which both banks share, and the bank goes on with
the next lookup. When the line arrives it is installed, and the waiting rays look it up again. This document
gives the rules that keep lookups, fills, installs and commits consistent, and the two Murphi models that
check them. The RTL is described in Node cache implementation.

Organization
------------

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Kind
     - Contents
   * - Tags
     - 2 banks x 64 sets x 4 ways
     - RAM
     - Tag of the line in each way
   * - Valid bits
     - 2 x 64 x 4 ways x 4 contexts
     - flops, reset
     - One bit per way and context
   * - Data
     - 2 x 256 x 512 bits
     - one-port RAM
     - Line of each way
   * - Victim pointers
     - 2 x 64
     - flops, reset
     - Round-robin way of each set
   * - MSHRs
     - 32
     - flops, reset
     - Line, state, waiting list, waiter contexts, blocked contexts, beat count, error flag, window count
   * - Fill buffers
     - 32 x 512 bits
     - RAM
     - Line being read for each MSHR
   * - Next-slot array
     - 256 entries
     - flops
     - Links of every list of waiting slots
   * - Replay, hold and fault lists
     - one of each per bank
     - flops, reset
     - Head and tail

A way is present when at least one of its valid bits is set. The tag of a way with no valid bit set is
ignored. A slot has at most one operation in flight, so it is on at most one list at a time, and the one
next-slot array links the MSHR waiting lists and the replay, hold and fault lists of both banks. A whole list
is appended to another with one link write.

Lookup pipeline
---------------

A lookup passes four stages, one cycle each, and never stalls once it is issued.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Tag read
     - The four tags of the set are read.
   * - Compare
     - The tags are compared with the line. The valid bits are read in this cycle, so a commit that clears a
       bit after the tag read is seen. A way whose tag matches and whose bit for the ray's context is set is a
       hit.
   * - MSHR search
     - A miss searches the MSHRs. A hit passes.
   * - Data read
     - A hit reads the data of the matched way and sends it to the tester that the request names. A miss
       writes the outcome of its search, which is a merge, an allocation or a hold.

Each cycle the bank issues at most one lookup. It issues nothing while an install of the bank is pending.
Otherwise it takes the head of the hold list when an MSHR is free (and nothing while one is held and none is
free), then the head of the replay list, then a new lookup from the scheduler.

MSHRs and merging
-----------------

A miss matches an MSHR that holds its line, that is not blocked for the ray's context (see Contexts and
commits), and that either is still waiting for its line or completed in the previous cycle (see Merge
window). Of several matches, the lowest-numbered MSHR is taken. A match merges the slot. The slot is
appended to the MSHR's waiting list and its context is added to the MSHR's waiter contexts. If the MSHR has
completed by the time the merge is written, the slot goes to the tail of the bank's replay list instead.

Without a match the miss allocates the lowest-numbered free MSHR, which sends a 4-beat read with the MSHR
number as its AXI ID. The search also compares with the allocation in the data-read stage, made by the
previous cycle's search, and does not count that MSHR as free. An allocation is therefore visible to the
very next cycle's search, and two lookups of one line one cycle apart share one MSHR. A miss that finds
neither a match nor a free MSHR goes to the bank's hold list (see Replay and held misses).

Fills
-----

Read data of different IDs arrives interleaved and in any order. The beats of one read arrive in order and
land in the MSHR's fill buffer. An MSHR stays busy until the last beat of its read has arrived, whatever the
responses, so its ID is never reused while a beat is outstanding. At the last beat the MSHR completes. If
every beat was OKAY, the line waits for its install. An error is handled as described under Errors.

Install
-------

A bank installs at most one line per cycle, the lowest-numbered complete MSHR first, and writes the tag, the
valid bits and the data of one way in that cycle.

An install into a set waits while a lookup of that set is between its tag read and its data read, that is,
while a lookup is in tag read or a hit is in compare, search or data read. A lookup that misses does not hold
the install back. While an install is pending the bank issues no lookup, so the install goes within 4 cycles,
plus one for each install of the bank that goes before it. Without that stall a stream of hits to the set
can hold the install off for ever (see Protocol model).

The install reuses the present way that holds the line's tag, so a line is never present in two ways of a
set. If there is none, it takes the set's round-robin victim, present or not, and advances the pointer. The
new valid bits of the way are the MSHR's waiter contexts, plus the bits that the way had if it held the same
tag, less every context that the MSHR is blocked for. If no waiter context is unblocked, nothing is written
and the pointer stays.

In the cycle of the install, or of a completion that writes nothing, the MSHR's whole waiting list is spliced
onto the tail of the bank's replay list. A merge written into the list in the same cycle goes with it.

Merge window
------------

After its install an MSHR stays open for merging until every lookup that read the tags before the install
has passed the search and written its merge. Such a lookup is at most in compare when the install happens,
so it searches in the next cycle and writes its merge one cycle later. The MSHR therefore matches searches
only in the first cycle after its completion, and frees at the end of the second cycle. A merge written in
the window goes to the replay list. The same two-cycle window follows every completion, whether the line was
installed, skipped because every waiter context was blocked, or failed.

Replay and held misses
----------------------

A replay is a new lookup of the same slot and line, from the tag read on. It normally hits. It misses if
the line was evicted or invalidated since the install, or if the install did not set the bit of its context,
and it then searches the MSHRs like any other miss.

The hold list keeps held misses in order. While it is not empty the bank issues no replay and no new lookup.
When an MSHR is free at the start of a cycle the bank reissues the head of the hold list, from the tag read
on, because the line may have arrived in the meantime. One held miss is reissued per cycle, and a reissued
miss that again finds no free MSHR goes back to the tail. The lookups that are already in the pipeline
behind the first held miss can miss too, so a single hold register is not enough.

Contexts and commits
--------------------

The tags hold no context or epoch. Each way has one valid bit per context instead, and a lookup hits only if
the tag matches and the bit of its ray's context is set.

A commit of context *c* clears bit *c* of every way in one cycle, and marks every busy MSHR, including one
allocated in the commit's cycle, as blocked for *c*. A blocked MSHR still serves the rays waiting on it. They
replay when it completes, and because its install does not set bit *c*, the rays of context *c* miss and
read the line again. The MSHR takes no new merge from context *c*. When its install reuses a way that holds
the same tag, it clears bit *c* there, because its data may be older than the commit. Lookups of context *c*
that were issued before the commit go on and may use data read before it.

Refusing the merges of a blocked context only saves a replay that would miss. Correctness rests on the
install, which never sets a blocked context's bit and clears it when it reuses a way.

A driver that rewrites memory must commit before rays read it, and must not rewrite memory that rays of a
live epoch may still read.

Errors
------

A read with SLVERR or DECERR on any beat is not installed. At its last beat the MSHR's waiting list is
spliced onto the bank's fault list, which returns one slot per cycle to the scheduler, and the scheduler
ends each ray with FAULT. The MSHR then has the same two-cycle window as after an install. A lookup that
merges in that window is replayed rather than faulted, so it reads the line again. The memory port records
the error in the context's fault record.

Protocol model
--------------

Two Murphi models in ``dv/murphi`` check these rules. ``make model`` runs them with rumur, compiles its C
output with ``-O2 -mcx16``, runs each check on one thread and prints the states explored and the verdict.
It fails on any error and on a run that takes more than five minutes. ``make model`` is not part of CI.

``ncache_msg.m`` is the message level. The tag read of a lookup, its search or data read, each read beat,
each install, replay, fault and commit are separate steps that interleave in any order. A beat for an MSHR
that is not filling, a replay or fault for a slot that is not waiting, and a hit on an empty way are errors.

``ncache_pipe.m`` is the bank pipeline cycle by cycle, with the four stage registers, the tag, valid and data
arrays, the MSHR table, the lists, the install rule, the merge window, the allocation bypass, the issue
priority and the hold list. Each step is one clock cycle, in which the environment may issue a new lookup,
deliver one read beat (OKAY or SLVERR) and commit one context.

Both models check the following:

- Every lookup ends exactly once, with its line or a fault. A busy slot is in exactly one place (a stage, a
  list or a waiting list), an idle slot is in none, and no list has a cycle.
- A line is never present in two ways of a set.
- A hit reads the data of the line whose tag it matched. Data is modeled as a line address and a version.
- No data read before a commit of a context is used by a lookup of that context issued after the commit. The
  memory version rises with every commit, and a hit must return at least the version of its context's latest
  commit at its issue. Every set valid bit is checked the same way in every state.
- No lookup allocates an MSHR for a line that is present and valid for its context. The pipeline model also
  checks that no lookup allocates while an open MSHR could take its merge.
- Nothing deadlocks. From every reachable state a state in which every ray has finished can be reached. The
  pipeline model also checks that no install waits more than 5 cycles.

Every run has 2 line addresses in one set and 2 contexts. Slots, lines and contexts (and MSHRs in the message
model) are symmetric, so states that differ only in their names count once. The states and times below were
measured by ``make model`` on a shared machine, so the times vary with its load.

.. list-table::
   :header-rows: 1

   * - Run
     - Slots
     - Ways
     - MSHRs
     - Beats
     - Commits
     - Liveness
     - States
     - Time
   * - ``msg``
     - 2
     - 2
     - 2
     - 2
     - 2
     - yes
     - 214,631
     - 15 s
   * - ``msg_3slot``
     - 3
     - 1
     - 2
     - 1
     - 1
     - yes
     - 97,523
     - 10 s
   * - ``pipe``
     - 2
     - 2
     - 2
     - 2
     - 1
     - yes
     - 85,158
     - 15 s
   * - ``pipe_3slot``
     - 3
     - 1
     - 2
     - 1
     - 1
     - no
     - 156,746
     - 25 s
   * - ``pipe_3slot_1mshr``
     - 3
     - 1
     - 1
     - 1
     - 1
     - yes
     - 47,298
     - 14 s

No run found an error.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

- They have one bank and one set. Lookups of other sets, port conflicts between an install and reads of
  other sets, and the sharing of the MSHRs by two banks (two allocations in one cycle) are not modeled.
- They have 2 or 3 slots, 2 lines, 2 of the 4 contexts, 1 or 2 MSHRs, reads of 1 or 2 beats instead of 4,
  and at most 2 commits in a run (1 in the pipeline model). The liveness check of ``pipe_3slot`` is left out,
  because with it the run took 262 s instead of about 25 s.
- Larger sizes were run once, outside ``make model``, and left out because they ran past five minutes or came
  too close to it on the shared machine. The message model with 3 slots, 2 ways, 2 beats and 2 commits, with
  liveness, and the pipeline model with 3 slots, 2 ways and 2 beats, without it, ran past five minutes. The
  message model with 3 slots, 1 way, 2 beats and 2 commits (1,253,871 states, 223 s) and the pipeline model
  with 2 slots and 2 commits (567,135 states, 206 s), both without liveness, found no error. The pipeline
  model with 2 slots and 2 commits ran past five minutes with liveness.
- Tester credits and queues, the scheduler, abort, reset and address-channel backpressure are not modeled.
  DECERR is handled as SLVERR, and memory contents are a version number.
- Commits may fall at any time. The epoch rule, which lets a ray see at most one commit of its context, is not
  assumed.
- In the message model a lookup's tag read and compare are one step and its search another, so a failed MSHR
  frees at its last beat. The merge window after an error comes from pipeline timing and is checked only in
  the pipeline model.
- The pipeline model checks the pipeline described in this document. Node cache implementation issues each
  install as an operation through the same four stages and writes a merge in the search stage, so the install
  rule and the merge window hold by order there. The models have not checked that arrangement.

Choices
~~~~~~~

The architecture left these points open. The models settle them as follows, and the sections above describe
the result.

- The pipeline has four stages. The valid bits are read in compare, a hit reads its data in the fourth stage,
  and a miss writes its merge, allocation or hold in the fourth stage.
- The lowest-numbered match wins, and an allocation takes the lowest-numbered free MSHR. The read is sent
  when the MSHR is allocated and returns memory's version at that time.
- A way is present when any of its valid bits is set. The install reuses the present way of the same tag and
  otherwise takes the round-robin victim, which ignores presence and advances only when it is taken.
- The install sets the bits of its waiter contexts, keeps the way's bits for the same tag and clears the
  blocked contexts. It writes nothing when every waiter context is blocked.
- A bank installs one line per cycle, the lowest-numbered complete MSHR first.
- The waiting lists and the replay, hold and fault lists are linked through the one next-slot array. A
  completion splices the whole list in one cycle, together with a merge written in the same cycle.
- A merge into an MSHR that has completed goes to the replay list. A merge in the window of a failed MSHR is
  replayed, not faulted.
- Faults return through a fault list per bank, one per cycle.
- A held miss blocks replays and new lookups. Held misses wait on a list, and a pending install blocks all
  issue.
- A commit acts at the end of its cycle. It blocks an MSHR allocated in that cycle, and a lookup issued in
  that cycle counts as issued before it. A replay counts as a new issue for the version check.

Counterexamples
~~~~~~~~~~~~~~~

The first versions of the pipeline model followed the architecture's wording, and the model found four
counterexamples in it. A fifth came from a first version of the install's valid bits. ``make
model-mutants`` runs each first version on a copy and expects the error shown.

1. The merge window ends at the search (``ce_window_search``, "merge into a released MSHR"). Ray A misses
   line L and allocates MSHR 0. Ray B, issued four cycles after A, is in compare when the last beat of L
   arrives and MSHR 0 completes. B searches in the next cycle and matches MSHR 0, whose window then closes
   because B has passed the search. B's merge is written one cycle later into a free MSHR, and B is never
   replayed. The trace ends the read with SLVERR. With OKAY it fails the same way. Fix: the MSHR matches
   searches only in the first cycle after completion and frees at the end of the second.
2. A failed MSHR frees at its last beat (``ce_fault_window``, "merge into a released MSHR"). Ray A
   allocates MSHR 0 for L. Ray B, issued three cycles after A, searches in the cycle in which the last beat
   arrives with SLVERR, still sees MSHR 0 filling and merges. The MSHR frees at that beat, and B's merge is
   written one cycle later into a free MSHR. Fix: every completion, failed ones included, has the same
   two-cycle window, and a merge in the window of a failed MSHR is replayed.
3. An install starves behind hits (``ce_install_starved``, "install waits without bound", three slots).
   Ray C waits on MSHR 1 for L1. Rays A and B hit L0 in the same set, issued in consecutive cycles, and each
   is issued again two cycles after its data read. In every cycle one of them is in tag read or is a hit
   between compare and data read, so the install of L1 never goes. The pattern repeats every five cycles,
   and the model stops it after 12 cycles of waiting. Fix: while an install is pending the bank issues no
   lookup.
4. A second miss finds the head of the bank taken (``ce_hold_register``, "miss finds the bank head full",
   three slots, one MSHR). Ray A misses L1 and takes the only MSHR. Ray B misses L0 one cycle behind it,
   finds no free MSHR and is held. Ray C, one cycle behind B, finds no free MSHR either, and the single hold
   register is taken. The trace stops C from merging with a commit of its context. A miss of a third line
   reaches the same state. Fix: held misses form a list through the next-slot array.
5. A reused way keeps a blocked context's bit (``ce_reuse_keeps_blocked``, message model, "valid line is not
   fresh for its context"). A ray of context 1 misses L and allocates MSHR 1, which reads version 0 of L.
   Context 0 commits, which blocks MSHR 1 for context 0. A ray of context 0 misses L, allocates MSHR 0, reads
   version 1 and installs L into way 0, valid for context 0. MSHR 1 then installs into way 0, since it holds
   the tag, and writes version 0 while keeping context 0's bit, so context 0 would hit data older than its
   commit. Fix: the install clears the bits of the contexts it is blocked for.

Directed tests
~~~~~~~~~~~~~~

The node cache testbench must contain these tests, one per counterexample.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Stimulus
     - Expected outcome
   * - 1
     - A misses L. B looks up L so that B is in tag read, compare, search and data read in the cycle of the
       install, one run each, and in the two cycles after it. Every run with OKAY and with SLVERR on the last
       beat.
     - With OKAY: one read of L, and A and B each get L exactly once. With SLVERR: A gets FAULT, and B gets
       FAULT if it merged before the last beat, or else L from a second read. No slot is lost, and no MSHR
       is allocated while a merge into it is in flight.
   * - 2
     - A misses L. The last beat of L returns SLVERR in the cycle in which B searches for L.
     - A gets FAULT once. B is replayed, reads L again and gets it once.
   * - 3
     - Two or more slots hit L0 of set s back to back, each issued again as soon as its line returns. A
       third slot misses L1 of set s, and L1 returns while the hits go on.
     - L1 is installed within 4 cycles of its last beat (plus one per install of the bank that goes before
       it), and the third slot gets L1.
   * - 4
     - All 32 MSHRs wait on held reads. Four slots miss four new lines of one bank in consecutive cycles. The
       reads are then released one at a time.
     - All four misses are held, in order. The bank issues nothing else while they are held. Each allocates
       when an MSHR frees and gets its line exactly once.
   * - 5
     - A context-1 ray misses L and its read is held. Context 0 commits after memory rewrites L. A context-0
       ray misses L. The context-0 read returns first, then the context-1 read with the old data.
     - L stays in one way. After both installs the way is valid for context 1 and not for context 0. A
       context-0 lookup of L misses and returns the new data, and a context-1 lookup hits the old data.

Deliberate bugs
~~~~~~~~~~~~~~~

``make model-mutants`` also applies these deliberate bugs to copies of the models, to show that each check
can fail. Each copy must report the error shown, and every one does.

.. list-table::
   :header-rows: 1

   * - Copy
     - Bug
     - Error reported
   * - ``bug_no_install_rule``
     - The install ignores hits between tag read and data read.
     - A hit reads a line fetched before its context's commit.
   * - ``bug_no_window``
     - The MSHR frees at its install.
     - Second fetch of a line that is valid for the context.
   * - ``bug_no_tag_reuse``
     - The install always takes the victim.
     - Line valid in two ways.
   * - ``bug_commit_no_block``
     - A commit does not block open MSHRs.
     - Valid line is not fresh for its context.
   * - ``bug_no_bypass``
     - The search does not see the allocation in the data-read stage.
     - Second MSHR for a line that is still open for merging.
   * - ``bug_tag_read_not_blocking``
     - A lookup in tag read does not hold the install back.
     - Second fetch of a line that is valid for the context.
   * - ``bug_no_context_check``
     - A hit ignores the context's valid bit.
     - A hit reads a line fetched before its context's commit.
   * - ``bug_free_on_error_beat``
     - A failed read completes at its first error beat.
     - Read outstanding for an MSHR that is not filling.
   * - ``bug_lost_window_merge``
     - A merge in the window is dropped.
     - Slot held in more or fewer than one place.
