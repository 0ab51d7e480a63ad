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
     - ``bhr_pipe_if.dst`` of ``fill_fault_t``
     - A slot whose line read failed, with the response, from the node cache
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

A context's packet is offered (``take``) only when the whole packet fits in the slots that are free, and
either fits in the context's quota less the slots it holds, or the context holds no slot and its quota is
nonzero. A packet larger than the quota left therefore waits until the context holds no slot, and a quota of 0
holds every packet of the context back. A slot counts against its context from the beat that takes it until it
is free again, and it is free only when the hit unit has sent ``slot_free`` and every spill write of the slot
has its response. The free-slot check also subtracts the beats still to come of the packet being taken and
keeps two slots spare. A packet that another context started before its beats arrive can still find the slots
short, and the scheduler then holds ``pkt.ready`` low until a slot frees.

The offer is decided a cycle ahead from the ``head_count`` of the previous cycle, and ``take[c]`` is high only
while ``head_count[c]`` still equals that value. A new offer is therefore taken no earlier than the second
cycle in which it is shown. The quotas are registered before that decision, so ``take`` follows the quotas
of two cycles before.

Free slots wait in the free-slot queue, and each beat takes the slot at its head, one per cycle. A slot joins
the queue when it becomes free. In the cycle after the beat the scheduler writes the slot's state, sends
``slot_init`` and the world ray, and starts the ray setup (``bhr_ray_setup``). The ray enters the box queue of
its TLAS root's bank in the cycle in which the setup writes the world box and triangle rays, so it is never
looked up before its rays are in the testers. The root is the TLAS root of the bank of the ray's context and
epoch, read in the cycle of the beat.

Queues and issue
----------------

A slot is in at most one queue at a time, so every queue holds at most 256 slot numbers. Each bank has a box
queue and a leaf queue (triangle and instance steps), and the others are the event queue of the leaf lane,
the refill queue, the spill queue and the free-slot queue. Every queue keeps arrival order, and slots that
join one queue in the same cycle are taken in the order of the table below.

.. list-table::
   :header-rows: 1

   * - Order
     - Source
     - Queues it can join
   * - 0
     - Admission (after the ray setup)
     - box
   * - 1
     - Box lane
     - box, leaf, event, refill, spill
   * - 2
     - Leaf lane
     - box, leaf, event, refill
   * - 3
     - Spill engine
     - box, leaf, event
   * - 4
     - Refill engine
     - event
   * - 5, 6, 7
     - Leaf done, instance result, fill fault
     - event

A queue (``bhr_sched_queue``) is a ring of slot numbers split into banks of ``bhr_ram_1r1w``, one bank for
each slot that can join it in one cycle (4 for the box and leaf queues, 8 for the event queue, 2 for the
others). The slots of one cycle go to consecutive positions and therefore to different banks. The head is
held in a register, which a bank read refills in the cycle after a pop and a push into an empty queue loads
directly. The event queue also keeps, beside each slot, whether its event makes a fault record.

The refill lane decides its pop from the slot state at the head, through a select over all 256 slots, so
the pop arrives late in the cycle. The queue therefore forms its fill count, occupancy and read position
for both outcomes ahead of the pop, and the pop only chooses between them. The issue and spill lanes
derive their pops from the queue's fill and their own registers, and the event lane also reads the fault
mark kept beside the head, so none of them reads slot state for its pop.

In each cycle the issue logic sends at most one box step and one leaf step, and they go to different banks.
It takes the pairing that sends the most steps and alternates between the two pairings on a tie. A queue is
ready when it is not empty and its bank's skid buffer has room. Each ready queue counts the cycles in which
it could issue and its pairing lost, and once a queue has lost ``ISSUE_PASS_MAX`` = 2 times its pairing wins
the next cycle in which it is ready. When both pairings hold such a queue they alternate. The count clears
when the queue issues or is empty. Without this rule two busy queues of one pairing would hold off the other
pairing for as long as both stay filled. Each bank's port has a two-entry skid buffer, so issue depends only
on registers and a step waits there while the cache holds ``ready`` low.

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
   * - Quantized triangle done, triangles left
     - The next triangle of the leaf (index plus one, and line plus one after index 3)
   * - Instance entered
     - The BLAS root as a box step with level 1
   * - Instance not entered, records left
     - The next instance record
   * - Line 0 of a motion record with ``more``
     - Line 1 of the same record (line plus one)
   * - Line 0 of a motion record without ``more``, records left
     - The next motion record (line plus two)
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

