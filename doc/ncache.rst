Node cache
==========

``bhr_ncache`` keeps the lines that traversal reads (box nodes, triangle records and instance records, 64
bytes each) in 32 KB. A line goes to bank ``line[0]`` (address bit 6) and to set ``line[6:1]``, and the rest
of the line pointer (27 bits) is its tag. Each bank has 64 sets of 4 ways and takes one lookup per cycle, and
it keeps taking lookups while fills are installed, because an install uses one issue cycle of its bank. The
cache is non-blocking. A lookup that misses leaves its ray waiting on one of 32 miss status holding registers
(MSHRs), which both banks share, and the bank goes on with the next lookup. When the line arrives it is
installed, and the waiting rays look it up again.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``lookup[2]``
     - ``bhr_vr_if.dst`` of ``lookup_req_t``
     - One lookup port per bank, with the slot, context, level, kind, record line, triangle pick and line.
       A request on port *b* must have ``line[0]`` = *b*.
   * - ``box_out``, ``tri_out``, ``inst_out``
     - ``bhr_credit_if.src``
     - Lines to the testers, chosen by the request's ``kind``, with 16 credits each. ``inst_out`` also
       carries the request's record line (``inst_line``), which tells the instance transformer whether the
       line is a static record or line 0 or 1 of a motion record. ``tri_out`` carries the request's triangle
       pick (``tri_pick``), which tells the triangle tester whether the line is an FP32 record or a quantized
       line, and which of its four triangles to test
   * - ``fill_fault``
     - ``bhr_pipe_if.src`` of ``fill_fault_t``
     - A waiting ray whose line read failed, with the read's response (SLVERR or DECERR), one per cycle
   * - ``fill_rd``
     - ``bhr_axi_rd_if.req``
     - Line reads, IDs 0 to 31, four beats each
   * - ``cfg``
     - ``bhr_cfg_if.unit``
     - Only ``commit`` is read
   * - ``evt``
     - ``bhr_evt_if.ncache``
     - ``perf_cache_hit`` and ``perf_cache_miss``

Each lookup port enters a two-entry skid buffer, so ``ready`` comes from a flop, gated low in reset. A line
that hits reaches its tester five cycles after the lookup is taken, unless it is a box line that waits in the
box queue behind earlier ones.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Kind
     - Contents
   * - Tags
     - 2 banks x 64 sets x 108 bits
     - 1R1W RAM
     - Tags of the four ways of a set
   * - Valid bits
     - 2 x 64 x 4 ways x 4 contexts
     - flops, reset
     - One bit per way and context
   * - Data
     - 2 x 256 x 512 bits
     - one-port RAM
     - Line of each way
   * - Replacement bits
     - 2 x 64 x 3 bits
     - flops, reset
     - Tree pseudo-LRU state of each set
   * - MSHRs
     - 32
     - flops, reset
     - Busy and failed flags, line, blocked contexts, head, second slot and tail of the waiting list
   * - Fill buffers
     - 4 x 32 x 128 bits
     - 1R1W RAM
     - Beats of the line being read for each MSHR
   * - Next-slot array
     - 256 entries
     - flops, reset
     - Links of every waiting list and replay list
   * - Stored requests
     - 2 x 256 entries
     - 1R1W RAM
     - Context, level, kind, record line, triangle pick and line of each slot's lookup, read for its replay
   * - Pending links
     - one per bank
     - flops, reset
     - Link write of the bank's merge in the previous cycle
   * - Replay lists
     - one per bank
     - flops, reset
     - Head, second slot and tail
   * - Install queues
     - one per bank, 32 entries
     - flops, reset
     - MSHRs whose line is complete, in completion order
   * - Hold queues
     - one per bank, 4 entries
     - flops, reset
     - Misses that found no free MSHR
   * - Fault queue
     - 32 entries
     - flops, reset
     - Failed MSHRs and their responses
   * - Box queue
     - 16 x 521 bits
     - two 1R1W RAMs of 8 entries, pointers in flops, reset
     - Box lines on their way to the box tester, even entries in one RAM and odd entries in the other

