Node cache implementation
=========================

``bhr_ncache`` holds 32 KB of node, triangle and instance lines in two banks. A line goes to bank
``line[0]`` (address bit 6) and to set ``line[6:1]``, and the rest of the line pointer (27 bits) is its
tag. Each bank has 64 sets of 4 ways and takes one lookup per cycle. Misses share 32 MSHRs, one per AXI
read ID, and the rays waiting for a line are linked through a 256-entry next-slot array. This document
describes the RTL. The protocol rules that it implements, and the models that check them, are described in
the node cache protocol document.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``lookup[2]``
     - ``bhr_vr_if.dst`` of ``lookup_req_t``
     - One lookup port per bank. A request on port *b* must have ``line[0]`` = *b*.
   * - ``box_out``, ``tri_out``, ``inst_out``
     - ``bhr_credit_if.src``
     - Lines to the testers, chosen by the request's ``kind``, with 16 credits each
   * - ``fill_fault``
     - ``bhr_pipe_if.src`` of a slot number
     - A waiting ray whose line read returned SLVERR or DECERR, one per cycle
   * - ``fill_rd``
     - ``bhr_axi_rd_if.req``
     - Line reads, IDs 0 to 31, four beats each
   * - ``cfg``
     - ``bhr_cfg_if.unit``
     - Only ``commit`` is read
   * - ``evt``
     - ``bhr_evt_if.ncache``
     - ``perf_cache_hit`` and ``perf_cache_miss``

Each lookup port enters a two-entry skid buffer, so ``ready`` comes from a flop and is low in reset. A
line that hits reaches its tester five cycles after the lookup is taken.

Bank pipeline
-------------

Every operation of a bank, lookup or install, passes the same four stages, so operations of one set
can never overtake each other.

.. list-table::
   :header-rows: 1

   * - Stage
     - Lookup
     - Install
   * - Issue
     - tag RAM read, of the head of the skid buffer or of a waiting lookup
     - tag RAM read
   * - Compare
     - tags against the valid bits of the lookup's contexts
     - choice of the way, tag RAM write, valid bits and victim pointer updated, fill buffer read
   * - Search
     - a hit reads the data RAM, a miss searches the MSHRs
     - data RAM write, waiters handed to the replay list, MSHR freed
   * - Output
     - the line is registered toward its tester
     -

The tag RAM (64 x 108 bits per bank) and the data RAM (256 x 512 bits per bank) are single-port. An
install writes the tags in its compare stage, and no operation issues in that cycle, so a bank issues at
most one install every two cycles. Valid bits (one per context and way) and the round-robin victim
pointers are flops.

An install writes the data RAM in its search stage, exactly where a hit reads it. A lookup that read
the tags before the install has already read its data when the install writes, and a lookup issued after
the install sees the new tag. This is how the RTL meets the rule that a hit never reads a line that
replaced its tag. An install does not wait for lookups of its set to drain.

The install takes the way whose tag matches and which is valid for any context, so a line fetched again
for other contexts never occupies a second way. Otherwise it takes the set's victim and advances the
pointer. The new valid bits are the MSHR's contexts plus the bits already in the way, less every context
committed since the MSHR opened.

Issue order
-----------

Each cycle a bank issues at most one operation, in this priority:

1. an install, when an MSHR of the bank has its whole line (the two banks alternate, because they share
   one fill buffer read port);
2. a held miss, when the bank has one, an MSHR is free and no other held miss is on its way;
3. the head of the bank's replay list;
4. a new lookup from the scheduler.

While a bank holds misses it issues nothing else but installs. Every operation except an install needs a
credit of its tester. At most one operation a cycle goes to each tester across both banks. Waiting work
wins over a new lookup, and the banks alternate otherwise. Since both pipelines have the same length,
the two banks never deliver to one tester in the same cycle, and the output to each tester is a
register with no queue.

