Hit unit
========

The hit unit (``bhr_hit``) returns every result of the block on the hit return port. Its return arbiter
merges the INVALID results of the key generator, the ABORTED results of the bin manager's drain, the FAULT
results of the packet writer and the results of traversal, and it is present in both builds. In the full build
the unit also keeps the closest hit of each of the 256 traversal slots, turns non-opaque triangle hits and
procedural leaves into candidates on the candidate port, applies the verdicts that come back, and formats the
result of each ray when the scheduler ends it. In the sort-only build the traversal side is absent,
``cand_valid`` and ``verdict_ready`` stay low, and ``leaf_done`` and ``slot_free`` never carry a beat.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``hit_valid``, ``hit_ready``, ``hit_data``
     - flat, 192 bits
     - Hit return port of the block
   * - ``cand_valid``, ``cand_ready``, ``cand_data``
     - flat, 192 bits
     - Candidate port of the block
   * - ``verdict_valid``, ``verdict_ready``, ``verdict_data``
     - flat, 64 bits
     - Verdict port of the block
   * - ``invalid_res``, ``aborted_res``, ``fault_res``
     - ``bhr_vr_if.dst`` of ``hit_t``
     - Formatted results of the key generator, the bin manager and the memory port
   * - ``slot_init``
     - ``bhr_pipe_if.dst`` of ``slot_init_t``
     - A ray admitted into a slot
   * - ``tri_res``
     - ``bhr_pipe_if.dst`` of ``tri_res_t``
     - Triangle test results
   * - ``tri_hold``
     - out, 1 bit, flop
     - The triangle tester skips its pop in this cycle (see Candidates and verdicts)
   * - ``proc_req``
     - ``bhr_pipe_if.dst`` of ``proc_req_t``
     - Procedural leaves reached by a ray
   * - ``finish``
     - ``bhr_pipe_if.dst`` of ``finish_t``
     - A ray ends: ST_HIT for its closest hit or a miss, ST_FAULT or ST_ABORTED to force that status
   * - ``leaf_done``
     - ``bhr_pipe_if.src`` of ``leaf_done_t``
     - A leaf step of the slot is finished, ``terminate`` set when the ray must end
   * - ``slot_free``
     - ``bhr_pipe_if.src`` of slot number
     - The slot's result was taken and no verdict is owed to it, so the slot may be reused
   * - ``closest_t``
     - ``fp32_t`` [256], flops
     - ``tmax`` after admission, then the closest accepted ``t``
   * - ``cfg``
     - ``bhr_cfg_if.unit``
     - ``init_done`` and ``abort``
   * - ``evt``
     - ``bhr_evt_if.hit``
     - ``retire_*`` in the cycle after every handshake of the hit port, ``invalid_*`` in the cycle after
       every INVALID result taken from the key generator

Return arbiter
--------------

The four sources are served round robin into a two-entry skid buffer, so ``hit_valid`` and ``hit_data``
come from flops and a presented result holds until it is taken. The arbiter moves one result per cycle
while the port is ready, and a waiting source sees at most three other results go ahead of it. A source's
ready depends on its own and the other sources' valid, never on ``hit_ready`` directly. ``hit_valid`` is
gated by ``rst_n``. The retire event follows every handshake of the port one cycle later, with the context
and epoch of the result taken, so ``hit_ready`` reaches no counter of the context manager.

Closest hit
-----------

The unit registers its four traversal inputs (``slot_init``, ``tri_res``, ``proc_req`` and ``finish``)
before it acts on them, so every latency below counts that cycle. The closest ``t`` of every slot is kept in
flops together with a has-hit bit, and the rest of the closest hit (``u``, ``v``, ``prim_id``, ``inst_id``,
``front_face`` and a copy of ``t``) in the hit RAM. An update takes two stages. In the first, a triangle
result or a verdict is compared with the slot's closest ``t``, and only an equal ``t`` reads the tie RAM,
which holds a copy of primitive and instance, because they then decide. The closest ``t`` is read and
compared for the slot of the triangle result and for that of the verdict at once, and the event is chosen
only after the compares, which keeps that choice off the start of the stage's longest path. In the second,
the order of the Closest hit section of the interface specification picks the winner, and the hit RAM, the
tie RAM, the flops and ``leaf_done`` are written. Each RAM therefore takes one write per cycle, and the read
port of the hit RAM belongs to the result path alone.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
     - ``leaf_done``
   * - Triangle miss
     - none
     - 3 cycles after the beat, ``terminate`` = 0
   * - Opaque triangle hit
     - accepted, closest hit updated if closer
     - 3 cycles after the beat, ``terminate`` = TERMINATE_ON_FIRST_HIT
   * - Non-opaque triangle hit
     - candidate, whether it would be closer is decided now
     - after the verdict
   * - Procedural leaf
     - candidate
     - after the verdict