A way is present when at least one of its valid bits is set. The tag of a way with no valid bit set is
ignored. A slot has at most one operation in flight, so it is on at most one list at a time, and the one
next-slot array links the MSHR waiting lists and the replay lists of both banks. A whole waiting list is
appended to a replay list with one link write.

Bank pipeline
-------------

Every operation of a bank, lookup or install, passes the same four stages, one cycle each, and nothing stalls
once it is issued.

.. list-table::
   :header-rows: 1

   * - Stage
     - Lookup
     - Install
   * - Issue
     - The operation is chosen and the tags of its set are read.
     - The same.
   * - Compare
     - The tags are compared with the line. A way whose tag matches and whose valid bit of the lookup's
       context is set is a hit, and it becomes the set's most recently used way.
     - The way is chosen and the tags are written. The fill buffers are read. The valid bits and the
       replacement bits are written a cycle later.
   * - Search
     - A hit reads the data RAM. A miss searches the MSHRs and merges, allocates or is held.
     - The data RAM is written, the MSHR's waiting list is appended to the replay list and the MSHR is freed.
   * - Output
     - The line is registered toward its tester.
     -

The tag array has a read port for the issue stage and a write port for the install in compare, so an install
uses one issue cycle. The valid bits are flops, read in compare. The install writes them in the following
cycle, because the tag compare, the choice of the way and a write decoded over every set do not fit one cycle
at 400 MHz. The replacement bits of a hit or an install are written a cycle late for the same reason. An
install and a hit both use the data RAM in the search stage, which holds one operation, so they never meet
there.

Operations of one bank never overtake each other, and this keeps installs and lookups of a set consistent
without stalling the bank:

- A lookup issued before an install reaches compare and search before it, so it reads the old tags, the old
  valid bits and, on a hit, the old data. A line that the install replaces is read whole before it is
  overwritten.
- A lookup issued in the cycle after an install reads the tag array in the cycle of the install's tag write,
  which the array does not yet return. In compare it takes the tags of its set from the install, which is then
  in the search stage, instead of from the array. Later lookups read the new tags from the array. The same
  lookup takes the valid bits of the installed way from the install's registered write, which the flops hold
  only from the next cycle. Every lookup after the install therefore sees the new valid bits and, on a hit,
  the new data.
- An install chooses its way in compare with the same forward, so two installs into one set in consecutive
  cycles see each other.

Issue order
-----------

Each cycle a bank issues at most one operation, in this priority:

1. an install, when the bank's install queue is not empty (the two banks alternate when both have one,
   because they share the read port of the fill buffers);
2. the head of the hold queue, when the bank holds a miss, an MSHR is free and no other held miss is on its
   way;
3. the head of the bank's replay list;
4. a new lookup from the skid buffer.

While a bank holds misses it issues nothing but installs and held misses. Every operation except an install
needs a credit of its tester. A lookup takes its credit at issue and returns it in the search stage if it
misses. The tester returns the credit of a delivered line when it pops it. Up to two credits of a tester are
taken and two given back in a cycle.

At most one operation a cycle goes to the triangle tester and one to the instance tester across both banks.
Both banks can issue a box step in the same cycle when two box credits are free. With one free credit, only
one of them issues. Where one bank must wait, waiting work wins over a new lookup, and the banks alternate
otherwise. Since both pipelines have the same length, the two banks never deliver to the triangle or the
instance tester in the same cycle, and their outputs are registers with no queue.

Both banks' box hits go through the box queue. Each cycle the oldest waiting box line goes to the box tester,
in the order queue head, bank 0, bank 1, and the rest are written behind the queue's tail. A line that finds
the queue empty passes it in the same cycle, so a box hit sees no added latency unless lines wait ahead of
it. Every entry holds a box credit, so the queue never holds more than 16 lines. A box lookup that misses gives
its credit back and leaves nothing in the queue, so the box tester loses nothing to the miss while the other
bank has a box hit.

MSHRs and merging
-----------------

