Box tester
==========

The box tester (``bhr_box``) tests one ray against the four children of a box node every cycle and
returns the children it hits, nearest first. It follows the Box test of the interface specification
operation by operation, so its results match a reference model bit for bit. The pipeline never stalls.
A node that enters it leaves exactly 20 cycles after it was taken from the input queue.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``node_in``
     - ``bhr_credit_if.dst`` of ``box_in_t``
     - Nodes from the node cache, with the slot and level of the ray
   * - ``world_ray_wr``
     - ``bhr_pipe_if.dst`` of ``ray_setup_wr_t``
     - Box rays of world space, from the ray setup of the scheduler
   * - ``inst_ray_wr``
     - ``bhr_pipe_if.dst`` of ``ray_setup_wr_t``
     - Box rays of instance space, from the ray setup of the instance unit
   * - ``closest_t``
     - ``fp32_t [NUM_SLOTS]``
     - Closest hit distance of every slot, from the hit unit
   * - ``result``
     - ``bhr_pipe_if.src`` of ``box_res_t``
     - Hit children in order of entry distance
   * - ``evt``
     - ``bhr_evt_if.box_tester``
     - ``perf_box_node``, one pulse per node taken

Flow control
------------

The tester owns an input queue of 16 entries (``TESTER_QUEUE_DEPTH``). You start with 16 credits,
send a node only while you hold one, and get a credit back (``node_in.credit``) in every cycle in which
the tester takes a node from the queue. The tester takes a node in every cycle in which the queue is
not empty, so back-to-back nodes run at one per cycle. The result port has no ready, so the receiver
must take every result.

The queue holds 8,336 bits, more than the 4,096 bits that may be built from flops, so it keeps its entries in
a RAM behind the RAM wrapper (``bhr_fifo`` does this for every size over 4,096 bits). A two-entry output
stage in front of the RAM hides its read cycle, and a node that arrives at an empty queue goes straight into
that stage, so the queue's valid, ready and count follow the same cycles as a queue of flops.

Ray RAMs
--------

Each slot has a world box ray and an instance box ray (``box_ray_t``: origin, ``tmin``, reciprocal
direction and the overflow flag of each axis), held in two 256-entry RAMs. A write on ``world_ray_wr``
or ``inst_ray_wr`` stores the ``box_ray`` part of the beat at its slot in the cycle it arrives. The
node's ``level`` picks the RAM that is read (0 world, 1 instance).

A ray must be written before its first node reaches the queue. A node may enter the queue from the
cycle after the write. A slot is never written in the cycle in which a node of the same slot is taken
from the queue, because the RAM macros do not define that read. The scheduler meets both rules,
because a slot has one operation in flight at a time.

The closest hit distance of the node's slot is read in stage 14 and used in stage 15. It must stay
constant while the node is in the pipeline, which again holds because a slot has at most one
operation in flight.

Pipeline
--------

Stages are counted in cycles after the node leaves the queue.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Take the node from the queue, return its credit, read the ray RAM of its level
   * - 1
     - Scale the 24 quantized planes by their power of two, copy the node origin once for each child
   * - 2 to 4
     - Add the node origin, rounding lower planes down and upper planes up (24 adders)
   * - 4
     - Copy the negated ray origin once for each child
   * - 5 to 7
     - Subtract the ray origin (24 adders), mark far planes
   * - 8 to 11
     - Multiply by the reciprocal direction (24 multipliers), and the largest finite value by the
       reciprocal of each axis for far planes (3 multipliers)
   * - 12
     - Bracket each product and form each plane's interval
   * - 13
     - Take the near and far distance of each axis from its two planes
   * - 14
     - Widen the near distances down and the far distances up by 4 ulps (16 on an axis whose reciprocal
       is a denormal), read ``closest_t``
   * - 15
     - Fold the near distances of x and y, and of z and ``tmin``, and the far distances of x and y, and
       of z and the closest hit distance
   * - 16
     - Fold each pair into the entry and the exit
   * - 17
     - Decide which children are hit, first layer of the sorting network
   * - 18, 19
     - Second and third layer of the sorting network
   * - 20
     - Result, with the places behind the hit children cleared

``bhr_box`` holds the input queue, the ray RAMs and stage 0, and passes the node through three modules of
the pipeline. Their types are in ``bhr_box_pkg``.

.. list-table::
   :header-rows: 1

   * - Module
     - Stages
     - Work
   * - ``bhr_box_slab``
     - 1 to 11
     - Dequantization and the slab products
   * - ``bhr_box_bracket``
     - 12 to 14
     - Bracket, merge and widening, and the read of ``closest_t``
   * - ``bhr_box_sort``
     - 15 to 20
     - Folds into the entry and the exit, hit decision, sorting network and result

