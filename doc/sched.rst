Traversal scheduler
===================

The traversal scheduler (``bhr_sched``) owns the 256 traversal slots of the full build. It admits the rays
of released packets into free slots, keeps every ray's place in its BVH, sends one step of each ray at a time
to the node cache, and turns the results of the box tester, the instance transformer and the hit unit into
the ray's next step. Each slot has an 8-entry stack that spills to memory and refills from it four entries at
a time. The scheduler ends each ray by telling the hit unit to return its result.

A slot has exactly one operation in flight at any time: a lookup and the test that follows it, a procedural
candidate, a refill, or a pass through one of the scheduler's own pipelines. Only its spill writes may be
outstanding beside that operation. Because of this rule every queue in the traversal loop is bounded by the
slot count, and a result can always be taken into its slot, so you never see backpressure on a result port.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``pkt``
     - ``bhr_pkt_if.dst``
     - Released packets from the bin manager
   * - ``lookup``
     - ``bhr_vr_if.src`` of ``lookup_req_t``, two
     - Steps to the node cache, element *b* for the lines with bit 0 equal to *b*
   * - ``box_res``
     - ``bhr_pipe_if.dst`` of ``box_res_t``
     - Hit children of a box node, nearest first
   * - ``leaf_done``
     - ``bhr_pipe_if.dst`` of ``leaf_done_t``
     - End of a triangle test or of a procedural candidate, from the hit unit
   * - ``inst_res``
     - ``bhr_pipe_if.dst`` of ``inst_res_t``
     - Outcome of an instance record, from the instance transformer
   * - ``fill_fault``
     - ``bhr_pipe_if.dst`` of the slot
     - A slot whose line read failed, from the node cache
   * - ``slot_init``
     - ``bhr_pipe_if.src`` of ``slot_init_t``
     - A ray taken into a slot, to the hit unit
   * - ``proc_req``
     - ``bhr_pipe_if.src`` of ``proc_req_t``
     - A procedural leaf for the candidate port
   * - ``finish``
     - ``bhr_pipe_if.src`` of ``finish_t``
     - End of a ray, with ``ST_HIT``, ``ST_FAULT`` or ``ST_ABORTED``
   * - ``slot_free``
     - ``bhr_pipe_if.dst`` of the slot
     - The result of the slot was taken on the hit port
   * - ``world_setup``
     - ``bhr_pipe_if.src`` of ``ray_setup_wr_t``
     - World box ray and triangle ray of an admitted ray, to the box and triangle testers
   * - ``world_ray``
     - ``bhr_pipe_if.src`` of ``world_ray_wr_t``
     - World ray of an admitted ray, to the instance transformer
   * - ``closest_t``
     - ``fp32_t [NUM_SLOTS]``
     - Closest hit distance of every slot, from the hit unit
   * - ``refill_rd``
     - ``bhr_axi_rd_if.req``
     - Stack refill reads, IDs 32 to 47
   * - ``spill_wr``
     - ``bhr_axi_wr_if.req``
     - Stack spill writes, IDs 0 to 15
   * - ``cfg``
     - ``bhr_cfg_if.unit``
     - TLAS roots of the banks, quotas, spill base and stride, abort levels
   * - ``evt``
     - ``bhr_evt_if.sched``
     - ``trav_fault``, ``perf_spill`` and ``perf_refill``

Admission
---------

A context's packet is offered (``take``) only when the whole packet fits, both in the context's quota and in
the slots that are free. A slot counts against its context from the beat that takes it until it is free
again, and it is free only when the hit unit has sent ``slot_free`` and every spill write of the slot has its
response. The free-slot check also subtracts the beats still to come of the packet being taken. A packet
that another context started before its beats arrive can still find the slots short, and the scheduler then
holds ``pkt.ready`` low until a slot frees.