In the search stage a miss compares its line with the 32 MSHRs. A busy MSHR of the same line matches unless it
has failed or is blocked for the lookup's context (see Contexts and commits). Of several matches, the
lowest-numbered MSHR is taken. A match appends the slot to the MSHR's waiting list: the MSHR's tail is
updated at once, and the link from the old tail to the slot is registered and written to the next-slot array
one cycle later, which keeps the MSHR search out of the decode of the 256 links. The first merge into an
MSHR also records the slot as the MSHR's second slot.

The late write is never seen. A merge into an MSHR takes the search stage of the MSHR's bank, so the MSHR's
install can follow in the next cycle at the earliest. That install takes the head's link from the MSHR's
second slot, not from the array, and the replay that reads the link comes a cycle later, when it has been
written. If the MSHR's read fails in the merge's cycle, its fault walk reads the head's link two cycles
later, because the fault queue is registered. The MSHR checker asserts that no replay or fault walk reads a
link while its write is pending.

Without a match the miss allocates a free MSHR (bank 0 takes the lowest free one and bank 1 the highest),
which sends a 4-beat read with the MSHR number as its AXI ID. The MSHR is busy from the next cycle, so two
lookups of one line in consecutive cycles share it. A miss that finds neither a match nor a free MSHR joins
its bank's hold queue.

While either bank holds a miss, every other allocation leaves one MSHR free. A held miss is issued again when
an MSHR is free and no other held miss is on its way, and from then until its search the spare MSHR stays
kept back. In its search the held miss is served first, so the other bank cannot starve it. A reissued held
miss reads the tags again, because its line may have arrived while it waited. Four entries per hold queue are
enough for the lookups that are in the pipeline behind the first held miss.

An MSHR stays open for merges until its install reaches the search stage, where it is freed. Every lookup that
read the tags before the install has passed the search by then, so a lookup either merges and is replayed or
reads the tags after the install and hits. A replay is a new lookup of the same slot and line from the issue
stage on, with its request read from the stored requests one cycle ahead. It normally hits. It misses if the
line was evicted or invalidated since the install, or if the install did not set the bit of its context, and
it then searches the MSHRs like any other miss.

Each replay list holds its second slot in a register, read from the next-slot array a cycle ahead, so a pop
at issue only chooses between registers. When an install splices a waiting list onto the replay list, the
link is written even if a pop empties the list in the same cycle. The popped slot is then in the pipeline,
and its link is written again before anything reads it.

Fills and installs
------------------

An allocated MSHR's read leaves on ``fill_rd`` with the MSHR number as its ID, lowest pending MSHR first. Read
data of different IDs arrives interleaved and in any order. Each beat is registered on arrival and written to
the fill buffer of its position, so that an install reads the whole line in one cycle. An MSHR stays busy
until the last beat of its read has arrived, whatever the responses, so its ID is never reused while a beat is
outstanding. When every beat was OKAY, the MSHR joins the install queue of its line's bank.

The install takes the way whose tag matches and which is valid for any context, so a line is never valid in
two ways of a set. Otherwise it takes the lowest-numbered way with no valid bit set, and if there is none, the
way that the set's tree pseudo-LRU bits point at. The root bit chooses between ways 0 and 1 and ways 2 and 3,
and the other two bits choose within each pair. A hit or an install points every bit on its way's path at the
other half, one cycle after the compare, so a victim chosen in the next cycle does not yet see that touch.
The tree alone can point at a full way while another is empty, which is why empty ways go first.
Lines read by every ray, such as the TLAS root, stay resident this way, because their hits keep them away from
replacement. The line becomes valid for
every context that has not committed since the MSHR was allocated, because it was read after that context's
latest commit. When every context has committed since then, nothing is written and the pointer stays.

Errors
------

A read with SLVERR or DECERR on any beat is not installed. At its last beat the MSHR is marked failed and
queued on the fault queue with the response of the first failing beat. A failed MSHR takes no merge, so a
lookup of the line that searches after the last beat allocates a new MSHR and reads the line again. The fault
queue walks the waiting list of one failed MSHR at a time and sends one slot per cycle on ``fill_fault``, with
the response. After the last waiter the MSHR is freed, and the next failed MSHR starts in the same cycle. The
scheduler ends each faulted ray with FAULT and records the response in the context's fault record.

Contexts and commits
--------------------

