Bin manager
===========

The bin manager (``bhr_bin``) holds every ray between the key generator and the consumer of packets. It
writes each ray into the ray store and appends it to the list of its (bin, epoch). When a list is
released it joins the release chain of its context as one packet, placed behind the waiting packets of
its own (bin, epoch) where it can be, and the drain reads the chains out as packets, one ray per cycle. The consumer is the scheduler in the full build and the packet writer in the sort-only
build. Rays of a context under abort leave as ABORTED results instead.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full build
     - Sort-only build
   * - Ray store
     - 2 banks of 512 x 392 bits
     - 2 banks of 1,024 x 392 bits
   * - Lists (bins x 2 epochs)
     - 128
     - 256
   * - Releases picked per cycle (``releases_per_cycle``)
     - 2
     - 3
   * - Initialization after reset
     - 512 cycles
     - 1,024 cycles

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``ray_in``
     - ``bhr_vr_if.dst`` of ``keyed_ray_t``
     - Rays from the intake queue of the key generator, with bin and epoch bit
   * - ``pkt``
     - ``bhr_pkt_if.src``
     - Packets, one ray per beat
   * - ``aborted``
     - ``bhr_vr_if.src`` of ``hit_t``
     - ABORTED results to the return arbiter
   * - ``cfg``
     - ``bhr_cfg_if.unit``
     - Threshold and age limit of every (context, epoch) bank, epoch bits, abort and flush levels,
       commit pulses, STORE_HWM
   * - ``evt``
     - ``bhr_evt_if.bin``
     - ``store_*`` in the cycle after every ray taken from ``ray_in``, ``flush_busy``,
       ``store_init_done``, ``perf_packet``, ``perf_age_release``

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``BUILD``
     - ``BUILD_FULL``
     - Build, which sets the defaults of the others
   * - ``DEPTH``
     - ``store_depth(BUILD)``, 1,024 or 2,048
     - Store entries in two banks, a power of two
   * - ``BINS``
     - ``num_bins(BUILD)``, 64 or 128
     - Bins, a power of two of at most 128, with two lists each
   * - ``RELEASES``
     - ``releases_per_cycle(BUILD)``, 2 or 3
     - Lists picked for release per cycle

Both builds use the defaults. Smaller sizes are meant for a formal harness, and ``make lint-bin_small``
checks that the unit elaborates with 16 entries, 4 bins and one release per cycle. The age bound below is
derived for the builds' sizes only.

Organization
------------

The store has two single-port banks (``bhr_ram_1p``), each with a free list of its own addresses in a
``bhr_ram_1r1w`` queue that prefetches four entries. A store entry is ``{epoch, bin, ray}``. An entry
index has the bank in its top bit. After reset a counter writes every address into the free lists, one
per bank per cycle, and ``ray_in.ready`` stays low until both are full. ``evt.store_init_done`` rises in
the same cycle.

A list has an open bit, its owning context, head and tail entries, a count, a deadline and three
pending bits (due, flush, commit), all in flops. Each store entry has a next pointer and a 5-bit size in
flops. When a released list is linked behind an entry, the list's count is written as that entry's
size, so the drain reads the size of the next packet together with the next pointer. The link arrays
take one append and up to 2 x (``releases_per_cycle`` + 1) link writes per cycle, because a join writes
two links. That is more write ports than a RAM macro of the PDK has, so both are written entry by entry
and synthesis builds them as registers.
Their area is given in the timing document.

``bhr_bin`` instantiates ``bhr_bin_store`` (banks, free lists, write steering), ``bhr_bin_lists`` (intake
stage, list state, release selection, with the opening-order queue ``bhr_bin_order``) and
``bhr_bin_chain`` (link arrays, chains, waiting groups, drain). The release picker is ``bhr_bin_pick`` and the bound
checker ``bhr_bin_chk``.

Intake
------

A ray taken from ``ray_in`` is registered and handled in the next cycle, which is also when it is
normally written into the store. The write goes to the bank that the drain does not read in that cycle,
and to the bank with more free entries when the drain is idle.

