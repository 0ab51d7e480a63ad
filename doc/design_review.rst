Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who worked concrete cases
through it. A second review of the plan added findings A to E. Each finding below gives the failing case,
its severity, the fix now in the specification, and the test or run that covers it. A finding whose test does
not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A lookup reads the tags of a set and hits way 0. In the next cycle a fill installs another line into
       way 0, and the lookup then reads the new line's data as its node.
     - high
     - Installs and lookups of a bank pass one pipeline in order, so a lookup ahead of an install reads the
       old line whole. A lookup issued in the cycle after an install takes the install's tags by forwarding.
     - Node cache protocol models (``make model``); ``ncache_fill_hit_set`` and ``ncache_install_window``,
       with the checker's assertion that the compare stage sees every tag written before it.
   * - 2
     - An MSHR frees when its last waiter replays. A lookup that missed the tags one cycle before the install
       reaches the MSHR search after the free, allocates a second MSHR and installs the line in a second way.
       Two rays of one packet one cycle apart allocate two MSHRs unless allocation is bypassed.
     - high
     - An MSHR stays open for merging until its install reaches the search stage, which every lookup that read
       the tags before the install has passed, and its waiters are then replayed. An allocation is visible to
       the next cycle's search.
     - Node cache protocol models (``make model``); ``ncache_install_window`` and ``ncache_same_line``, with the
       checker's assertion that a line is never valid in two ways.
   * - 3
     - A driver commits a new root in buffer B, the old epoch in buffer A retires, the driver rebuilds the next
       frame in A and commits, and rays hit stale cached lines of A.
     - high
     - A commit drops the context's cached lines. MSHRs opened before the commit serve their waiters, take no
       new merges of that context and do not install for it.
     - ``ncache_commit`` and the top-level ``full_rewrite``.
   * - 4
     - A ray spills on one write ID, ends and returns. Its slot takes a new ray that spills to the same address
       on another ID. The first write lands last, and a late SLVERR on it would end the wrong ray.
     - high
     - A slot is not reused until its outstanding spill count is zero. A spill error faults the ray at its next
       step, or only updates the fault record if the ray has returned.
     - ``sched_errors`` (late spill errors, slot reuse held by outstanding spills), the top-level
       ``full_spill_late`` (spill errors that come back after their rays have returned, while rays of
       another context pass through the slots), and ``full_spill`` and ``full_errors``.
   * - 5
     - Sort-only: the ring write pointer is kept per epoch bank, and after a commit the new epoch's packets
       overwrite unread entries of the old epoch.
     - high
     - One ring per context with issue and completion pointers outside the banks.
     - ``mem_sort`` and the top-level ``sort_commit``.
   * - 6
     - Sort-only: packet *k* gets SLVERR while packet *k* + 1 completes. The pointer skips the failed entry and
       the failed rays' in-flight counts fall twice.
     - high
     - On an error the writer stops the context, waits for its packets in flight, returns FAULT for the failed
       and every later packet, and rewinds the issue pointer. A ray's count falls exactly once.
     - ``mem_sort`` (SLVERR on one packet among several in flight) and the top-level ``sort_ring_error``.
   * - 7
     - Two contexts share bins. One is over quota with a full release queue and commits. The other's ray lands
       in a bin the first owns, whose release waits for the full queue, and the intake stalls for every
       context.
     - high
     - Release queues are chains through the store's next pointers, so a release never waits for space.
     - ``bin_full`` and ``bin_sort`` (isolation scenario: overlapping bins, a context that is never taken, a
       commit, zero intake stall).
   * - 8
     - Four contexts with age limits 48, 32 and 16 cycles apart open 64 single-ray lists in 64 cycles, and with
       one release per cycle the last lists leave 50 cycles late.
     - high
     - Two releases per cycle (three in the sort-only build, finding C), age first. Releases never wait. A
       commit releases the old epoch's lists.
     - ``bin_full`` and ``bin_sort`` (aligned deadlines, worst overshoot 19 and 9 cycles; every list due at
       once, 35 and 25 cycles; short limits on every context with the store full, the intake stalled and
       the drain stopped, 4 cycles in both) and the top-level ``sort_age``.
   * - 9
     - Both banks' oldest ready steps are box steps, so one bank idles and box issue falls below 0.75 per
       cycle. Two fills replaying together send 32 box lines in 16 cycles to a tester that takes 16.
     - high
     - Per bank a box and a leaf ready queue. Both banks may deliver a box node in one cycle, through a
       box queue in front of the tester, and the leaf testers take one step per cycle. Tester input queues
       with credits taken by lookups and replays, two box credits at a time.
     - ``full_perf_box`` (box tester busy on 79.7% to 85.9% of cycles over seeds 1 to 3), ``ncache_siblings`` and ``ncache_box_pair``.
   * - 10
     - MSHRs split 16 per bank and held through replays sustain at most 0.13 lines per cycle per bank.
     - high
     - 32 MSHRs shared by both banks, freed after the install window; waiters replay from a replay queue.
     - ``ncache_perf``: 15.97 read bytes per cycle and 31.1 busy MSHRs on an all-miss stream.
   * - 11
     - The hit RAM needs two reads per cycle, the stack two pops per cycle, and the box-ray and tri-ray RAMs
       1.25 writes per cycle.
     - medium
     - Closest ``t`` in flops; the stack keeps up with one box and one leaf result per cycle; separate world
       and instance ray RAMs.
     - The scheduler checker's RAM-collision assertions, ``sched_rate`` and ``full_perf_box``.
   * - 12
     - The oldest of 128 lists by a comparator tree is about seven compare levels, too slow for 2.5 ns, and
       cannot be pipelined because the chosen list must drop out the next cycle.
     - medium
     - A queue of the open lists in opening order, one entry per list, whose closed entries are removed one
       per cycle. The watermark takes the oldest requesting list among its first four entries.
     - ``bin_full`` and ``bin_sort`` (watermark releases oldest first) and ``make synth-bin_full``,
       ``make synth-bin_sort`` (``doc/timing.rst``).
   * - A
     - Sort-only: a context's ring is empty but ten old-epoch rays are still in bins. A commit moves the ring,
       the old rays' packet goes to the old ring and moves the shared pointer, and software reads an entry of
       the new ring that was never written.
     - high
     - A commit that changes the ring base or size is held until the context is idle: both in-flight counts
       zero and the ring empty. The ring registers then change with the commit.
     - ``ctx_full`` and ``ctx_sort`` (commit with a ring change held until idle).
   * - B
     - A ray with origin (-2^-130, 0.5, 0) and direction (2^-130, 0, 1) hits the child box x 0 to 1, y 0 to 1,
       z 2 to 3 in float64, but the FP32 reciprocal of 2^-130 overflows to infinity and the child is culled.
     - high
     - Where a nonzero component's reciprocal overflows, each slab distance is formed with both infinity and
       the largest finite value, the smaller used for entry and the larger for exit.
     - ``box`` (directed denormal cases and the float64 slab check), and ``box_limits`` for the same check
       at the top of the FP32 range.
   * - C
     - Sort-only: contexts with different epoch bits use disjoint bins, so all 256 lists are open, and four
       lists expire in every cycle for 64 cycles. At two releases per cycle the last leaves 65 cycles late.
     - high
     - Three releases per cycle in the sort-only build; the last list of that pattern leaves about 22 cycles
       after its deadline.
     - ``bin_sort`` (aligned deadlines, worst overshoot 9 cycles; every list due at once, 25 cycles).
   * - D
     - An abort of a context with many open lists outranks age releases, so another context's expired list
       waits more than 60 cycles.
     - high
     - Age releases rank above abort releases.
     - ``bin_full`` and ``bin_sort`` (``abort_age``: a context with a list in each of its bins is aborted in
       the cycle before eight lists of another context reach their limit, worst overshoot 3 cycles in
       both builds) and the top-level ``full_abort_age`` (at most 23 cycles over the limit over 13
       alignments, read by polling).
   * - E
     - Every commit empties the node cache for all contexts. A context whose scene fits in the cache refetches
       it at half speed, backs up, and fills the store, so the intake stalls for everyone.
     - high
     - One valid bit per context in every line and MSHR. A commit clears only its own context's bits.
     - ``ncache_ctx_lines`` (a commit of context 0 leaves the lines of contexts 1 to 3, reads open at the commit
       serve the other context's merges) and the top-level ``full_cache_ctx`` (context 1 fetches none of its
       lines again while context 0 commits twice, and its intake never stalls).