The tags hold no context or epoch. Each way has one valid bit per context instead, and a lookup hits only if
the tag matches and the bit of its context is set.

A commit of context *c* clears bit *c* of every way in one cycle and marks every busy MSHR, including one
allocated in the commit's cycle, as blocked for *c*. A blocked MSHR still serves the rays waiting on it, which
replay when it completes. Its install does not set bit *c*, so rays of context *c* among them miss and read
the line again. The MSHR takes no new merge from context *c*. When its install reuses a way that holds the
same tag, it clears bit *c* there, because its data may be older than the commit. Other contexts keep their
bits and their merges. Lookups of context *c* that were issued before the commit go on and may use data read
before it, and a lookup issued in the commit's cycle or later reads for the new epoch.

Memory that rays of a context may read must not change until that context commits, and rewritten memory must
be committed before rays read it (Interface specification, Commit). The cache relies on both rules, because a
ray of the old epoch may refill a line after the commit, and an install sets the bits of contexts that did not
ask for the line.

Performance events and statistics
---------------------------------

``perf_cache_hit`` and ``perf_cache_miss`` count new lookups that hit or miss. Replays and held misses are not
counted. Both banks can count in one cycle, and the event carries one pulse a cycle, so a 16-bit backlog per
event sends the surplus in later cycles. A backlog that reaches 65,535 drops events.

For simulation, ``bhr_ncache_stats`` is bound into every ``bhr_ncache`` (instance ``u_ncache_stats``) and
counts from the end of reset. A testbench reads it by hierarchical reference, for example
``u_dut.g_traversal.u_ncache.u_ncache_stats`` in the top-level testbench. ``clear()`` starts a measurement
window and ``report(label)`` prints three lines per bank.

.. list-table::
   :header-rows: 1

   * - Name
     - Per bank
     - Meaning
   * - ``cycles``
     - no
     - Cycles counted
   * - ``ready_low``, ``ready_low_fraction(bank)``
     - yes
     - Cycles with the lookup port's ready low, and their fraction of ``cycles``
   * - ``stalled``
     - yes
     - Cycles with the lookup port's valid high and ready low
   * - ``lookups``, ``hits``, ``hit_rate(bank)``
     - yes
     - New lookups that reached the search stage, those that hit, and the ratio
   * - ``replays``, ``installs``
     - yes
     - Replays and held misses, and installs, that reached the search stage
   * - ``mshr_busy_sum``, ``mshr_occupancy(bank)``
     - yes
     - Sum over cycles of the busy MSHRs whose line belongs to the bank, and its mean
   * - ``issued[bank][tester]``
     - yes
     - Lookups, replays and held misses issued toward each tester
   * - ``idle_empty``, ``idle_held``, ``idle_credit``, ``idle_tester``
     - yes
     - Cycles without an issue because nothing waited, because misses were held with no MSHR to give them,
       because the waiting operation's tester had no credit, or because it lost its tester to the other bank
       (for a box step, because only one box credit was free)

Checks
------

Four checkers are bound to the cache.

.. list-table::
   :header-rows: 1

   * - Checker
     - Asserts
   * - ``bhr_ncache_chk``
     - Every lookup is answered exactly once, by a line or a fault, within 200,000 cycles. Lookups come on the
       right bank with a known kind. Credits stay at most 16, no tester is sent more than its queue holds,
       and one bank at most delivers to the triangle or the instance tester in a cycle. The box queue holds
       at most 16 lines, and its lines, those sent to the box tester and not credited back, and the free box
       credits add up to at most 16. Read addresses are stable, aligned and four beats long, with IDs below
       32 that are not reused in flight.
   * - ``bhr_ncache_bank_chk``
     - No line is valid in two ways of a set. The compare stage sees every tag written before it, through the
       array or the forward. Every hit reads the data of the line whose tag it matched, in one way at most. The
       hold queue never holds more than its four entries.
   * - ``bhr_ncache_mshr_chk``
     - Each slot waits in exactly one place (pipeline, hold queue, MSHR, replay list or fault walk) and leaves
       only from there, and no slot is left on an empty list. No MSHR completes without a waiter, only free
       MSHRs are allocated, a read completes only for a busy MSHR that has not failed, and no second MSHR opens
       for a line that an open MSHR could take for the same context.
   * - ``bhr_ncache_stats``
     - Nothing. It only counts (see Performance events and statistics).