The triangle tester reports a hit only within ``tmin`` to the slot's ``closest_t``, and the unit relies on it.
``closest_t`` never rises.

Candidates and verdicts
-----------------------

A candidate is stored per slot (triangle record, or primitive and instance of a procedural leaf). A
round-robin pick over the waiting slots, in two levels of 16 groups of 16 slots, chooses one per cycle, and
its record is read into a four-entry output buffer in front of the port. A triangle candidate appears on the
port 6 cycles after its ``tri_res`` beat and a procedural one 5 cycles after its ``proc_req`` beat when
nothing waits ahead of them. Candidates of different slots leave in any order.

The output buffer (``bhr_hit_out_queue``) holds its oldest entry in a head register, so ``cand_data`` comes
from a flop with no select behind it. An entry written into an empty buffer, or into one whose head leaves in
that cycle with nothing behind it, goes straight to the head. Any other entry waits behind the head in a
three-entry shift queue, and each pop moves the oldest of those into the head. Valid, ready and the count
are those of a plain four-entry FIFO, and an entry is presented in the cycle after it is written.

A verdict is taken into a one-entry register. It matches its slot if the slot's candidate had been taken on
the candidate port before the verdict's own handshake and no earlier verdict for it is still in the register.
The slot is looked up in the cycle after the handshake, in a registered copy of every slot's outstanding bit
taken in the handshake's cycle, so that the port's slot field drives no select over the slots.
Any other verdict is taken and discarded, which covers a verdict for a slot with no candidate and a second
verdict for one candidate, and it leaves the register in the next cycle. A matched verdict enters the update
stages in a cycle without a ``tri_res`` beat, and ``verdict_ready`` is low while the register is full and
cannot move on. ``leaf_done`` follows 3 cycles after the verdict's handshake when nothing blocks it.

When a matched verdict waits behind a ``tri_res`` beat, the unit raises ``tri_hold`` for one cycle, once per
waiting verdict. The triangle tester does not pop its queue in that cycle, so the cycle its latency later
carries no result, and the verdict enters the update stages in the cycle after. Its queue and the credits in
front of it absorb the missed pop. With the tester's latency of 39 cycles, this gives the verdict bound of
the interface specification, 39 + 2 = 41 cycles. A matched verdict also waits while a slot release waits
for the ``slot_free`` port (see Results and slot release). That wait lasts at most 7 cycles, fewer than the
tester's latency, so it is over before the free cycle of the verdict's hold arrives. A free cycle that passes
during such a release allows one more hold.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Triangle candidate
     - Procedural candidate
     - ``terminate``
   * - IGNORE
     - dropped
     - dropped
     - 0
   * - ACCEPT
     - accepted
     - accepted if ``tmin <= t <= closest_t`` and ``t`` is not a NaN, with ``u`` = ``v`` = 0 and
       ``front_face`` = 0
     - TERMINATE_ON_FIRST_HIT if accepted
   * - TERMINATE
     - accepted
     - as ACCEPT
     - 1

An accepted candidate becomes the closest hit by the same order as an opaque hit. ``kind`` 3 of the verdict
is handled as IGNORE.

``verdict_ready`` stays low while ``rst_n`` is low and until the cycle after every bit of ``cfg.init_done``
is set.

Results and slot release
------------------------