A lookup takes its credit at issue and returns it in the search stage if it misses. The tester returns
the credit of a delivered line when it pops it. A replay therefore always holds a credit for its line,
and nothing inside the cache stalls.

Misses
------

In the search stage a miss compares its line with the 32 MSHRs. A busy MSHR of the same line matches
unless it is blocked for one of the lookup's contexts. A match appends the slot at the MSHR's tail with
one next-slot write. Otherwise the lookup allocates a free MSHR (bank 0 takes the lowest free one and
bank 1 the highest), which is visible to the next cycle's search. A lookup that finds neither waits in
its bank's hold queue (four entries, enough for the lookups still in the pipeline behind the first held
miss).

While either bank holds a miss, every other allocation leaves one MSHR free. A held miss is issued again
when an MSHR is free and no other held miss is on its way. From its issue until its search the spare MSHR
stays kept back, and in its search the held miss is served first, so the other bank cannot starve it.
The held miss's decision therefore reads only registered state, which keeps the MSHR search out of the
issue stage's timing path.

An MSHR stays open for merges until its install reaches the search stage. Every lookup that read the
tags before the install has passed the search by then, so the merge window of the protocol is the
install's own pipeline delay. In that cycle the MSHR's list is spliced onto the tail of the bank's
replay list and the MSHR is freed.

The replay list needs each slot's request again. Each bank keeps the requests of its new lookups in a
256-entry RAM (1R1W, indexed by slot) and reads the entry of the next replay head one cycle ahead.

Line reads and errors
---------------------

An allocated MSHR's read leaves on ``fill_rd`` with the MSHR number as its ID, lowest pending MSHR first.
Each beat is registered on arrival and then lands in one of four fill buffers, one per beat position (32 x 128 bits each), so that an install reads
the whole line in one cycle. A line whose last beat arrives is queued for the install of its bank.

A read with SLVERR or DECERR on any beat is not installed. Its waiting list, with a lookup that merges
in the same cycle, is spliced onto the fault list, and the MSHR is freed at once. The fault list sends
one slot a cycle on ``fill_fault``. A lookup of the line after that allocates a new MSHR and reads the
line again.

Commits and contexts
--------------------

A commit of context *c* clears bit *c* of every valid bit in one cycle and blocks *c* in every busy MSHR.
A blocked MSHR still serves its waiters, which replay and read the line again, but it takes no merge
that reads for *c* and its install never sets bit *c*.

Every operation carries a mask of the contexts it reads for. ``lookup_req_t`` has no context field yet,
so every lookup carries all four contexts. A lookup then hits only a line that is valid for every context,
and a commit of any context drops every line for all of them. This is correct, and it is the behaviour
that one valid bit per context is meant to avoid. Once the lookup carries its context, the mask becomes
that context's bit alone and nothing else changes.

Memory that rays may still read must not change until their epoch has retired, and rewritten memory must
be committed before rays read it. The cache relies on both rules, because a ray of the old epoch may
refill a line after the commit.

Performance events
------------------

``perf_cache_hit`` and ``perf_cache_miss`` count new lookups that hit or miss. Replays and held misses are
not counted. Both banks can count in one cycle, and the event carries one pulse a cycle, so a 16-bit
backlog per event sends the surplus in later cycles. A backlog that reaches 65,535 drops events.

Checks
------

Three checkers are bound to the cache.

.. list-table::
   :header-rows: 1

   * - Checker
     - Asserts
   * - ``bhr_ncache_chk``
     - Every lookup is answered exactly once, by a line or a fault, within 200,000 cycles. Lookups come
       on the right bank with a known kind. Credits stay at most 16, no tester is sent more than its
       queue holds, and one bank at most delivers to a tester in a cycle. Read addresses are stable,
       aligned and four beats long, with IDs below 32 that are not reused in flight.
   * - ``bhr_ncache_bank_chk``
     - No line is valid in two ways of a set. Every hit reads the data of the line whose tag it
       matched, in one way at most. No install sets a committed context, and nothing issues in a tag
       write cycle.
   * - ``bhr_ncache_mshr_chk``
     - Each slot waits in exactly one place (pipeline, hold queue, MSHR, replay list or fault list)
       and leaves only from there, and no slot is left on an empty list. No MSHR completes without a
       waiter, only free MSHRs are allocated, and no second MSHR opens for a line that an open MSHR
       could take.