A motion instance child (kind 5) at level 0 starts with a lookup of line 0 of its first record, sent as an
instance step with ``inst_line`` INST_LINE_MOTION0. The instance transformer tests the mask on that line and
answers either ``more`` or neither ``more`` nor ``enter``. On ``more`` the leaf lane sends line 1 of the same
record with INST_LINE_MOTION1, and that answer is taken as the answer to a static record. The slot keeps
its one operation throughout, because the second lookup is only made from the event of the first. The step
kind ``WORK_MOTION0`` or ``WORK_MOTION1`` says which line the slot fetches, so the next record is two lines
after line 0 and one line after line 1. The instance cursor keeps whether its leaf holds motion records,
and so does the stack entry that it becomes (kind 5 instead of 3).

A quantized triangle child (kind 6) is a leaf of count + 1 triangle steps, as a triangle child of
count + 1 records is. Step *i* looks up line pointer + *i* / 4 and sends ``STEP_TRI`` with ``tri_pick``
set to the quantized bit and the triangle index *i* mod 4. Every other step, FP32 triangle records
included, sends ``tri_pick`` as zero. The step kind ``WORK_QTRI`` marks a quantized step, and the slot keeps
the 2-bit index beside the step's line, so a slot grows by two bits of state. Each triangle is its own
lookup and joins the leaf queue of the bank of its own line, so a leaf of more than four triangles moves
to the other bank between triangles 3 and 4. A stack entry of kind 6 keeps the pointer and the count like
any other leaf, and a popped quantized leaf starts again at triangle 0 of its first line.

The result of a quantized step is a leaf done from the hit unit, as for an FP32 record, so skips,
candidates, verdicts, terminate-on-first-hit and aborts act on it in the same way. A fill fault on either
line of the leaf ends the ray with ``ST_FAULT`` and records the line of the step that failed, whatever
the earlier steps hit. Kind 6 is legal at both levels, and the box lane drops only instance and motion
instance children of a BLAS node.

The records of an instance leaf that remain when the ray enters one of its instances are kept as one stack
entry below the BLAS entries. It is pushed at the first box result of the BLAS that has hits, has an entry
distance of minus infinity, so it is never skipped, and takes one place of the 8. If the BLAS root has no
hits the ray goes to the next instance record at once. An instance or motion instance child of a BLAS node
counts as empty, because instances do not nest. The box tester reports it like any other hit child, and
the box lane drops it from the box result as it takes the result, before the nearest child is chosen and
before any push, so the other children keep their order and the dropped child takes no stack entry.

Through empty queues the next lookup of a ray reaches ``lookup`` five cycles after its box result and seven
cycles after its leaf done, and a ray's first lookup comes 19 cycles after its packet beat. These are the
shortest delays that ``sched_traverse`` measured.

Stack, spills and refills
-------------------------

The stack of a slot is one 512-bit row of eight entries, held in two copies of a 256 x 512 RAM so that the
box lane and the leaf lane each have a read port. The box lane writes both copies when it pushes, and pops
only lower the depth. The depth of each stack and the number of groups it has in memory are kept in flops.
A refilled group goes to two copies of a 256 x 256 RAM of its own, and a flag per slot tells the lanes to
read entries 0 to 3 from it instead of from the stack row. The box lane's next write of the row includes the
group and clears the flag. The refill thus never waits for the box lane, which may write in every cycle.

A push that finds the stack full spills its four oldest entries, as one group, to the slot's spill area::

    address = SPILL_BASE + slot x SPILL_STRIDE + 32 x group