A ``finish`` beat marks the slot as ended. A round-robin pick over the ended slots reads the hit RAM and the
slot's tag, context and epoch, formats the result into a four-entry buffer of the same kind and offers it
to the return arbiter, so the result is on the port 6 cycles after the beat when nothing waits. ST_HIT gives
HIT with the closest hit, or MISS if the ray has none. ST_FAULT and ST_ABORTED give that status. Every
status other than HIT carries zero ``t``, ``u``, ``v``, ``prim_id`` and ``front_face`` and an ``inst_id`` of
0xFFFFFFFF. Results of different slots leave in any order.

``slot_free`` carries the slot one cycle after its result is taken on the port. A ray that an abort ended
while its candidate was on its way or outstanding owes a verdict, and its slot is released once both the
result and the verdict are taken. When the verdict comes last, its release competes with the releases of
taken results for the one beat per cycle of ``slot_free``. It waits in a one-entry register for a cycle
without a traversal result taken on the hit port, and while it waits the result path reads no further slot.
The results already read, at most four in the result buffer and two in the arbiter's skid buffer, leave
first, so the register is full for at most 4 + 3 = 7 cycles (``RELEASE_HOLD_BOUND`` in ``bhr_hit_pkg``)
and the release follows on ``slot_free`` in the next cycle. The slot's state is written by the next
``slot_init`` and needs no clearing.

Abort
-----

While ``cfg.abort`` of a context is set, the unit ends every ray of that context that waits for a verdict.
The exchange with the scheduler is:

#. The unit drops a candidate that has not yet been read for the output buffer and sends ``leaf_done``
   with ``terminate`` set for the slot. A candidate already read for the output buffer is still presented,
   and the slot then owes a verdict. A picked candidate of a context under abort is never read.
#. The scheduler ends the ray with ``finish``. Whatever status the scheduler gives, the result is ABORTED,
   with the fields zero as above.
#. ``slot_free`` waits for the owed verdict, which is discarded when it comes back. The scheduler must not
   reuse the slot before ``slot_free``.

The abort level is registered, so the unit acts on it from the cycle after it rises. A round-robin pick
over the waiting slots of contexts under abort takes one slot at a time and ends it in the next cycle, so a
slot is ended at most 2 x 256 + 4 = 516 cycles after the unit sees the abort. A verdict that enters the
update stages in the cycle the abort would act on its slot is applied normally, and the ray then ends at its
next step in the scheduler. A matched verdict still in the register when the abort acts is discarded like
any owed verdict. Rays that do not wait for a verdict are left to the scheduler. The in-flight count of an
aborted ray falls when its result is taken, even while its slot still waits for the verdict.

The ``leaf_done`` port carries one beat per cycle, and under continuous triangle results every cycle has
one. An abort's ending therefore does not wait for a free cycle. It is parked in a per-slot bit, and so is
any new leaf step that meets a parked event at the port. Parked events go out first, one per cycle, picked
round robin, so each leaves within 256 cycles of being parked. A slot has at most one event in flight, which
bounds the parked set by the slot count. A leaf step parked this way leaves later than the three cycles
given above. From the cycle after the ABORT write completes to the ``leaf_done``
of the ending, at most 516 + 256 + 4 = 776 cycles pass, whatever the leaf traffic. The checkers assert both
parts of the bound (``ABORT_PICK_BOUND`` and ``PARK_BOUND`` in ``bhr_hit_pkg``), and that no verdict of an
aborted slot reaches the update stages.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Ports
   * - Closest ``t`` and has-hit bit
     - 256 x 33 flops
     - two reads of ``t`` and one of has-hit by the update stage, ``closest_t`` to the testers and the
       scheduler
   * - Hit RAM
     - 256 x 161
     - 1R1W, written by the update stage, read by the result path
   * - Tie RAM (``prim_id``, ``inst_id``)
     - 256 x 64
     - 1R1W, written with the hit RAM, read by the update stage on an equal ``t``
   * - Triangle candidate RAM
     - 256 x 161
     - 1R1W, written by ``tri_res``, read by verdicts first, then by the candidate pick
   * - Procedural candidate RAM
     - 256 x 64
     - 1R1W, written by ``proc_req``, read with the triangle candidate RAM
   * - Candidate ray fields (tag, ``tmin``)
     - 256 x 48
     - 1R1W, written by ``slot_init``, read with the triangle candidate RAM
   * - Result ray fields (tag, context, epoch)
     - 256 x 19
     - 1R1W, written by ``slot_init``, read by the result path
   * - Slot state (candidate state, kind and order, abort, result taken, context, terminate flag,
       ending)
     - 256 x 13 flops
     -
   * - Parked leaf events (event, terminate flag)
     - 256 x 2 flops
     - set by an abort's ending or a displaced leaf step, cleared by the park pick