Tests
-----

The testbench (``dv/ncache``) drives both lookup ports from a stand-in for the scheduler, keeps a queue
of 16 for each tester with a random pop rate, and models memory with 60 to 200 cycles of latency, one
beat a cycle from any burst that is due (so IDs interleave and reorder), and injected SLVERR or DECERR.
Every line that reaches a tester is compared with memory. ``make test TESTS=ncache_<name>`` runs one.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
   * - ``ncache_basic``
     - 64 lines fill their sets, hit on the second touch (checked by the performance events) and are
       evicted round robin
   * - ``ncache_same_line``
     - two lookups of one line in consecutive cycles, then sixteen, fetch the line once
   * - ``ncache_install_window``
     - a lookup of a missing line in every cycle from the miss through the install and after, at ten
       memory latencies and in both banks at once, fetches the line once
   * - ``ncache_fill_hit_set``
     - four resident lines of a set hit in every cycle while fills of the same set evict them
   * - ``ncache_siblings``
     - sixteen waiters on a line in each bank, with the fills completing together, deliver 32 box lines
       through 16 credits and a slow box tester
   * - ``ncache_commit``
     - Memory rewritten and committed is read fresh for each context. Lines whose reads were in flight
       at a commit are read again. Commits fall at random points around installs.
   * - ``ncache_slverr``
     - eight waiters on a failing read all get ``fill_fault``, and the line is read again afterwards
   * - ``ncache_fault_window``
     - a lookup of a failing line in every cycle across the fault, with merges in the cycle of the last
       beat
   * - ``ncache_hold``
     - 80 lines missing at once through 32 MSHRs, each looked up twice, fetch each line once
   * - ``ncache_reuse_blocked``
     - a read opened before a commit installs into the way that a newer read of the line filled, and
       does not leave the line valid for the committed context
   * - ``ncache_reset``
     - three resets in random traffic, each followed by a lookup taken in the first cycle after it
   * - ``ncache_random``
     - 20,000 lookups over a small pool of lines, with errors, commits and changing tester rates
   * - ``ncache_perf``
     - the figures below

The counterexamples of the protocol models map onto these tests: the merge window onto
``ncache_install_window``, the fault window onto ``ncache_fault_window``, the starved install onto
``ncache_fill_hit_set``, the hold register onto ``ncache_hold`` and the reuse of a blocked way onto
``ncache_reuse_blocked``.

Measured with ``make test TESTS=ncache_perf``:

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
   * - Read bytes per cycle, every lookup a miss, 100-cycle memory
     - 15.98 (the port carries 16)
   * - Mean busy MSHRs in the same stream
     - 31.0 of 32
   * - Lookups answered per cycle, resident lines, box and leaf lookups in different banks
     - 1.99

Limitations
-----------

- Lookups carry no context, so a commit drops the lines of every context (see Commits and contexts).
- The tests start from reset only. Under a random initial state the RAM checkers report a read mismatch
  at the first clock edge, before any control reaches them.
- The fill buffers are four arrays of exactly 4,096 bits, which the RAM wrapper keeps in flops, so they
  add 16,384 flops where the architecture plans register-file macros.
- The MSHR search, allocation and next-slot write sit in one cycle. ``make synth-ncache`` (the cache
  behind its lint harness, slow corner, layout estimate) gives 109,247 cells, 26,319 of them registers,
  and meets the 2,500 ps clock with 72 ps to spare. No layout has been run.