Tests
-----

The testbench (``dv/ncache``) drives both lookup ports from a stand-in for the scheduler, keeps a queue of 16
for each tester with a random pop rate, and models memory with 60 to 200 cycles of latency, one beat a cycle
from any burst that is due (so IDs interleave and reorder), random address-channel backpressure, and injected
SLVERR or DECERR. Every line that reaches a tester is compared with memory. A lookup of context *c* taken in
the cycle of a commit of *c* or later must return at least the version that memory had at that commit. Every
fault must follow a failed read of the line, issued after the lookup, with the same response. ``make test
TESTS=ncache_<name>`` runs one test, on three seeds except ``ncache_perf``, which runs on one.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
   * - ``ncache_basic``
     - 64 lines fill their sets, hit on the second touch (checked by the performance events) and are evicted
       by a fifth line per set
   * - ``ncache_same_line``
     - two lookups of one line in consecutive cycles, then sixteen, fetch the line once
   * - ``ncache_install_window``
     - a lookup of a missing line in every cycle from the miss through the install and after, at ten memory
       latencies and in both banks at once, fetches the line once
   * - ``ncache_fill_hit_set``
     - four resident lines of a set hit in every cycle while fills of the same set evict them
   * - ``ncache_siblings``
     - sixteen waiters on a line in each bank, with the fills completing together, deliver 32 box lines
       through 16 credits and a slow box tester
   * - ``ncache_commit``
     - memory rewritten and committed is read fresh by the committing context, lines whose reads were open at
       a commit are read again for it, and commits fall at random points around installs
   * - ``ncache_slverr``
     - eight waiters on a failing read all get ``fill_fault`` with the response of the read, SLVERR in half
       the rounds and DECERR in the others, and the line is read again afterwards
   * - ``ncache_fault_window``
     - a lookup of a failing line in every cycle across the fault, with merges in the cycle of the last beat
   * - ``ncache_hold``
     - 80 lines missing at once through 32 MSHRs, each looked up twice, fetch each line once
   * - ``ncache_box_pair``
     - with the box tester stopped, bank 0 looks up one resident box line, and then both banks look up
       resident box lines in every cycle. Both banks must deliver in the same cycle exactly 7 times, because
       with one credit left only one bank issues. The box tester must receive exactly 16 lines, and the box
       queue must hold lines while it and the tester hold all 16 credits. The queue peaks at 7 lines. A copy
       of the cache that let both banks issue with one credit failed this test on its credit checks.
   * - ``ncache_plru``
     - lines A to D fill ways 0 to 3 of a set one at a time, A hits, and a fifth line E must replace C, the
       way that the tree points at (round robin would replace A), in both banks
   * - ``ncache_reuse_blocked``
     - a read opened before a commit of context *a* installs into the way that a newer read filled, and leaves
       the line invalid for *a*, which reads it once more
   * - ``ncache_ctx_lines``
     - lines read by four contexts are fetched once; a commit of context 0 leaves them for contexts 1 to 3 and
       only context 0 reads them again; reads open at a commit serve merges of the other context on both
       sides of it; a context rewrites and commits its own lines while another context hits its lines
   * - ``ncache_reset``
     - three resets in random traffic, each followed by a lookup taken in the first cycle after it
   * - ``ncache_random``
     - 20,000 lookups of four contexts over private and shared lines, with read errors, commits that rewrite a
       context's lines under traffic, resets, and changing tester and address-channel rates. Instance
       lookups name a random record line, which must reach ``inst_out`` unchanged through hits, merges and
       replays, and the run must deliver lines 0 and 1 of motion records
   * - ``ncache_fault_merge``
     - a lookup merges into a failing read from 3 cycles before to 5 cycles after its last beat, behind one,
       two and eight waiters, in both banks, with SLVERR on the last beat and DECERR or SLVERR on a random
       beat. Every waiter gets exactly one fault with the response as received, the faults come in merge
       order in consecutive cycles, and every lookup that searched before the last beat faults
   * - ``ncache_splice_merge``
     - a lookup merges into an OKAY read 1 to 4 cycles before its install, behind one and four waiters, alone
       and with a second line of the bank read 1 to 3 cycles ahead, so that its list is spliced behind six
       waiters that still wait on the replay list. Every waiter gets its line once, the waiters of a list in
       merge order, and a list spliced earlier first
   * - ``ncache_merge_run``
     - a lookup of one line in every cycle for 17 or 24 cycles, or in every cycle from the miss on, up to the
       completion of a failing read and of an OKAY read, in both banks
   * - ``ncache_perf``
     - the figures below