The scaled plane of stage 1 is computed by bit manipulation rather than by a multiplier. An 8-bit
integer times a normal power of two is exact, so only an overflow remains, which gives the largest finite
value for a lower plane and infinity for an upper plane, as the directed multiplies of the specification
do.

Only one multiplier is used per plane. On an axis whose reciprocal overflowed, the reciprocal is an
infinity and its product with the difference is an infinity of known sign or a NaN, found from the
signs alone. The multiplier then takes the largest finite value with the sign of the direction, which
gives the second bound of the bracket.

A plane is far when its difference from the ray origin overflowed although both were finite. Its
product is then the product of the largest finite value with the reciprocal, with the sign of the
difference applied, so the three extra multipliers serve all 24 planes.

Every stage from 12 to 19 holds at most one FP32 compare in series. The specification forms each entry as
``max(max(max(near_x, near_y), near_z), tmin)``, and that chain keeps the first of its largest operands.
Stages 15 and 16 form ``max(max(near_x, near_y), max(near_z, tmin))``, in which every maximum also keeps
its first operand on a tie, so the result is the same to the sign of a zero. Each exit is formed the same
way with minima. In stage 17 the compares of the first sorting layer run beside the hit decision. A
compare of stages 13, 15 and 16 compares the magnitudes once and lets the two signs select the answer,
with both zeros equal, so that it starts straight from the registers. No NaN reaches these stages, because
the bounds are never NaN, a ray with a NaN field is invalid, and a hit distance is accepted only between
``tmin`` and the closest distance. The sorting network has one layer of compare-and-swap per stage. A swap
is made when the later item is a hit and the earlier one a miss, or both are hits and the later entry is
smaller, or the entries are equal and the later child has the lower index. Equal entries therefore keep
the order of the child indices, and a +0 entry and a -0 entry count as equal.

Results
-------

``box_res_t`` holds the slot and level of the node, ``num_hit`` (0 to 4), and the hit children with
their entry distances in places 0 to ``num_hit`` - 1. The places behind them are zero. Children of
kind EMPTY and of kind 7 are never hit. The tester decides by the kind alone and tests children of the
other six kinds at both levels, a QTRIANGLE child exactly as a TRIANGLE child, so an INSTANCE or MOTION_INSTANCE child of a BLAS node is reported
as hit when its box is, and takes its place in the entry order. The scheduler drops such a child before it
chooses the nearest child, which makes it EMPTY at the block's ports (see the Traversal scheduler
document).

Ray setup
---------

The ray setup (``bhr_ray_setup``) turns a ray into the box ray and the triangle ray of the Ray setup
in the interface specification. The scheduler uses one at admission and the instance unit one on
instance entry, and each drives the ray RAMs of both testers with its output. It takes one ray per
cycle and returns it 16 cycles later (``LATENCY`` of the module).

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - Register the ray
   * - 1
     - Pick ``kz``, ``kx`` and ``ky``, start the three reciprocals
   * - 11
     - Select the reciprocal of the dominant axis, set the overflow flags of nonzero components
   * - 12 to 15
     - Multiply the other two components by it (shear constants), output in cycle 16

Checks
------

Two bound checkers watch the tester. The one shared with the triangle tester (``bhr_tester_chk``)
asserts that no node arrives at a full queue, that the sender never holds more than 16 nodes without
credits, that every pop returns one credit and one event, that each result appears exactly 20 cycles
after its pop and that a slot is never read while it is written. The box checker (``bhr_box_chk``)
asserts that the hit children of a result are in order with the places behind them cleared. The ray setup has
its own checker for its fixed latency.

Tests
-----

``make test TESTS=box`` generates vectors with ``dv/box/gen_box_vectors.py`` and runs them in the
testbench ``bhr_box_tb``, which feeds the rays through two ray setups into the tester. The script holds
its own model of the Reciprocal, Ray setup and Box test sections of the specification, built on the
Berkeley SoftFloat library (softfloatpy), and compares every ray setup and every result bit for bit.
It also runs a float64 slab test on every node of a finite ray, and the testbench fails if a child hit
by it is culled. The vectors hold directed cases (signed zeros, denormal and infinite direction
components, zero times infinity, origins on planes, equal entries, clamped exponents, ``tc`` below
``tmin``), nodes of instance and motion instance children sent at both levels, where the script fails
unless six such children are hit at level 1, and random nodes with random exponents. About a tenth of the random rays have direction
components of magnitude 2^126 and above, and some rays start near the largest finite value and aim at
boxes near either end of the range. The seeds vary the pace of the nodes, the credit return and the noise
written into idle slots' closest distances.

``make test TESTS=box_limits`` runs directed cases at the top of the FP32 range against the same checks:
lower planes whose scaled offset overflows, near distances that round to infinity, direction components
from 2^126 to the largest finite value (with reciprocals halfway between two denormals and ``tc`` at the
exact entry), differences of plane and origin that overflow, and 200 random rays between the ends of the
range.