Each beat takes the lowest free slot, one per cycle. In the cycle after the beat the scheduler sends
``slot_init`` and the world ray, and starts the ray setup (``bhr_ray_setup``). The ray enters the box queue of
its TLAS root's bank in the cycle in which the setup writes the world box and triangle rays, so it is never
looked up before its rays are in the testers. The root is the TLAS root of the bank of the ray's context and
epoch, read in the cycle of the beat.

Queues and issue
----------------

Slots wait in queues linked through one 256-entry next-slot array, since a slot is in at most one queue at a
time. Each bank has a box queue and a leaf queue (triangle and instance steps), all in arrival order. In each
cycle the issue logic sends at most one box step and one leaf step, and they go to different banks. It takes
the pairing that sends the most steps and alternates between the two pairings on a tie. Each bank's port has
an output register, so a step waits there while the cache holds ``ready`` low.

The other queues are the event queue of the leaf lane, the refill queue and the spill queue.

Steps
-----

Two pipelines of four stages turn results into steps: the box lane takes one box result a cycle, and the
leaf lane takes one event a cycle from the event queue. Leaf done, instance results, fill faults and
finished refills all enter the event queue, as do the few box results that end in a procedural request or in
the end of the ray, because only the leaf lane drives ``proc_req``, ``finish`` and the fault records.

.. list-table::
   :header-rows: 1

   * - Result
     - Next step
   * - Box node with hits
     - The nearest child. The other hit children are pushed farthest first, each with its entry distance kept
       in bits 31:9 and rounded toward minus infinity.
   * - Box node without hits
     - A pop
   * - Triangle record done, records left
     - The next record of the leaf (line plus one)
   * - Instance entered
     - The BLAS root as a box step with level 1
   * - Instance not entered, records left
     - The next instance record
   * - Leaf done on the last record, or on a procedural leaf
     - A pop
   * - Leaf done with ``terminate``
     - ``finish`` with ``ST_HIT``
   * - Procedural child or entry
     - ``proc_req`` (prim index from bits 31:0 of the pointer), then wait for leaf done. With
       SKIP_PROCEDURAL the leaf is skipped like a pop.

A pop takes the newest entry that is not skipped. An entry is skipped when its kept entry distance is above
the slot's closest ``t`` (read from ``closest_t`` when the pop is made), or when it is a procedural leaf of
a ray with SKIP_PROCEDURAL. The new step takes the entry's level, so popping a TLAS entry leaves the BLAS.
When the stack holds no entry that is not skipped, the pop refills from memory if spilled groups remain, and
otherwise ends the ray with ``ST_HIT``.

The records of an instance leaf that remain when the ray enters one of its instances are kept as one stack
entry below the BLAS entries. It is pushed at the first box result of the BLAS that has hits, has an entry
distance of minus infinity, so it is never skipped, and takes one place of the 8. If the BLAS root has no
hits the ray goes to the next instance record at once. An instance child of a BLAS node counts as empty,
because instances do not nest, and the box lane drops it from the box result.

Through empty queues the next lookup of a ray reaches ``lookup`` five cycles after its box result and six
cycles after its leaf done, and a ray's first lookup comes 20 cycles after its packet beat. These are the
shortest delays that ``sched_traverse`` measured.

Stack, spills and refills
-------------------------

The stack of a slot is one 512-bit row of eight entries, held in two copies of a 256 x 512 RAM so that the
box lane and the leaf lane each have a read port. Writes go to both copies. The depth of each stack and the
number of groups it has in memory are kept in flops. The box lane rewrites a row when it pushes, and a
refill writes one when the write port is free of box lane writes. Pops only lower the depth.

A push that finds the stack full spills its four oldest entries, as one group, to the slot's spill area::

    address = SPILL_BASE + slot x SPILL_STRIDE + 32 x group