The intake takes a ray only when the store has an entry that is neither in use nor kept for the ray
already in the intake register. A counter of such entries falls with every ray taken and rises with
every entry the drain frees. A registered ray therefore waits only for the free lists' read latency
(three cycles after the store was full) or for a bank that the drain reads. When the drain's read takes
the only bank with a free entry from a waiting ray, the drain skips its next decision. While the store is
full, rays wait in front of the bins, in the key generator's intake queue, where no list holds them and
no age counts.

The ray looks up the list of its (bin, epoch):

- When the list is open and owned by the ray's context, the ray is appended. If the count reaches the
  bank's threshold (8 or 16), the list is released in the same cycle with this ray as its last.
- When the list is open and owned by another context, that list is released and the ray opens a new
  list.
- When no list is open, or the list is being released in this cycle, the ray opens a new list.

A list therefore never holds more than 16 rays, and every released list leaves as exactly one packet.

Releases
--------

A list is released for the first of these reasons that holds, which is also the reason it is counted
under:

.. list-table::
   :header-rows: 1

   * - Priority
     - Reason
     - Found by
   * - 1
     - Age: the list's age reaches the age limit of its bank
     - Deadline compare of every list, every cycle
   * - 2
     - Abort of the owning context
     - Abort level of the owner
   * - 3
     - Threshold reached
     - Intake, with the append
   * - 4
     - A ray of another context arrives
     - Intake
   * - 5
     - The open lists hold more than STORE_HWM rays together, oldest list first
     - Open-ray count and opening-order queue
   * - 6
     - Flush of the owning context, both epochs
     - Flush pending bit, set for the lists open while the flush level is high and for the list that a
       marked ray joins or opens
   * - 7
     - Commit of the owning context, lists of the old epoch
     - Commit pending bit, set in the pulse cycle for the lists whose epoch bit is the context's epoch
       in that cycle

Threshold and conflict releases are made by the intake in its own release slot. The intake counts such a
release under an earlier reason that holds in its own cycle, so a list that it releases in the first
cycle of its owner's abort is counted under abort. Every other release is picked: up to
``releases_per_cycle`` lists per cycle, due lists first, then abort, watermark, flush and commit. Rays
that reached a list before its release go with it. A ray that arrives for a list in the cycle the list
is released opens a new list.

The opening-order queue holds an entry for every open list, oldest first. A list is appended when it
opens. When it closes, its entry becomes a hole, found by comparing every entry's list with the lists
closing in that cycle (at most ``releases_per_cycle`` + 1). Each cycle one hole is removed by moving
every later entry one place forward. That hole is the first of the holes that existed in the cycle
before, found then by a prefix OR and registered, so a hole can be removed from the second cycle after
its close. The intake's openings and closes reach the queue one cycle late, in their order, and picked
releases reach it in their own cycle. At most one list opens per cycle, so the queue holds at most one
entry per list plus the holes of one cycle, and it has 133 entries of 7 bits in the full build and 262
of 8 bits in the sort-only build, each with a used and a live bit. The watermark takes the oldest
requesting list among the first four entries. A list ahead of it that does not request is due, under
abort or already being released, so it leaves first for that reason and the order holds.

The watermark counts only the rays in open lists. Released rays wait in the chains for the consumer
whatever the lists do, and releasing a list frees no store entry, so counting them would release young
lists without making room (a slow consumer would then turn every new ray into a one-ray packet). The
count rises with every ray the intake writes and falls by the count of every release, over all release
slots. The intake bit and the slot counts are registered first, then summed into the count, and the
compare with STORE_HWM is registered again, so the watermark class sees a release four cycles after it
was picked. The class is therefore held for those four cycles after it offers a list, and one ray over
the watermark releases one list. The rest of the store, above the open rays, is what the chains can
hold before the intake stalls on a full store (see Intake).

A release is registered and, in the next cycle, is linked into its context's chain (see Release order).
It never waits for the consumer. Several releases of one context in one cycle are linked in slot order,
the intake's last.