Later work
----------

Later work that changes the architecture is reviewed the same way, by a reviewer who had no part in the
change and who reads the requirements, the plan and the specification of the time but not the RTL. The
findings keep the numbers of that review. A first draft moved the release chains' links into a RAM behind a
queue of released lists, and findings 13 and 14 withdrew it. The chains stay in flops, with a write port per
release slot, and their writes are registered for a cycle. Findings 15 to 17 concern motion blur.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - Chains in a RAM behind a queue: context 0's chain holds A1 (entry 5) then B1 (entry 9). A release of
       (A, 0) in entry 20 joins, and its writes next[5] = 20 and next[20] = 9 wait behind a join of
       context 1. The drain picks A1 and reads next[5] = 9 before the write lands, so entry 20 is in no
       chain and no free list, its ray never returns and the old epoch never retires.
     - high
     - The draft was withdrawn and the chains stay in flops. The one added stage, between a join's
       decision and its link writes, keeps the close rule: the last join into a group is decided in the
       cycle of the pick, and the drain's first read of the group's tail link, one cycle after the pick,
       takes the registered write.
     - ``join_pick`` in ``bin_full`` and ``bin_sort`` (a join linked in the cycle before, of and after the
       pick of a group whose first packet holds one ray). A copy of the RTL whose drain does not read the
       registered writes fails it. The chain proof (``bhr_bin.chain``) stops at 12
       cycles and does not reach the drain of a joined packet, which needs 17 and is reached by the cover
       task ``bhr_bin.join_drained``. A run to 17 cycles passed cycles 0 to 14 in 969 s, each cycle
       about six times as long as the one before.
   * - 14
     - One write port for appends and links: at one ray a cycle, 15 of 16 cycles carry an append. A commit
       that releases 60 old-epoch lists that join (120 writes) starves the other contexts' links, the store
       fills and they stall about 120 cycles. One-ray lists that join every cycle queue about 960 writes
       (1,920 in the sort-only build) by the time the store fills, so a shorter queue delays a release past
       the age bound.
     - high
     - The draft was withdrawn. The links keep a write port per release slot in flops, and the write
       select is registered so that it meets the clock.
     - The netlists as written meet 400 MHz between registers: ``make synth-bin_chain_full`` and
       ``make synth-bin_chain_sort`` by 178 and 191 ps (commit ``bd34550``), ``make synth-full`` and
       ``make synth-sort`` by 93 and 18 ps (commit ``35cddc9``, see the timing document, Whole builds and
       Arrays). ``age_aligned`` and ``age_worst`` in ``bin_full`` and ``bin_sort`` (one-ray lists opened
       every cycle and released by age with no release waiting for a write port).
   * - 15
     - Motion records interpolated in front of the row datapath: a line 1 taken at cycle 0 reaches the rows at
       cycles 9 to 11, and static records taken at cycles 4 and 7 put the second one's rows at 9 to 11 too,
       with both results at cycle 40. One result is lost and its ray never returns. The draft also took five
       cycles per motion instance.
     - high
     - Every record passes the interpolation stages, static records and line 0 without using a row, and
       answers at one fixed latency. Line 0 takes one queue cycle and line 1 three row cycles, interpolating
       a row a cycle, so a motion instance takes four cycles. The stash is 454 bits an entry.
     - ``inst`` (mixed and motion streams back to back, every answer and instance ray checked, every
       queue-limited gap 1 cycle after a line 0 and 3 after a static record or a line 1), the checker's
       fixed-latency and row-slot assertions, and the top-level ``full_motion``, ``full_motion_steps`` and
       ``full_motion_reset``.
   * - 16
     - Sort-only: the draft checked and clamped the time in both builds, so user bits 321:290 of all ones made
       a ray INVALID and -2.0 or -0 reached the ring as 0, against the rule that ring rays keep every accepted
       bit.
     - medium
     - The time exists in the full build only. In the sort-only build bits 321:290 stay user bits, unchecked
       and unchanged.
     - ``sort_user_time`` (NaN patterns and negative values in bits 321:290, checked bit for bit in the
       ring). Every other sort-only top-level test also compares each ring ray with arbitrary bits there.
   * - 17
     - Interpolation at the limits: m0 = -0, m1 = 1 and t = 0 give +0, m1 = +infinity at t = 0 gives a NaN, and
       equal matrices of 3.0 at t = 0.1 give 0x403FFFFF.
     - medium
     - The time-0 matrix is taken at t = 0 and the time-1 matrix at t = 1, and the formula applies strictly
       between. Equal matrices are not claimed to give the static result.
     - ``inst`` (times of 0, -0, 1, their neighbours, negative and above 1, with signed zeros, denormals,
       infinities and NaNs in either matrix and equal matrices, against the vector generator),
       ``model_softfloat`` (the model's interpolation against softfloatpy) and ``full_motion`` (scene rays
       with times outside [0, 1]).