The three merge tests place each lookup by the cycle in which it is taken. At the start they measure,
with one lookup per bank, the cycles from a taken lookup to its search, to its read's last beat and to the
install, at a fixed latency, with the address channel always ready and the beats of due reads taken in turn
by ID. A lookup's search edge is the cycle in which ``u_ncache_stats`` counts it, and an install's likewise.
The distance of the last merge is measured in every round and printed, and a test fails when a case is
never met: distances 0, 1 and 2 before the last beat for each list length and bank, and 1, 2 and 3 before
the install for each bank, with the replay list empty and holding waiters. The replay list counts as
holding waiters when fewer replays than the other line's waiters have searched two cycles after the
splice. Timing does not depend on the seed, which draws only the lookup kinds and the random error beat.

Measured with ``make test TESTS="ncache_fault_merge ncache_splice_merge ncache_merge_run"``, on every seed:

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
   * - Cycles from a taken lookup to its search, miss or hit
     - 3
   * - Cycles from a taken hit to its tester
     - 5
   * - Cycles from a read's last beat to its install's search
     - 5
   * - Searches after the last beat of a failing read that still merge and fault
     - up to 2 cycles after it. From 3 cycles after, the lookup reads the line again.
   * - First fault on ``fill_fault`` after the last beat
     - 4 cycles
   * - Distances of the last merge met, before the last beat of a failing read
     - every distance from 3 before to 5 after, placed exactly
   * - Distances of the last merge met, before the install of an OKAY read
     - 1 to 4 placed exactly when alone. With a second line 1 cycle ahead, the two installs take the issue
       slots of a merge placed 1 before, which then searches after the install and hits.

Measured with ``make test TESTS=ncache_perf``:

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
   * - Read bytes per cycle, every lookup a miss, 100-cycle memory
     - 15.97 (the port carries 16)
   * - Mean busy MSHRs in the same stream
     - 31.1 of 32
   * - Lookups answered per cycle, resident lines, box and leaf lookups in different banks
     - 1.99
   * - Cycles in which a bank issues, one new line in sixteen lookups, box and leaf lookups in different
       banks
     - 1.000 in both banks, installs in 0.056 of the cycles

Protocol models
---------------

Two Murphi models in ``dv/murphi`` check the protocol. ``make model`` runs them with rumur, compiles its C
output with ``-O2 -mcx16``, runs each check on one thread and prints the states explored and the verdict. It
fails on any error and on a run that takes more than five minutes. ``make model`` is not part of CI.

``ncache_pipe.m`` is the bank pipeline above, cycle by cycle. It holds the tag array, the valid bits, the data
array, the pseudo-LRU bits, the MSHR table, the next-slot array, the replay list, the hold queue, the install
queue, the fault queue with its walk, and the spare MSHR kept back for a held miss. Its stages are the issue
stage, whose tag read returns the array before that cycle's write, and the compare and search registers. It
has the RTL's issue priority and its one forward, and no other stall or bypass. Each step is one clock cycle,
in which the environment may offer a new lookup, deliver one read beat (OKAY or SLVERR) and commit one
context.

``ncache_msg.m`` is the message level. The tag read of a lookup, its search or data read, each read beat, each
install, replay, fault and commit are separate steps that interleave in any order. An install waits while a
hit is between its tag read and its data read, and an MSHR takes merges until every lookup that had read the
tags before its install has searched. These are the two rules that the pipeline's order keeps.