``cfg.flush`` of a context is a level. It is high for one cycle after a FLUSH write, and longer while rays of
the context that were accepted up to the write have not yet been taken from ``ray_in`` (see the context
manager's Flush section). While it is high, every open list of the context gets the flush pending bit. A ray
of the context taken from ``ray_in`` while the level is high is marked, and so is a ray that is in the intake
register in a cycle with the level high. The mark stays with the ray while it waits in the register, and the
list the ray joins or opens gets the flush pending bit, even when the level has fallen by then.

``evt.flush_busy`` of a context is registered. It is high in every cycle that follows a cycle in which any
list of the context carries the flush pending bit or the intake register holds a marked ray of the context,
so it falls one cycle after the last such list is released. The context manager covers the level and the
cycle after it itself. ``evt.perf_age_release`` gives one pulse per list released by age. Up to
``releases_per_cycle`` + 1 age releases can happen in one cycle, so the pulses are queued in a counter
and leave one per cycle.

Release order
-------------

Released packets of one context leave grouped by (bin, epoch). A packet of a (bin, epoch) that already
has a packet waiting in the chain, which the drain has not started, is linked directly behind the last
packet of that group instead of at the end of the chain. Otherwise it is linked at the end and starts a
new group. A group therefore holds consecutive packets of one (context, bin, epoch) in release order, and
the groups follow each other in the order of their first packet. The drain takes the chain from the
front, so it takes every packet of the group at the front that was waiting when it picked the group's
first packet, then moves on. A packet released after that pick starts a new group at the end of the chain,
so a bin that keeps releasing cannot hold the drain.

For example, with the drain stopped, lists of bins A, B and A released in that order leave as A, A, B.
If the drain picks the first A before the second A is released, they leave as A, B, A.

A group stops taking packets, which is called closing, when the drain picks its first packet or when the
drain has decided a window of ``DEPTH`` rays since the last window ended, whichever comes first. Every
open group closes at the end of a window. The first window starts at the reset, and a group that starts in
the cycle that ends a window stays open into the next one. Packets never mix contexts or epochs, and rays of every (context,
bin, epoch) still leave in arrival order, because a packet is only ever placed behind an earlier packet of
its own list.

Each list has a group record in flops, which describes the newest group of that list in any context:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits (full, sort-only)
     - Description
   * - Open
     - 1
     - The group takes packets
   * - Context
     - 2
     - Context of the group's chain
   * - First
     - 10, 11
     - First entry of the group's first packet, compared with the chain head at a pick
   * - Tail
     - 10, 11
     - Last entry of the group's last packet, where a joining packet is linked
   * - Follower and its size
     - 15, 16
     - First entry and size of the packet behind the group, which a joining packet links to
   * - Per context: tail group
     - 8, 9
     - The list whose group ends the chain, with a valid bit

The records take 4,864 flops in the full build and 10,496 in the sort-only build. A join writes the group's
tail entry with the new packet's head and size, and the new packet's tail entry with the follower and its
size, so it takes two link writes where an append takes one. The follower is written when a packet is
appended behind the group at the end of the chain. When the list has since started a group in another
context, the record describes that group instead, and the old group neither takes packets nor gets a
follower.

The open bit, context and tail of each release's record are read in the release cycle, by list index,
together with that cycle's own link updates of the record, and registered. The join decision in the link
cycle uses only these copies, so no record multiplexer sits in front of the link arrays' write decoders.
The follower is read in the link cycle, because it only feeds the written data. A group that closes in
the release cycle reads as closed even when a link in that cycle starts it again, so the next packet of
that list starts a group of its own. The close compares each record's first entry with its context's chain
head and takes the arbiter's grant, so a group closes at the edge after the pick, and the drain reads the
link of a packet's last entry one cycle after the pick at the earliest. Because the compare takes the
record as it stands, a record whose group has long left, or that has not been written since the reset,
closes again when its stale first entry heads the chain of its context at a pick. Such a close only costs a
join, and so order, never a packet.

A release sees its chain as the releases of the earlier slots of its cycle left it. Because a list is released at most once per cycle, a tail group set by an
earlier slot is never the list of a later one, so each slot compares itself with the tail group only as
the cycle starts, from registers, and the order of the slots stays a short chain of selects.

The link cycle decides every write to the link arrays and to the followers (which entry or list, and
what value) and registers it, and the write lands at the end of the next cycle. The chain registers and
the group records themselves are updated in the link cycle. Until a write has landed, its register stands
in for the array: the drain's read of a next pointer and size takes the registered write to the same
entry, and a join's read of a follower takes the registered follower write of its list. The last join
into a group is linked in the cycle of the group's pick, because its record was read in the cycle before
the pick, where the group was still open. Its writes land at the end of the cycle after the pick, which
is the first cycle in which the drain can read the link of the group's tail (a one-ray packet), and that
read takes the registered write. A join therefore never lands after the drain has passed its entry. The
``join_pick`` scenario links a packet in the cycles before, of and after the pick of its group, behind
a one-ray packet.

Packets of later releases can pass a released packet only by joining a group ahead of it, and every group
ahead of it closes by the end of the current window. The rays that join before then were in open lists or
free store entries at the packet's release, or entered the store in place of rays that the drain freed
within the window. A packet is therefore passed by at most 2 x ``DEPTH`` rays released after it (2,048 in
the full build and 4,096 in the sort-only build). With 16-ray packets and the drain always ready (20
cycles a packet) that is at most 2,560 and 5,120 cycles of extra wait. The checker, the scoreboard and the chain properties assert this bound. In
``make test TESTS="bin_full bin_sort"`` the ``chain_bound`` scenario reaches 1,952 rays in the full build
and 4,000 in the sort-only build.

Drain
-----

``pkt.head_count[c]`` is the size of the packet at the head of context *c*'s chain. It is zero while
the chain is empty, while the context is under abort, and until every ray of the context's previous
packet has left the port. A consumer that counts the rays it has received therefore knows, whenever it
sees a nonzero ``head_count``, every ray that the bin manager has started toward it. The bin manager
picks round robin among the contexts with a nonzero ``head_count`` and ``take`` set, and among the
contexts under abort with a packet, regardless of ``take``. The pick is made in the cycle in which the
read of the previous packet's last ray is decided, so packets of different contexts follow each other
without a gap. Packets of one context wait for the previous packet's last ray to leave the port, so
a stream of 16-ray packets of a single context takes 20 cycles per packet (``one_bin`` scenario, drain
always ready).

The rays of a packet are read from the store one per cycle, in chain order, and pass a four-entry
output buffer. ``sop`` marks the first beat and ``eop`` the last. Every beat carries the packet's
count, bin and epoch. The consumer may hold ``pkt.ready`` low at any beat. A packet of a context under
abort at its pick leaves on ``aborted`` instead, one ``hit_t`` per ray (status ABORTED, tag, context and
epoch of the ray, ``inst_id`` of INST_NONE, every other field zero). Both outputs come from the same
buffer, so either can hold the other back. A store entry is freed when it is read. ``evt.perf_packet``
pulses with the first beat of every packet taken on ``pkt``.

Timing
------

No comparator tree runs over the lists and no loop searches an array. The synthesis results of both
builds, and the paths that still miss 400 MHz, are given in the timing document.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Intake and releases
     - Drain
   * - *t*
     - Ray taken from ``ray_in``
     - Pick of a context (round robin over four)
   * - *t* + 1
     - List lookup (one of 128 or 256), append, threshold or conflict release, store write
     - Read decision: chain head, next pointer lookup
   * - *t* + 2
     - Append written into the link arrays, releases linked into the chains
     - Store read
   * - *t* + 3
     - Link writes of the releases into the link arrays
     - Word into the output buffer
   * - *t* + 4
     -
     - Beat on the port

The intake's append and every release are registered and reach the link arrays and chains one cycle after
the list reads, so that no list lookup drives the arrays' write decoders. The drain reads an appended
pointer two cycles after the list's release at the earliest, when the late write has landed. The link
writes of a release are registered once more, so that the chain state does not drive the write decoders
either, and the drain reads them through their registers in the cycle before they land. The intake
registers a ray's arrival stamp and its bank's age limit, and the deadline is added in the next cycle, so
that no adder sits behind ``ray_in``.

A picked release takes three stages. In cycle *d* a list's deadline equals the cycle counter (a 17-bit
equality compare in every list) and the list becomes due. In *d* + 1 the release classes are formed
from registered state: per list compares of the deadline's low byte with the oldest queued due
cycles, the abort levels of the cycle before, the registered watermark compare and the oldest
requesting list from the opening-order queue. In *d* + 2 the picker selects
up to ``releases_per_cycle`` lists with a Kogge-Stone prefix of saturating request counts, kept as
thermometer bit planes. For each pick it also gives whether the pick is granted and which release class
holds it, read from the counts at the ends of the classes, and the lists take the pick's valid bit and
reason from these. An OR over every grant bit of a class gives the same, but it is a far deeper function
of the same counts, and the equivalence proof of the routed sort-only bin manager could not decide it
within an hour. In *d* + 3 the lists are read by index, checked and linked. A pick whose list
closed or was reopened in the two cycles before is dropped, and the picker masks the lists being
released in its own and the next cycle.