where *group* counts the groups the slot has in memory. A box result pushes at most four entries (three
children and the instance entry), so it spills at most once. The group waits in a 256-entry RAM, and the slot
waits in the spill queue, until one of the 16 write IDs is free. The spill engine then sends the address and
the two beats, and the slot goes on to its next step. Entry *i* of the group is at bytes 8 *i* to 8 *i* + 7,
oldest first. A pop that finds the stack empty while groups remain puts the slot in the refill queue. Its
read of the last group is sent only when every spill write of the slot has its response and one of the 16
read IDs is free. The read address enters its skid buffer two cycles after the pop, because the group's
offset in the spill area (slot times SPILL_STRIDE plus the group) is registered before SPILL_BASE is added.
The group is written as the bottom of the stack in the cycle after its buffers are read, and the slot's pop
continues in the leaf lane. The slot's new group count (one less than its count) is registered with the group
in the cycle the buffers are read, so that the write to slot state does not pass through a select of the
256 slots. No other operation of the slot can change the count while its refill is outstanding. SPILL_BASE
and SPILL_STRIDE must not change while rays are in traversal, because a refill finds its group by the same
address.

Errors and abort
----------------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome of the ray
     - Fault record (``trav_fault``)
   * - ``fill_fault`` for the slot
     - ``ST_FAULT``
     - FILL, the line address of the step, the response of ``fill_fault``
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
lookup first. A ray whose abort is seen at the event of line 0 of a motion record ends there and reads
no line 1. Fault records from spill responses wait in a 16-entry queue and leave in the cycles in which
the leaf lane has none, and the leaf lane holds back an event that would make a record while that queue is
not empty.

An event waits in the event queue for at most ``EVENT_WAIT_MAX`` = 276 cycles (every other slot ahead of it,
and the 16 spill fault records with a few cycles of the leaf lane), and the leaf lane then ends an aborted
ray three cycles later. A ray of an aborted context that waits for a verdict therefore returns ``finish``
with ``ST_ABORTED`` no later than 280 cycles after the hit unit's ``leaf_done`` for it, whatever the leaf
traffic. The bound assumes that spill write errors do not arrive in every cycle, because each spill fault
record that arrives while an event waits can hold it back by one more cycle. The bound checker asserts
``EVENT_WAIT_MAX`` and prints the longest stay, which was 206 cycles in ``sched_rate``, where each of the
0.869 leaf steps issued a cycle returns an event.

Progress bounds
---------------

Every wait of a slot in the scheduler has a bound that holds with every other slot busy. A slot is in at
most one queue, and every queue keeps arrival order, so at most 255 slots are ahead of it. In the table, *L*
is the longest time from a burst's address reaching the memory port to the burst's last read beat or its
write response on the bus, including the memory's latency and ready gaps and the bursts ahead of it in the
port.

.. list-table::
   :header-rows: 1

   * - Wait
     - Bound
     - Derivation
   * - Box or leaf queue, to issue
     - ``ISSUE_WAIT_MAX`` = 1,024 cycles in which the bank's skid buffer has room
     - A ready queue issues at least once in every ``ISSUE_PASS_MAX`` + 2 = 4 cycles in which it is ready:
       two lost cycles, one more if the other pairing also has a queue that is due, then its own turn.
       256 x 4 = 1,024.
   * - Event queue, to the leaf lane
     - ``EVENT_WAIT_MAX`` = 276 cycles
     - See Errors and abort.
   * - Spill queue, to the spill write
     - 16 (*L* + 14) cycles
     - A pop needs one of 16 write IDs. An ID is busy from the pop to its response: at most 12 cycles to
       the port's offer (the output queue, the port's arbiter and order queue), *L*, and two response
       registers. 256 slots take 16 rounds of IDs.
   * - Refill queue, to the read
     - 17 (*L* + 42) cycles
     - A pop needs the slot's spill responses and one of 16 read IDs. An ID is busy from the pop to the
       landing of its group: at most 6 cycles to the port's offer, *L*, two data registers and
       ``REFILL_LAND_MAX``. 256 slots take 16 rounds, and the head's own spill responses, at most
       *L* + 14 cycles after their issue, add less than one more.
   * - Refill, last beat to the event queue
     - ``REFILL_LAND_MAX`` = 34 cycles
     - The completion queue holds at most 16 reads and takes one every two cycles, then the group is
       written in the next cycle.