Both models check the following:

- Every lookup ends exactly once, with its line or a fault. A busy slot is in exactly one place (a stage, a
  list or a waiting list), an idle slot is in none, and no list has a cycle.
- A line is never present in two ways of a set.
- A hit reads the data of the line whose tag it matched. Data is modeled as a line address and a version.
- No data read before a commit of a context is used by a lookup of that context issued after the commit. The
  memory version rises with every commit, and a hit must return at least the version of its context's latest
  commit at its issue. Every set valid bit is checked the same way in every state.
- No lookup allocates an MSHR for a line that is present and valid for its context. The pipeline model also
  checks that no lookup allocates while a complete read of its line waits for its install and is not blocked
  for its context, and that a miss never finds its hold queue full.
- Nothing deadlocks. From every reachable state a state in which every ray has finished can be reached.

Every run has 2 line addresses in one set (3 in ``pipe_3line``) and 2 contexts. Slots, lines and contexts
(and MSHRs in the message model) are symmetric, so states that differ only in their names count once. The
states and times below were measured by ``make model`` on a shared machine, so the times vary with its load.

.. list-table::
   :header-rows: 1

   * - Run
     - Slots
     - Ways
     - MSHRs
     - Beats
     - Commits
     - States
     - Time
   * - ``msg``
     - 2
     - 2
     - 2
     - 2
     - 2
     - 50,660
     - 4 s
   * - ``msg_3slot``
     - 3
     - 1
     - 2
     - 1
     - 1
     - 33,679
     - 4 s
   * - ``pipe``
     - 2
     - 2
     - 2
     - 2
     - 1
     - 12,287
     - 5 s
   * - ``pipe_2commit``
     - 2
     - 2
     - 2
     - 2
     - 2
     - 119,695
     - 41 s
   * - ``pipe_3slot``
     - 3
     - 2
     - 2
     - 2
     - 1
     - 96,877
     - 48 s
   * - ``pipe_3line``
     - 2
     - 2
     - 2
     - 2
     - 1
     - 39,559
     - 13 s
   * - ``pipe_3slot_1way``
     - 3
     - 1
     - 2
     - 1
     - 1
     - 40,238
     - 16 s
   * - ``pipe_3slot_1mshr``
     - 3
     - 1
     - 1
     - 1
     - 1
     - 9,037
     - 2 s

Every run checks liveness, and no run found an error. While the pipeline model was rewritten for this
pipeline, its errors came from the model itself (an invariant that two MSHRs of a line may not both be open,
which a commit makes legal, and a fault walk that read the waiting list's tail after the cycle's merges). No
run reported an error in the pipeline as built, so no new directed test came from the models.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

- They have one bank and one set. Lookups of other sets, the second bank, two allocations in one cycle from
  both ends of the MSHR table, and the alternation of two banks' installs on the fill buffer port are not
  modeled.
- They have 2 or 3 slots, 2 or 3 lines, 2 of the 4 contexts, 1 or 2 MSHRs, reads of 1 or 2 beats instead of
  4, and at most 2 commits in a run. The pipeline model with 3 slots, 2 ways, 2 beats and 2 commits was run
  once outside ``make model`` and ran past five minutes, so it is left out.
- A merge writes its link in its own step. The RTL writes it a cycle later and keeps the second slot of each
  list in registers, which the models leave out.
- Tester credits and queues, the box queue, the skid buffers, the stored requests, the scheduler, abort, reset
  and address-channel backpressure are not modeled. DECERR is handled as SLVERR, and memory contents are a
  version number.
- A read beat completes its MSHR in the cycle it arrives. The RTL registers the beat and completes the MSHR
  two cycles later, which only moves the completion against the lookups.
- Commits may fall at any time. The epoch rule, which lets a ray see at most one commit of its context, is not
  assumed.
- The message model takes the fault walk in any order of failed MSHRs, where the RTL takes them in order of
  completion.
- With 2 lines an install always finds its line present or a way empty, so only ``pipe_3line`` reaches the
  pseudo-LRU choice. A copy whose tree choice fails an assertion showed this once, outside ``make model``. With
  2 ways the tree is one bit, so its three-bit form is checked only by ``ncache_plru`` and the random tests.
  The message model still replaces round robin.