Age bound
---------

A list's deadline is its first ray's arrival on ``ray_in`` plus the age limit of its bank. It is set when
the list opens, and moved to the next cycle when the list could not otherwise see it (an age limit of 0
or 1, or a ray that waited in the intake register as long as its limit). Every cycle in which some list
becomes due is written into a deadline queue, and the picker serves the lists of the oldest queued cycles
first, so due lists leave in deadline order. Due lists that the queue does not name come next, so a lost
queue entry would cost order but no release.

At most one list opens per cycle, and a bank's age limit is constant while it has lists, so the lists
of one bank become due one per cycle at most, in the order they opened. With *k* banks holding lists,
at most *k* lists become due in one cycle. With *N* lists in all and *R* releases per cycle, the worst
case is every list due within *N* / *k* cycles. The backlog then peaks at *N* (1 - *R* / *k*) when the
last list becomes due, and that list leaves *N* (*k* - *R*) / (*k* *R*) cycles after its deadline,
plus the three stages.

.. list-table::
   :header-rows: 1

   * - Build
     - *N*
     - *R*
     - Backlog wait with *k* = 4
     - Bound
   * - Full
     - 128
     - 2
     - 32 cycles
     - 35 cycles
   * - Sort-only
     - 256
     - 3
     - 22 cycles
     - 25 cycles