For a ray, the scheduler's share of its time in traversal is at most the sum of:

- ``ISSUE_WAIT_MAX`` cycles with room, plus 1 cycle of skid buffer, per lookup;
- 4 cycles of box lane per box result, and ``EVENT_WAIT_MAX`` + 4 cycles more for a box result that ends
  the ray or names a procedural leaf;
- ``EVENT_WAIT_MAX`` + 4 cycles per leaf done, instance result or fill fault, where a motion record whose
  mask passes makes two lookups and two instance results;
- 16 (*L* + 14) + 4 cycles per spill;
- 17 (*L* + 42) + ``EVENT_WAIT_MAX`` + 4 cycles per refill.

The rest of a ray's time is spent in the node cache, the testers and the hit unit, and the node cache
specifies no bound on a lookup's answer. The bounds above therefore give a ray progress whenever the node
cache answers, and a ray's bound at the ports (Interface specification, Traversal) adds the cache's time. The
cycles in which a skid buffer has no room are cycles in which the node cache holds that bank's ``ready`` low.

The bound checker asserts ``ISSUE_WAIT_MAX``, ``EVENT_WAIT_MAX`` and ``REFILL_LAND_MAX``, and that a slot leaves
the spill or the refill queue within 256 pops of its arrival. Because the spill and refill bounds depend on
the memory, the checker asserts only their order. It prints the longest issue wait and landing of a run,
which were 345 and 6 cycles in the scheduler's tests.

Reset
-----

Reset clears every slot's busy bit and spill count, every queue, the quota counts, the lane pipelines, the
lookup skid buffers and the spill and refill IDs. After reset the scheduler spends 128 cycles filling the
free-slot queue, two slots a cycle. Until then ``pkt.ready`` and ``take`` are low, except that ``take`` can
still follow an offer decided before the reset in the first cycle of the reset, when ``pkt.ready`` is already
low and the bin manager is in reset too. Results that arrive
(``box_res``, ``leaf_done``, ``inst_res``, ``fill_fault``, ``slot_free``) are dropped. Spill write responses
and refill read beats are taken only for an ID that has a request outstanding, so a response to a request
made before the reset is dropped as well.

Port timing
-----------

The scheduler registers ``leaf_done``, ``inst_res``, ``fill_fault``, ``slot_free``, the spill write
response, the refill read beats, the quotas and the spill base and stride before they reach slot state, a
queue or an adder. The lookups and the refill read address leave from skid buffers, so neither ``ready``
reaches further than a register. ``box_res`` goes straight to the stack read address and the first box lane
register, and ``closest_t`` and ``cfg.abort`` to the lane registers. The only path from an input to an
output is the comparison of ``head_count`` with the registered offer in ``take``. ``doc/timing.rst`` gives
the budgets.

Verification
------------