where *group* counts the groups the slot has in memory. A box result pushes at most four entries (three
children and the instance entry), so it spills at most once. The group waits in a 256-entry RAM, and the slot
waits in the spill queue, until one of the 16 write IDs is free. The spill engine then sends the address and
the two beats, and the slot goes on to its next step. Entry *i* of the group is at bytes 8 *i* to 8 *i* + 7,
oldest first. A pop that finds the stack empty while groups remain puts the slot in the refill queue. Its
read of the last group is sent only when every spill write of the slot has its response and one of the 16
read IDs is free. The group is written to the bottom of the stack, and the slot's pop continues in the leaf
lane. SPILL_BASE and SPILL_STRIDE must not change while rays are in traversal, because a refill finds its
group by the same address.

Errors and abort
----------------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome of the ray
     - Fault record (``trav_fault``)
   * - ``fill_fault`` for the slot
     - ``ST_FAULT``
     - FILL, the line address of the step, response SLVERR
   * - Error response on a refill beat
     - ``ST_FAULT``
     - REFILL, the address of the group, the first error response
   * - Error response on a spill write
     - ``ST_FAULT`` at the ray's next step, or nothing if the ray has ended
     - SPILL, the address of the group, the response
   * - A spill past ``SPILL_STRIDE / 32`` groups
     - ``ST_FAULT``
     - OVERFLOW, the address the group would have had, response OKAY
   * - ``cfg.abort`` of the ray's context
     - ``ST_ABORTED`` at the ray's next step
     - none

A record is made for every error, also when the ray ends as aborted. An abort is checked whenever a lane
takes the slot, so a ray waiting on memory ends when the response arrives and an abort wins over the status
of a fault found at the same step. A ray that is queued for a lookup when the abort starts makes that one
lookup first. Fault records from spill responses wait in a 16-entry queue and leave in the cycles in which
the leaf lane has none, and the leaf lane holds back an event that would make a record while that queue is
not empty.

Verification
------------

The unit testbench (``dv/sched``) replaces the bin manager, the node cache, the testers, the hit unit and the
memory with stand-ins, and runs rays through a small hand-written scene of TLAS and BLAS spines, instance
leaves, triangle leaves and procedural leaves. The stand-ins decide hits, entry distances, instance masks and
verdicts from a hash of the ray and the line, and a traversal model written from the traversal rules of the
specification follows every ray through the same decisions. The testbench checks each lookup and procedural
request against the model's sequence, the status of every finish, that every admitted ray finishes exactly
once, the quotas, that spills and refills address the slot's groups in last-in first-out order, that no
refill is read before the spill responses of its slot and no slot is reused with spill writes outstanding,
and every fault record. The bound checker (``bhr_sched_chk``) follows each slot through its phases and fails
on a second operation in flight, checks stack depth and spill area bounds, RAM read and write collisions,
the lookup handshakes and the internal queues.

.. list-table::
   :header-rows: 1

   * - Test (``make test TESTS=...``)
     - What it adds
   * - ``sched_traverse``
     - Random latencies and readiness, 1,500 rays, random initial state
   * - ``sched_errors``
     - Failing lines, failing refills on 15 % of the rays, failing spills on another 15 %
   * - ``sched_overflow``
     - A spill area of two groups
   * - ``sched_abort``
     - An abort of context 2 for 3,000 cycles
   * - ``sched_rate``
     - Every context at its quota with stand-in latencies of 20 to 30 cycles, 5,000 rays

On the scene of the testbench, ``sched_rate`` measured 0.47 box steps and 0.87 leaf steps issued a cycle
with 234 slots held on average. The scene has about two leaf steps for every box step, so the leaf
issue is the limit there.

Known limitations
-----------------

- ``fill_fault`` carries only the slot, so the record of a fill fault gives SLVERR whatever the response
  was.
- A fill fault that several rays wait for makes one record for each of them, so the fault count grows by
  the number of rays.
- The remaining records of an instance leaf take a stack entry while the ray is in the BLAS, so a stack can
  spill or overflow one entry earlier than a stack of BVH entries alone would.