Both are within the 40 cycles that the interface specification allows. The intake's threshold and
conflict releases use a slot of their own, and every other reason comes after age in the picker, so
nothing takes a slot from a due list. Releases never wait for the drain, and a full store stalls the
intake in front of the bins (see Intake), so neither a saturated drain nor a full store delays a due
list. The derivation assumes four banks with open lists, one per
context. After a commit, rays of the old epoch that are still in the intake queue can open lists under
the old bank, a fifth to eighth bank. Each such list adds at most one slot of 1 / *R* cycles to the
backlog.

The checker asserts the bound on every list in every run, and the testbench measures it:

.. list-table::
   :header-rows: 1

   * - Pattern (lists opened one per cycle, drain stopped)
     - Full build
     - Sort-only build
   * - Age limits 48, 32, 16 and 0 cycles apart, 16 lists per context in turn
     - 19 cycles
     - 9 cycles
   * - Age limits one context's lists apart, every list due within *N* / 4 cycles
     - 35 cycles
     - 25 cycles
   * - Age limits of 16 to 88 cycles on the four contexts, three store sizes of rays, drain stopped for
       four store sizes of cycles with the store full and the intake stalled, then taking 20% of offers
     - 4 cycles
     - 4 cycles
   * - One context aborted with a list in each of its bins, in the cycle before another context's eight
       lists reach their age limit
     - 3 cycles
     - 3 cycles

The figures are the worst overshoot past the age limit, counted from the first ray's arrival, measured
by ``make test TESTS="bin_full bin_sort"`` (scenarios ``age_aligned``, ``age_worst``, ``age_load`` and
``abort_age``, both seeds).

Checks
------

The bound checker ``bhr_bin_chk`` keeps a shadow of every store entry (free, in a list, in a chain,
being read) and replays each cycle's writes, releases, drain decisions and links. It places each link
where the chain reports it (at the end, or behind a group), and checks that place against its own
shadow of the groups. It asserts that:

- the free counts of both banks, the open lists, the chains and the entry being read add up to the
  store size, and ``used`` matches;