The two candidate RAMs are separate because a triangle candidate and a procedural leaf of different slots
can arrive in the same cycle. All RAMs go through ``bhr_ram_1r1w`` and are idle while ``rst_n`` is low.

Verification
------------

The testbench ``bhr_hit_tb`` drives the unit as the scheduler, the testers, the shader and the other result
sources would, and checks every output against a reference written in the testbench: an order key of its own
for FP32 values, the closest-hit order, the procedural range and the result format. Its directed sections
use literal expected values for the tie rule (equal ``t`` with a lower primitive, a lower instance, an
identical hit, both signed zeros), each verdict kind on triangle and procedural candidates, procedural
distances at ``tmin``, at the closest ``t``, beyond it, below ``tmin`` and NaN, TERMINATE_ON_FIRST_HIT, FAULT
and ABORTED endings, verdicts without a candidate and duplicate verdicts, an abort while eight rays wait
with the candidate port stalled, an abort of 24 waiting rays while a triangle result arrives in every cycle
(each must end within 776 cycles, and the leaf traffic must have no idle cycle), and an owed verdict settled in each cycle from three before to three after
its result is taken. A further section presents 16 verdicts and 4 strays while a triangle result arrives in
every cycle that the holds leave, with the tester's latency modeled on ``tri_hold``. Each verdict must wait
at most 41 cycles at the port (``make test TESTS=hit_full`` sees exactly 41 on every seed), every verdict
must be applied, and there may be at most one held cycle per verdict. Another section settles the owed
verdict of an aborted ray whose result was taken, with a matched verdict and a stray behind it, while 160
rays end one per cycle and the hit port takes a traversal result whenever one is offered. The verdicts must
wait at most 41 cycles, the owed slot must be released, and the port may go at most 7 cycles without a
result (``make test TESTS=hit_full`` sees a wait of 4 cycles and 4 such cycles). The arbiter section saturates all sources and requires 300 results in 300 cycles. The
random sections run about 5,000 rays per seed with random backpressure on the hit and candidate ports, random
verdict delays, stray and duplicate verdicts, aborts of random contexts and a reset in mid-traffic. Every
result, candidate, ``leaf_done``, ``slot_free`` and ``closest_t`` is compared, a waiting source may see at
most three others served, and a presented result or candidate must hold until it is taken. The checkers
``bhr_hit_chk``, ``bhr_hit_update_chk``, ``bhr_hit_cand_chk`` and ``bhr_hit_result_chk`` hold the slot
life cycle (admission after release, one result per admitted ray, release after the result), one candidate
per slot, the port rules in reset, the stability of both output ports and the source inputs, and the order
of the update pipeline. ``bhr_hit_out_queue_chk`` compares each output buffer's head, count and ready with a
plain FIFO of the same depth kept in the checker.

You run both builds from a random initial state with ``make test TESTS="hit_full hit_sort"`` and lint them
with ``make lint-hit_full lint-hit_sort``.

Known limitations
-----------------

The testbench cannot tell from the ports alone which candidates had reached the output buffer when an abort
acted, so it accepts a candidate presented after its ray ended, as long as the slot is not released before
that candidate's verdict.

The checker ``bhr_hit_cand_chk`` asserts the verdict bound (``a_verdict_wait_bound``) from the parameter
``TRI_LATENCY`` of ``bhr_hit``, whose default is the tester's latency ``TRI_LAT`` of ``bhr_pkg``, and the
wait of a slot release (``a_hold_drains``). The verdict bound holds only while the tester's latency is at
least ``RELEASE_HOLD_BOUND``, which the checker checks at elaboration.

Synthesis figures of the unit are in the timing document. Its only failing paths at the shared port budget
run from an input port to an output port of the unit through at most three gates (``source_valid`` to
``source_ready``), which the unit budgets of the timing document allow, and which are internal to the top
level.