Deliberate bugs
~~~~~~~~~~~~~~~

``make model-mutants`` applies these deliberate bugs to copies of the models, to show that each check can
fail, and expects the error shown. The last column names the ncache test that drives the same hazard in the
RTL.

.. list-table::
   :header-rows: 1

   * - Copy
     - Bug
     - Error reported
     - Test of the hazard
   * - ``bug_no_forward``
     - Compare uses the array's tags, without the install's forward.
     - Second fetch of a line that is valid for the context.
     - ``ncache_install_window``, ``ncache_fill_hit_set``
   * - ``bug_no_tag_reuse``
     - The install never reuses the way that holds its line.
     - Line valid in two ways.
     - ``ncache_commit``, ``ncache_reuse_blocked``
   * - ``bug_commit_no_block``
     - A commit does not block busy MSHRs.
     - Valid line is not fresh for its context.
     - ``ncache_commit``, ``ncache_ctx_lines``
   * - ``bug_no_context_check``
     - A hit ignores the context's valid bit.
     - A hit reads a line fetched before its context's commit.
     - ``ncache_ctx_lines``, ``ncache_random``
   * - ``bug_closed_at_completion``
     - An MSHR takes no merge once its read is complete.
     - Second fetch of a line whose fill waits for its install.
     - ``ncache_install_window``
   * - ``bug_failed_takes_merges``
     - A failed MSHR takes merges.
     - Slot held in more or fewer than one place.
     - ``ncache_fault_window``
   * - ``bug_hold_register``
     - The hold queue has one entry.
     - Miss finds the hold queue full.
     - ``ncache_hold``
   * - ``bug_no_install_rule``
     - (message model) The install ignores hits between tag read and data read.
     - A hit reads a line fetched before its context's commit.
     - ``ncache_fill_hit_set``
   * - ``bug_no_window``
     - (message model) The MSHR frees at its install.
     - Second fetch of a line.
     - ``ncache_install_window``
   * - ``bug_free_on_error_beat``
     - (message model) A failed read completes at its first error beat.
     - Read outstanding for an MSHR that is not filling.
     - ``ncache_slverr``
   * - ``bug_lost_window_merge``
     - (message model) A merge in the window is dropped.
     - Slot held in more or fewer than one place.
     - ``ncache_install_window``

Six of these hazards were also applied once, by hand and outside any make target, to copies of the RTL: the
forward removed, the way always the victim, commits not blocking MSHRs, hits ignoring the context, failed MSHRs
taking merges, and a one-entry hold queue. On two seeds each, the tests named in the table failed on every
copy, by a checker assertion, a testbench error or the testbench's cycle watchdog. ``ncache_slverr``, also run
on the copy whose failed MSHRs take merges, passed there. No copy was made for an MSHR closed at completion,
because the RTL has no separate state for a complete read to change. These copies were made of the cache
before it had the box queue and pseudo-LRU replacement, and they have not been made again since.

Limitations
-----------

- The tests start from reset only. Under a random initial state the RAM checkers report a read mismatch at the
  first clock edge, before any control reaches them.
- The fill buffers are four arrays of exactly 4,096 bits, which the RAM wrapper keeps in flops, so they add
  16,384 flops where the architecture plans register-file macros.
- A held miss stops replays and new lookups of its bank until an MSHR frees. A miss stream above the read
  port's 16 bytes per cycle therefore holds the bank on the MSHRs, as it must.
- ``make synth-ncache`` (the cache behind its lint harness, slow corner, layout estimate) gives 115,436 cells,
  27,339 of them registers, and meets the 2,500 ps clock with 19 ps to spare. The worst path runs from the
  box queue's select flop (``box_from_ram``), through its fanout to 521 multiplexers, to the harness's
  ``box_data`` output, which the output delay constrains. Register to register the estimate leaves 259 ps, on the
  bank's path from ``compare_op`` to ``data_tags``.
  No layout has been run.
- The box queue's two RAMs hold 4,168 bits each, so the RAM wrapper maps them to register-file macros.