Quantized-vertex triangle leaves were reviewed the same way, by a reviewer who had no part in the change and
read the requirements, the plan and the specification of the time, but not the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - A BLAS root's child 0 is of kind 6 over one line of four triangles, and a ray crosses triangle 2. The
       box test of the time tests kinds 1 to 5 and treats kinds 6 and 7 as EMPTY, and the draft changed only
       traversal and the triangle tester, so the child is culled and the ray returns MISS. The same happens
       in a TLAS.
     - high
     - The box tester tests kind 6 exactly as TRIANGLE at both levels. Only kinds 0 and 7 are EMPTY, and
       kinds 3 and 5 in a BLAS.
     - ``box`` and ``box_limits`` (kind 6 and kind 7 children at both levels, each node beside a twin with
       TRIANGLE in place of kind 6), and the top-level ``full_qtri`` and ``full_qtri_edges`` against the
       model and the float64 hit list.
   * - 19
     - The draft decoded after the triangle tester's queue, adding about five cycles from pop to result.
       With eight-triangle leaves keeping the queue full, the empty result cycle that the hit unit's
       ``hold`` creates returns about five cycles later, so ``verdict_ready`` stays low about 46 cycles
       against the specified 41.
     - medium
     - Pick and decode sit between the node cache's triangle output and the queue, and FP32 records pass
       the same five stages. The time from a pop to its result, ``hold`` and the verdict bound are
       unchanged, and the credit loop of 11 cycles stays within the queue's 16 credits.
     - ``tri`` (FP32 and quantized records back to back, one triangle a cycle over every steady burst with
       the credits returned as late as the node cache returns them), and the verdict bound checked in
       ``full_qtri`` and ``full_qtri_load``.
   * - 20
     - The draft said four triangles cost one L2 read. A commit of the ray's context between step 0 and
       step 1 clears the line's valid bit, step 1 reads the line again, and an SLVERR on that read ends the
       ray with FAULT after a clean read of the same line. An eviction between steps reads it again too.
     - medium
     - Each step is its own lookup, a line costs one to four reads, and an error on any read of either line
       ends the ray with FAULT. The interface specification's table of ordering and meeting points gains the
       steps of one ray on one line.
     - ``full_qtri_commit`` (a commit between two steps of one line, with and without an error on the read
       after it), ``full_qtri_errors`` (SLVERR and DECERR on either line of a two-line leaf after hits on
       earlier steps), and the quantized frame's reads per quantized line (Verification plan, Sorting
       workload).
