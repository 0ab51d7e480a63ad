Triangle tester
===============

The triangle tester (``bhr_tri``) runs one watertight ray-triangle test per cycle. It follows the
Triangle test of the interface specification operation by operation, with the ray's shear constants
and round to nearest even throughout, so its results match a reference model bit for bit. It takes
FP32 triangle records and quantized triangle lines alike. A decode in front of its input queue picks the
triangle of a quantized line and dequantizes its vertices, so the queue and the test see FP32 vertices
only. The pipeline never stalls. A line reaches the queue exactly 5 cycles after it arrives, and a triangle
taken from the queue leaves exactly 39 cycles later.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``tri_in``
     - ``bhr_credit_if.dst`` of ``tri_in_t``
     - Triangle lines from the node cache, with the slot and level of the ray and the pick (``quant`` and
       the triangle ``index``)
   * - ``world_ray_wr``
     - ``bhr_pipe_if.dst`` of ``ray_setup_wr_t``
     - Triangle rays of world space, from the ray setup of the scheduler
   * - ``inst_ray_wr``
     - ``bhr_pipe_if.dst`` of ``ray_setup_wr_t``
     - Triangle rays of instance space, from the ray setup of the instance unit
   * - ``closest_t``
     - ``fp32_t [NUM_SLOTS]``
     - Closest hit distance of every slot, from the hit unit
   * - ``result``
     - ``bhr_pipe_if.src`` of ``tri_res_t``
     - One result per triangle, to the hit unit, which must register it
   * - ``hold``
     - ``logic``
     - From the hit unit's register. The tester takes no triangle from its queue in this cycle, so no
       result leaves 39 cycles later
   * - ``evt``
     - ``bhr_evt_if.tri_tester``
     - ``perf_tri_test``, one pulse per triangle taken

The input queue, credits and ray RAMs work as in the box tester (see Box tester, Flow control and Ray
RAMs), except that ``hold`` skips a pop. The queue and the credits in front of it absorb the missed pop.
The queue holds only the fields of a triangle that the tester reads (slot, level, vertices, ``prim_id``
and the OPAQUE flag), 330 bits an entry. The decode drops the reserved bits and the other flags.
The RAMs hold ``tri_ray_t``: origin, ``tmin``, ``kx``, ``ky``, ``kz``, the shear constants,
the ray flags and the instance index and flags. A world ray carries the instance index 0xFFFFFFFF and
no instance flags.

Pick and dequantization
-----------------------

The decode (``bhr_tri_decode``) sits between ``tri_in`` and the queue and takes one line a cycle. Every
line, FP32 or quantized, passes the same five stages, so lines reach the queue in their order of arrival.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Pick triangle ``index`` of a quantized line: its three vertex indices, the nine 16-bit offsets of
       those vertices, its OPAQUE bit and ``prim_base`` + ``index``. An FP32 record keeps its vertices,
       ``prim_id`` and bit 0 of ``flags``
   * - 2
     - Convert each offset to FP32 and scale it by 2^``exp`` of its axis
   * - 3 to 5
     - Add the origin of the axis (9 adders, round to nearest even)

The scaled offset ``q`` x 2^``e`` has at most 16 significant bits, so it is exact whenever it lies below
2^128. It is built from the leading-zero count of ``q`` and the sum of the exponents, with no rounding.
Above that it is +infinity, which is what rounding to nearest even gives. Only ``e`` = -128 and -127 can
give a denormal, and because its ulp (2^-149) divides 2^-128, the denormal is exact too. An offset of 0
gives +0.

An FP32 record goes through the same adders with -0 as the addend. ``add(x, -0)`` is ``x`` for every
``x`` but a NaN, +0 and -0 included, and a NaN vertex stays a NaN, so the record is tested as it arrived.
Using the adders avoids a second 288-bit delay line of three stages beside them.

A triangle that names vertex 6 or 7 gets a NaN origin on every axis instead of ``org``, so all nine of its
vertex components are NaNs. By the Triangle test of the interface specification such a triangle is
always a miss, because ``t`` is a NaN and fails ``tmin <= t <= tc``, and the tester returns it as any
other miss, with ``prim_base`` + ``index`` as its ``prim_id``. The miss is carried in the vertices
themselves, so the queue entry needs no extra bit.

The opacity flags and the cull and facing flags of the ray and the instance are applied after the queue,
so they act on a quantized triangle exactly as on an FP32 record.

The decode adds five cycles to the credit loop between the node cache and the queue. A credit that the
tester returns with a pop in cycle *c* is counted by the cache in cycle *c* + 1, where a lookup can take it
at issue. The line leaves the cache toward the tester in cycle *c* + 5, enters the queue in *c* + 10, and
can be popped in *c* + 11. One credit therefore serves a line every 11 cycles, and 16 credits keep the
tester busy every cycle with 5 to spare. The loop was 6 cycles before the decode was added.

Pipeline
--------

Stages are counted in cycles after the triangle leaves the queue. The vertices are permuted into the
ray's axes first, so every later stage works on the ``kx``, ``ky`` and ``kz`` components.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Take the triangle from the queue, return its credit, read the ray RAM of its level
   * - 1
     - Permute vertices and origin into the ray's axes, resolve opacity and the cull mode
   * - 2 to 4
     - ``A``, ``B``, ``C`` = vertex minus origin (9 adders)
   * - 5 to 8
     - Shear products ``Sx`` and ``Sy`` times the ``kz`` components, and the depths ``Sz`` times them
   * - 9 to 11
     - Sheared coordinates ``Ax``, ``Ay`` and so on (6 adders)
   * - 12 to 15
     - The six products of the edge functions
   * - 16 to 18
     - Edge functions ``U``, ``V``, ``W``
   * - 19 to 22
     - Sign test, ``add(U, V)`` (19 to 21), and ``U``, ``V``, ``W`` times the depths
   * - 22 to 24
     - ``det``
   * - 23 to 28
     - The two sums of the distance numerator ``T``, which is then held until stage 35
   * - 25 to 34
     - Facing, culling and the zero test of ``det``, and the reciprocal of ``det``
   * - 35 to 38
     - ``t``, ``u``, ``v`` = ``T``, ``V``, ``W`` times the reciprocal, and the read of ``closest_t``
   * - 39
     - Range check ``tmin <= t <= tc`` on the output path, result valid