The unit testbench (``dv/sched``) replaces the bin manager, the node cache, the testers, the hit unit and the
memory with stand-ins, and runs rays through a small hand-written scene of TLAS and BLAS spines, instance
leaves, motion instance leaves of one and of three records, a motion instance child in a BLAS node, triangle
leaves, quantized triangle leaves of one to eight triangles in the TLAS and in a BLAS, and procedural leaves.
The stand-ins decide hits, entry distances, instance masks and verdicts from a hash of the ray and the line,
and a traversal model written from the traversal rules of the specification follows every ray through the same
decisions. The testbench checks each lookup and procedural request against the model's sequence, with the
line, the triangle index and the quantized bit of every triangle step and a zero ``tri_pick`` on every other
step, the context carried by every lookup, the status of every finish, that every admitted ray finishes
exactly once, every offer against the admission rule and the slots that each context holds over its
quota, that spills and refills address the slot's groups in last-in first-out order, that no refill is read
before the spill responses of its slot and no slot is reused with spill writes outstanding, and every fault
record. The bound checker (``bhr_sched_chk``) follows each slot through its phases and fails
on a second operation in flight, checks stack depth and spill area bounds, the group count that a refill
writes, RAM read and write collisions, the lookup handshakes and the internal queues, that nothing is admitted
while the free-slot queue is being filled, that every offer keeps to the admission rule by its own count of
the slots of each context, that every push reaches only a queue with a bank for it, the fault
marks of the event queue, the record line of every lookup, that ``more`` comes only for line 0 of a motion
record and that line 1 is looked up only after it, one line further, that ``tri_pick`` is zero except on
quantized steps and names the slot's index there, that a quantized leaf's triangles are looked up in order
with the line one further after triangle 3, and the progress bounds. The testbench also checks the world ray
of every admitted ray, its time included, and requires that each run meets passing and failing masks on motion
records, a motion child and an instance child in a BLAS node reported as hit, that ``sched_errors`` fails
lines 0 and 1 of motion records, and that ``sched_abort`` ends a ray between the two lines. In
``sched_errors`` half of the fill faults carry DECERR and the others SLVERR. Each run must also meet quantized
steps at every index and at both levels, leaves of every count from one to eight, a step that changes line and
bank inside a leaf, and a ray that ends on its first hit before the last triangle of a quantized leaf.
``sched_errors`` fails the second line of a leaf of seven in the TLAS and of a leaf of eight in a BLAS, and
must see such a fault after a hit on the first line of the same leaf. ``sched_abort`` must end a ray between
two triangles of one quantized leaf.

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
     - An abort of context 2 for 3,000 cycles, started in the cycle in which a ray of that context gets
       ``more`` from line 0 of a motion record, so that ray ends between the two lines
   * - ``sched_rate``
     - Every context at its quota with stand-in latencies of 20 to 30 cycles, 5,000 rays
   * - ``sched_quota_small``
     - Quotas of 1, 4, 15 and 0 against packets of 1 to 16 rays, the quota of 0 raised to 6 at cycle
       3,000, and eight more quota changes up to cycle 17,000, among them a quota of 0 for 1,500 cycles
       and quotas lowered below the slots held. Every ray must finish within 150,000 cycles, and every
       context must take a packet larger than its quota while it holds no slot. Two seeds.
   * - ``sched_issue_fair``
     - The issue logic alone: box queue 0 and both leaf queues kept filled with both banks ready for 2,000
       cycles, where the pairing that sends two steps a cycle used to hold off leaf queue 0 for good, then
       random occupancy and readiness with random steps of every kind. Every ready queue must issue within
       ``ISSUE_PASS_MAX`` + 2 of its ready cycles, and every lookup must be the request of its step,
       with quantized steps met at every index. Two seeds.
   * - ``sched_reset``
     - A reset at cycle 4,000 under traffic, then in the first cycle after it a result on every result port,
       a spill response and a refill beat for IDs that were outstanding, a packet beat and an offer of 1 for
       contexts 1 and 3. Contexts 0 and 2 keep their waiting packets offered through that reset, and every
       context through the reset at the start. ``take`` and ``pkt.ready`` must stay low from the second
       cycle of each reset until the free-slot queue is filled, and each packet offered through a reset must
       then be taken. The rays in flight at the reset are dropped, and the rest must finish as the model
       expects. Three seeds.

On the scene of the testbench, with its motion and quantized leaves, ``sched_rate`` measured 0.421 box
steps and 0.869 leaf steps issued a cycle with 235 slots held on average. The scene has about two leaf
steps for every box step, so the leaf issue is the limit there.

Known limitations
-----------------

- A fill fault that several rays wait for makes one record for each of them, so the fault count grows by
  the number of rays.
- The remaining records of an instance leaf take a stack entry while the ray is in the BLAS, so a stack can
  spill or overflow one entry earlier than a stack of BVH entries alone would.