- the watermark's open-ray count equals the rays in open lists of the cycle before;
- an entry is allocated only while free, and an append extends its list's tail;
- a release hands over exactly its list's entries, count, head and tail, and no list is released twice
  in one cycle;
- the drain reads the front of its chain, a packet starts where the previous one ended, holds one
  (context, epoch, bin), and rays of every (context, epoch, bin) leave in arrival order;
- every release is linked in the cycle after it, a joining packet goes behind a waiting packet of its
  list whose group the drain has not started, and no packet is passed by more than 2 x ``DEPTH`` rays
  released after it;
- no open list is older than its age limit plus 40 cycles, the deadline queue and the opening-order
  queue never overflow, and a registered ray never waits more than 8 cycles for a store entry;
- beats and aborted results hold while stalled, and controls are never unknown.

Tests
-----

``make test TESTS="bin_full bin_sort"`` runs the testbench ``bhr_bin_tb`` once per build and seed, with
a random start state for the unit's control flops. Each run goes through every scenario below, each
from a reset, and prints a PASS or FAIL line per scenario. The scoreboard (``bhr_bin_sb``) keeps the
rays of every (bin, epoch) in arrival order, as the Lists and releases section of the interface
specification describes them. It watches the unit's release slots, checks every release against the
rules of its reason, and checks every packet and every aborted result ray for ray against the oldest
released list of its (bin, epoch) in its context. A packet that leaves ahead of lists released before it
must have joined a group, so it must start directly after the newest list of its (bin, epoch) that was
waiting at its release. A nonzero ``head_count`` must hold its value until the context's next packet
starts, on ``pkt`` or ``aborted``, and that packet must have that many rays. The scoreboard also counts,
for every released list, the rays of later lists that leave ahead of it, and holds them to the bound of
the Release order section. The packet check of the reference model (``bhr_packet_checker``) checks every
packet a second time. Configuration and commands are driven directly.

The chain properties (``bhr_bin_chain_sva``, bound into ``bhr_bin_chain`` in every bin manager test)
keep the chains as a model of packets, placing each link where the chain reports it, and assert that:

- every release is linked in the cycle after it, a join goes behind the newest waiting packet of its list
  in its context, whose group is open, and a release joins whenever the record of its list is open in its
  context and cannot close in the release cycle (at the end of a window, or when the record's first entry
  heads its chain, where the drain may pick it);
- every packet starts at the front of its chain, and the drain decides exactly its rays;
- each chain's valid bit, head, size and tail, and the link and size at the end of every waiting packet
  (from the array, or from the registered write to that entry), match the model, so no packet is lost or
  linked twice;
- no packet is passed by more than 2 x ``DEPTH`` rays released after it;
- every registered link or follower write belongs to a release linked in the cycle before, so none is
  pending out of reset.

The proof ``bhr_bin.chain`` checks the same properties with the model of ``bhr_bin_formal_chain``.

