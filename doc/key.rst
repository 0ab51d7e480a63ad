Intake and key generator
========================

The key generator (``bhr_key``) takes one ray per cycle from the ray intake, stamps it with its context's
epoch, checks it and computes its bin as the Sort key section of the interface specification describes. A
valid ray enters the intake queue toward the bin manager with its bin and epoch. An invalid ray becomes an
INVALID result in a small queue of its own toward the return arbiter. The pipeline never stalls, because a
ray is accepted only while both queues have room for it and for every ray ahead of it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``ray_in``
     - ``bhr_vr_if.dst`` of ``ray_t``
     - The ray intake of the block
   * - ``keyed_out``
     - ``bhr_vr_if.src`` of ``keyed_ray_t``
     - Valid rays with bin and epoch, to the bin manager
   * - ``invalid_out``
     - ``bhr_vr_if.src`` of ``hit_t``
     - INVALID results, to the return arbiter
   * - ``cfg``
     - ``bhr_cfg_if.unit``
     - Active banks, epochs and ``init_done``
   * - ``evt``
     - ``bhr_evt_if.key``
     - ``accept_*`` in the acceptance cycle, ``perf_intake_stall``

Acceptance and credits
----------------------

``ray_ready`` is high while ``rst_n`` is high, every bit of ``cfg.init_done`` is set, fewer than 16 rays hold
an intake credit and fewer than 4 hold an invalid credit. It depends on flops and on ``rst_n`` only. An
accepted ray takes one credit of each queue. One cycle later its check decides which queue it goes to, and
the other credit returns. A credit of the intake queue returns when the bin manager takes the ray, and one
of the invalid queue when the return arbiter takes the result.

The intake queue is the queue in front of the ray store and holds 16 rays. At 6,272 bits it is held in a RAM
behind the RAM wrapper with a two-entry output stage, which keeps the timing of a queue of flops. A ray holds its credit from
acceptance until the bin manager pops it, 12 cycles when nothing waits, so 12 entries are needed for one ray
per cycle and the other four absorb short stalls of the store. The invalid queue holds 4 results, enough
for one per cycle with a ready return arbiter.

The epoch is ``cfg.epoch`` of the ray's context in the acceptance cycle, so a ray accepted in the cycle a
commit fires keeps the old epoch. Every later stage reads ``cfg.bank`` of the ray's own context and epoch.
That bank cannot change while the ray is in the pipeline, because the ray is already counted in flight under
its epoch and a commit only writes a bank with no ray in flight. The abort level is ignored here, and the
bin manager returns the rays of an aborted context.

Pipeline
--------

Stages are counted in cycles after acceptance.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Accept the ray, stamp the epoch, report ``accept_*``
   * - 1
     - NaN in any of the FP32 fields (nine in the full build with ``ray_time``, eight in the sort-only
       build), ``tmin`` above ``tmax``, zero direction, octant and dominant axis, read of the scene minimum.
       An invalid ray is written to the invalid queue.
   * - 2 to 4
     - Origin minus scene minimum, three adders in round to nearest even
   * - 2
     - Selection of the dominant axis and the two face axes by ``face``
   * - 3
     - Significands and exponents of the three magnitudes, exponent gaps, ``3 x M_m`` and the face axes'
       significands shifted by ``2 - (E_m - E_a)``
   * - 4
     - Comparison with ``M_m``, ``2 x M_m`` and ``3 x M_m``, giving ``u`` and ``v``
   * - 4
     - Read of the reciprocal extents
   * - 5 to 7
     - Times the reciprocal extent, three multipliers
   * - 7
     - Read of the grid bits, limited to 2 to 4
   * - 8
     - Conversion to fixed point, read of the hash mask, bin range and bypass bit
   * - 9
     - Alignment to four bits, Morton interleave, 21-bit key, hash mask or bypass
   * - 10
     - XOR fold to the range width, base plus fold modulo the bin count, write to the intake queue

An INVALID result is visible on ``invalid_out`` in cycle 2 and a keyed ray on ``keyed_out`` in cycle 11. The
ray itself travels in a delay line beside the arithmetic, and only the context, epoch, octant, dominant axis
and face coordinates move with the stages. With bypass set the masked key is zero, so the bin is the base
modulo the bin count.

The face coordinates are computed without a divider. Each is the number of steps ``k`` for which the face
axis's significand, shifted by ``2 - (E_m - E_a)``, is at least ``k x M_m``, compared as 26-bit integers. An
exponent gap of 3 or more gives 0. The three stages run beside the adders, and ``u`` and ``v`` then wait in
the tag until the key stage.

Verification
------------

The testbench ``bhr_key_tb`` computes the bin of every accepted valid ray twice: with ``ray_bin`` of the
reference model, and with a reference of its own written from the specification. That reference has its own
exact FP32 add and multiply with one rounding to nearest even, its own conversion to fixed point, and face
coordinates compared on the exact magnitudes as integers in units of 2^-149, not on the exponent gap. A ray
on which the two disagree fails the test, and every keyed ray and every INVALID result is compared in order
with the expected one. Directed sections cover signed zeros, denormals, infinities and NaNs (quiet and
signaling, both signs) in every field, times that are NaN, infinite, signed zero, negative, above 1 and
next to 0 and 1 (INVALID only for a NaN in the full build, and passed through bit for bit in the sort-only
build), reversed and equal intervals with signed zeros, zero directions of every sign, origins outside the scene, every GRID value on every axis, every fold width, bases at and above
the bin count, bypass and partial hash masks.

The face-coordinate section sends every direction on all four contexts. Contexts 0 and 1 mask the key so
that single fields land on distinct bin bits ({v, u, face} and {u[0], face, octant}, both six bits wide), so
a wrong field shows in the bin. It covers every step boundary exactly and one ulp either side, on ``u`` and
on ``v`` and on every face, with normal, subnormal, smallest normal and largest finite dominant components,
every face and octant with every pair of steps, subnormal minor components, signed zeros, an infinite
dominant component against the largest finite values, infinities on two and three axes, equal magnitudes on
two and on three axes, and 500 random directions. Random sections use random banks, gaps and backpressure
on both outputs, flip epochs while rays are in flight, and reset the unit in mid-traffic. The checker
``bhr_key_chk`` holds the credit accounting, the acceptance events and the stability of both outputs.

``make test TESTS="key_full key_sort"`` runs both builds. Its throughput section sends 400 rays with both
outputs always ready and requires 400 acceptances in 400 consecutive cycles with no stall cycle, and then the same of 100
invalid rays.