The depth is set by the operations that must run one after another. After the RAM read and the
permutation come five additions, three multiplications and the reciprocal, in the order that the
specification gives, so the tester takes 2 + 5 ``FP_ADD_LAT`` + 3 ``FP_MUL_LAT`` + ``FP_RCP_LAT`` cycles,
39 with the library's latencies of 3, 4 and 10 cycles. The depth sum and its three products run beside the
determinant and its reciprocal, and the sign, zero, facing and culling tests take no cycle of their own.
The range check has no cycle either. It lies between the last multiplier register and the port, within
the budget of a register to a unit output (see Timing and area, Unit budgets), and the hit unit registers
the result.

The requirements ask for about 14 stages. That would need FP32 operations of one or two cycles, and the
library's adder, multiplier and reciprocal take 3, 4 and 10 cycles to meet 400 MHz (see FP32 library), so
the target is not met. Two further shortcuts do not apply. The reciprocal cannot leave the chain, because
a hit needs ``tmin <= t <= tc`` on the rounded ``t = mul(T, rcp(det))``. Comparing ``T`` with the range
scaled by ``det``, as the reference code of Woop, Benthin and Wald's Watertight Ray/Triangle Intersection
does, rounds differently and would change results at the ends of the range. The permutation cannot share a
cycle with the first subtraction either, because the adder's alignment stage leaves no room for the RAM
output and the axis select in front of it.

Each edge function is computed from the two vertices of its edge alone (``U`` from ``C`` and ``B``,
``V`` from ``A`` and ``C``, ``W`` from ``B`` and ``A``), which is what makes the test watertight.

A triangle is hit when the edge functions do not have both signs, ``det`` is not zero, the triangle
is not culled and ``tmin <= t <= tc``. The facing is the sign of ``det``, inverted by the instance's
FLIP_FACING. CULL_BACK and CULL_FRONT of the ray apply unless the instance has TRIANGLE_CULL_DISABLE.
The opacity comes from the ray's FORCE_OPAQUE and FORCE_NON_OPAQUE, then the instance's, then the
record's OPAQUE flag, in that order of precedence.

Results
-------

``tri_res_t`` holds the slot, ``hit``, ``opaque``, ``front_face``, ``prim_id``, ``inst_id``, ``t``, ``u``
and ``v``. A miss still returns ``slot``, ``prim_id`` and ``inst_id`` so that the hit unit can finish the
leaf step, and its ``opaque``, ``front_face``, ``t``, ``u`` and ``v`` are zero.

Checks
------

The checker shared with the box tester (``bhr_tester_chk``) asserts its credit and queue rules, a
result exactly 39 cycles after each pop and no read of a slot while it is written. The triangle
checker (``bhr_tri_chk``) asserts known result fields, cleared fields on a miss and a defined distance
on a hit. For the decode it asserts a known pick on every line, a queue entry exactly 5 cycles after
each line and none in the first 5 cycles after reset, known vertices in every entry, NaNs in all nine
components of a triangle that names vertex 6 or 7, and at most 16 lines in the decode and the queue
together.

Tests
-----

``make test TESTS=tri`` generates vectors with ``dv/tri/gen_tri_vectors.py`` and runs them in the
testbench ``bhr_tri_tb``. The testbench sends FP32 records (``T`` lines) with a zero pick and quantized
triangles (``Q`` lines) with ``quant`` set and the line's triangle index. The script models the Reciprocal, Ray setup and Triangle test sections of
the specification on the Berkeley SoftFloat library (softfloatpy), and the testbench compares every
ray setup and every result bit for bit. The vectors hold:

- every combination of the ray's culling and opacity flags with every instance flag, on a triangle and
  its mirror image, each instance flag value with the reserved bits 7:4 clear and set;
- hit distances exactly at ``tmin`` and ``tc`` and one ulp outside;
- degenerate triangles, rays in a triangle's plane, infinite, NaN and denormal coordinates;
- quantized lines at both ends of the exponent range and with infinite and NaN origins, and lines
  whose vertices dequantize to denormals (exponents -128 and -127, beside -126) or to +infinity (an
  offset times 2^``exp`` of 2^128 or just above, beside finite products of the same exponent), placed
  so that a denormal component shows in ``t``, ``u``, ``v`` or the hit, and an infinite one turns a
  hit into a miss;
- closed meshes (octahedra and subdivided cubes, rotated, scaled and moved, their vertices rounded to
  FP32 once) with rays from inside and outside aimed at shared vertices and edges, where the
  testbench fails if a ray hits none of the mesh's triangles;
- random rays and triangles.

The testbench holds each returned credit four cycles before it may send again, which gives the same
11-cycle loop as the node cache. Where at least 32 records in a row have their waits met, it sends them
at the steady pace, as soon as a credit allows and with every credit taken back at once, and it fails
unless every cycle of such a burst sends a triangle and the tester pops as long a run. It also fails if
the vectors hold no such burst.