.. list-table::
   :header-rows: 1

   * - Scenario
     - What it shows
   * - ``one_bin``
     - Every ray to one bin with the drain stopped: the intake stalls with the store full and no ray
       registered, nothing is lost
   * - ``threshold``
     - Thresholds of 8 and 16: every packet is the next consecutive group of its bin's arrivals
   * - ``drain_order``
     - With the drain stopped, lists of bins A, B and A leave as A, A, B. With the drain stopped again
       inside the first of A and B, two more lists of A leave after B
   * - ``chain_bound``
     - With the drain stopped, lists of A, B and P are released, then lists of A fill the store. The drain
       then takes only context 0 and every entry it frees is refilled with lists of B, which join B's group
       ahead of P. P must be passed by more than ``DEPTH`` rays and by no more than 2 x ``DEPTH``
   * - ``join_pick``
     - A one-ray packet of A, flushed, then a packet of B wait with the drain stopped. A second list of A
       is released while the drain starts, one cycle later in each of 26 trials. It must join when its
       link is in the cycle of A's pick or before (A, A, B) and start a group of its own when it is later
       (A, B, A), and the trials must cover the link in the cycle before, of and after the pick
   * - ``relink``
     - A list of context 0 is released by a flush in the cycle in which a ray of context 0 opens it
       again, and by a ray of context 1 in the next cycle, 16 trials one cycle apart. With a packet of
       another bin ahead and the drain stopped, the second release must join the first one's group.
       In 128 more trials the group heads its chain and the drain starts one cycle later in each, and
       the trials must include one in which the drain picks the group in the cycle of the second
       release, which then must not join
   * - ``order``, ``backpressure``
     - Random bins and contexts, with random ``take`` and ``ready``
   * - ``flush``, ``commit``, ``abort``, ``conflict``
     - Random traffic with each command, and with overlapping bin ranges
   * - ``flush_intake``
     - One ray in each stage ahead of the bins at a flush, with the flush level driven as the context
       manager drives it: in the key pipeline, in the intake register (taken in the cycle before the
       pulse) and in the intake queue behind a full store. Each ray's list must be released by the flush
       within 200 cycles, against an age limit of 600
   * - ``hwm``
     - With the drain stopped and the open rays above the watermark, no list leaves after a younger list
       released by the watermark or stays open, and the open rays end at or below the watermark
   * - ``hwm_chained``
     - With the drain stopped, a store filled with released rays and 24 rays in open lists under a
       watermark of 32 gives no watermark release, and 16 more one-ray lists release exactly the 8 oldest
   * - ``isolation``
     - A context whose packets the consumer never takes shares bins with another and commits: the
       other sees no intake stall
   * - ``age_aligned``, ``age_worst``
     - The age bound with aligned deadlines (figures above)
   * - ``age_load``
     - The age bound with short limits on every context, the open rays past the watermark, the store
       full, the intake stalled and the drain stopped, then slow
   * - ``abort_age``
     - The age bound while another context's abort releases its lists
   * - ``reset``
     - Reset in mid-traffic, a ray offered in the first cycle after it and held until initialization
       ends
   * - ``random``
     - Every command, short age limits, a low watermark and backpressure together
   * - ``abort_intake``
     - The abort of a context rises one cycle later in each of 8 trials against a ray that makes the
       intake release the context's list, by a conflict and at the threshold. The release in the cycle
       in which the abort rises must be counted under abort
   * - ``tail_taken``
     - With the drain stopped, context 0's chain ends with a group of L. A flush of context 1 releases L
       and M in one cycle, M behind L, while the intake releases a list of context 0 at its threshold, one
       cycle later in each of 16 trials. The trials must include that cycle, in which only M may become
       L's follower, and a second packet of L in context 1 must then link to M

The checks after each scenario also compare the ``perf_age_release`` and ``perf_packet`` pulses with
the scoreboard's counts and require ``flush_busy`` to be low.

The release picker also has a testbench of its own (``bhr_bin_pick_tb``), which ``make test
TESTS=bin_pick`` runs for seeds 1 to 3. It instantiates ``bhr_bin_pick`` at the sizes of both builds
(896/2/7 and 2,048/3/8 as ``WIDTH``/``PICKS``/``SEGMENTS``), at 256/3/8 and at the small sizes 4/3/4,
8/2/1, 8/1/2, 16/3/4, 24/3/3 and 64/2/8. A new request vector is applied every cycle, and every output
is compared with a model that walks the requests from bit 0 and counts them. Each size gets these
patterns:

- no request, every request, and exactly 1 to ``PICKS`` + 2 requests at the bottom, at the top and at
  random bits;
- every vector of a picker up to 16 bits wide, and a single request at every bit up to 64 bits wide;
- a single request at the first and the last bit of every segment;
- runs of adjacent requests across every segment end, with 0 to ``PICKS`` + 1 of them at or below the
  end and 0 to ``PICKS`` + 1 past it;
- up to ``PICKS`` - 1 requests below a segment and one at its first or last bit;
- more than ``PICKS`` requests inside one segment, with and without requests below it;
- 20,000 random vectors, over the whole width or a random window, from one request in the window on
  average to every bit set.

A run fails unless every pick is seen granted and not granted, every pick is seen in every segment that
it can reach, and every segment is seen with and without overflow where the size allows both. A
mismatch is reported with the size, the pattern, its request count and lowest requests, the pick or
segment, and the output that differs.
