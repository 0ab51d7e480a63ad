Verification
============

Reference model
---------------

The reference model is the SystemVerilog package ``bhr_model_pkg`` in ``dv/model/bhr_model_pkg.sv``. It is
written from the interface specification alone. It gives the bin of every ray, checks the membership and
order of every packet, and gives the closest hit of every ray with the arithmetic of the specification, bit
for bit. It is transaction level: it has no clock and knows nothing of slots, stacks or the cache. You compile
it after ``rtl/common/bhr_pkg.sv`` (``dv/model/model.f``) and import it into your testbench. It runs in the
simulator and in Verilator.

Arithmetic
~~~~~~~~~~

The FP32 operations are computed in integers, so no simulator floating point is involved.

.. list-table::
   :header-rows: 1

   * - Function
     - Result
   * - ``sf_add``, ``sf_add_rd``, ``sf_add_ru``, ``sf_add_rm``
     - Sum rounded to nearest even, toward minus infinity, toward plus infinity, or in any ``round_mode_e``
   * - ``sf_sub``
     - ``sf_add`` with the sign of the second operand flipped
   * - ``sf_mul``, ``sf_mul_rm``
     - Product, rounded to nearest even or in any mode
   * - ``sf_rcp``, ``sf_rcp_ovf``
     - Reciprocal by the table and two Newton-Raphson steps; ``sf_rcp_ovf`` also returns the overflow flag
   * - ``sf_to_fixed``
     - ``floor(s x 2^g)`` limited to 0 to 2^g - 1
   * - ``sf_widen``
     - ``x`` moved by ``k`` ulps
   * - ``sf_lt``, ``sf_le``, ``sf_eq``, ``sf_min``, ``sf_max``
     - Compares and selects of the specification (zeros equal, false on a NaN)
   * - ``sf_from_real``, ``sf_to_real``
     - Conversions from and to ``real``, for stimulus and reports

Every NaN result is 0x7FC00000. An exact zero sum is +0, or -0 when rounding toward minus infinity.

Binning and packets
~~~~~~~~~~~~~~~~~~~

``ray_is_valid(ray, build)`` applies the intake checks of the given build, the full build if you leave it
out. The full build also rejects a NaN ``time``, and the sort-only build never looks at bits 321:290, which
are user bits there. ``sort_key(ray, cfg)`` and ``ray_bin(ray, cfg, build)`` give
the 21-bit key and the bin, where ``cfg`` is the ``ctx_cfg_t`` bank of the ray's (context, epoch). The face
coordinates follow the integer comparison of the specification on significands and exponents.
``cfg_from_regs`` builds that bank from the shadow register words as software writes them, and
``cfg_reset`` gives the reset bank.

``bhr_packet_checker`` keeps the arrival order of every (context, epoch, bin). You call ``arrive(ray, epoch,
cfg)`` for every accepted ray, with the epoch bit it was accepted under, and ``check(ctx, epoch, bin, rays,
why)`` for every packet. A packet passes when it holds 1 to 16 rays of its context, and they are exactly the
next rays of that list sequence, every bit included. The check then removes them. A ray that leaves its bin
without a packet, as on an abort, is removed with ``drop(ctx, tag)``. ``waiting()`` counts the rays that have
not left. An optional ``exact_count`` argument of ``check`` also requires the packet size, for runs with only
threshold releases.

Traversal
~~~~~~~~~

The memory image is a ``bhr_mem_image``, an associative array of 128-bit words. The AXI memory BFM can keep
its data in the same object (``read_word``, ``write_word`` with byte strobes), so the model always sees what
the design reads. ``load_hex`` loads a scene image.

``bhr_model_tracer`` traces one ray with ``trace(ray, tlas_root)`` and returns a ``bhr_model_result``. The
tracer tests every box against the whole interval [``tmin``, ``tmax``] and collects every hit that the ray
accepts, so the result does not depend on any order of traversal. The closest of these hits by the
closest-hit rule is the result. Non-opaque triangles and procedural leaves are decided by a
``bhr_verdict_policy``. It answers from a hash of (tag, primitive, instance) with set percentages of ACCEPT
and TERMINATE, and draws the distance of a procedural hit from ``proc_t_low`` to ``proc_t_high``. The same
object answers the verdict port in the testbench (``answer(cand)``), so the design and the model see the same
verdicts in any order.

Use ``allows(hit, why)`` to check a result from the hit port, and ``allows_candidate(cand)`` to check a
candidate. ``expected(epoch)`` gives the exact result. The model does not know when commits fire, so
``allows`` takes the epoch bit from the result, and you check it against your own record of the ray.

.. list-table::
   :header-rows: 1

   * - Case
     - Results that ``allows`` accepts
   * - Normal ray
     - Exactly ``expected``, bit for bit
   * - The ray has TERMINATE_ON_FIRST_HIT and more than one accepted hit, or a TERMINATE verdict
     - Any accepted hit
   * - Another accepted hit has a ``t`` below the entry distance of a box above the closest hit
       (``order_safe`` is low)
     - Any accepted hit that every closer accepted hit could have been culled for

The last case arises because a box is culled once its entry distance exceeds the closest ``t`` found so far.
A procedural hit can lie below the entry of its own box, and so, by a few ulps, can a triangle hit. Whether
such a hit is found then depends on the order of traversal.

An INSTANCE or MOTION_INSTANCE child inside a BLAS is counted in ``unsupported`` and not followed.

The result also records the lines that the ray may read, in ``lines``, for every box the tracer visits and
every leaf it reaches, so a fill error on any other line cannot end the ray. ``stack_bound`` bounds the
entries that the ray's stack can hold, and a ray whose bound is at most eight never spills.

Motion instances
~~~~~~~~~~~~~~~~

A MOTION_INSTANCE child of the TLAS is traced record by record, two lines apart. Line 0 is always recorded in
``lines``. When the mask fails, the record ends there and its line 1 goes into ``unread``, the lines that the
ray must never read (a line that the ray also reads in another role is left out of ``unread``). When the mask
passes, line 1 is recorded and read, and the record of line 0 with the interpolated matrix goes through the
instance transform as a static record would. ``instances`` counts every record, ``motion_records`` the motion
records among them. The time functions are also available on their own.

The tracer culls no box against a closer hit, so ``lines`` holds the lines that a ray may read, not those that
it must read. For line 1 of every record whose mask passes, ``second_entry`` keeps the smallest entry distance
of the boxes that lead to the record. ``must_read(line)`` is true when no accepted hit lies below that distance
and the ray cannot end early. Then no order of traversal culls a box on the record's path (Interface
specification, Closest hit and Traversal), and the ray reads line 1 before it can return.

.. list-table::
   :header-rows: 1

   * - Function
     - Result
   * - ``motion_time(time)``
     - The clamped time: +0 for -0 and every negative value, 1.0 for every value above 1, otherwise ``time``
   * - ``motion_element(m0, m1, t)``
     - ``m0`` at ``t`` = +0, ``m1`` at ``t`` = 1.0, otherwise ``add(mul(sub(1, t), m0), mul(t, m1))``; ``t``
       must already be clamped
   * - ``motion_record(line0, line1, time)``
     - ``line0`` as an ``inst_rec_t`` with every matrix element interpolated toward ``line1`` at the clamped
       ``time``

Quantized triangle leaves
~~~~~~~~~~~~~~~~~~~~~~~~~

A QTRIANGLE child is traced triangle by triangle, each triangle a step of its own that reads its line, and
triangle *i* of the child is triangle *i* mod 4 of the line at pointer + *i* / 4. ``qtri_record(line, j,
missing)`` dequantizes triangle ``j`` of a ``qtri_line_t`` into a triangle record with primitive index
``prim_base`` + ``j`` and OPAQUE bit ``j``, and sets ``missing`` when an index names vertex 6 or 7.
``qtri_test`` tests that record with ``tri_test``, and a missing triangle is a miss. ``qtri_deq(o, q, e)`` is the
dequantization of one component, built from ``sf_mul`` and ``sf_add`` with the exact offset and power of two.

Every line that a step reads is recorded in ``lines``, so a fill error on either line of a two-line leaf can
end the ray. ``quantized`` counts the steps, ``quant_steps[line]`` the steps on each line (one to four per
visit of the leaf, more when an instanced BLAS is entered several times) and ``quant_entry[line]`` the
smallest entry distance of the boxes above them. ``must_read(line)`` also answers for quantized lines, with the
rule given above for line 1 of a motion record.

``bhr_scene.load`` gives every ray a time of +0 unless the scene's ``scene.txt`` holds the line
``ray_times 1``. Scenes written before rays had a time keep user bits in bits 321:290, and about one ray in
256 would otherwise be invalid in the full build.

Queue occupancy
~~~~~~~~~~~~~~~

``markov_queue(size, arrival, blocking)`` gives the stationary mean occupancy, the probability that the queue
is full (the loss) and the mean delay of a queue of ``size`` places. A ray arrives with probability
``arrival`` per cycle, and the ray at the head is held with probability ``blocking`` per cycle (one minus the
drain probability). ``markov_mean_occupancy`` returns the mean alone. The chain is the finite input queue of
*Performance Modelling of the Multicast Balanced Gamma Switch*, section IV.F. The state probabilities follow
its balance equations (47), (48) and (52) with the ratio of equation (50). They are normalized by summing them
as equation (49) requires, and the mean, loss and delay are equations (54), (53) and (55). A full queue refuses
the arrival of that cycle, as equation (48) assumes. Note that the closed form of equation (51) as printed
does not normalize the probabilities of equation (52), because its last term needs the factor (1 - p), not
(1 + p), so the model does not use it.

Scenes
------

``dv/scenes/gen_scene.py`` builds a scene with NumPy and writes four files into the folder given by ``--out``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``scene.txt``
     - ``tlas_root`` (byte address), ``scene_min`` and ``rcp_extent`` (FP32, for the sort-key registers),
       ``lines``, ``rays`` and the verdict ``policy`` (seed, accept percentage), in hex, and
       ``ray_times 1`` when the rays carry times
   * - ``mem.hex``
     - One 64-byte line per text line, its address and its value in hex (byte 0 in the low bits)
   * - ``rays.hex``
     - One 384-bit ray per line in hex; the tag is the ray index and ``user`` is filled. Without
       ``ray_times`` in ``scene.txt``, bits 321:290 hold user bits as well, so that the team scene and the
       sorting workloads stay exactly as they were before rays had times
   * - ``hits.txt``
     - The float64 brute-force result of each ray: index, hit, ``prim_id``, ``inst_id``, ``t``, geometric
       facing and kind (0 primary, 1 secondary, 2 edge, 3 vertex, 4 random, 5 from inside)

Lines starting with ``#`` are comments and name the command that wrote the file.

Every BLAS is built with a binned SAH over its triangles and collapsed to four-wide nodes. The leaves hold up
to four records. Every node origin is a multiple of its power-of-two scale, and the scale is the smallest for
which the 255 steps span the node and every plane is an exact FP32 value. The quantized box of every child
contains its float box, which the generator asserts. An instance record stores the inverse of the instance's
placement rounded to FP32, and its box in the TLAS is that of the stored matrix, padded and rounded outward.
The brute force tests every triangle of every instance in float64, with the stored matrix, and applies masks,
culling, opacity, the policy's verdicts and procedural leaves. It skips an instance only when the ray misses
the instance's padded box.

.. list-table::
   :header-rows: 1

   * - Scene
     - Contents
   * - ``team``
     - The team's scene: a closed room in world space with 25 instances of two spheres and a cube grid, 432 KB
       of lines. 1,024 primary rays in 8 x 4 pixel tiles are followed by one cosine-distributed diffuse ray
       from every primary hit, in the same pixel order.
   * - ``edges``
     - Closed meshes under rotations and scales, and a cube in world space whose vertices and edge midpoints
       lie exactly on the FP32 rays aimed at them. Rays go through every vertex and edge, and some start
       inside the meshes to meet back faces.
   * - ``nonopaque``
     - Half the triangles non-opaque, with random rays.
   * - ``mixed``
     - Instance flags (flip facing, culling disabled, forced opacity), instance masks, procedural leaves and
       random ray flags.
   * - ``motion``
     - The team scene in which every second instance moves between two poses, beside the static ones in the
       same TLAS, and a cluster of three overlapping moving spheres whose records share one leaf. Every
       moving instance moves by up to 3 units on each axis, and two of them also turn by up to 0.8 rad and
       scale by up to 20%. The rays are those of the team scene plus ``--rays`` / 4 rays aimed at the
       moving instances where they are at each ray's time, and every ray carries a time.

A moving instance is a kind-5 record pair. Line 0 holds the inverse of the time-0 pose and line 1 that of the
time-1 pose, each rounded to FP32. Its box in the TLAS bounds the corners of its BLAS box, mapped by the
inverse of the interpolated matrix at 257 evenly spaced times, widened by the largest move of a corner
between two neighbouring times and padded and rounded outward as for a static record. A leaf that would hold
static and moving instances is split into one leaf of each. The instance masks of the moving instances are
0xFF, 0x01 and 0x80, and every ray of the motion scene has mask 0x7F or 0x7E, so some rays fail the mask on
line 0 and no ray passes mask 0x80. The brute force interpolates each matrix element in float64 at the
clamped time (m0 at 0 and below, m1 at 1 and above, a negative zero counting as 0) and tests every ray
against every moving instance whose mask it passes, without the TLAS box, so a box that fails to bound the
motion shows as a difference from the model. A diffuse bounce keeps the time of its primary ray.

Ray times are drawn per ray: 60% uniform in [0, 1), 25% from the ends and their neighbours (+0, -0, 1,
0x00000001, 0x00800000, 0x3F7FFFFF, 0.5) and 15% outside [0, 1] (-0.25, 0x80000001, minus and plus infinity,
0x3F800001, 2 and 1e30). NaN times are left to the testbench.

``--quantized`` sets the triangle leaves of every scene kind. With ``none``, the default, every leaf is a
TRIANGLE leaf of FP32 records and every file is exactly as before the option existed. With ``all``, every
BLAS, the world-space one of the TLAS included, keeps its FP32 tree and writes each leaf as QTRIANGLE lines.
With ``mixed``, each BLAS draws a leaf size from 1 to 8 at every node and writes each leaf as FP32 records or
quantized lines at random. The nonopaque and mixed scenes then gain a world-space cube grid behind the
instances, so that the TLAS holds triangle leaves too.

A quantized BLAS puts its vertices on one grid per axis, of 2^15 cells across the BLAS rounded to a power of
two, and every line origin is the lowest grid point of its six vertices. A line holds at most four triangles
that name at most six vertices, so a leaf becomes as many children of one or two lines as it needs, and only
the last line of a child holds fewer than four triangles. The primitive indices are given out line by line,
and the brute force reads the triangles in that order. The generator checks in float64 that no product or sum
of any dequantization rounds, and that the dequantized vertices are the grid vertices, and it fails otherwise.
The brute force tests the dequantized triangles, so a shared vertex has one value in every leaf and the edge
rays check watertightness across leaves and lines.

``mixed`` adds what the FP32 scenes cannot express. A line may take a finer exponent of the same grid, with
its offsets scaled to match. The first line of two or more triangles in each BLAS has a ``prim_base`` 1 to 3
below 2^32, so that its indices wrap to 0. Some short lines hold a triangle that names vertex 6 or 7, which
the child counts and the brute force leaves out, the slots that the child does not name repeat its first
triangle, and the reserved bits hold noise. In the team and motion scenes the OPAQUE bits are drawn at random
and the brute force applies the scene's verdict policy. The edge scene keeps every triangle opaque, so that
every edge ray must hit. The generator prints the leaves by triangle count and the number of shared mesh edges
whose triangles lie in different leaves and lines. In the edge scene of ``model_selftest`` (``--quantized
all``), 716 of the 1,056 shared edges join triangles of different leaves. The team scene with ``--quantized
all`` takes 4,323 lines (270 KB) against 6,913 lines (432 KB) with FP32 records, and its bounce rays differ
slightly from those of the FP32 scene, because the grid moves the hit points and normals they start from.

The tests generate the scenes into the build folder. Two small scenes are kept in ``dv/tests/cases``
(``scene_edges`` and ``scene_mixed``), generated by the same script with the command in their headers.

To build a scene yourself:

.. code-block:: sh

   python3 dv/scenes/gen_scene.py --scene team --out build/model/scenes/team

The motion tests use ``--scene motion`` with the options of the small team scene (``SCENE_SMALL`` in
``dv/top/tests.mk``): 12 instances, 7 of them moving, 762 rays.

Model tests
-----------

``make test TESTS="model_softfloat model_selftest"`` runs both tests of the model.

``make test TESTS=inst`` runs the instance transformer's bench on the vectors of
``dv/inst/gen_inst_vectors.py``, whose expected instance rays come from the same specification through
softfloatpy (see the Instance transformer document).

``model_softfloat`` checks the arithmetic against softfloatpy. ``dv/model/check_softfloat.py`` writes random
and special vectors, with the expected results from softfloatpy, for the four rounding modes of the sum and
product, the compares, ``widen`` and ``to_fixed``. It also carries its own implementations of the reciprocal,
ray setup, box test, triangle test, instance transform, motion interpolation and sort key, built on
softfloatpy, and writes their results. The interpolation vectors take every pair of the special operands
(signed zeros, infinities, NaNs, denormals and the ends of the range) at 14 times, among them both ends, their
neighbours, -0, negative and infinite times, and then random pairs at random times. The motion record vectors
interpolate a whole record, with equal or unrelated matrices and reserved bytes of line 1 filled at random,
and transform a ray with it. The box vectors include MOTION_INSTANCE and QTRIANGLE children. The
dequantization vectors take every special operand as the origin with offsets 0, 1, 2, 3, 255, 256, 32768,
65534 and 65535 and exponents -128, -127, -126, -125, -24, -1, 0, 1, 23, 126 and 127, then random ones. The
quantized line vectors place six vertices around a point of a random ray, mostly on a fine grid and sometimes
with random origins and exponents, name vertex 6 or 7 in one triangle of ten, put ``prim_base`` near 2^32
in half the lines and fill the reserved bits with noise. The script dequantizes the named triangle with
softfloatpy and runs its own triangle test on it. Its sort key takes the face coordinates from the exact rational ratio of the two magnitudes, an
infinity read as 2^128, so it checks the model's integer comparison by a second method. Half of its key
vectors have directions on the quarter steps or one ulp beside them, subnormal, infinite or equal
components. ``tb_softfloat`` runs the model on every vector and compares bit for bit, the key and the bin
separately. It also checks the reciprocal of every significand against the correctly rounded value.

Half of the box vectors are nodes and rays at the top of the FP32 range, with plane offsets up to
255 x 2^127, origins up to the largest finite value, and directions from denormals to 2^127. The script also
runs an exact slab test of each of these nodes in rational arithmetic, and it fails when its box test culls a
child that the exact test hits.

``model_selftest`` traces every ray of the generated scenes, the motion scene included, and of the two kept
scenes, and compares with the brute force, which interpolates the motion matrices in float64. A ray must have the same primitive and instance, or miss in both, in at least 99% of the rays that
are not aimed at an edge, and every ``t`` must be within a relative 1e-4 of the float64 value. Every ray
aimed at an edge or vertex must hit. For every node that a ray reaches, no child that a float64 slab test hits
may be culled. This float64 slab test takes each plane as the node origin plus the plane value times the scale,
without FP32 rounding. Four further children at the top of the FP32 range must be hit, with the model's
interval containing the float64 one: a lower offset of 255 x 2^127, a lower plane whose distance from the
origin overflows, a slab product that rounds past the largest finite value although its distance lies below
it, and a denormal reciprocal whose distance lies more than four ulps from the product.
``front_face`` must follow the geometric facing of the brute force in every hit, or in none.
The test also checks the packet checker with legal and illegal packets, ``allows`` and ``allows_candidate``
with exact and changed results, and ``markov_queue`` against a simulation of the same queue.

The time and motion cases are written out by hand from the specification. A NaN ``time`` must make a ray
invalid in the full build, give it no bin there and leave it valid with a bin in the sort-only build, and the
infinite, -0 and largest times must be valid. The clamping of ten times is checked, and so are the limit
cases of the interpolation: -0 stays -0 at t = -0, +0 and +infinity, -0 and +0 give +0 at the smallest
positive time, an infinity or a NaN in the other matrix has no effect at either end, opposite infinities give
a NaN inside, and 3.0 in both matrices gives 0x403FFFFF at t = 0.1. A small motion scene of two records then
moves a triangle under rays at twelve times, and the hit, primitive, instance and distance must follow the
time. Three instance masks check the lines recorded and the lines that must stay unread, that the next record
starts two lines further, that a MOTION_INSTANCE child in a BLAS is not followed, that a NaN time reads
nothing, and that a static instance gives the same result at any time.

The quantized cases are also written by hand. Twenty-five dequantizations, with expected values from
softfloatpy, cover the denormal scales 2^-127 and 2^-128, a sum that rounds to even, overflow to infinity,
infinite and NaN origins and -0. A strip of four triangles on three lines then checks the primitive index of
every triangle, the wrap of ``prim_base`` + 1 to 0, a triangle on a line slot that the child does not name,
vertices 6 and 7, the OPAQUE bits under the ray's and the instance's force flags (candidates counted), that
exactly one of CULL_BACK and CULL_FRONT removes each triangle, the lines recorded, the steps per line, and
that kind 6 is tested and kind 7 is not. Finally 1,600 random triangles of exactly representable lines must
give the same result as triangle records whose vertices come from real arithmetic.

.. list-table::
   :header-rows: 1

   * - Result (``make test``, targets ``model_softfloat`` and ``model_selftest``)
     - Value
   * - Vectors matching softfloatpy and the Python implementations
     - 193,532 of 193,532 (12,574 dequantizations and 10,000 quantized triangles among them)
   * - Children at the top of the FP32 range hit by the exact slab test and culled
     - 0 of 743
   * - Children at the top of the FP32 range hit in float64 and by the model
     - 4 of 4
   * - Reciprocals of all 2^23 significands in [1, 2)
     - 8,372,050 correctly rounded, the rest within 1 ulp
   * - Rays with the brute-force primitive and instance, or a miss in both
     - 7,240 of 7,240 (all scenes, rays not aimed at edges)
   * - Rays of the motion scene that meet a motion record
     - 318 of 762, meeting 525 records
   * - Rays of the four quantized scenes that meet a quantized triangle
     - 5,204 of 5,682, in 29,507 steps on 14,156 lines
   * - Largest relative error of ``t``
     - 2.1e-5 (quantized edge scene), 5.1e-6 in the others
   * - Rays aimed at edges and vertices that hit
     - 5,502 of 5,502 (2,572 of them in the quantized edge scene)
   * - Children hit in float64 and culled by the model
     - 0 of 572,198
   * - Hits whose ``front_face`` follows the geometric facing
     - 6,278 of 6,278 (5,701 front-facing, 577 back-facing)
   * - Rays whose result depends on the order of traversal (``order_safe`` low)
     - 0

A triangle is front-facing when its normal (v1 - v0) x (v2 - v0) points toward the ray origin, that is when its
vertices appear counter-clockwise from the ray origin in a right-handed frame.

The edge rays caught a copy of the model that treats a zero edge function as a miss. They did not make a copy
that computes the edge functions from the differences of the projected vertices miss, so they are a weak check
of the antisymmetry itself, which ``model_softfloat`` checks bit for bit instead.

A copy of the model with the earlier box test, which rounded the plane offsets to nearest, took an overflowed
product or difference as an infinite distance and widened every axis by four ulps, culled the first three of
the four children at the top of the range, and its interval for the fourth did not contain the float64
distance. Against it, 902 of the 5,000 box vectors failed. No vector was found in which four ulps on an axis
with a denormal reciprocal cull a child that float64 hits, so the sixteen-ulp widening is checked only
through the interval of the fourth child and the bit-for-bit box vectors.

Copies of the model with deliberate faults in the motion code were each caught by the hand-written time and
motion cases: one that computes the element at t = 0, one that passes -0 through the clamp, one that always
reads line 1, one that steps one line per record, one that checks the time in the sort-only build, and one
that takes the time-0 matrix whatever the ray's time. Against the motion scene alone, the last copy put six
distances outside the tolerance, but a copy that selects ``m0`` at t = 1 passed, because few of the scene's
rays have a time of exactly 1.

Mutants
-------

Mutation testing shows whether the unit tests notice a wrong line of RTL. Every mutant is a deliberate test
bug, a one-line change that is applied to a copy of the sources in ``build/mutants/<id>/`` and never to the
design itself. The mutants are listed in ``dv/mutants/mutants.tsv``, one row each, with the file and line, the
old and the new text, the kind (control or datapath), the operator, the tests that must catch the mutant with
their seeds, and a status of ``live``, ``equivalent:`` or ``waived:``, the last two followed by the reason.

Running the mutants
~~~~~~~~~~~~~~~~~~~

You run every row with ``make mutants`` (``JOBS`` mutants at a time, ``MUTANT_TIMEOUT`` seconds for each
simulation, 900 by default, because the bin manager's sort-only bench ran past 300 s on a loaded machine
in the baseline of ``.ci/run``). For each row the runner copies the sources, checks that the line still reads
as the old text, writes the new text and builds every named bench with the simulator's elaboration command
from the tool include (``sim_elab_cmd``). It runs the tests through ``make test`` in the copy, one seed at a
time, so the simulator command, the pre-steps and the pass criteria are those of the test runner. A mutant is
killed when a run fails after a clean build, whether a check of the testbench, a bound checker or the cycle
watchdog fires, and its other runs are then skipped. Every run of the runner ends at its first error
(``TEST_ERROR_LIMIT=1``), which fails the run as every later error would. Without the limit a killed run of
``bin_full`` printed up to 7 million errors and took up to 312 s, against 22 s for the unmutated run.
``dv/mutants/kills.tsv`` holds the killing run and the seconds of every killed row in an earlier run. The runner runs that test and seed first, and then the row's
other runs in table order only if it passes, so a row keeps the same verdict. It also starts the rows longest
first by those seconds. Each run writes the new list to ``build/mutants/kills.tsv``, which you copy over the
committed one after a change that moves the kills.

A kill counts only where the same run passes on the unmutated design. After the mutants the runner therefore
runs every killing run once more on an unmutated copy, and a row whose killing run fails there too ends as an
error. ``MUTANT_PASSED`` names the results of an earlier ``make test`` of the same sources
(``build/test/results.tsv``, as ``.ci/run`` sets it), and the baseline skips the runs listed there as
passed. It does not take coverage's results, because Verilator draws other random numbers than the
simulator for the same seed, so the first seeds that ``.ci/run`` leaves to coverage are rerun in the baseline
where they killed a mutant. A build error, a wall-clock time-out, a line that is gone and a surviving
mutant that is neither proved equivalent nor waived all fail the target, except a survivor that
``dv/known_issues.list`` names by its row, which is counted apart as a known issue. The closing line counts
killed, equivalent and waived mutants and listed survivors as passed. The results of the last run are in ``build/mutants/results.tsv``.
You run chosen rows with ``MUTANT_IDS``, for example ``make mutants MUTANT_IDS="m055 m057"``.

The whole table (95 rows) took 203 s with ``taskset -c 4,5 make mutants JOBS=2`` on commit ``94db3d3`` of a
shared machine, with 390 s of CPU time. The rows took 283 s between them (9 s of builds, 267 s of runs) and the
baseline 61 s for its 23 killing runs. With the skipped runs of proved rows and the baseline of killing runs
alone, before the error limit and the record of killing runs, the same command took 1,257 s and 2,413 s of
CPU time, with 1,574 s of the rows' 2,366 s spent in the 17 killing runs of ``bin_full`` and 158 s in runs
ahead of a row's kill. Every row had the same result and the same killing run in both. The machine's load
was about 7 during the faster run and 20 to 30 during the slower one, and other processes could share the
two cores.

A surviving mutant gets a new check in its unit's testbench where a test can tell it from the design. Where
no test can, because the mutant is equivalent, its status becomes ``equivalent:`` with the reason, and the
runner proves it (``dv/mutants/prove.py``) on every run in which the proof on record no longer holds. While
the proof on record holds, the row's test runs are skipped, because the proof decides the row.
``dv/mutants/proofs.tsv`` records each passing proof with a SHA-256 key of what the proof reads: the row,
the unit's sources, the harnesses, the prover scripts, the checker's script and settings, and the versions
of the provers and the checker. The runner takes a row's proof from there only while the key of the present
sources is the same, and proves the row otherwise. ``make mutants-record`` proves every equivalent row (or
those of ``MUTANT_IDS``) and rewrites the record, which you commit with the change that altered a unit with
equivalent rows. The proof reads the unit and the units below
it from the unit's lint file list. Modules of other units that take no parameters, such as the FP32 library,
are black boxes, the same in both designs, and a proof in which a black box changed the width of a port does
not count. A module is proved inside its own harness in ``dv/mutants/harness/`` where there is one, which
keeps the proof small (``bhr_bin_chain_proof`` holds the release chains at 4 entries, 2 bins and one
release slot), and a module with interface ports is proved inside the unit's lint harness otherwise. The registers of the two designs are matched by
name, and eqy proves the logic between them by SMT induction of depth 1 (600 s at most), so the proof is not
bounded. A proof that fails, errs or runs out of time fails the row, unless the equivalence passes below
prove it. A non-equivalent change of an output
field of ``bhr_ray_setup`` was checked to fail it.

On some designs eqy stops on an internal assertion of Yosys (``count_id(cell->name) == 0``) while it builds
the model of one partition, the one that holds the input queue of ``bhr_inst``. Where eqy
stops on an error of the tool itself, and on no partition that it could not prove, or runs out of time on a
partition without finding any partition unequal, the runner proves the row again with the equivalence passes
of Yosys (``equiv_make``, ``equiv_simple``, ``equiv_induct`` and
``equiv_status -assert``, 30 minutes at most). That proof keeps the hierarchy and turns every module other
than the mutated one and its harness into a black box at its elaborated widths. The two copies of each black
box are merged, so that their inputs are proved equal and their outputs are shared, and only the mutated
module's own logic is compared. The change of ``m046``'s line to ``exp < -120``, which is not equivalent,
was checked to fail it.

Because the matched registers may start from any value, a mutant that differs from the design only in states
that the design never reaches cannot be proved register for register. Its status reads ``equivalent: from
reset,`` with the reason, and it is proved on a miter from reset. The harness
``dv/mutants/harness/<module>_miter.sv`` holds the design and the mutant side by side at small sizes, resets
both in the first cycle and drives them from the same free inputs afterwards, a reset included. It asserts
that the outputs agree wherever the consumers read them, so a data output is compared only with its valid
bit set. The runner writes the two copies of the mutated module under new names, maps the miter to an AIGER
file with Yosys and runs ``dprove`` of ABC on it. The miter reads every module whole, the FP32 library
included, because an AIGER file cannot hold a black box. ``dprove`` matches the registers of the two copies by
induction over the states reached from reset and proves what is left, and it answers equivalent, not
equivalent or undecided. Only equivalent passes, so the proof is not bounded. Every register of both copies
powers up at zero, so that the registers without reset start equal in the two designs. The proof does not
cover power-up values that differ between the design and the mutant. A row that resets ``list_open`` to 1
in place of ``list_due``, which is not equivalent, was checked to fail.

A miter harness may name a ``PROOF_WINDOW``, the number of cycles within which every compared output depends
only on the inputs, whatever state the two copies start from. This holds for pipelines whose outputs are
compared only with their valid bits set. The runner then uses ABC without ``dprove``. BMC checks the first
``PROOF_WINDOW`` cycles from reset, and the miter unrolled for ``PROOF_WINDOW`` cycles from a free state is
proved at its last cycle as a combinational miter by SAT sweeping (``&cec -m``). Together the two cover every
cycle. A window shorter than the pipeline cannot be proved, because the registers that the two copies start
with then reach the compared outputs.

At most two survivors that neither a test nor a proof settles may be ``waived:``, with the argument written
out in the status. A waived row is not proved.

Drawing rows
~~~~~~~~~~~~

``dv/mutants/draw.py`` draws the rows and only ever appends to the table. It accepts a unit only when its RTL
is committed without local changes and its own tests pass. The candidates are the logic lines of the unit's
design files, each a whole statement on one line: an assignment, the assignment of a case item, a port
connection that carries an expression, and the condition of an ``if``. Checkers, interfaces, packages,
declarations, instance parameters, reset conditions, functions that only constants call and text under
```ifdef`` are left out. The rows are shared out over the units in proportion to their candidate lines, and
half of the rows are control logic. A line is control when it is a condition, in a reset branch, a counter
stepped by one, or an assignment to a signal whose name marks a handshake, strobe, pointer, count or state,
and datapath otherwise. One ``shuf`` over all candidates, with a random source made from the seed text,
picks the lines, so a draw from the same commit always gives the same rows. The rows already in the table
keep the lines and faults with which they were drawn.

Each line gets the first operator of this list that applies to it.

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - ``reset_value``
     - In a reset branch, flips the lowest bit of a literal reset value
   * - ``relational``
     - Swaps ``<`` with ``<=`` and ``>`` with ``>=``
   * - ``equality``
     - Swaps ``==`` and ``!=``
   * - ``logical``
     - Swaps ``&&`` and ``||``
   * - ``add_sub``
     - Swaps a binary ``+`` and ``-`` outside a select
   * - ``constant``
     - Flips the lowest bit of a literal outside a select
   * - ``bit_index``
     - Moves the first number in a select by one toward the inside of the vector
   * - ``negation``
     - Drops a ``!`` or ``~``
   * - ``mux_arms``
     - Swaps the two arms of a ``?:`` that is the whole expression

When a unit's tests first pass, you draw its rows with, for example, ``python3 dv/mutants/draw.py --units box
tri --count 4`` and commit the table before the first run. A row names every test of its unit's
``tests.mk`` with its seeds. ``--tests`` names other tests for a unit, for example ``--tests setup=box,tri``
for the ray setup, which has no tests of its own, and ``--jobs`` sets the parallel runs of the unit tests (2
by default). A row leaves the table only when its line is gone or the mutant does not build.

To draw from logic that was added after a unit's rows were drawn, you limit the draw to line ranges with
``--lines`` (``FILE:FIRST-LAST``, for example ``--lines rtl/ctx/bhr_ctx_context.sv:330-390``) and set the rows
of each unit with ``--shares`` (``UNIT=ROWS``) in place of the shares by size. Half of the rows of a draw are
control logic where the lines allow it. A unit whose lines hold too few of one kind takes the other kind,
and the units named last give up or take control rows to bring the draw back to half.

Results
~~~~~~~

The first draw took 30 rows from the primitives, the FP32 library, the context manager, the key generator and
the memory port, 15 of them control logic. Later draws took four rows, two of them control logic, from each
unit whose tests passed: the scheduler, the box and triangle testers, the instance transformer, the hit unit
and the ray setup (``m031`` to ``m054``, one draw with ``--each 4``), then the bin manager (``m055`` to
``m058``) and the node cache (``m059`` to ``m062``). The rows of the ray setup name the box and triangle
tests, and those of the scheduler leave out ``sched_rate``, which measures the issue rate. Seven rows have left
the table because their lines are gone: ``m013``, ``m017`` and ``m021`` of the first draw, ``m056``, whose
line the bin manager's watermark hold rewrote, ``m037``, the reset of the triangle tester's result register,
which the range check on the output path replaced, and ``m047``, a compare of the order keys that the box
tester's pairwise folds replaced, and ``m031``, the scheduler's stack write data select, which went when
refilled groups moved to RAMs of their own. Three more left when the release chains' link writes were
registered: ``m083``, the record context of the tail group, now read from registers ahead of the slots,
and ``m085`` and ``m088``, the write enable and the link compare of an entry, which the registered write
ports replaced. The runner follows a drawn line that edits above it have moved: to the line
with the same text nearest to the drawn number, when no other line with that text is as near.

Motion instances added six rows, ``m110`` to ``m115``, drawn with ``--lines`` over the blocks of the key
generator, the scheduler's box and leaf lanes and the node cache that the change touched, three of them
control logic. ``make mutants MUTANT_IDS="m110 m111 m112 m113 m114 m115"`` killed five and left ``m111``, the
default of the box lane's unused child places, which the Yosys equivalence passes prove equal register for
register. The same change rewrote the line of ``m034``, the drop of instance children of BLAS nodes, which
now also drops motion instance children, so that row has left the table because its line is gone.

The instance transformer's motion records added four rows, ``m100`` to ``m103``, drawn over its new lines,
two of them control logic. The ``inst`` test killed ``m100`` to ``m102``. ``m103`` changes the filler of the
time-0 rows' shift register, which enters only the top row and is loaded anew before it reaches row 0, the
only row read. It differs from the design in that register, so no proof register for register applies, and
the equivalence checker gave no answer within its 600 s on a loaded machine, so it is waived with that
reason. The same rewrite removed the lines of ``m050`` and ``m051``, the pop condition and the row valid of
the old three-state issue, so both rows have left the table. ``m049`` follows its line, which moved.

The table below is of the run of ``.ci/run`` before ``m031`` left. In a run of ``.ci/run`` on a clean clone
of the present design, beside coverage, the 55 rows gave 48 killed, 6 equivalent, 1 waived and no
survivor in 1,952 s.

.. list-table:: ``make mutants`` in the run of ``.ci/run``
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Equivalent
     - Waived
     - Survived
   * - Primitives, ``rtl/common``
     - 3
     - 3
     - 0
     - 0
     - 0
   * - FP32 library, ``rtl/fp``
     - 6
     - 5
     - 1
     - 0
     - 0
   * - Context manager, ``rtl/ctx``
     - 8
     - 8
     - 0
     - 0
     - 0
   * - Key generator, ``rtl/key``
     - 3
     - 3
     - 0
     - 0
     - 0
   * - Memory port, ``rtl/mem``
     - 7
     - 7
     - 0
     - 0
     - 0
   * - Scheduler, ``rtl/sched``
     - 4
     - 3
     - 1
     - 0
     - 0
   * - Box tester, ``rtl/box``
     - 3
     - 1
     - 1
     - 1
     - 0
   * - Triangle tester, ``rtl/tri``
     - 3
     - 3
     - 0
     - 0
     - 0
   * - Instance transformer, ``rtl/inst``
     - 4
     - 3
     - 1
     - 0
     - 0
   * - Hit unit, ``rtl/hit``
     - 4
     - 4
     - 0
     - 0
     - 0
   * - Ray setup, ``rtl/setup``
     - 4
     - 3
     - 1
     - 0
     - 0
   * - Bin manager, ``rtl/bin``
     - 3
     - 2
     - 1
     - 0
     - 0
   * - Node cache, ``rtl/ncache``
     - 4
     - 4
     - 0
     - 0
     - 0
   * - Total
     - 56
     - 49
     - 6
     - 1
     - 0

The whole table took 802 seconds on eight jobs of a loaded machine, 636 of them for the mutants after the
baseline runs of the 38 named tests. No survivor was left, and ``m040`` was waived in that run.

The equivalent rows are proved on every run. ``m012`` changes ``s1_exp < 1 - SHIFT_MAX`` to ``<=`` in
``bhr_fp_mul``, where both arms of the select give a right shift of ``SHIFT_MAX`` at the boundary. ``m045``
changes ``>`` to ``>=`` in a compare of ``bhr_sched_issue`` that is only used while its operands differ.
``m054`` changes the default of ``out_data`` in ``bhr_ray_setup``, whose every field is assigned below it.
``m046`` (``exp <= -126`` in ``scale_plane`` of ``bhr_box_slab``) and ``m049`` (the default of ``result.data``
in ``bhr_inst``, whose every field is assigned below it) are equivalent register for register. eqy proves
``m046``, and on a heavily loaded machine it ran out of time on the partition of ``diff_fwd`` in
``bhr_box_slab``, where the Yosys equivalence passes proved it. eqy stops on the internal assertion described
above in ``bhr_inst``, so the Yosys equivalence passes prove ``m049``. ``m058`` resets
``list_due`` of a bin list to 1. A list clears that bit when it opens, and the bit is read only for an open
list, so the mutant is equivalent from reset on and is proved on the miter ``bhr_bin_lists_miter`` with 4
store entries, 2 bins and one release slot.

``m040`` raises the saturation limit of the widening in ``bhr_box_bracket`` above the infinity, so that a far
distance within the step of +infinity widens to a NaN pattern above it, and a near one to a pattern below
-infinity, where the design gives the infinity (0x7F7FFFFF widens to 0x7F800003 in place of 0x7F800000).
The bracket's outputs differ, so the row is not equivalent register for register, nor at the bracket's own
ports. The folds of ``bhr_box_sort`` rank these patterns
beyond the infinities, and the exit fold always takes the closest distance and the entry fold ``tmin``, so a
pattern never decides a fold while those two are not NaN. In the design neither is a NaN. The key generator
returns a ray with a NaN ``tmin`` or ``tmax`` as INVALID. The hit unit sets the closest distance to ``tmax``
when the scheduler admits the ray and replaces it only by an accepted hit, which needs ``tmin <= t <= tc``.
That compare ranks a NaN ``t`` beyond the infinities as well and so refuses it, and the check of a procedural
``t`` also tests for NaN explicitly. This was read in the RTL and is not part of the proof, nor is the order of
the admission write and the slot's first box test.

The row is proved on the miter ``bhr_box_bracket_miter``, which holds the bracket and sort stages of both
designs as ``bhr_box`` connects them and compares the result port with its data where valid. The rest of
``bhr_box`` (the input queue, the ray RAMs and the slab stages) is the same in both designs and feeds only the
bracket, and the miter leaves the bracket's inputs free, so the proof holds at the ports of ``bhr_box``. The
miter maps a NaN ``tmin`` or closest distance to +0 before both designs, so its inputs take every other value
and it needs no assumption. ``dprove`` gave no answer within its 1,200 seconds on a form of the miter that
compared the result data in every cycle, so the harness compares it only where valid and names a window of 10
cycles, two more than the eight registers from the bracket's inputs to the result port. In one run of
``dv/mutants/prove.py --ids m040`` on a loaded machine, BMC passed the first 10 cycles and SAT sweeping reduced
the unrolled miter (512,446 AND nodes) to nothing in 491 s, 549 s for the whole window proof. With the NaN mapping taken out of a copy of
the miter, the same window proof found the designs different after 443 s.

Three kills needed new checks. ``m035`` gives the upper y plane of a box node the rounding of a lower plane,
which matters only when the scaled plane overflows. The ``box_limits`` vectors now contain an upper plane that
overflows to infinity on each axis, for a ray that only the infinite plane keeps inside the box
(``dv/box/gen_box_vectors.py``). ``m061`` stops marking a replay as waiting work in ``bhr_ncache``, so that a
replay no longer goes ahead of a new lookup for the same tester. The node cache testbench now checks that
rule in every cycle in which the two banks want one tester, and it counts those cycles in its summary.
``m003`` writes the packet writer's tag RAM in every cycle. It changes a returned tag only when a failed entry
was written while the next packet's beat stood on the port without a handshake, which ``mem_sort`` now sets up
at its end, with eight entries in flight and with 16-ray entries.

Two kills are narrow. The bound checker of ``bhr_key``, not the testbench's own scoreboard, caught ``m023``
(one more invalid ray admitted than the queue holds), and only with seed 3 of ``key_full``. The mutant
``m011`` reads past the single row of a macro tiling. Slang refuses that select, but the simulator builds it,
and the RAM testbench catches the unknown read data.

Logic added after the earlier draws
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``m063`` to ``m078`` come from logic that the units gained after their rows were drawn. Two draws took them,
one with ``--count 14`` and two rows for each of seven units, and one with ``--count 2`` on the scheduler's
refilled group RAMs, whose only two candidate lines are both control. The ranges were these.

.. list-table:: Line ranges of the draws of ``m063`` to ``m078``
   :header-rows: 1

   * - Logic
     - Lines
   * - Face coordinate stages of the key generator
     - ``rtl/key/bhr_key.sv`` 66-71 and 252-344
   * - Issue pass counter of the scheduler
     - ``rtl/sched/bhr_sched_issue.sv`` 81-125
   * - Refilled group RAMs of the scheduler
     - ``rtl/sched/bhr_sched.sv`` 339-375 and 392-403, ``rtl/sched/bhr_sched_refill.sv`` 302-309
   * - Flush intake counts of the context manager
     - ``rtl/ctx/bhr_ctx_context.sv`` 330-390
   * - Flush mark of the bin manager
     - ``rtl/bin/bhr_bin_lists.sv`` 166-179 and 357
   * - Release wait of the hit unit
     - ``rtl/hit/bhr_hit_cand.sv`` 471-503, ``rtl/hit/bhr_hit_result.sv`` 97-98
   * - Room registers of the packet writer
     - ``rtl/mem/bhr_mem_writer.sv`` 185-230
   * - Registered reset and port gates of the top level
     - ``rtl/top/bhr_top.sv`` 119-157

The lines of the scheduler's refilled group RAMs leave out the ``refilled`` bits, whose update from the
refill's write slot was being reworked for timing. The rows of the top level name ``sort_reset`` and those of
the scheduler also name ``sched_issue_fair``. 9 of the 16 rows are control logic, because the lines of the
coordinate stages are all datapath and those of the release wait, the flush mark and the refilled group RAMs
are all control. The table lists the first failing test and seed of each killed row below the rows.

.. list-table:: ``make mutants MUTANT_IDS="m063 ... m078"``
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Equivalent
     - Survived
   * - Key generator, ``rtl/key``
     - 2
     - 2
     - 0
     - 0
   * - Scheduler, ``rtl/sched``
     - 4
     - 4
     - 0
     - 0
   * - Context manager, ``rtl/ctx``
     - 2
     - 2
     - 0
     - 0
   * - Bin manager, ``rtl/bin``
     - 2
     - 1
     - 1
     - 0
   * - Hit unit, ``rtl/hit``
     - 2
     - 2
     - 0
     - 0
   * - Memory port, ``rtl/mem``
     - 2
     - 2
     - 0
     - 0
   * - Top level, ``rtl/top``
     - 2
     - 2
     - 0
     - 0
   * - Total
     - 16
     - 15
     - 1
     - 0

In one run of ``make mutants`` on the 16 rows with ``JOBS=3`` on a shared machine, the mutants took 244
seconds after the baseline's 39 runs of the 17 named tests. No row was waived.

``m064`` resets the intake's flush mark in ``bhr_bin_lists`` to 1. The mark is loaded with every ray that
the intake register takes, at the same edge at which the register fills, and it is read only while the
register holds a ray. The mutant is therefore equivalent from reset on and is proved on the miter
``bhr_bin_lists_miter``. A change of the mark's load to a constant 1, which is not equivalent, was checked to
fail the proof.

Two of these kills needed new checks. ``m069`` takes the alternating pairing in place of the one with more
steps when no queue is due, which keeps the issue wait bound, so the issue testbench now checks the pairing
rule of the traversal scheduler's description (section Queues and issue) in every cycle: a due queue's
pairing wins unless the other pairing holds one too, and otherwise the pairing that sends more steps wins. ``m072`` lets
``pkt.take`` stay high when the start two cycles earlier and the start in the current cycle fill the ring.
``mem_sort`` now checks that ``take`` counts a start in the same cycle and sends single-ray packets of one
context into a ring of four entries, where starts two cycles apart reach the last entry. The writer's bound
checker also catches the packet then offered without room. ``m077`` writes the refilled group RAMs in every
cycle and is caught by the RAM checker on the unknown write address of the refill's write register before
its first load, so its kill depends on that register having no reset.

Grouped release order of the bin manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``m079`` to ``m088`` come from the waiting groups, joins and link arrays of ``bhr_bin_chain``, drawn with
``--units bin --lines rtl/bin/bhr_bin_chain.sv:231-501 --count 10``. Each names ``bin_full`` and
``bin_sort``, which bind the chain properties (``bhr_bin_chain_sva``) into the unit. The table below is of their
first run. ``m083``, ``m085`` and ``m088`` have since left the table with their lines (see Results).

.. list-table:: ``make mutants MUTANT_IDS="m079 ... m088"``
   :header-rows: 1

   * - Row
     - Fault
     - Result
   * - ``m079``
     - A release in the cycle that links its list reads the record's open bit inverted
     - Killed by ``bin_full`` seed 1 (``a_chain_must_join``)
   * - ``m080``
     - A release at the chain's end leaves the chain empty
     - Killed by ``bin_full`` seed 1
   * - ``m081``
     - Every list's group takes the releases of the other lists
     - Killed by ``bin_full`` seed 1
   * - ``m082``
     - Default of the tail group's kept flag
     - Equivalent
   * - ``m083``
     - The tail group keeps its follower only when its record is in another context
     - Killed by ``bin_full`` seed 1
   * - ``m084``, ``m087``
     - Defaults of the follower's entry and size
     - Equivalent
   * - ``m085``
     - A joining packet is not linked to the follower
     - Killed by ``bin_full`` seed 1
   * - ``m086``
     - A tail group set by an earlier slot of the cycle is not counted as fresh
     - Killed by ``bin_full`` seed 1
   * - ``m088``
     - Links go to every entry but the chain's tail
     - Killed by ``bin_full`` seed 1

The proofs of ``m082``, ``m084`` and ``m087`` ran in ``bhr_bin_chain_proof``, where the equivalence checker
proved each in about a minute. At full size it gave no answer within its 600 seconds. ``m083``, which is not equivalent, was checked to fail
the proof in the same harness. In one run of ``make mutants`` on the ten rows with ``JOBS=2`` on a shared
machine, the mutants took 425 seconds after the baseline. The chain properties gave the first failure of
every killed row. No row was waived.

``m079`` needed a new check. Its record reads closed where it is open, so a release misses a join, which
only costs order, and it reads open only where a close in the same cycle would also have let the release
into the group just started. The packet order at the ports therefore stays within the rule, and the rows of
``bhr_bin_chk`` and the scoreboard pass. The chain properties now also require a release to join whenever
the record of its list is open in its context and cannot close in the release cycle. A list is released by
one context in two cycles in a row when an abort releases it while the intake opens it again with a ray
that the abort releases in the next cycle, and there the mutant missed the join.

Registered link writes of the bin manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``m089`` to ``m098`` come from the registered link writes, the drain's read through them and the
followers of ``bhr_bin_chain``, drawn with ``--units bin --count 10 --shares bin=10`` and ``--lines`` over
the lines that the change added. Five are control logic. Each names ``bin_full`` and ``bin_sort``. The
table was committed before the first run. The run below is of
``make mutants MUTANT_IDS="m055 m057 ... m098"`` with ``JOBS=2`` on commit ``bd34550``, every bin row. It
was stopped after 14 of its 22 rows to leave the machine to the layouts, so ``m091`` to ``m096`` have not
been run on their own here.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Result
   * - ``m089``
     - An append writes every entry but its own
     - Killed by ``bin_full`` seed 1
   * - ``m090``
     - The size of a link write is all ones
     - Killed by ``bin_full`` seed 1
   * - ``m091``
     - The drain reads the registered write of every entry but its own
     - Not run there, later killed by ``bin_full`` seed 1 (see below)
   * - ``m092``
     - The next pointer of a link write is all ones
     - Not run there, later killed by ``bin_full`` seed 1 (see below)
   * - ``m093``
     - A follower write goes to every list but its own
     - Not run there, later killed by ``bin_full`` seed 1 (see below)
   * - ``m094``
     - The chain takes the next packet's size on every drained ray, not only the last
     - Not run there, later killed by ``bin_full`` seed 1 (see below)
   * - ``m095``
     - Every joining slot takes its follower from the slots before it
     - Not run there, later killed by ``bin_full`` seed 1 (see below)
   * - ``m096``
     - A registered link write goes to every entry but its own
     - Not run there, later killed by ``bin_full`` seed 1 (see below)
   * - ``m097``, ``m098``
     - The follower and link write valid bits are set in reset
     - Not run there, later killed by ``bin_full`` seed 1 (see below)

In the same run ``m057``, ``m074``, ``m080``, ``m081`` and ``m086`` were killed by ``bin_full`` seed 1, and
``m058``, ``m064``, ``m082``, ``m084`` and ``m087`` were proved equivalent again. ``m055`` ran out of the
runner's 300 s under a load of about 50, which decides nothing. ``m079`` survived. It also survived on the
design before the change: a copy of that RTL with the mutation passed ``bin_full`` seeds 1 and 2
(``bin_sort`` was not run), so the case that killed it no longer arose in the seeds' traffic. In the
continuous integration of commit ``bd34550``, ``m097`` and ``m098`` survived as well.

Two checks were added for them. The ``relink`` scenario of the bin benches releases a list of one context
in two cycles in a row, the second time in the cycle that links the first, with the group open and with
the drain picking the group in that cycle. ``m079`` then misses the join, and ``a_chain_must_join`` fails.
``m097`` and ``m098`` set the follower and link write valid bits in reset, so a write is pending in the
first cycle after it. Every entry is written before the drain reads it, so the stray writes corrupt
nothing that is read, and no port shows them. The chain properties therefore assert that every
registered link or follower write belongs to a release linked in the cycle before
(``a_chain_write_source``), which the two mutants fail in the first cycle after every reset.
``make mutants MUTANT_IDS="m079 m097 m098" MUTANT_TIMEOUT=900`` with ``JOBS=2`` on commit ``b7c890a`` killed
all three by ``bin_full`` seed 1. The longer time limit was needed because the baseline's ``bin_sort``
seed 1 ran out of 300 s on the loaded machine.

The live rows of ``bhr_bin_chain`` were run again on commit ``0bebdf6``, whose chain RTL is that of
``bd34550``, with ``make mutants MUTANT_IDS="m057 m079 m080 m081 m086 m089 ... m098"`` and ``JOBS=1``. All
15 were killed by ``bin_full`` seed 1, their recorded killing run, in 39 s with the baseline, which passed.
The text of every drawn line of the chain's 18 rows is still in the file, once each, so the runner applies
each row to its line and no row has left the table since ``m083``, ``m085`` and ``m088`` (see Results). The
equivalent rows ``m082``, ``m084`` and ``m087`` were not proved again in that run.

``m128`` to ``m131`` come from the lines of commit ``bd34550``, which compare each slot with its chain's
tail group from registers and read every slot's follower, drawn after the run above with ``--units bin
--count 4 --lines`` over those lines, and committed before their first run. They were drawn as ``m116`` to
``m119`` and take the numbers after the rows of the quantized triangle decode, which were drawn beside them.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Result
   * - ``m128``
     - A chain's tail group keeps its follower when another context releases its list in the same cycle
     - Survived its first run, then killed by ``bin_full`` seed 1 (``tail_taken``)
   * - ``m129``
     - A slot finds its list at the tail of its chain exactly where it is not
     - Killed by ``bin_full`` seed 1
   * - ``m130``
     - A slot's follower takes the registered follower write of every other list
     - Killed by ``bin_full`` seed 1
   * - ``m131``
     - The tail group loses its follower when a slot of another context releases any other list
     - Killed by ``bin_full`` seed 1

``m128`` needs three releases in one link cycle: a slot of context 1 releases the list that ends context
0's chain, a later slot of context 1 appends another list behind it, and a still later slot appends to
context 0's chain. The mutant then writes the list's follower from context 0's chain over the one that
context 1's append wrote, and a later join into the list's group in context 1 links to a packet of context
0. Every run of the bin benches passed with it. The ``tail_taken`` scenario of the bin benches sets it
up, and the chain properties then fail (``a_chain_links``) in both builds.
``make mutants MUTANT_IDS="m128 m129 m130 m131"`` with ``JOBS=1`` then killed all four by ``bin_full``
seed 1, in 36 s with the baseline.

Quantized triangle leaves
~~~~~~~~~~~~~~~~~~~~~~~~~

``m116`` to ``m127`` come from the lines that quantized triangle leaves and the adder's rounding mode added
or changed. They were drawn with ``--units tri fp --count 12 --shares tri=11 fp=1``, with ``--lines`` over
the whole of ``rtl/tri/bhr_tri_decode.sv``, lines 19 and 89 to 107 of ``rtl/tri/bhr_tri.sv`` and lines 8,
9, 219 and 230 of ``rtl/fp/bhr_fp_add.sv``, and with ``--tests tri=tri,full_scene fp=fp,full_scene``. Each
row therefore also names ``full_scene``, the full build's scene test, which sends every triangle through the
decode and its adders. The changed lines of the scheduler, the node cache and the box tester hold no
candidate. Each of them is a field of a struct literal written over several lines, a condition split over
two lines, a field copy that no operator applies to, or the continuation of a list. The ranges hold 19
candidates, three of them control and 18 of them in the triangle tester, so the draw has three control
rows, eleven rows in the decode and one in the adder. The table was committed before the first run. Every
earlier row still finds its line, so no row has left the table.

.. list-table:: ``make mutants MUTANT_IDS="m116 ... m127"``
   :header-rows: 1

   * - Row
     - Fault
     - Result
   * - ``m116``, ``m120``, ``m123``
     - A vertex coordinate takes the sum of another axis
     - Killed by ``tri`` seed 1
   * - ``m117``
     - An absent corner (vertex 6 or 7) picks all ones in place of zeros
     - Survived, waived (its proof gave no answer)
   * - ``m118``
     - The OPAQUE bit of the fourth triangle of a line reads as 0
     - Killed by ``tri`` seed 1
   * - ``m119``
     - Vertex 6 counts as present
     - Killed by ``tri`` seed 1 (the tester checker's NaN vertices of a forced miss)
   * - ``m121``
     - Quantized records pass their offsets on, and FP32 records the scaled offsets of their bits
     - Killed by ``tri`` seed 1
   * - ``m122``
     - The top bit of every offset is dropped
     - Killed by ``tri`` seed 1
   * - ``m124``
     - Quantized records take -0 as the addend, and FP32 records the origin or the NaN of their bits
     - Killed by ``tri`` seed 1
   * - ``m125``, ``m127``
     - The valid bit of the pick or the scale stage is set in reset
     - Killed by ``tri`` seed 1 (the tester checker's queue entry before any line could arrive)
   * - ``m126``
     - An overflow rounds to infinity in every mode but round to nearest, which gives the largest finite
       number
     - Killed by ``fp`` seed 1

The run took 308 seconds with ``JOBS=1`` on commit ``e20164f`` of a shared machine, 123 of them for the five
passing runs of ``m117``, and the baseline passed both killing runs.

``m117`` picks all ones in place of zeros for a corner that names vertex 6 or 7. Such a corner makes the
triangle a forced miss, whose addends are all the quiet NaN, and the adder returns the quiet NaN whatever its
other operand, so the picked value never reaches an output. The mutant differs from the design in the pick
register, so no proof register for register applies. The miter ``bhr_tri_decode_miter`` holds both decodes
with their adders and compares every output, the data where valid, over a window of 8 cycles, three more
than the five registers from the inputs to the outputs. ``m116``, which is not equivalent, failed the same
proof in 13 seconds. For ``m117`` the window proof (78,605 AND nodes) gave no answer within its 1,800
seconds, still in the bounded check of the first 8 cycles, so ``m117`` is
waived with that reason. It is the second of the two waivers that the table may hold.

``make mutants-record`` proved the twelve earlier equivalent rows again on the sources of that time, one
after another on three cores of a machine at a load of about 8, in 2 to 268 seconds each (``m040`` the
longest, then ``m046`` with 97 and ``m111`` with 96). The figures of this section are of those runs. The
scheduler's rows ``m045`` and ``m111`` have since been proved again (see Quota admission of the scheduler).

Quota admission of the scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler now also offers a context's packet while the context holds no slot and its QUOTA is nonzero, so
that a packet larger than QUOTA is not held back for good. The change is confined to the offer decision of
``bhr_sched_admit``. The keys of the two equivalent rows whose proofs read the scheduler's sources, ``m045``
and ``m111``, changed with it, and every other key on record still matched. Both rows still find their
drawn text once in their files. ``make mutants-record MUTANT_IDS="m045 m111" JOBS=2`` proved both again
with the Yosys equivalence passes, ``m045`` in 45 s (38,410 equivalence cells, all proven) and ``m111`` in
72 s (7,070 cells, all proven), 118 s for the whole command on a machine at a load of about 4.

``m132`` and ``m133`` were drawn over the offer decision with ``python3 dv/mutants/draw.py --units sched
--count 2 --lines rtl/sched/bhr_sched_admit.sv:139-164``, the register block that decides each context's
offer, and the table was committed before their first run. The block holds five candidates, two of them
control (the reset values of ``fits`` and ``shared_room``). The condition of ``fits_now``, which holds the
new term, spans three lines and is no candidate. The new line that computes ``holds_none`` is a candidate
but was not drawn. Each row names every test of the scheduler's ``tests.mk``.

.. list-table:: ``make mutants MUTANT_IDS="m132 m133" JOBS=2`` on the RTL of commit ``e746c43``
   :header-rows: 1

   * - Row
     - Fault
     - Result
   * - ``m132``
     - A context's room adds the slots that it holds to QUOTA in place of subtracting them
     - Killed by ``sched_traverse`` seed 1 (the checker's quota assertion, a packet of 12 rays of context 3
       offered with 8 slots held at QUOTA 16)
   * - ``m133``
     - The offer register of every context is set in reset
     - Killed by ``sched_reset`` seed 1 (the packet port offers room 2 cycles into the reset at the start,
       with ``take`` high for all four contexts)

The run took 28 s, and the baseline passed both killing runs. The first run of the two rows, on commit
``9e8bf05``, killed ``m132`` with the same test and seed, and ``m133`` survived all 12 runs of the
scheduler's tests.

The offer register is loaded in every cycle after reset with a value that is low while the free-slot queue
fills, so ``m133`` differs from the design only from the second cycle of a reset to the first cycle after
it. There ``take[c]`` rises where ``head_count[c]`` is the same as in the cycle before, and a bin manager
acts on it only where that count is nonzero. The bench's stand-in for the bin manager showed a head count of
zero in reset, as ``bhr_bin`` does, and ``sched_reset`` showed a count of 1 for its stale packet from the
first cycle after the reset, so no nonzero count stayed the same across the end of a reset and the fault
went unseen.

``sched_reset`` now keeps a waiting packet offered through both of its resets, for every context through the
reset at the start and for contexts 0 and 2 through the reset at cycle 4,000. It checks that ``take`` and
``pkt.ready`` stay low from the second cycle of each reset until the free-slot queue is filled, and that each
packet offered through a reset is then taken and its rays finish. The first cycle of a reset is not checked,
because ``take`` there still comes from the offer register loaded before the reset. With ``m133`` the test
fails inside both resets and in the first cycle after each of them, where ``take`` is high for every context
after the reset at the start and for contexts 0 and 2 after the reset at cycle 4,000. Seeds 2 and 3, run on
the same mutated copy, fail at the same cycles. The check is confined to ``sched_reset``. The other tests
show no packet in reset, so with ``m133`` their ``take`` rises after the reset only with a head count of
zero, which a bin manager ignores.

No top-level test can show the fault, because every unit leaves reset in the same cycle and
``bhr_bin_chain`` holds ``head_count`` at zero while in reset. In ``.ci/run`` of commit ``3017ce0`` on two
cores the whole table of 113 rows gave 99 killed, 12 equivalent by the proofs on record (``m045`` and
``m111`` among them, for the same sources), 2 waived and no survivor in 583 s.

Top-level testbench
-------------------

The top-level testbench ``tb_top`` (``dv/top/tb_top.sv``) drives ``bhr_top`` through its flat ports with four
bus-functional models and checks every port against the reference model. The parameter ``BUILD_SEL`` selects
the build (0 full, 1 sort-only). The file lists ``dv/top/tb_full.f`` and ``dv/top/tb_sort.f`` compile it
with ``rtl/bhr_full.f`` or ``rtl/bhr_sort.f``, and ``+test=NAME`` picks the test. It runs in the simulator
and keeps to the constructs that Verilator (``--binary --timing``) runs, for coverage.

Bus-functional models
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Model
     - Port
     - What it does
   * - ``bhr_ray_bfm``
     - ray intake
     - Queues rays per context and sends them warp by warp, with random idle cycles. ``queue_coherent_warp``
       builds a warp of up to 32 rays, ``queue_ordered`` sends rays in an exact order, and ``hold`` keeps a
       context's rays back. It hands out the tags and gets them back when a ray has its outcome. It makes
       invalid rays of each kind (a NaN in any field, the time included in the full build, ``tmin`` above
       ``tmax``, a zero direction of any sign). In the full build a ray's time is uniform in [0, 1] except
       for ``time_edge_percent`` (25 by default) from the ends and their neighbours, and
       ``time_outside_percent`` and ``time_nan_percent`` (0 by default) outside [0, 1] or NaN. In the
       sort-only build bits 321:290 are any pattern, one ray in eight a NaN pattern or a negative on purpose.
   * - ``bhr_hit_sink``
     - hit return, candidate, verdict
     - Takes results and candidates with random ready, checks that a presented result or candidate does not
       change until it is taken, and answers every candidate with the verdict of the shared
       ``bhr_verdict_policy`` after a random delay, in any order. Verdicts of a context can be held back,
       and a set share of IGNORE verdicts goes out as kind 3. It can hold ``hit_ready`` and ``cand_ready``
       high and present a stray verdict through a reset. Each ready is random at a set percentage or
       follows a fixed pattern: always low, low for ``low_stretch`` cycles and high for ``high_stretch``,
       high on alternate cycles, high only in the cycle after a new result or candidate first appears,
       or always high.
   * - ``bhr_axi_mem_bfm``
     - AXI4 master
     - Slave over a ``bhr_mem_image`` that the model shares. Each burst gets a latency of 60 to 200 cycles.
       Read data of different IDs returns in any order and interleaves beat by beat, and each ID keeps its
       order. Every channel has random ready or valid gaps. Errors (SLVERR or DECERR) are injected on address
       windows, a given number of times, or at a rate on a range of IDs, and every injected error is logged.
       It checks the master's side: INCR bursts of 16-byte beats, cache 0b0011 and prot 0, no 4 KB crossing,
       the burst length and alignment of each ID range, IDs inside the map, one line read per fill ID, at
       most 16 refills and 16 spills outstanding, WLAST on the last beat, and request channels held stable
       until ready. It drops every transaction when the block is reset. It can hold its readies high through
       a reset, and present a stray read beat and write response that stay until the first cycle after the
       reset ends. It counts the line reads (IDs below 32) that fall into two address windows, and it can
       hold back the data of every read that starts in a third window until the test releases it.
   * - ``bhr_apb_bfm``
     - APB4
     - ``write``, ``read``, ``expect_read``, ``write_expect_error`` and ``read_expect_error``. Each access
       returns the cycle of the edge that completed it, which the commit checks use.

The ray model follows the multicast traffic model of *Performance Modelling of the Multicast Balanced Gamma
Switch*, section III. A warp first draws its fanout, the number of distinct sort keys it touches, from the
truncated geometric law of equation (3). The parameter ``q`` of the law is solved from the mean fanout by
bisection on equation (2), with ``N`` the warp size. The rays then come in ON bursts whose lengths follow
equation (1), and every ray of a burst shares one key (an origin cell, an octant, a major axis and its face
coordinates), as the
cells of a burst share their destinations. Each key of the warp gets at least one burst, so the warp touches
exactly its fanout of keys. OFF periods of idle cycles between bursts follow equation (1) as well. The test
``bfm_loop`` checks the mean of both laws over 20,000 draws and the fanout of every warp.

Scoreboard
~~~~~~~~~~

The testbench keeps a software copy of the registers. It records every commit with the cycle from which rays
carry the new epoch, and every abort as a window of cycles. A commit that is free to fire (the bank that it
overwrites holds no ray, which an INFLIGHT read shows) is written while rays flow, and rays accepted from two
cycles after the write on carry the new epoch. Other commits are written with the context's rays held, and
the testbench polls COMMIT_PENDING.

Every accepted ray is tracked by tag until its one outcome. At acceptance the model gives its validity and
its bin under the bank of its (context, epoch). In the sort-only build the validity is taken with bits
321:290 cleared, because they are user bits there. In the full build every ray of a scene without
``ray_times`` goes out with time +0 (the testbench writes 0 into bits 321:290 when it sends the ray), as the
model gives it when it loads the scene, so that no ray turns invalid by accident. The testbench then checks:

- every result is for an open tag, of the ray's context and epoch, with zero reserved bits and zero hit
  fields for any status but HIT;
- a candidate is for an open tag, or for a ray that returned ABORTED, whose candidate may already have been
  queued (the tag of such a ray is not reused until the end of the test);
- INVALID only for an invalid ray, ABORTED only inside an abort window, and every valid ray accepted two or
  more cycles into an abort is ABORTED;
- HIT and MISS match the model (``allows``) bit for bit, every candidate is one that the ray can present
  (``allows_candidate``), and every ray aimed at a shared edge or vertex that float64 hits returns HIT;
- a candidate is taken only when neither its ray nor its slot has a candidate taken whose verdict has not
  yet been taken (Interface specification, Candidate and verdict formats), and a ray presents a candidate
  no more often than the model's ``offered`` list holds it. To show that this check fires, a deliberate
  test bug was applied to a scratch copy of the testbench, never to the design: the candidate port as the
  testbench sees it showed a taken candidate once more in the next cycle, one time in twenty.
  ``full_port_stall`` and ``full_verdicts`` failed on both seeds, ``full_verdicts`` seed 1 first on the
  sink's rule that a presented candidate does not change;
- FAULT only after an injected error (sort-only: only for a ray written into an entry after an error on its
  context's writes, and always for a ray of an entry whose write failed). In the full build the model records
  every line that a ray's traversal may read (every box it hits against [``tmin``, ``tmax``], with its
  triangle and instance records) and a bound on its stack depth (every hit child of every box on the path,
  and one entry per instance entered). A FAULT is accepted for a failed line read (IDs 0 to 31) of one of
  the ray's lines, logged while the ray was open. Otherwise the ray's stack bound must exceed eight entries,
  and the ray takes one spill or refill error of its own from that time, or the spill area is empty. Each
  error goes to at most one ray, and the earliest free error is taken as results arrive, which finds an
  assignment whenever one exists. ``full_errors`` also checks that every failed line read ended at least
  one ray that may read the line;
- sort-only: every ring entry write has the burst length of its count, full strobes, the address of its
  sequence number, a header that names the context, the epoch and the model's bin of every ray, reserved
  bytes zero, and only rays of that context and epoch, unchanged in every bit. The rays are the next rays of
  their (context, epoch, bin) in arrival order, and no ray is written twice. No entry is written at or past
  RING_RPTR plus the ring size;
- sort-only: a software process reads RING_WPTR at random times, checks every entry it has passed in memory
  and hands the slots back through RING_RPTR. A ray is done when its entry is published;
- motion tests: every line read (IDs 0 to 31) is a line that some ray accepted before it may read in the
  model, which reads line 1 of a motion record only for a ray that passes the mask on line 0. Line 1 of a
  record whose mask no ray passes must never be read, and line 0 of at least one such record must be read.
  A read of line 1 must come after a read of line 0 of the same record that returned without error. In the
  steps of ``full_motion_steps``, where one context runs after a commit that dropped its lines, and after a
  reset, that read of line 0 must have been issued after the commit or the reset. Once every commit has
  fired with no ray in the block, a line is never read while an earlier read of it without an error beat is
  still open, because every miss merges with it (Interface specification, Ordering and meeting points, and
  the node cache document, MSHRs and merging);

A reset cancels every open tag. A result for a tag that is not open fails the test, and the message says
whether the tag was cancelled by a reset or has had its result already. Tags are handed out in turn over all
65,536 values, so a cancelled or finished tag is not reused within a test. At the end of a test every ray has
its outcome, INFLIGHT0 and INFLIGHT1 read zero, EPOCH_SEQ and RETIRED_SEQ match the commits, and every ring is
empty.

The bound checkers of the design (``*_chk.sv``) run in every top-level test. The simulator ends a run whose
assertion has fired with a nonzero exit code, and the test runner counts such a run as failed even when the
testbench prints PASS. This holds the bin manager's age bound (AGE_LIMIT plus 40 cycles) in every top-level
test.

The port rules are checked every cycle: while ``rst_n`` is low (from the second edge of reset, which is the
first that a synchronous reset acts on) and until ``ray_ready`` first rises, ``ray_ready``,
``verdict_ready``, ``pready``, ``hit_valid``, ``cand_valid``, ``irq``, every AXI valid and ``rready`` and
``bready`` are low, and initialization ends within 1,100 (full) or 2,100 (sort-only) cycles. In the
sort-only build ``cand_valid``, ``verdict_ready`` and ``arvalid`` stay low. A reset that holds ``rst_n`` low
for fewer than 10 cycles fails the run, because the interface specification (Reset and initialization)
requires at least 10. The testbench also checks its own side: ``ray_data`` and ``verdict_data`` hold no
unknown bit while their valid is high.

The cycle watchdog ends a run when no transfer happens on any port for 30,000 cycles while rays are open,
when initialization does not end, or at 3,000,000 cycles (``+max_cycles``).

Releases at the ports
~~~~~~~~~~~~~~~~~~~~~

In the full build no port shows when a list leaves its bin, because a released packet may still wait for
quota and slots before it reads memory. ``full_abort_age`` therefore reads PERF_11 (lists released by age)
over APB, one read every three cycles, in a run where exactly one list can leave by age. The age is counted
from the cycle in which the list's ray was taken on the intake, and the release from the cycle in which a
read first shows the new count. Both ends make the measured age longer than the real one, by the intake
pipeline and by up to three cycles of polling, so the figure is an upper bound. Under load
(``full_age_load``) many lists leave for several reasons at once, so the ports give no age of a single list,
and the bound is held by the bin manager's checker alone.

Queue occupancy
~~~~~~~~~~~~~~~

Tests that measure occupancy print the mean occupancy of the finite-queue Markov chain of the reference paper
(``markov_queue`` of the model) beside a measurement at the ports:

- Release chains: the chain has the store size as its places, the measured rate of accepted valid rays as
  ``p``, and one minus the drain rate as ``q`` (one ray in three cycles in the sort-only build, as the AXI
  write port allows, and the measured drain rate in the full build). The measurement is the mean number of
  valid rays accepted and not yet written into a ring entry (sort-only) or returned (full). It includes rays
  in open lists, which the chain does not model, so it lies above the prediction when lists wait for their
  threshold.
- Intake queue: the chain has the 16 places of the intake queue, the fraction of cycles with ``ray_valid``
  high as ``p``, and the fraction of those with ``ray_ready`` low as ``q``. The queue itself is not visible at
  the ports, so the measurement printed beside it is the mean number of rays held at the port.

Passing a run
~~~~~~~~~~~~~

The test runner (``dv/run_tests.py``) counts a run as passed when the simulator exits with 0, the testbench's
last verdict line says PASS, and the log holds no report that fails the run. It classes every line of the
log by the simulator's report forms, which the tool include lists. These reports fail a run:

- a ``unique``, ``unique0`` or ``priority`` violation after the first reset ends;
- an assertion or error report at any time;
- a line of report shape that matches no listed form, such as a compile warning.

A testbench marks the end of its first reset with the line ``<bench>: first reset ended at time <t>``
(``dv/common/bhr_reset_mark.sv``, in the top-level bench). Violations ahead of the mark are not counted,
because a register without a reset may hold an unknown select until its first load. In a log without the
mark every violation counts. Each simulation stops at its fifth error (``TEST_ERROR_LIMIT``, empty for no
limit), so a failing run keeps a short log.

To show that a violation now fails a run, this deliberate test bug was applied to a scratch copy of the
tree, never to the design, and the named test was run on the copy:

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Test
     - Result
   * - The ``RM_RNE`` item of the adder's rounding ``unique case`` written twice, so that two items
       match in every round-to-nearest addition with unchanged results
     - ``sort_basic``, seeds 1 to 3
     - Every run failed with 91 violations after the reset mark (9 came before it). The runner of the
       previous release passed all three runs.
   * - The FP32 bench of the previous release, which drives ``rm`` of one adder from each vector
     - ``fp``
     - Failed on the adder checker's ``a_rm_known`` and ``a_rm_fixed`` assertions.

Tests
~~~~~

``make test TESTS=NAME`` runs one test on its seeds. The sort-only tests are declared once
``rtl/bhr_sort.f`` exists and the full-build tests once ``rtl/bhr_full.f`` exists.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Requirement, invariant or corner case
   * - ``bfm_loop``
     - The models against each other and small stand-ins: results, candidates and verdicts, reads with data,
       order per ID, interleaving and errors, writes, a deliberate 4 KB crossing, reset of the memory, the
       APB tasks, and the traffic laws
     - Testbench requirements
   * - ``sort_basic``
     - Coherent warps on four contexts (two with overlapping bin ranges), 3% invalid rays, backpressure on
       every port, reset values of registers
     - Every ray one outcome; arrival order per bin; no mixing of contexts or epochs; context conflicts
   * - ``sort_order``
     - Threshold and flush releases only; every packet is a threshold group except the last; bypass keeps one
       bin in arrival order; no age release with the age limit at its maximum
     - Rays leave each bin in arrival order
   * - ``sort_commit``
     - Eight commits changing grid, bin range, threshold and age while every context sends rays back to back;
       a commit held by old-epoch rays refuses shadow writes and ignores a second COMMIT; retire bits
     - Commit target (zero stall cycles for the other contexts, first new-epoch ray within 8 cycles)
   * - ``sort_commit_issue``
     - Twenty times, context 2 (bypass, threshold 16) takes 16 rays back to back and writes COMMIT 0 to 38
       cycles after the last of them, moving its bypass bin, and the next 16 rays are the first of the new
       epoch. The commit is free to fire, so rays from the second cycle after the write carry the new
       epoch. Every ring entry must hold the epoch and bin of its rays, each group must leave whole in
       the lists of its own epoch, and at least one commit must fire while an entry of its group is being
       written. A commit that fires before the group's last rays reach the store releases the list, so
       the group may leave in two entries
     - A commit while a packet is mid-issue
   * - ``sort_abort``
     - Three aborts mid-traffic with rays still arriving; a commit written during the abort fires after it
     - Every ray one outcome across aborts; commit and abort ordering
   * - ``sort_flush``
     - A flush of one context writes all its open lists and none of the others'
     - Flush rules
   * - ``sort_ring_error``
     - SLVERR and DECERR on chosen ring entries and at a rate; FAULT results, fault records, fault interrupt
     - Every ray one outcome across bus errors; an SLVERR never hangs
   * - ``sort_ring_full``
     - A ring of four entries left unread stops its context only; ring interrupt at the watermark; RING_RPTR
       may not move back or pass RING_WPTR; the ring drains when RING_RPTR moves
     - Ring full and drain
   * - ``sort_reset``
     - Three resets of 10 to 24 cycles in mid-traffic, the first of exactly 10; a ray, an APB read and
       ``hit_ready`` held through reset are taken in the first cycle of ``ray_ready``; a stray verdict, the
       AXI readies and a stray write response are held through reset and are never taken; register reset
       values
     - Reset alone, in mid-traffic, and an access on every input port in the first cycle after it
   * - ``sort_invalid``
     - A NaN of four kinds in each field, every signed zero direction, ``tmin`` above ``tmax``; valid edge
       cases (``tmin`` equal to ``tmax``, signed zero ``t``, infinities, denormal directions, origins outside
       the scene)
     - Invalid rays; directions with signed zero or denormal components
   * - ``sort_user_time``
     - 480 rays on four contexts, every second one with a NaN pattern, a negative, an infinity or a value just
       above one in bits 321:290; no ray returns INVALID and every ray is published, unchanged in every bit
     - Bits 321:290 are user bits in the sort-only build, neither checked nor changed
   * - ``sort_age``
     - Sparse rays with age limits of 60 to 510 cycles; every packet is written within its age limit plus 40
       cycles of its first ray's intake, not counting cycles in which the write port carried other packets
     - Age target
   * - ``sort_store_full``
     - One bin with an unread ring until the store is full and the intake stalls, twice with a drain
       between: first in bypass, then with every ray of one sort key. At each stall the rays accepted and
       not in a written ring entry must be at least the store's 2,048 and all in one bin, and the second
       fill must hold as many as the first. Then a high watermark of 256 with the writes held releases open
       lists below the threshold
     - All rays hashing to one bin until the store is full; the free list and lists account for every entry
       (also asserted by the bin checker in every run)
   * - ``sort_random_init``
     - ``sort_basic`` with the block started from random two-state values
     - Random initial state
   * - ``full_scene``
     - The small team scene on four contexts with backpressure everywhere and 2% invalid rays
     - Closest hit bit for bit; TLAS of instances over several BLASes
   * - ``full_edges``
     - Rays through every edge and vertex of closed meshes
     - Rays aimed at shared edges never miss
   * - ``full_zero_dirs``
     - Axis-aligned rays with signed zero and denormal components through exact edges, and scene rays with
       components replaced
     - Directions with signed zero or denormal components
   * - ``full_verdicts``
     - Non-opaque triangles, procedural leaves, instance flags and masks, ray flags, verdicts after random
       delays
     - Candidates and verdicts
   * - ``full_abort``
     - An abort while verdicts of the context are held back; the late verdicts are discarded
     - An abort while rays await verdicts
   * - ``full_errors``
     - A root that always answers DECERR on context 1 and one that always answers SLVERR on context 2 (every
       ray FAULT, a FILL record with the root's address and the response as the memory gave it, a nonzero
       count, and ``irq`` high with the fault interrupts enabled), then random errors on line reads,
       refills and spills, and ``irq`` low once every interrupt is disabled
     - Every ray one outcome across bus errors; fault records show the response received; the fault
       interrupt of the full build
   * - ``full_spill``
     - A tree of identical boxes built by the testbench, four levels deep, so that every ray spills and
       refills (PERF_9 and PERF_10 must move); then every refill answers an error (every ray FAULT, REFILL
       record), spill writes fail at a rate (SPILL record), and with no spill area every ray ends with
       FAULT and records OVERFLOW. The REFILL and SPILL records must hold the count of the errors given and
       the address and response of the first
     - A stack spill whose refill returns SLVERR; stack spills and refills
   * - ``full_spill_late``
     - Context 0 sends 64 rays into a deep tree that spill on the way down and end at their first hit,
       while every spill write answers SLVERR after 200 to 240 cycles, so that errors come back after
       their rays have returned. Context 1 sends 640 rays that end after one box step through the slots
       meanwhile. No ray of context 1 may return FAULT, the record of context 0 must count every spill
       error with the first one's address and response, and that of context 1 must stay clear. The test
       fails when no error comes back after the last ray of context 0 has returned
     - A late spill error never ends the ray that took the slot next
   * - ``full_rewrite``
     - Every triangle of the scene rewritten in place after its epoch drained, then a commit: results follow
       the new memory, RETIRED_SEQ shows the old epoch
     - Rewriting a freed structure in place between commits
   * - ``full_reset``
     - Six resets of 10 to 24 cycles, the first of exactly 10, 400 to 2,300 cycles after the traffic of a
       round is queued, three while an abort is busy. The rounds send 251, 351, 451 or 551 rays with 1%
       invalid on contexts 0 to 2, the scene's 512 rays followed by rays whose every bit is zero (invalid for
       their zero direction). Every other round forces them non-opaque, with a memory that answers within four
       cycles and verdicts after up to 200 cycles, so that verdicts are pending at the reset. Context 3
       traverses the deep tree of ``full_spill`` with 48 rays in every round that a reset ends, so that spills
       and refills are in flight. Through each reset and in the first cycle after it, a ray, an APB read, a
       stray verdict, ``hit_ready`` and ``cand_ready``, the AXI readies and a stray read beat and write
       response are all presented. The ray and the read are taken in the first cycle of ``ray_ready``, the
       verdict in that cycle or the next, and the stray AXI beats never. The memory answers within four cycles
       after the reset, so the first fills return at once. No result comes for a cancelled tag and none twice;
       register reset values
     - Reset alone, in mid-traffic, and an access on every input port in the first cycle after it
   * - ``full_age_load``
     - Three passes of the small team scene's rays (TLAS only) on four contexts with age limits of 48, 64,
       96 and 128 cycles, STORE_HWM 256 and a fixed 100-cycle memory. A window of 3,000 cycles opens once
       more rays are open than the 256 slots and the watermark together, and the intake must stall in it.
       The test prints the rays open, the age releases and the stall cycles of the window
     - Age bound with every slot busy, the store past its watermark and the intake stalled (held by the
       bin manager's checker)
   * - ``full_abort_age``
     - Context 1 opens one list in each of its 32 bins, context 0 one list with an age limit of 100 cycles
       (``+probe_age``), and context 1 is aborted so that the abort acts from 6 cycles before to 6 cycles
       after the list's deadline; the list's release is read from PERF_11
     - Abort against age: the other context's list leaves within its age limit plus 40 cycles
   * - ``full_commit``
     - Eight commits, one per context twice, changing grid, bin range and age limit while every context
       sends rays back to back. Then, five times, a commit of context 2 from 4 to 15 cycles after the last
       ray of a 16-ray threshold packet in a bypassed bin, with the new bank's root at an address that always
       fails: the packet's rays must return their old-epoch results and the new-epoch rays FAULT. The ports
       do not show when the packet issues, so the commit is swept over the cycles after its last ray.
       Last, context 1 commits while the results of eight of its rays are held, and commits again: the
       second commit must stay pending, and a shadow write meanwhile must return PSLVERR
     - Commit target in the full build (zero intake stall cycles, first new-epoch ray within 8 cycles); a
       commit while a packet of the context issues into the slots; a second commit waiting for the older
       epoch
   * - ``full_cache_ctx``
     - Contexts 0 and 1 traverse small trees of their own (21 lines each) built by the testbench. After a
       warm-up, context 1 sends 200 rays back to back while context 0 commits twice. The line reads of each
       tree are counted at the AXI port
     - A commit clears only its own context's cache lines: context 1 fetches none of its lines again and its
       rays never stall at the intake, while context 0 fetches its tree again
   * - ``full_abort_verdict``
     - The non-opaque scene on four contexts with verdicts of context 1 held back and prompt verdicts for the
       others. Context 1 is aborted with 12 or more rays waiting for verdicts while the others keep sending
       leaf work. Each waiting ray must return ABORTED within the bound, 64 cycles from the APB write or the
       value of ``+abort_bound``, because the interface specification (Abort) gives no figure yet. The held
       verdicts are then sent with no ray in the block, and new rays of every context must match the model
     - An abort while rays await verdicts; late verdicts are discarded
   * - ``full_abort_load``
     - The non-opaque scene: contexts 0 and 2 send scene rays with verdicts after 1 to 4 cycles, about 30
       rays of context 1 wait for held verdicts, and context 3 sends four bursts of 240 rays that miss the
       scene after one box step. Before each burst the hit port takes nothing for 600 cycles, so that ended
       rays gather, and from then on it is always ready, so that a result is taken in every cycle while they
       leave. Context 1 is aborted inside the first such run, and four owed verdicts of its aborted rays are
       let go inside each later run, with verdicts of the other contexts behind them. Every verdict must be
       taken within 41 cycles and every waiting ray must return ABORTED within 776 + 280 + 256 cycles of the
       ABORT write (the interface specification, Candidate and verdict formats and Abort); the test prints
       the worst of both and the longest run of results
     - An abort while rays await verdicts under full traversal load; the verdict bound
   * - ``full_port_stall``
     - The mixed scene on four contexts, half of the warps forced non-opaque, 1% invalid, with policy
       shares of 50% ACCEPT, 20% TERMINATE and 30% IGNORE, of which 30% go out as kind 3. Sixteen phases
       pair each ready pattern of the hit port with each of the candidate port: low for 300 cycles and high
       for 4, high on alternate cycles, high only in the cycle after a new item appears, and always high.
       Every phase holds both readies low for 400 cycles first, so that it starts on full queues, and runs
       its patterns for 5,000 cycles. Then both ports are held low for 600 cycles and the block is reset
       while both present, with both readies high through the reset and in the first cycle after it, and
       the four patterns run once more on both ports. The test prints, for every phase and port, the
       cycles with valid high and ready low, the longest such stretch, the results taken in consecutive
       cycles and the intake stall cycles. It fails when a pattern other than always high leaves a port
       without a stall in its phase, when low stretches hold a port for fewer than 150 cycles, when a
       verdict kind is never taken, and when PERF_1 differs from the results taken since the reset
     - Valid and data held while ready is low; every ray one result; each candidate once per suspension;
       reset while the hit and candidate ports hold full queues
   * - ``full_deep_load``
     - Context 3 traverses a spine of 16 box nodes built by the testbench (child 0 of every node is the
       next node, the other three are triangle leaves, all boxes equal), so that every ray makes 65 lookups
       and pushes 48 entries, which spill and refill ten times, beside the small team scene on contexts 0 to
       2. On seeds whose first draw is 1 the first six refills answer SLVERR. Every failed refill must end
       exactly one ray with FAULT, the spills and refills must reach the spine rays' count, and every spine
       ray must return within the ray bound of the interface specification (Traversal) with its time in
       the bin, 16 cycles of quota wait for each spine packet, and 3 x 256 + 2 *L* + 100 cycles of node
       cache time per lookup. The last two are allowances of the testbench, because no specification bounds
       them. *L* is the longest memory time measured at the port in the run (``+deep_bound`` overrides the
       bound). The test prints the bound, the worst return time and when the last scene and spine rays
       returned
     - Progress of deep-tree rays beside scene traffic; a stack spill whose refill returns SLVERR
   * - ``full_quota_small``
     - Three cases, each after a reset on a random context with a tree of its own, a root box over one
       opaque triangle that every ray hits, in bypass with age limit 0xFFFF. Eight rays with QUOTA 4
       (threshold 8), then sixteen rays with QUOTA 15 (threshold 16), are accepted back to back, so that one
       packet larger than QUOTA is released. Every ray must return HIT with the model's closest hit and the
       float64 distance to the triangle's plane (relative 1e-4), and at least one read of the root must be
       issued. The results must come within the ray bound of the interface specification (Traversal) for two
       lookups, one box and one triangle result, with the allowances of ``full_deep_load`` and *L* taken as
       120 cycles (4,606 cycles from the last ray's intake), and INFLIGHT must return to 0. With QUOTA 0,
       eight rays must see no result, no AXI read and INFLIGHT 8 for 2,000 cycles, and all must return
       within the same bound after QUOTA is raised to 1. The memory answers in 60 to 100 cycles
     - Every accepted ray returns exactly one result when a packet is larger than its context's QUOTA; a
       QUOTA of 0 holds the context's packets back
   * - ``full_flush_intake``, ``sort_flush_intake``
     - Age limit 0xFFFF. First, ten times, 24 rays of context 1 back to back with the FLUSH write of context
       1 completing while they pass the intake, from the last ray 5 cycles after the write to the first ray
       34 cycles before it. Every ray accepted in or before the cycle in which the write completes must leave
       (ring entry written, or result taken) within 2,000 cycles. Then context 0 fills the store (sort-only:
       bypass with a one-entry ring left unread; full build: bypass with the hit port not ready), one packet
       of it is let out so that 10 rays of context 1 are taken into the intake behind it, and context 1 is
       flushed. FLUSH_BUSY must read set every 10 cycles for 1,000 cycles while the store stays full, and the
       rays must leave within 2,000 cycles of the store opening. Last, context 0 fills the store and the
       intake with its own rays and is flushed while its store drains (ring read every 20 to 60 cycles, or
       the hit port always ready), and FLUSH_BUSY must read low within 10,000 cycles. The ports do not show
       when a ray in the sweep has left its list, so FLUSH_BUSY is checked against the rays only in front
       of the full store, and the limit on later rays that go with a flush is not checked
     - Flush coverage of rays in every intake stage; a flush that waits for rays in front of a full store
   * - ``sort_open_lists``, ``full_open_lists``
     - Contexts 0, 1 and 2 each hold five rays in one open list (bypass, threshold 16, age limit 0xFFFF).
       A commit of context 2 must drain its old-epoch list as one packet within 2,000 cycles (PERF_3) and
       no other. An abort of context 1 must return its five rays ABORTED, with no ring entry or traversal,
       before ABORT_BUSY clears, and drain no packet. The list of context 0 must stay open through both,
       and leave with its flush
     - A commit releases the old epoch's lists; every ray one outcome across an abort; commits and aborts
       leave other contexts' lists alone
   * - ``sort_reset_access``, ``full_reset_access``
     - Two resets of 12 cycles with no traffic. A ray and an APB read first presented in the first cycle
       with ``rst_n`` high must be taken in the cycle in which initialization ends, and an APB write held
       through the second reset must complete in that cycle and take effect
     - Reset alone, and an access in the first cycle after it that was not held through it
   * - ``full_motion``
     - The model against the float64 brute force on every ray of the motion scene (both miss, or both hit
       the same primitive of the same instance, on at least 99% of the rays, and every ``t`` of such a hit
       within a relative 1e-4 of the float64 value, the tolerance of ``model_selftest``). Then the motion
       scene's rays with their own times, 2% made invalid (a NaN time among the kinds), then every
       second one again with the ray model's times (20% at the ends, 40% outside [0, 1], 10% NaN), with
       backpressure everywhere; every line read against the model's lines, and no line 1 read of a record
       that no ray's mask passes
     - Motion blur: random, boundary, out-of-range and NaN times; static and motion records in one TLAS; a
       failed mask reads no line 1
   * - ``full_motion_steps``
     - The record whose line 1 the most scene rays read, and 64 of those rays, each step on a context whose
       lines a commit has just dropped. A ray that must read the held line (``must_read``) may not return
       while a line of the record is held. Line 1 is held while the rays wait on it, and context 1 is
       aborted and sent the rays again. Every ray that must read line 1 and was accepted before the abort
       write completed, and every ray accepted two or more cycles after it while the context had a ray in
       flight in every cycle since, must return ABORTED. Then context 2 commits with line 1 held and sends
       the rays again: exactly one read of line 1 before the commit, at least one after it, and no two of
       those open at once. Then line 0 is held 400 cycles on context 1, with no read of line 1 meanwhile and
       one after it. Then one SLVERR on line 0, one DECERR on line 1 and one SLVERR on line 1; every failed
       read must end a ray that may read the line with FAULT. Last, the rays on every context
     - Abort, commit, held line 0 and fill errors between a record's two steps
   * - ``full_motion_reset``
     - Two resets while rays of every context wait on the held line 1 of that record, then the rays on every
       context and the first half of the motion scene
     - Reset in mid-traffic between a record's two steps; a stale stash entry is never used
   * - ``full_perf_sort``
     - The team scene's rays (primary rays and one diffuse bounce each) on one context over all 64 bins
       with sorting, then after a reset with bypass, with a fixed 100-cycle memory; AXI reads with ID below
       32 and PERF_4, which must agree. The bounce rays alone are measured too, for information.
     - Sorting cuts node-line fetches by at least 30%
   * - ``full_perf_box``
     - The team scene three times over on four contexts with a fixed 100-cycle memory; PERF_5 over 20,000
       cycles once more rays are open than there are slots
     - Box tester busy at least 75%
   * - ``full_random_init``
     - ``full_scene`` from random two-state values
     - Random initial state

Some invariants leave no trace at the ports of the full build. Packets do not show at the hit port, so the
arrival order in each bin and packets of one context and epoch are checked at the ports in the sort-only
build, and by the bin checker (``bhr_bin_chk``) in both builds. A child that the box tester culls shows at the
ports only when it held the closest hit, so the rule that no child that float64 hits is culled is checked on
the model by ``model_selftest`` and on the box tester by ``box`` and ``box_limits``. The bin checker also holds
the accounting of the free list and the lists in every run.

Some checks are weaker than the rules they stand for:

- ``full_port_stall`` cannot see the queues behind the hit and candidate ports. That they fill is inferred
  from the port. Under the long low stretches every 4-cycle window of ready high takes 4 items, and in the
  always-high phases after a hold the longest run of items taken in consecutive cycles is 12 to 82 results and
  2 to 26 candidates in seeds 1 and 2 (``make test TESTS=full_port_stall``). The intake stalls in every phase,
  the always-high ones included, because the traffic outruns traversal, so the intake stall does not single
  out the port stall. A push into an empty queue in the cycle its head leaves is counted only as its trace at
  the port (an item that came alone, was taken at once and had the next one right behind it). The test has no
  FAULT results, no abort, and no candidate awaiting its verdict at its reset. ``full_reset`` resets with
  verdicts pending.
- In the full build, the ports do not show which rays wait on a line read, so a FAULT is accepted from any
  ray whose lines include the failed line while it was open, and only the existence of one such FAULT is
  checked for each failed read. A ray that read the line before the error, or reads it again after it,
  can therefore end with FAULT unseen, and a second waiting ray that misses its FAULT is not caught.
- The slot that a ray takes is not visible at the ports, so a spill or refill error is matched only to some
  ray that was open at the time and whose stack can spill. A late spill error that ends the next ray of the
  slot passes when that ray can spill too. In ``full_spill_late`` only the rays of context 1 cannot spill,
  so the test catches such a fault only when it ends one of them.
- No test bounds a ray's time from release to result on an idle block. The interface specification
  (Traversal) bounds the scheduler's share, 1,025 cycles per lookup and more, and gives no bound for the node
  cache, the testers and the hit unit. In a diagnostic run of ``full_open_lists`` (seed 1) the five
  TLAS-only rays returned 2,041 to 2,130 cycles after their commit. Each makes 12 line reads (10 nodes and 2
  triangle records), which all missed after the commit dropped the context's lines, so the figure fits a
  chain of reads of 60 to 200 cycles and lies far below the scheduler's share alone.
- The ports do not show the slots that a context holds. ``full_quota_small`` therefore cannot tell whether a
  packet larger than QUOTA entered traversal whole or in parts, and no test checks that a later packet of
  the context waits while an earlier one holds slots.
- A motion record's two steps show at the ports only as two line reads. The read address channel carries the
  line and an MSHR number but no ray, slot or context, a line 0 held in the node cache is answered without a
  read, and rays of any context merge on one read. So a read of line 1 is tied to an error-free answer to line 0
  of the same record, issued after the last commit of the only running context or the last reset, and never to
  the ray that reads it. With several contexts running and no reset in between, any earlier answer counts.
- The commit step of ``full_motion_steps`` expects the rays after the commit to read line 1 again while the
  older rays' read is open, as the node cache document states (Contexts and commits). The interface
  specification does not say whether a ray after a commit joins a read that an older ray started. The number
  of reads after the commit is not bounded above, because an eviction may force another read.
- In the abort step of ``full_motion_steps`` a ray that may skip the record, because a closer hit can cull a
  box on its path, may return its model result or ABORTED. In seeds 1 and 2, 17 of the 64 rays sent before
  the abort were of this kind, and 17 of the 18 rays under neither rule returned HIT.
- The simulator prints at most 100 violations of one ``unique`` or ``priority`` statement in a run. A statement
  that reaches the cap during reset fails the run, because its later violations would go unseen. A bench
  without the reset mark has every violation counted, including those during its reset.
- The runner reads a log after its run ends. Violations do not count towards ``TEST_ERROR_LIMIT``, so a run
  that violates a statement in every cycle is not stopped early, although the cap bounds what it prints.

Tests of quantized triangle leaves
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of quantized leaves (``dv/top/tb_qtri_tests.svh``) run scenes that the generator builds with
``--quantized``, and three small trees that the testbench writes itself. The root of each tree is a box node
over a leaf of eight triangles in two quantized lines. The four triangles of a line span one triangle of
the xy plane at two depths, two flat and two slanting between them, so that a ray along z meets all four.
In tree A every triangle is opaque and the primitive indices of line 0 wrap past 2^32. In tree B every
triangle of line 0 names vertex 6 or 7. Tree C puts an FP32 record, which a ray along z reaches first, beside
the leaf of tree A. Before its traffic each test walks the scene and prints its quantized leaves by count,
the FP32 leaves, the opacity of the quantized triangles, the indices that wrap or name vertex 6 or 7, and the
instances that force opacity over quantized leaves.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Requirement, invariant or corner case
   * - ``full_qtri``
     - The mixed scene with FP32 and quantized leaves. It must hold quantized leaves of every count from 1
       to 8, FP32 leaves, opaque and non-opaque quantized triangles, triangles whose primitive index wraps
       and triangles that name vertex 6 or 7, and instances with FORCE_OPAQUE and with FORCE_NON_OPAQUE over
       quantized leaves. The model is compared with the float64 hit list on
       every ray (99% agreement, ``t`` within a relative 1e-4). Then the scene's rays run on four contexts
       with backpressure everywhere, 2% invalid and verdicts after 1 to 80 cycles, and three more times
       with the ray's FORCE_OPAQUE, FORCE_NON_OPAQUE and both added. There must be at least one candidate
       and one closest hit on a quantized triangle, and every verdict must be taken within 41 cycles
     - Closest hit bit for bit with mixed leaves; leaf counts 1 to 8; per-triangle OPAQUE bits under the
       instance's and the ray's force flags; candidates and verdicts; the verdict bound
   * - ``full_qtri_errors``
     - One ray alone on a context that has just committed to tree A, with one SLVERR, then one DECERR, on
       line 1 of the leaf after the model's hits on line 0. Then tree C with one DECERR, then one SLVERR,
       on line 0 after the hit on the FP32 record. The ray must return FAULT, the line of the earlier steps
       must be read and answered before the failing read, and the fault record must hold FILL, the
       response given, the failed line's address and a count of one. Last, the mixed scene with random
       errors on line reads, refills and spills, with every failed line read matched to a FAULT as in
       ``full_errors``
     - A fill error on either line of a two-line leaf after hits on earlier steps
   * - ``full_qtri_commit``
     - One ray with FORCE_NON_OPAQUE alone on a context that has just committed to tree A waits with its
       verdict held on triangle 0 (primitive 0xFFFFFFFE). Line 0 must have been read once without error and
       line 1 not at all. The context commits and the verdict goes, and line 0 must be read again after the
       commit. Without an error the ray returns the model's result. With an SLVERR or a DECERR on that read
       it returns FAULT and the record names line 0. The same runs on tree B, where the ray waits on
       triangle 4 of line 1 and line 0 must not be read again after the commit. Then eight rays wait for
       verdicts on tree A when their context is aborted: each must return ABORTED within 776 + 280 + 256
       cycles of the ABORT write, the late verdicts are discarded, and eight more rays run. Last, 256 scene
       rays on every context
     - A commit between two steps of one quantized line; an abort while rays await verdicts on a quantized
       triangle
   * - ``full_qtri_edges``
     - The edge scene with every leaf quantized (no FP32 leaf may remain). Every ray that float64 hits
       through a shared edge or vertex must return HIT. The signed-zero and denormal directions of
       ``full_zero_dirs`` follow
     - Rays aimed at shared edges of a closed mesh whose triangles lie in different leaves never miss;
       directions with signed zero or denormal components
   * - ``full_qtri_reset``
     - ``full_reset`` on the small team scene quantized throughout, then two resets while eight rays of
       every context wait for held verdicts on a quantized triangle of tree A. After the last reset every
       context sends rays to tree A and then 256 scene rays
     - Reset in mid-traffic
   * - ``full_qtri_load``
     - ``full_abort_load`` on the non-opaque scene quantized throughout
     - The verdict bound under quantized leaf traffic; an abort while rays await verdicts

These tests are weaker than the rules in some ways:

- The ports do not show which kind of leaf a triangle came from. A candidate or hit counts as quantized when
  its primitive index belongs to a quantized triangle of the scene and to no FP32 record.
- The commit and error steps tie line reads to a ray only by running that ray alone, on a context whose
  lines a commit has just dropped, with the other contexts idle, as the motion tests do.
- The checks that line 1 is not read while the ray waits for its verdict on line 0, and that line 0 is not
  read again on tree B, rest on two rules of the interface specification: a ray waits for its verdict
  before its next step, and the steps of a leaf go in triangle order.
- ``full_qtri_reset`` and ``full_qtri_load`` reuse the bodies of the FP32 tests. Their deep-tree and
  outside rays meet no quantized leaf, and the resets of ``full_reset`` found no verdict pending in the runs
  that were read, which is why ``full_qtri_reset`` adds its own resets with verdicts held.
- No cover point of the top level names quantized leaves, because nothing at the top's ports tells a
  quantized triangle from an FP32 one.

Results
~~~~~~~

These figures come from one run of ``make test`` on the seeds in ``dv/top/tests.mk``, in which all 193 runs
of the 89 tests passed.

.. list-table::
   :header-rows: 1

   * - Result (``make test`` target)
     - Value
   * - Model loopback (``bfm_loop``)
     - 3 of 3 runs passed
   * - Intake stall cycles around each of eight commits, sort-only and full build (``sort_commit``,
       ``full_commit``)
     - 0 on every seed (target 0)
   * - First new-epoch ray of the committing context after the COMMIT write (``sort_commit``,
       ``full_commit``)
     - at most 3 cycles in the sort-only build, 2 in the full build (target 8). On commit ``0bebdf6`` the
       full build gives at most 3 (2 for context 0, 3 for contexts 1 to 3, seeds 1 and 2)
   * - Commit from 4 to 15 cycles after the last ray of a threshold packet (``full_commit``)
     - every packet ray returned its old-epoch result
   * - Packet write after the age limit, write port free (``sort_age``)
     - at most 24 cycles (target 40)
   * - Age overshoot with every slot busy, the store full and short limits on four contexts
       (``full_age_load``, bin checker)
     - 3 cycles on both seeds (target 40)
   * - Age release of one context while another is aborted with open lists (``full_abort_age``)
     - at most 23 cycles after the limit, read by polling; the bin checker measures 3 (target 40)
   * - Resets on every port, sort-only and full build (``sort_reset``, ``full_reset``)
     - 3 of 3 runs passed in each build; 18 resets of 10 to 24 cycles in the full build, some with verdicts
       pending or an abort busy
   * - Fill errors (``full_errors``)
     - SLVERR recorded as SLVERR and DECERR as DECERR, with the failing root's address
   * - Failed line reads, each matched to a FAULT of a ray whose traversal may read the line
       (``full_errors``)
     - 7 reads of the failing roots and 9 random ones, which ended 10 rays with FAULT
   * - Line reads of context 1's tree while context 0 commits twice (``full_cache_ctx``)
     - 0 (target 0), and no intake stall on context 1
   * - Aborted rays that waited for verdicts, from the ABORT write to the result (``full_abort_verdict``)
     - 12 rays on each seed, at most 46 cycles (bound 776 + 280 + 256 from the specification), every late
       verdict discarded
   * - Stack spills and refills of 64 rays on the deep tree (``full_spill``)
     - 448 and 448
   * - Box tester busy over 20,000 cycles, at least 824 rays open (``full_perf_box``)
     - 79.7% (target 75%), 85.1% before the bin manager grouped the released packets of a bin
   * - Release chains, Markov mean beside rays accepted and not yet written (``sort_age`` seed 1)
     - 0.1 beside 10.4 rays; the measurement includes rays in open lists
   * - Intake queue, Markov mean (``sort_age`` seed 1)
     - 0.00 rays with no stall cycle, 0.000 rays held at the port
   * - Worst verdict wait at the port, and owed verdicts let go inside a run of results taken in every
       cycle (``full_abort_load``, seeds 1 and 2)
     - 7 and 9 cycles (bound 41), in runs of up to 136 and 133 results
   * - Aborted rays that waited for verdicts, from the ABORT write to the result, under the same load
       (``full_abort_load``)
     - at most 128 and 126 cycles (bound 776 + 280 + 256)
   * - Covered rays that a flush missed (``sort_flush_intake``, ``full_flush_intake``)
     - none of 235 to 244 covered rays on each seed of both builds. With 10 rays in front of the full store,
       FLUSH_BUSY read set for the 1,000 cycles that the store stayed full
   * - Commits that fired while their packet was written to the ring (``sort_commit_issue``)
     - 12 and 13 of 20, every entry with the epoch and bin of its rays
   * - Open lists at a commit and an abort (``sort_open_lists``, ``full_open_lists``)
     - the packet drained 16 cycles after the commit by polling in both builds; its rays returned 2,130
       and 2,143 cycles after the commit in the full build, on an idle block with a 60 to 200 cycle memory
   * - Late spill errors (``full_spill_late``)
     - 64 spill errors, 16 of them after the last spilling ray had returned; no FAULT on context 1, and a
       count of 64 in the record of context 0
   * - Spine rays beside the team scene, intake to result (``full_deep_load``, seeds 1 to 3)
     - at most 18,233 cycles (bound of the interface specification with the testbench's allowances
       263,837 to 277,177 cycles, *L* 245 to 274 cycles); six refills answered SLVERR on seeds 1 and 2 and
       ended six rays with FAULT
   * - Packets larger than QUOTA, from the last ray's intake or the QUOTA write to the last result
       (``full_quota_small``, seeds 1 and 2)
     - at most 360 cycles (bound 4,606) for 8 rays at QUOTA 4, 16 rays at QUOTA 15 and 8 rays raised from
       QUOTA 0 to 1; no result, AXI read or change of INFLIGHT in 2,000 cycles at QUOTA 0

The rows of ``full_abort_load``, ``sort_flush_intake``, ``full_flush_intake``, ``full_abort_age``,
``sort_commit_issue``, ``full_spill_late``, ``sort_open_lists``, ``full_open_lists``, ``full_deep_load``,
``full_quota_small``, ``sort_reset``, ``full_reset`` and ``full_errors`` come from runs of those tests
alone (``make test TESTS=...``), not from the run above. All but ``full_deep_load`` were run on the present
design.

Three failures of earlier runs came from the testbench. ``queue_scene`` read rays past the end of the scene's
queue, which gives rays whose bits are unknown, and sent them; the testbench now refuses such a request and
fails a run in which ``ray_data`` or ``verdict_data`` holds an unknown bit while its valid is high.
``full_reset`` counted a verdict taken in the cycle before a reset as one held through it. ``full_errors``
counted a ray accepted in the cycle its commit fired, which keeps the old root by the specification, as one
that should fault.

Deep-tree rays are slow. In a diagnostic run of ``full_reset`` with no reset, the 48 rays of context 3 on the
deep tree of ``full_spill`` were still open 10,000 cycles after every other ray had returned, and
``full_reset`` keeps these rays out of its last round. ``full_deep_load`` bounds the return of such rays, but
its bound holds with 255 slots ahead at every queue and allows for the node cache's time, so it catches a ray
that starves, not a slow one. In its runs the last spine ray returned 6,100 to 8,300 cycles after the last
scene ray.

The bin checker prints the worst age overshoot since the last reset at the end of every run.

A verdict held through reset is taken one cycle after ``ray_ready`` rises, which is the latest that the
specification allows (Reset and initialization), and ``full_reset`` fails a later one.

The sort-only testbench compiles every unit of the full build, because the performance probes in
``tb_full_perf.svh`` name the traversal units, which the sort-only top does not instantiate.

Performance
-----------

Two targets of the specification are measured at the top level with a fixed 100-cycle memory (every burst
answered 100 cycles after its address, no ready or valid gaps) and the hit port always ready. The tests print
the figures below, and ``perf_sort`` and ``full_perf_box`` fail when their target is missed.

Sorting workload
~~~~~~~~~~~~~~~~

The sorting target is about reuse of the 32 KB node cache in steady state, so the workload must read far more
lines than the scene holds. It stands for one pass of diffuse bounce rays from a shader core, at the pixel
footprint of the product's frame:

- The scene is the team scene at the generator's defaults: a closed room of 80 x 30 x 80 units with 25
  instances of two spheres and a cube grid, 6,913 lines (432 KB, 13.5 times the cache).
- The camera stands at (0, 20, -36) and looks at (0, 2, 0). Its vertical field of view has a half-angle
  tangent of 0.6, and the frame has 1,920 x 1,080 square pixels, the frame of a flagship phone for which the
  store's 1,024 rays and 64 bins were sized.
- Only the 64 x 64 pixel region at the centre of the frame is traced (pixels 928 to 991 across and 508 to
  571 down). Its primary rays are traced in 8 x 4 pixel tiles, one warp of 32 rays each, and the room is
  closed, so every primary ray hits. 2,702 of them hit the sphere of instance 112, 1,336 the floor behind
  and in front of it, and 58 instance 107.
- Every primary hit sends four cosine-distributed diffuse rays (four samples a pixel). A shader core issues
  them warp by warp: the 32 pixels of a tile trace their first sample, then their second, and so on, and
  the tiles of the region follow in image order. That gives 16,384 bounce rays.
- Only the bounce rays are sent, on context 0, in that order and in warps of 32. The primary rays are not
  part of the measurement, because they already arrive coherent in tile order.

The region was fixed before the first run and is not moved. A window of 1,024 bounce rays, the store's
size, comes from one tile row of the region (64 x 4 pixels), and its origins lie within about 3.4 x 3.5 x
7.8 units of the room in the generated rays. The depth across is the floor seen past the sphere's edge.

The whole-frame thumbnail is the earlier workload and stays as a second row. It is the same scene, camera
pose and field of view with a 64 x 64 pixel frame over the whole room, traced whole, so a pixel covers about
17 times more of the room on each axis and a window of 256 pixels spans a whole tile row of the room.

.. list-table::
   :header-rows: 1

   * - Workload
     - Make target
     - Scene generator options
   * - 1,920 x 1,080 frame, centre 64 x 64 pixels (the measurement)
     - ``make perf``
     - ``--frame 1920x1080 --region 64 --bounces 4``
   * - Tuning region, left (pixels 448 to 511 across, 508 to 571 down)
     - ``make perf PERF_WORKLOAD=tune_left``
     - ``--frame 1920x1080 --region 64 --region-at 448x508 --bounces 4``
   * - Tuning region, right (pixels 1,408 to 1,471 across, 508 to 571 down)
     - ``make perf PERF_WORKLOAD=tune_right``
     - ``--frame 1920x1080 --region 64 --region-at 1408x508 --bounces 4``
   * - Whole-frame thumbnail, 64 x 64 pixels
     - ``make perf PERF_WORKLOAD=thumbnail``
     - ``--image 64 --bounces 4``
   * - 1,920 x 1,080 frame, centre 64 x 64 pixels, every triangle leaf quantized (diagnostic)
     - ``make perf PERF_WORKLOAD=frame_qtri``
     - ``--frame 1920x1080 --region 64 --bounces 4 --quantized all``

The quantized frame has the rays of the frame and the shape of its tree, with every triangle leaf stored as
quantized lines. Its vertices lie on the grids of the quantized BLASes, so 51 of its 1,448 box nodes have a
plane one step away from the frame's, and its primitive indices differ from the frame's. Its run (test ``perf_qtri``) prints the same figures and, for each mode, the reads of quantized triangle lines and the reads
per quantized line read. The sorting target applies to the FP32 frame, so a cut below it does not fail this
run.

The driver's setting is chosen on two tuning regions of the same frame, the 64 x 64 pixel squares centred
in its left and right halves on the rows of the centre region. They were named before any run on them and
do not overlap the centre region. The scene and the rays of the centre region are the same with or without
them, because the generator draws the scene first and the rays of the traced region only.

The context is programmed as a driver would program it for diffuse bounce rays and for the 64 bins that it
owns. The setting below was chosen on the two tuning regions alone (see Choosing the setting) and committed
before the one measurement run on the centre region. The centre region was not used to choose it. A run of
the thumbnail now uses the same setting, and the thumbnail figures below are of the earlier one.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Scene bounds
     - The scene's bounds, from ``scene.txt``
     - The hash mask keeps no origin bit, so the bounds do not reach the key
   * - Grid bits
     - 2 on every axis
     - Likewise. The grid is left at the coarsest value that the register allows.
   * - Hash mask
     - 0x01F000 (octant and face)
     - The best sorted cut on both tuning regions, or within 0.1 points of it, and a presorted cut within
       0.3 points of the best. Its five bits fold onto no other bit, so a bin holds one octant and one
       dominant axis, and the key fills 32 of the 64 bins.
   * - Bin range
     - Base 0, 64 bins
     - The whole range goes to the one context
   * - Release threshold
     - 16
     - Full packets. Threshold 8 gave a cut lower by 0.3 and 0.4 points on the two tuning regions.
   * - Age limit
     - 65,535 cycles, the largest
     - Lists are released mostly by their threshold, and the end of the pass is flushed. Limits of 8,192
       and 2,048 cycles raised the cut by at most 0.1 points on one region and lowered it on the other.
   * - Store high watermark
     - 896 rays, the reset value
     -

The measurements before used the same setting with the hash mask 0x1FF000 (octant, face, u and v), which
spends the key on direction alone at a finer step. Its fold puts u bit 1 and v onto the octant, so a bin
holds cells of one face and one u bit 0 from up to eight octants. That setting was fixed before the first
run of the frame workload, and its rows stay below beside the measurement.

The sorted and the bypassed run send the same rays in the same intake order. The sorted run programs the
table above, and the bypassed run the same with the bypass bit set, so that every ray of the context goes to
one bin in arrival order. The figure compared with the target is one minus the ratio of the node-line reads of the two runs.

The test flushes context 0 once the last ray has been sent, and flushes again whenever 2,000 cycles pass
without a result. A ray that is still in the intake queue when the flush takes effect joins a list after it,
and that list waits for its age limit, so a single flush does not end the pass. ``full_perf_sort`` met this
with five rays in its bypassed run.

For each run the test prints:

.. list-table::
   :header-rows: 1

   * - Figure
     - Source
   * - Node-line reads
     - AXI reads with an ID below 32, as the memory model saw them, which must equal PERF_4
   * - Distinct lines read, the compulsory floor
     - Line addresses of those reads
   * - Reads of a line read before, by the time since its previous read
     - The same reads, in three ranges (under 1,000, 1,000 to 10,000, and over 10,000 cycles)
   * - Reads of the lines read 20 or more times, and of the TLAS root line
     - The same reads, counted per line
   * - Cache hit rate
     - PERF_7 over PERF_7 plus PERF_8
   * - Packets and their mean size
     - PERF_3, and the valid rays accepted (PERF_0) over it
   * - Releases by reason, with the mean rays a release
     - The release ports of the bin manager
   * - Lookups that follow a lookup of the same line on their bank
     - The cache's lookup ports, at the TLAS root and elsewhere
   * - Of those, the lookups from the same packet as the one before, and the lookups of any line that
       follow one of the same packet
     - The cache's lookup ports and the release ports of the bin manager
   * - Bins of the sorted setting among every 256 results, results that follow one of the same bin, and
       the mean time from intake to result
     - The intake and hit ports, with the model's bin of each ray under the sorted setting
   * - Cycles and rays a cycle
     - The testbench

Two diagnostics show where node reads are lost. They are options of the test, and ``make perf`` and
``full_perf_sort`` set both.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Diagnostic
   * - ``+perf_presort``
     - A third run sends the same rays with the bypass bit set, in an order sorted outside the design. The
       rays are cut into windows of 1,024 arrivals, the store's size, and each window is grouped by the
       model's bin under the sorted setting. A bin keeps its rays in arrival order, and the bins of a window
       follow each other in the order of their first ray. Its cut against the bypassed run is the cut that
       the key alone allows, without the release rules, the admission and the issue order of the design.
   * - ``+perf_levels``
     - Every run also splits its node-line reads by the level in the scene's tree of the line read. The
       levels come from a walk of the scene image from the TLAS root: TLAS nodes and instance records (the
       room's own nodes included, because the room lies in the TLAS), BLAS levels 0 and 1, BLAS level 2 and
       below, and triangle records. A read of a line outside the tree fails the test.
   * - ``+perf_replay=fill``, ``first`` or ``grouped``
     - A further run sends, with the bypass bit set, the model's lists of the sorted setting as the
       specification's release rule forms them with threshold releases alone: each list holds the next
       threshold rays of its bin in arrival order. With ``fill`` a list goes as soon as it is full, which
       is the order of the design's threshold releases. With ``first`` the full lists follow the order of
       their first ray. With ``grouped`` the full lists whose first ray lies in one window of 1,024
       arrivals go bin by bin, in the order of each bin's first list, as the presorted run does with its
       rays. The lists still open at the end follow, in the order of their first ray. A replay in fill
       order that reads what the sorted run reads shows that the admission, the issue order and the cache
       add nothing to the loss of the release rule.

The packet of a lookup is found without a new probe into the design. The testbench already watches the
cache's lookup ports (``port_data``) and the bin manager's release ports, and it takes the slot from the
lookup's own ``slot`` field. A ray's first lookup, and its only one of the TLAS root line, starts the ray in
its slot, and packets enter traversal whole and in the order of their releases, so the n-th root lookup
belongs to the n-th released ray. The slot keeps that packet until its next root lookup. A lookup with no
packet, or a count of root lookups other than the rays and packets accepted, fails the test. Note that the
figure takes the interleaving of packets at admission as the design's own. It cannot see two packets whose
root lookups are mixed, which would show as fewer root lookups after one of their own packet.

For runs other than the measurement, ``+perf_hash_mask=HEX``, ``+perf_grid=N``, ``+perf_threshold=N``,
``+perf_age=N`` and ``+perf_bounds=scene`` or ``hits`` replace the hash mask, the grid bits, the release
threshold, the age limit and the scene bounds of the setting, for example
``make perf BUILD=build/diag perf_sort_ARGS="-GBUILD_SEL=0 +test=full_perf_sort +perf_levels
+perf_threshold=8 +scene=build/diag/tb/perf_sort/scene"``. With ``hits`` the grid spans the bounds of the
pass's bounce-ray origins, which a driver can take from the hit points of its primary pass, and an axis
without extent gets a reciprocal of zero.

``+perf_sweep=FILE`` runs many settings in one simulation, in place of the sorted, bypassed and presorted
runs. Each line of the file holds a mode (``bypass``, ``presort``, ``sorted``, or ``fill``, ``first`` or
``grouped`` for the replays), the threshold, the hash mask in hex, the grid bits, the bounds (``scene`` or
``hits``) and the age limit, for example ``presort 16 01f000 2 scene 65535``. Every run prints one line
that starts with ``sweep``, with its reads, its cut against the last bypassed run of the same threshold
and its reads by level. The runs follow each other in one simulation, so each one starts from the random
state that the runs before it left (see Grouped release order).

The measurement runs for about 1,200,000 cycles with the presorted run, which took 8 minutes of wall-clock
time beside two other runs of the same length, so it is its own make target, ``make perf`` (test ``perf_sort``), outside
``make test``. ``full_perf_sort`` in ``make test`` runs the same sequence on the small team scene with two
bounce rays a hit, checks every result, the counters and the release accounting, and prints the same
figures, but does not check the target.

Choosing the setting
~~~~~~~~~~~~~~~~~~~~

The driver's setting was chosen on the two tuning regions, ``make perf PERF_WORKLOAD=tune_left`` and
``tune_right`` with ``+perf_sweep``. Every figure of this section is a diagnostic of a tuning region, not
the measurement, and the centre region was not run while the setting was chosen.

The presorted diagnostic came first, because it gives the cut that a key allows in the store's window
before the release rules act, and it needs no sorted run. It was run over the scene's bounds and the
bounds of the pass's hit points, grid bits 2 to 4 and hash masks whose bits fold onto no other bit, that
is, at most one key bit for each of the six bin bits. Grid bit *n* below is bit *n* of the 4-bit cell
``Q`` of an axis (interface specification, Sort key), so bit 3 halves the bounds. The hit points of the
left region all lie on the floor (y from 0.001 to 0.001), and those of the right region reach objects up to
y = 7.0. The cut is against the bypassed run of the same simulation, which read 42,985 lines on the left
region and 36,284 on the right. The rows of 0x00F000 and 0x0BD000 ran in a simulation without a bypassed
run and are cut against those figures.

.. list-table::
   :header-rows: 1

   * - Hash mask, threshold 16 (presorted, diagnostic)
     - Bounds, grid bits
     - Left region, reads and cut
     - Right region, reads and cut
   * - 0x1FF000 (octant, face, u and v, folded), the earlier setting
     - Scene, 2
     - 33,832, 21.3%
     - 32,756, 9.7%
   * - 0x01F000 (octant and face)
     - Scene, 2
     - 28,286, 34.2%
     - 28,865, 20.4%
   * - 0x01D000 (octant x and z, face)
     - Scene, 2
     - 28,292, 34.2%
     - 28,761, 20.7%
   * - 0x00F000 (octant, face bit 0)
     - Scene, 2
     - 28,284, 34.2%
     - 28,856, 20.5%
   * - 0x03F000 (octant, face, u bit 0)
     - Scene, 2
     - 30,860, 28.2%
     - 30,507, 15.9%
   * - 0x0BD000 (octant x and z, face, u bit 0, v bit 0)
     - Scene, 2
     - 33,335, 22.4%
     - 32,249, 11.1%
   * - 0x007000 (octant)
     - Scene, 2
     - 28,971, 32.6%
     - 29,136, 19.7%
   * - 0x005000 (octant x and z)
     - Scene, 2
     - not run
     - 29,460, 18.8%
   * - 0x007E00 (octant, grid bit 3 of each axis)
     - Scene, 2
     - 29,001, 32.5%
     - 30,398, 16.2%
   * - 0x00003F (grid bits 1 and 0 of each axis)
     - Scene, 4
     - 42,870, 0.3%
     - 35,956, 0.9%
   * - 0x007E00 (octant, grid bit 3 of each axis)
     - Hit points, 2
     - 32,958, 23.3%
     - 29,718, 18.1%
   * - 0x000FC0 (grid bits 3 and 2 of each axis)
     - Hit points, 2
     - 42,984, 0.0%
     - 36,040, 0.7%
   * - 0x01F800 (octant, face, grid bit 3 of x)
     - Hit points, 2
     - 32,830, 23.6%
     - 29,165, 19.6%
   * - 0x01B900 (octant x and y, face, grid bits 3 and 2 of x)
     - Hit points, 2
     - 37,067, 13.8%
     - 31,224, 13.9%
   * - 0x01F020 (octant, face, grid bit 1 of x)
     - Hit points, 3
     - 35,471, 17.5%
     - 32,963, 9.2%
   * - 0x0381C0 (face, u bit 0, grid bit 2 of each axis)
     - Hit points, 2
     - 37,449, 12.9%
     - 32,332, 10.9%
   * - 0x007038 (octant, grid bit 1 of each axis)
     - Hit points, 3
     - 37,544, 12.7%
     - 33,919, 6.5%
   * - 0x007038
     - Hit points, 4
     - 37,552, 12.6%
     - 33,877, 6.6%
   * - 0x038007 (face, u bit 0, grid bit 0 of each axis)
     - Hit points, 4
     - 39,125, 9.0%
     - 35,322, 2.7%
   * - 0x00003F (grid bits 1 and 0 of each axis)
     - Hit points, 4
     - 43,706, -1.7%
     - 36,276, 0.0%

No mask with an origin bit did as well as the direction masks, over either bounds and at every grid size,
and an origin bit added to a direction mask lowered its cut (0x01F800 against 0x01F000, 0x007E00 against
0x007000). The rays of a window arrive tile by tile and a bin keeps them in arrival order, so a packet of
one direction already takes its rays from neighbouring pixels. An origin bit over the hit points splits the
window along the tile row, which the arrival order already does (0x000FC0 reads what the bypassed run
reads), and a finer one splits the rays of one tile among bins. Over the scene's bounds at 2 grid bits a
region spans one or two cells of each axis, so the origin bits of 0x007E00 add little to the octant. Of the
direction keys, the masks that keep the octant and the face, or its low bit, come first. A finer direction
step (u bit 0, or u and v folded onto the octant) loses more than a coarser one (octant alone, or octant x
and z). Octant y adds nothing on the left region, whose rays all leave the floor upward.

The best masks then went through the design, with one origin mask and one finer direction mask beside
them, each against the bypassed run of its own threshold (42,985 and 42,901 reads on the left region and
36,284 and 36,223 on the right for thresholds 16 and 8). The bypassed runs shared a simulation with the
runs of the masks 0x1FF000, 0x01F000, 0x01D000 and 0x007000, and the rows of 0x00F000, 0x0BD000 and
0x01F800 ran in simulations without one.

.. list-table::
   :header-rows: 1

   * - Hash mask (sorted by the design, diagnostic)
     - Threshold, age limit
     - Left region, reads and cut
     - Right region, reads and cut
   * - 0x1FF000, the earlier setting
     - 16, 65,535
     - 33,140, 22.9%
     - 32,567, 10.2%
   * - 0x01F000
     - 16, 65,535
     - 27,824, 35.3%
     - 28,322, 21.9%
   * - 0x01F000
     - 16, 8,192
     - 27,780, 35.4%
     - 28,682, 21.0%
   * - 0x01F000
     - 16, 2,048
     - 27,833, 35.2%
     - 28,460, 21.6%
   * - 0x01F000
     - 8, 65,535
     - 27,891, 35.0%
     - 28,452, 21.5%
   * - 0x01D000
     - 16, 65,535
     - 27,815, 35.3%
     - 28,439, 21.6%
   * - 0x01D000
     - 8, 65,535
     - 27,906, 35.0%
     - 28,291, 21.9%
   * - 0x007000
     - 16, 65,535
     - 28,117, 34.6%
     - 28,852, 20.5%
   * - 0x007000
     - 8, 65,535
     - 28,578, 33.4%
     - 29,154, 19.5%
   * - 0x00F000
     - 16, 65,535
     - 28,225, 34.3%
     - 28,809, 20.6%
   * - 0x0BD000
     - 16, 65,535
     - 33,202, 22.8%
     - 31,644, 12.8%
   * - 0x01F800 over the hit points, 2 grid bits
     - 16, 65,535
     - 31,947, 25.7%
     - 28,804, 20.6%

With the grouped release order the design reads no more than the presorted order on either region (35.3%
against 34.2% and 21.9% against 20.4% for 0x01F000). The mask 0x01F000 with threshold 16 and the largest
age limit gave the best cut on both regions, or one within 0.1 points of it, so it is the setting. It
reaches the target on the left region and misses it on the right one, whose hit points lie on objects as
well as on the floor.

The best presorted cut seen on the tuning regions, the cut that the key allows in the store's window, is
34.2% on the left region (0x01F000, 0x01D000 and 0x00F000) and 20.7% on the right one (0x01D000). Within
1,024 arrivals no mask tried allows 30% on the right region.

The runs are listed in ``dv/tests/cases/perf_tuning.txt``, and you run them on a region with, for example,
``make perf PERF_WORKLOAD=tune_left perf_sort_ARGS="-GBUILD_SEL=0 +test=full_perf_sort +perf_levels
+max_cycles=100000000 +scene=build/tb/perf_sort/scene +perf_sweep=dv/tests/cases/perf_tuning.txt"``. The
figures above came from several simulations that ran the lines in other groups and orders. Each run starts
from the random state that the runs before it left, which moves its reads by a few tens (see Grouped release
order), about 0.1 points of cut. The list as a whole was not run in one simulation.

Note that this document already held diagnostics of the centre region with the masks 0x01F000 and
0x03F000, run after the earlier measurement on the design before the grouped release order (see Other
settings on the frame). The choice rests on the figures of this section alone.

Sorting results
~~~~~~~~~~~~~~~

The measurement is one run of ``make perf`` (test ``perf_sort``, seed 1) on the centre region, made once
after the setting chosen on the tuning regions had been committed. Sorting reads 14.9% fewer node lines than
the arrival order (39,749 against 46,701), so the target of a 30% cut is missed. The same rays presorted by
the model's bin in windows of 1,024 read 15.1% fewer (39,670). That is the cut that the key allows in the
store's window, and the design comes within 0.2 points of it. The three runs read the same 5,631 distinct
lines, 12.1% of the bypassed reads.

That run used the RTL of commit ``e8a7e58``. On the RTL of commit ``e912f0c``, with the release chains'
link writes registered and motion blur added, the same run gives 14.7% (39,791 against 46,671), and the
presorted rays again 15.1% (39,641).

.. list-table::
   :header-rows: 1

   * - Setting, frame (``make perf``, ``perf_sort``)
     - Sorted reads
     - Bypassed reads
     - Presorted reads
     - Cut, presorted cut (target at least 30%)
   * - Hash mask 0x01F000, chosen on the tuning regions, the measurement
     - 39,749
     - 46,701
     - 39,670
     - 14.9%, 15.1%
   * - Hash mask 0x1FF000, the earlier setting, grouped release order
     - 48,641
     - 46,650
     - 47,559
     - -4.3%, -1.9%
   * - Hash mask 0x1FF000, the earlier setting, release order before
     - 50,314
     - 46,688
     - 47,513
     - -7.8%, -1.8%

.. list-table::
   :header-rows: 1

   * - Figure, frame, hash mask 0x01F000 (``make perf``, ``perf_sort``)
     - Sorted
     - Bypassed
     - Presorted, bypassed
   * - Lines read again after under 1,000, 1,000 to 10,000 and over 10,000 cycles
     - 162, 7,486, 26,470
     - 276, 14,088, 26,706
     - 169, 7,152, 26,718
   * - Lines read 20 or more times, and their reads
     - 295, 7,223
     - 605, 17,856
     - 275, 6,868
   * - Reads of the TLAS root line
     - 34
     - 46
     - 35
   * - Cache hit rate of new lookups
     - 84.8%
     - 84.9%
     - 84.3%
   * - Packets, mean rays a packet
     - 1,048, 15.63
     - 1,029, 15.92
     - 1,029, 15.92
   * - Releases by threshold, by age, by flush (mean rays)
     - 1,010 (16.00), 12 (6.50), 26 (5.62)
     - 1,023 (16.00), 0, 6 (2.67)
     - 1,023 (16.00), 0, 6 (2.67)
   * - Root lookups after one of the same line on their bank, and of those from the same packet
     - 9,172 of 16,384, 98.2%
     - 9,274 of 16,384, 100.0%
     - 9,531 of 16,384, 99.9%
   * - Other lookups after one of the same line on their bank, and of those from the same packet
     - 65,762 of 350,839, 91.1%
     - 65,085 of 350,839, 94.3%
     - 67,810 of 350,839, 91.1%
   * - Lookups after one of the same packet on their bank, any line
     - 36.5%
     - 38.0%
     - 37.2%
   * - Bins of the sorted setting in every 256 results
     - 6.8
     - 16.2
     - 7.4
   * - Results after one of the same bin
     - 13,483
     - 2,078
     - 13,674
   * - Mean cycles from intake to result
     - 25,222
     - 25,222
     - 25,497
   * - Rays a cycle
     - 0.042
     - 0.042
     - 0.041

.. list-table::
   :header-rows: 1

   * - Level, frame, hash mask 0x01F000 (``make perf``, ``perf_sort``)
     - Distinct lines
     - Sorted
     - Bypassed
     - Presorted
     - Cut sorted, presorted
   * - TLAS nodes and instance records
     - 753
     - 7,957
     - 11,722
     - 8,164
     - 32.1%, 30.4%
   * - BLAS levels 0 and 1
     - 15
     - 377
     - 439
     - 407
     - 14.1%, 7.3%
   * - BLAS level 2 and below
     - 582
     - 6,612
     - 6,854
     - 6,629
     - 3.5%, 3.3%
   * - Triangle records
     - 4,281
     - 24,803
     - 27,686
     - 24,470
     - 10.4%, 11.6%

The key of octant and face cuts the TLAS reads by a third and the lower BLAS levels and the triangle
records, 62% of the sorted reads, by 3.5% and 10.4%. The design reads 0.2 points more than the presorted
order, well within the two points that would call for the replays, so they were not run, and the target is
missed in the key rather than in the release rules, the admission or the cache. The key
itself allows 15.1% in the store's window on this region, against 34.2% on the left tuning region, whose
hit points all lie on the floor, and 20.7% on the right one. Most primary rays of the centre region hit the
sphere of instance 112, whose bounce rays leave in every octant, but how much of the gap that explains was
not examined. The sorted run releases 12 lists of rare keys by age after 65,535 cycles and flushes 26 at
the end of the pass. Note that both the sorted and the bypassed run take 25,222 cycles on average from
intake to result. Nearly equal times are expected where the store and the slots stay full in both runs at
nearly the same rate, but the match to the cycle was not looked into.

The figures below come from ``make perf`` (test ``perf_sort``, seed 1) on the frame workload with the earlier
setting (hash mask 0x1FF000), on the design before its drain grouped released packets by bin (see Grouped
release order for the figures of the grouped order). Sorting reads 7.8% more node lines than the arrival order (50,314 against
46,688), so the target of a 30% cut is missed. The same rays grouped by the model's bin in windows of 1,024
read 1.8% more (47,513), so the key of this setting allows no cut either. The three runs read the same 5,631
distinct lines, 12.1% of the bypassed reads.

.. list-table::
   :header-rows: 1

   * - Workload (``make perf``, ``perf_sort``)
     - Sorted reads
     - Bypassed reads
     - Presorted reads
     - Cut, presorted cut (target at least 30%)
   * - 1,920 x 1,080 frame, centre 64 x 64 pixels (``make perf``), the measurement
     - 50,314
     - 46,688
     - 47,513
     - -7.8%, -1.8%
   * - Whole-frame thumbnail (``make perf`` before the workload moved to the frame)
     - 54,141
     - 48,971
     - 53,193
     - -10.6%, -8.6%
   * - Whole-frame thumbnail, run again with this testbench (``make perf PERF_WORKLOAD=thumbnail``)
     - 54,063
     - 48,937
     - 53,190
     - -10.5%, -8.7%

The second run of the thumbnail is a diagnostic. Its reads differ from the earlier measurement by up to 78.
The cause was not looked for.

.. list-table::
   :header-rows: 1

   * - Figure, frame (``make perf``, ``perf_sort``)
     - Sorted
     - Bypassed
     - Presorted, bypassed
   * - Node-line reads
     - 50,314
     - 46,688
     - 47,513
   * - Lines read again after under 1,000, 1,000 to 10,000 and over 10,000 cycles
     - 332, 16,694, 27,657
     - 265, 14,110, 26,682
     - 372, 14,950, 26,560
   * - Lines read 20 or more times, and their reads
     - 648, 19,526
     - 608, 17,888
     - 562, 16,452
   * - Reads of the TLAS root line
     - 52
     - 46
     - 56
   * - Cache hit rate of new lookups
     - 82.5%
     - 84.9%
     - 83.2%
   * - Packets, mean rays a packet
     - 1,059, 15.47
     - 1,029, 15.92
     - 1,029, 15.92
   * - Releases by threshold, by flush (mean rays)
     - 1,001 (16.00), 58 (6.34)
     - 1,023 (16.00), 6 (2.67)
     - 1,023 (16.00), 6 (2.67)
   * - Root lookups after one of the same line on their bank, and of those from the same packet
     - 9,352 of 16,384, 99.9%
     - 9,263 of 16,384, 100.0%
     - 9,493 of 16,384, 100.0%
   * - Other lookups after one of the same line on their bank, and of those from the same packet
     - 59,366 of 350,839, 94.8%
     - 65,245 of 350,839, 94.4%
     - 59,334 of 350,839, 93.9%
   * - Lookups after one of the same packet on their bank, any line
     - 36.8%
     - 38.1%
     - 36.8%
   * - Bins of the sorted setting in every 256 results
     - 20.0
     - 47.1
     - 15.2
   * - Results after one of the same bin
     - 7,024
     - 637
     - 8,665
   * - Mean cycles from intake to result
     - 26,132
     - 25,196
     - 25,799
   * - Rays a cycle
     - 0.040
     - 0.042
     - 0.041

The rows of bins, results and time from intake to result come from a second run of ``make perf`` with the
result probe added to the testbench, which read exactly the same lines in all three runs.

.. list-table::
   :header-rows: 1

   * - Level, frame (``make perf``, ``perf_sort``)
     - Distinct lines
     - Sorted
     - Bypassed
     - Presorted
     - Cut sorted, presorted
   * - TLAS nodes and instance records
     - 753
     - 12,137
     - 11,718
     - 11,363
     - -3.6%, 3.0%
   * - BLAS levels 0 and 1
     - 15
     - 525
     - 445
     - 499
     - -18.0%, -12.1%
   * - BLAS level 2 and below
     - 582
     - 7,972
     - 6,819
     - 7,580
     - -16.9%, -11.2%
   * - Triangle records
     - 4,281
     - 29,680
     - 27,706
     - 28,071
     - -7.1%, -1.3%

Packets stay together in traversal. Of the lookups that follow a lookup of the same line on their bank,
94.8% come from the same packet in the sorted run and 94.4% in the bypassed run, and at the TLAS root
99.9% and 100.0%. The thumbnail gives 94.0%
and 94.2% (``make perf PERF_WORKLOAD=thumbnail``). What differs is how many lines a packet's own rays
share. A sorted packet's lookups follow one of the same line 59,366 times, against 65,245 for a packet of
16 neighbouring pixels in arrival order.

The key of the earlier setting gathers rays of many directions in one bin. The XOR fold puts u bit 1 and v onto the
octant, so a bin of a window holds rays from 5.2 octants on average (weighted by rays), against one for the
masks 0x1F000 and 0x3F000, which fold no field onto another. These counts come from a short Python script,
not part of the project, that computes the key from the generated rays as the interface specification
defines it. It was not compared with the model's ``ray_bin``.

Where the design loses
~~~~~~~~~~~~~~~~~~~~~~

With the earlier setting and the release order before, the design loses 6.0 points of the presorted cut on
the frame (50,314 against 47,513 reads). The replays
of ``+perf_replay`` split the loss. Each replay is a diagnostic of ``make perf`` with plusargs, run with its
own sorted and bypassed run, which read exactly what the measurement read for the earlier setting. The mask 0x1F000,
whose presorted cut is larger, was replayed the same way.

.. list-table::
   :header-rows: 1

   * - Order of the rays, frame (``make perf`` with plusargs)
     - Earlier setting, reads and cut
     - Mask 0x1F000, reads and cut
   * - Sorted by the design
     - 50,314, -7.8%
     - 49,127, -5.4%
   * - Model's lists in fill order, bypassed (``+perf_replay=fill``)
     - 50,324, -7.8%
     - 48,968, -5.0%
   * - Model's lists by first ray, bypassed (``+perf_replay=first``)
     - 49,988, -7.1%
     - 49,510, -6.2%
   * - Model's lists grouped by bin in each window, bypassed (``+perf_replay=grouped``)
     - 47,320, -1.4%
     - 40,641, 12.8%
   * - Presorted in windows of 1,024, bypassed (``+perf_presort``)
     - 47,513, -1.8%
     - 39,619, 15.0%
   * - Bins of the sorted setting in every 256 results, sorted, fill order, grouped, presorted
     - 20.0, 20.0, 14.8, 15.2
     - 12.5, 12.5, 6.2, 7.3

The design's own lists, sent in bypass in the order of their threshold releases, read within 10 lines of
the sorted run for the earlier setting, and every level within 31 lines. With the mask 0x1F000 they read 159 fewer
lines, and the sorted run also released 12 lists by age, which the replay leaves out. So the stages after
the release (the admission and its interleaving of packets, the issue order and the replacement) treat the
sorted run's packets as they treat the same packets in bypass, and the loss against the presorted order
does not lie in them. The replacement was also not where repeated reads came from, because under 1% of them
come within 1,000 cycles of the previous read of the line in every run.

The loss lies in the order of the releases. The same lists, sent bin by bin within each window, come close
to the presorted cut (-1.4% against -1.8% for the earlier setting, 12.8% against 15.0% for the mask 0x1F000), so
what a list holds costs little. A bin's lists are released one at a time, each when it fills, so the packets of one
key in a window leave spread over the window with other keys between them, and its lines are replaced
before the key's next packet comes. In the grouped order the packets of a key leave back to back and share
the cache while they are in traversal, which shows in the results as 6.2 bins in every 256 against 12.5.
Ordering the lists by first ray does not help, because the next list of a bin opens only when the one
before it fills.

The cases below are for the designers. Each is a diagnostic of this workload, and none is a failing check
of the specification, whose release rule the design follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
     - Seen
   * - Release order of a bin's lists, octant and face key
     - Frame workload, hash mask 0x1F000, threshold 16, sorted (``make perf`` with
       ``+perf_hash_mask=01f000 +perf_replay=grouped``)
     - The reads of the design's own lists sent bin by bin within each window, 40,641 (12.8%)
     - 49,127 reads (-5.4%), as the same lists read in fill order (48,968). 12.5 bins of the key in every
       256 results, against 6.2.
   * - Release order of a bin's lists, the earlier setting
     - Frame workload, hash mask 0x1FF000, threshold 16, sorted (``make perf`` with
       ``+perf_replay=grouped``)
     - 47,320 reads (-1.4%)
     - 50,314 reads (-7.8%), as the same lists read in fill order (50,324). 20.0 bins in every 256 results,
       against 14.8.
   * - Partial lists at the end of the pass
     - Frame workload, earlier setting, flush after the last ray
     - Flush releases of the few lists still open, as in the bypassed run (6 of 2.67 rays)
     - 58 flush releases of 6.34 rays on average, 1,059 packets against 1,029. The effect on the reads was
       not measured on its own.

Grouped release order
~~~~~~~~~~~~~~~~~~~~~

The bin manager now drains the released packets of a context grouped by (bin, epoch), as its document
describes under Release order. With the earlier setting, sorting reads 4.3% more node lines than the arrival
order on the frame.

.. list-table::
   :header-rows: 1

   * - Figure, frame (``make perf``, ``perf_sort``, seed 1)
     - Grouped release order
     - Release order before
   * - Sorted reads, cut
     - 48,641, -4.3%
     - 50,314, -7.8%
   * - Bypassed reads
     - 46,650
     - 46,688
   * - Presorted reads, cut
     - 47,559, -1.9%
     - 47,513, -1.8%
   * - Bins of the sorted setting in every 256 results, sorted
     - 15.6
     - 20.0
   * - Results after one of the same bin, sorted
     - 8,548
     - 7,024

The sorted run now spreads its results over as few bins as the presorted run (15.2 in every 256) and the
grouped replay (14.8). The replays of ``+perf_replay`` and the other hash masks were not run again.

The bypassed and presorted runs follow the sorted run in the same simulation. In the bypassed run every ray
goes to one list, so the order of its packets is the same as before, yet it read 38 fewer lines. The
difference comes from the testbench's random draws, not from the design. Among those draws, the memory
model picks at random which of the due reads of different IDs it answers first, and the bypassed run starts
from the random state that the sorted run before it left, which the grouped release order changed. With the
present testbench on the left tuning region, a bypassed run at the start of a simulation read 42,985 lines
both with the bin manager from before the grouped release order and with the present one, every level
equal, and a second bypassed run straight after it in the same simulation read 43,024. Runs that start from
different random states therefore differ by a few tens of reads, about 0.1 points of cut, on the same
design.

Other settings on the frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These figures are diagnostics, run after the earlier setting's measurement on the design before the
grouped release order. Each replaces the earlier setting's hash mask by plusarg and is compared with its
own bypassed run.

.. list-table::
   :header-rows: 1

   * - Hash mask, threshold 16 (``make perf`` with plusargs)
     - Sorted reads
     - Bypassed reads
     - Cut
     - Presorted reads, cut
   * - 0x1FF000, the earlier setting
     - 50,314
     - 46,688
     - -7.8%
     - 47,513, -1.8%
   * - 0x1F000 (octant and face)
     - 49,127
     - 46,631
     - -5.4%
     - 39,619, 15.0%
   * - 0x3F000 (octant, face and u bit 0)
     - 49,312
     - 46,601
     - -5.8%
     - 42,393, 9.0%

No mask tried reaches the target, sorted or presorted. The two masks that fold no field onto another allow
a cut when presorted (15.0% for octant and face, 9.0% with u bit 0 as well), and the design reads 5.4% and
5.8% more than the arrival order. With these masks the lists of the rarest keys reach the age limit of
65,535 cycles (12 and 51 age releases), which the earlier setting's mask never did.

Whole-frame thumbnail results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These figures come from ``make perf`` (test ``perf_sort``, seed 1) on the whole-frame thumbnail, on the design
with the face coordinates in its key, with the earlier setting. They were the measurement before the
workload moved to the frame, and ``make perf PERF_WORKLOAD=thumbnail`` runs the same workload again. Sorting reads 10.6% more
node lines than the arrival order (54,141 against 48,971), so the target of a 30% cut is missed. The three runs read the
same 6,462 distinct lines, 13.2% of the bypassed reads, so the compulsory reads are a small part of the total.

.. list-table::
   :header-rows: 1

   * - Figure, thumbnail (``make perf``, ``perf_sort``)
     - Sorted
     - Bypassed
     - Presorted, bypassed
   * - Node-line reads
     - 54,141
     - 48,971
     - 53,193
   * - Cut against bypass (target at least 30%)
     - -10.6%
     -
     - -8.6%
   * - Lines read again after under 1,000, 1,000 to 10,000 and over 10,000 cycles
     - 326, 23,421, 23,932
     - 362, 18,143, 24,004
     - 310, 22,597, 23,824
   * - Lines read 20 or more times, and their reads
     - 709, 20,478
     - 600, 17,020
     - 661, 19,035
   * - Reads of the TLAS root line
     - 19
     - 20
     - 16
   * - Cache hit rate of new lookups
     - 74.2%
     - 77.4%
     - 74.5%
   * - Packets, mean rays a packet
     - 1,061, 15.44
     - 1,024, 16.00
     - 1,024, 16.00
   * - Releases by threshold, by flush (mean rays)
     - 1,004 (16.00), 57 (5.61)
     - 1,024 (16.00), 0
     - 1,024 (16.00), 0
   * - Root lookups after one of the same line on their bank
     - 10,248 of 16,384
     - 10,121 of 16,384
     - 10,468 of 16,384
   * - Other lookups after one of the same line on their bank
     - 40,966 of 222,209
     - 44,690 of 222,209
     - 41,353 of 222,209
   * - Rays a cycle
     - 0.052
     - 0.056
     - 0.053

The same run splits the reads by tree level:

.. list-table::
   :header-rows: 1

   * - Level, thumbnail (``make perf``, ``perf_sort``)
     - Distinct lines
     - Sorted
     - Bypassed
     - Presorted
     - Cut sorted, presorted
   * - TLAS nodes and instance records
     - 851
     - 15,674
     - 14,371
     - 15,186
     - -9.1%, -5.7%
   * - BLAS levels 0 and 1
     - 15
     - 643
     - 595
     - 625
     - -8.1%, -5.0%
   * - BLAS level 2 and below
     - 596
     - 6,976
     - 5,828
     - 6,998
     - -19.7%, -20.1%
   * - Triangle records
     - 5,000
     - 30,848
     - 28,177
     - 30,384
     - -9.5%, -7.8%

The key alone allows no cut on this workload. Grouped by the model's bin in windows of 1,024 arrivals, the
same rays read 8.6% more lines than in arrival order. A bin of the direction key gathers its rays from the
256 pixels of one tile row, whose hit points span the room, so a packet's rays share a direction but start
far apart. The arrival order instead starts four consecutive warps at the same 32 neighbouring hit points,
which enter the same instances and the same part of the room's tree. The loss is largest in the lower BLAS
levels (-20% in both sorted runs), where the rays of a packet reach different subtrees, and triangle
records, three fifths of every run's reads, lose 7.8% to 9.5%.

The design loses 2.0 points beyond the key (54,141 against 53,193 reads). The presorted run passes through the
same admission, issue order and cache as the sorted one, so the difference lies in the releases: the sorted
run ends with 57 flush releases of 5.6 rays on average, because the rarest bins do not reach 16 rays, and its
threshold releases leave in the order in which bins fill rather than in the order of their first ray. The
extra reads fall on the TLAS (488) and on triangle records (464), with the lower BLAS levels equal. The
replacement is not where reads are lost: in every run under 1% of the repeated reads come within 1,000
cycles of the previous read of the line, and the TLAS root line was read 16 to 20 times. The interleaving of
packets at admission and the issue order were not probed on their own. They work the same way in the
presorted and the sorted run, so they cannot account for the difference between the two.

Other settings and earlier designs on the thumbnail
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These figures are diagnostics on the whole-frame thumbnail, run after its measurement. The first three rows are the
present design with the earlier setting's hash mask or threshold replaced by plusarg, each against its own bypassed
run, whose reads differ by a few tens because the testbench's random draws fall differently. Two of them
were run again with ``+perf_presort``, which repeats the sorted and bypassed runs exactly.

.. list-table::
   :header-rows: 1

   * - Design and setting (``make perf`` with plusargs)
     - Sorted reads
     - Bypassed reads
     - Cut
     - Presorted reads, cut
   * - Hash mask 0x1FF000 (the earlier setting), threshold 8
     - 52,657
     - 48,922
     - -7.6%
     -
   * - Hash mask 0x1F000 (octant and face), threshold 16
     - 51,698
     - 48,939
     - -5.6%
     - 45,254, 7.5%
   * - Hash mask 0x07E00 (top grid bit of each axis and octant), threshold 16
     - 51,274
     - 48,995
     - -4.7%
     - 46,459, 5.2%
   * - 17-bit key, hash mask 0x07E00, threshold 16
     - 51,274
     - 48,995
     - -4.7%
     -
   * - 17-bit key, hash mask 0x00FC0 (top two grid bits of each axis), threshold 16
     - 49,529
     - 48,958
     - -1.2%
     -
   * - First release design, whose watermark counted every ray in the store, round-robin replacement
     - 53,827
     - 53,781
     - -0.1%
     -
   * - First release design, tree pseudo-LRU
     - 48,839
     - 48,695
     - -0.3%
     -

The fewer direction bits a key holds, the less the design loses, because its bins fill sooner and a packet's
rays come from fewer warps. Threshold 8 halves the rays that a bin gathers and recovers 3.0 points of the
earlier setting's loss. The mask 0x07E00 reads exactly what it read on the 17-bit design, because it
leaves out the face coordinates. No setting tried makes the design read fewer lines than the arrival order.

The coarser keys do allow a cut, and the design loses it. Presorted by the mask 0x1F000 the rays read 7.5%
fewer lines than in arrival order, and the design reads 5.6% more, a loss of 13.1 points. With the mask
0x07E00 the loss is 9.9 points (5.2% against -4.7%). The reads by level show where:

.. list-table::
   :header-rows: 1

   * - Level, mask 0x1F000 (``make perf`` with plusargs)
     - Sorted
     - Bypassed
     - Presorted
     - Cut sorted, presorted
   * - TLAS nodes and instance records
     - 15,262
     - 14,291
     - 11,760
     - -6.8%, 17.7%
   * - BLAS levels 0 and 1
     - 583
     - 591
     - 474
     - 1.4%, 19.8%
   * - BLAS level 2 and below
     - 6,363
     - 5,811
     - 6,356
     - -9.5%, -9.4%
   * - Triangle records
     - 29,490
     - 28,246
     - 26,664
     - -4.4%, 5.6%

The presorted order gains on the levels that rays of one direction share (the TLAS, the top of the BLAS and
the triangle records), and the design loses exactly those gains, while the lower BLAS levels read the same in
both. The admission, issue order and cache are the same in the two runs, and the replacement loses almost
nothing (under 1% of the repeated reads come within 1,000 cycles). The difference is the order of the
releases. The 256 slots can hold 16 packets of 16 rays at once. In the presorted order the two or three packets that
a key of the mask 0x1F000 gathers in a window leave back to back and traverse together, so their rays share the cache's lines
while they are resident. The design releases a list when it fills, so the packets in traversal at one time
come from different keys, and a key's next packet arrives after its lines have been replaced. A list of a
rare key also gathers its rays over more than one window, so its rays start further apart. This points
at the release rules (threshold releases in the order of filling) and the admission that interleaves
packets of different bins, not at the replacement. Note that the presorted order also moves rays ahead of
rays that arrived before them within a window, which no release rule can do.

In the first release design every ray accepted above 896 released the oldest open list, because traversal
takes a ray every 15 to 18 cycles and the release chains soon held most of the store. 99.6% of its sorted
releases were watermark releases of about one ray, so its sorted order was the arrival order again. With the
origin keys of the 17-bit design, a bin spans an eighth or a sixty-fourth of the room, far more than the patch
that a tile's warps start from, so 64 bins did not reach the reuse of the tile order either.

Box tester workload
~~~~~~~~~~~~~~~~~~~

``full_perf_box`` sends the team scene three times over on four contexts and counts the nodes that the box
tester takes (PERF_5) over 20,000 cycles, from 500 cycles after more rays are open than there are slots. Over
the same window it reads these figures from inside the design. The per-bank cache figures come from the
cache's statistics module (``u_ncache_stats``), which the test clears at the start of the window and reads at
its end. The other probes are a few assignments at the top of one block of ``dv/top/tb_full_perf.svh``, so you
can move them when the cache or the scheduler changes.

.. list-table::
   :header-rows: 1

   * - Figure
     - Meaning
   * - Lookup ready low, per bank
     - Cycles in which the bank's lookup port takes nothing (``ready_low_fraction``)
   * - Hit rate, per bank
     - New lookups that hit, of those that reach the search stage (``hit_rate``)
   * - MSHRs busy, per bank
     - Mean number of busy MSHRs whose line maps to the bank (``mshr_occupancy``)
   * - Issue stage, per bank
     - What the bank's issue stage did each cycle: a box or leaf step, an install, a held miss, a box step
       that lost to the other bank or had no credit, or nothing
   * - Box pairs and box queue
     - Cycles in which both banks delivered a box node, and the mean number of lines in the box queue
   * - Box lookups and their misses
     - Cycles in which either bank issued a box lookup or replay, and the share of box searches that missed
   * - Box tester idle cycles
     - The first reason that holds: no box step in the scheduler's ready queues, a box step waiting at a full
       lookup port, a box step in the cache without a credit or lost to the other bank, a bank busy with an
       install or held miss, box lookups in the cache pipeline or missed
   * - Credits and queues
     - Mean box tester credits left, and the mean length of the four ready queues

The statistics module also prints its own three lines per bank at the end of the window.

Box tester results
~~~~~~~~~~~~~~~~~~

These figures come from ``make test TESTS=full_perf_box`` (seed 1), over 20,003 cycles with at least 823 rays
open, in a run made before the bin manager counted only the rays of open lists against its watermark. The
same test gave 85.1% busy before the bin manager grouped the released packets of a bin, with lookup ready
low on 25.8% and 23.2% of the cycles, hit rates of 74.2% and 73.0% and 9.14 and 9.32 busy MSHRs in banks 0
and 1. With the grouped release order it gives 79.7% busy (15,934 nodes in 20,004 cycles), lookup ready low
on 31.9% and 30.5% of the cycles, hit rates of 71.0% and 69.4% and 11.48 and 11.58 busy MSHRs.

The fall is not the grouped release order's alone. The busy figure moves by several points with the seed,
because the contexts of the warps and the order of the memory's answers are random draws, and a change of
the design shifts every draw after it. Three designs were run on the same scene with seeds 1 to 3
(``make test TESTS=full_perf_box full_perf_box_SEEDS=N``): the whole tree of the 85.1% run, the present
testbench with the bin manager from just before the grouped release order, and the present design.

.. list-table::
   :header-rows: 1

   * - Seed (``full_perf_box``)
     - Busy: tree of the 85.1% run, before the grouped order, grouped order
     - Lines filled in the window, same order
     - MSHRs busy in bank 0, same order
   * - 1
     - 82.1%, 81.0%, 79.7%
     - 3,395, 3,540, 3,708
     - 10.47, 11.03, 11.48
   * - 2
     - 85.1%, 84.9%, 85.9%
     - 3,021, 3,297, 3,719
     - 9.20, 10.28, 11.51
   * - 3
     - 84.4%, 83.8%, 84.1%
     - 2,850, 3,161, 3,445
     - 8.77, 9.73, 10.59

On seed 1 the grouped order costs 1.3 points, and on seeds 2 and 3 it gains 1.0 and 0.3. The tree of the
85.1% run gives 82.1% on seed 1 when run again, so that figure is not reproduced, and the cause of the
difference was not found. The figure was written with commit ``115988a``, which changed documents only.
Its RTL differs from that of commit ``4e3ca49``, two commits before, only in a select of the scheduler's
refill queue that gives the same value in every state, and ``4e3ca49`` merged testbench changes onto
commit ``f24c48c``, whose RTL is the same. Those changes leave the draws of a short full-build test as they
were (``full_commit`` seed 1 printed the same log on both trees), and the tree of the 85.1% run was not
recorded. Over the three seeds the designs average 83.9%, 83.2% and 83.2%, well within the spread of one
design across seeds. The lines filled in the window (the installs of the statistics module) and the busy
MSHRs rise from each design to the next in every seed. The cause of the extra fills was not examined, and
no defect was found.

.. list-table::
   :header-rows: 1

   * - Figure (``full_perf_box``)
     - Bank 0
     - Bank 1
   * - Box tester busy (target at least 75%)
     - 84.6%, both banks
     -
   * - Lookup ready low
     - 23.7%
     - 21.8%
   * - Hit rate of new lookups
     - 75.1% of 10,812
     - 73.4% of 10,013
   * - MSHRs busy on average
     - 9.07
     - 9.21
   * - Issue stage: box step, leaf step
     - 51.2%, 16.8%
     - 47.0%, 17.1%
   * - Issue stage: install, held miss
     - 7.5%, 2.5%
     - 7.5%, 2.5%
   * - Issue stage: box step lost to the other bank, without a credit
     - 3.1%, 0.0%
     - 2.7%, 0.0%
   * - Issue stage: nothing offered
     - 18.9%
     - 23.1%
   * - Box steps in the scheduler's ready queue, leaf steps
     - 144.0, 1.0
     - 31.8, 1.1

Both banks delivered a box node in the same cycle on 11.7% of the cycles, and the box queue held 2.55 lines on
average. 13.8% of the box searches missed. All 32 MSHRs were busy on 3.7% of the cycles and 8.9 of the 16 box
credits were free on average. The box tester was idle on 15.4% of the cycles: on 8.2% a box step waited at a
full lookup port, on 5.9% box lookups were in the cache pipeline or had missed, and on 1.1% a bank was busy
with an install or a held miss. Every one of the 6,144 closest hits matched the model.

Before the cache let both banks deliver box nodes, the two banks shared one box slot a cycle, and a box lookup
that missed used the slot while giving the tester nothing. That cache measured 70.5% on this test. Now a bank
waits for the box tester only when a single box credit is free, and box hits of both banks meet in the box
queue, so a miss in one bank no longer costs the tester a node when the other bank hits. The largest part of
the remaining idle cycles is a box step waiting at a full lookup port. The probe does not tell which bank's
port, but bank 0's box ready queue is the longer one (144.0 against 31.8 steps on average).

Formal proofs
-------------

The formal proofs check, at small sizes, the rules that random simulation reaches least often: order,
nothing lost or duplicated, exclusive ownership of entries and progress within a bound. Each proof is a
harness around the unchanged unit (``dv/formal/<unit>_formal.sv``). It drives the unit's inputs freely,
restricts them only by assumptions, and compares the unit with a small reference model written from the
unit's document (``dv/formal/bhr_ref_*.sv``). The bin manager and MSHR proofs also bind a checker into
the unit (``bhr_bin_formal_store.sv``, ``bhr_ncache_mshr_formal_check.sv``), so that they can watch the
store's entries and the MSHR table without a change to the RTL. Yosys reads the harness through slang, so every property is
an immediate assumption or a clocked ``assert property`` of one expression. SymbiYosys runs each proof as a
task of the unit's ``.sby`` file. Every harness starts in reset and leaves ``rst_n`` free afterwards, so a
reset can come in any later cycle.

An unbounded proof uses the PDR engine of ABC, which either finds an inductive invariant or a
counterexample. Plain k-induction with the SMT engine failed on the FIFO and the context without extra
invariants, which is why PDR is used. The context's proof now states those invariants as helper
assertions (``h_*``), which tie the unit's ring, retire and shadow state to the reference model, and it is
proved by k-induction of depth 3. PDR took over 100 seconds of processor time on it and ran out of its
300 seconds on a loaded machine. A bounded proof checks every cycle up to its depth from reset,
and the depth is written in its ``.sby`` file and in the table below. Each ``.sby`` file also has a cover
task that must reach named states, which shows that the assumptions leave the cases of the proof open.

Running the proofs
~~~~~~~~~~~~~~~~~~

``make formal`` runs every task, ``JOBS`` at a time. It prints a line when each task starts and ends, and
closes with ``N passed, N failed``. A task passes only when SymbiYosys reports PASS. A failure, an
undecided proof, the limit set in each ``.sby`` file (300 seconds, 480 for the bin manager), the
wall-clock limit ``FORMAL_TIMEOUT`` (600 seconds) and a missing tool all count as failed. The log of each task is ``build/formal/<task>.log``,
its work folder is ``build/formal/<task>/`` and the results are collected in ``build/formal/results.tsv``.
``make formal-list`` lists the tasks.

To run one task yourself:

.. code-block:: sh

   sby -f dv/formal/bhr_fifo.sby -d build/formal/fifo depth3

A failing assertion is named in the log, and its trace is in ``engine_0/trace.vcd`` of the work folder.
The scripts map memories to flops before the proof (``memory_map``), because this version of SymbiYosys
cannot convert a PDR counterexample of a design that still holds a memory, and reports an error instead.
The bounded proofs of the bin manager and the MSHRs run ABC's ``bmc3`` on the bit-level model, which
reached in about two minutes depths that the SMT engines (Yices, Boolector) did not reach in five. Their
scripts run no ``opt -fast`` after ``memory_map``. On the bin manager that step removed most of the
design and seven of its assertions before SymbiYosys prepared the model, so the proof passed on what was
left.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property (``make formal``)
     - Unit
     - Size
     - Depth
     - Result
     - Time
   * - Output in the order taken with nothing lost or duplicated, and ``count``, ``free``, ``out_valid``
       and ``in_ready`` as the occupancy gives them (``bhr_fifo.depth3``, ``bhr_fifo.depth4``)
     - ``bhr_fifo``
     - 3 and 4 entries, 4-bit data
     - Unbounded
     - Pass
     - 5 s, 8 s
   * - The same properties of the RAM-backed variant that the FIFO takes above 4,096 bits
       (``bhr_fifo.ram4``)
     - ``bhr_fifo_ram``
     - 4 entries, 4-bit data
     - Unbounded
     - Pass
     - 9 s
   * - Output in the order taken with nothing lost or duplicated, and ``in_ready`` low only with two
       entries held (``bhr_skid.prove``)
     - ``bhr_skid``
     - 4-bit data
     - Unbounded
     - Pass
     - 4 s
   * - At most one grant, only to a requester and always when one requests. A requester that keeps
       requesting loses at most N - 1 grants (``bhr_rr_arb.n3``, ``bhr_rr_arb.n4``).
     - ``bhr_rr_arb``
     - N = 3 and 4
     - Unbounded
     - Pass
     - 4 s, 4 s
   * - ``valid`` follows inserts and removals. ``oldest`` is one-hot when a valid entry requests, zero
       otherwise, and is the earliest-inserted valid request (``bhr_age_matrix.n4``,
       ``bhr_age_matrix.n5``).
     - ``bhr_age_matrix``
     - N = 4 and 5
     - Unbounded
     - Pass
     - 6 s, 23 s
   * - Write addresses leave in the order taken, with the specified size, burst, cache and prot, and
       beats leave in the order taken. WLAST marks the last beat of each burst. A beat is taken only for
       a burst already taken, in address order, and at most four bursts wait for data. Nothing moves on
       AXI before initialization, and write responses reach the owner of their ID (``bhr_mem.full``,
       ``bhr_mem.sort``).
     - ``bhr_mem``
     - Full build, and sort-only build with the packet writer's outputs free; bursts of 1 to 4 beats
     - Unbounded
     - Pass
     - 36 s, 40 s
   * - Ring entries of a context are published in the order they started, and RING_WPTR counts the
       publications. An entry starts only with room in its ring. Each entry's burst has the right ID and
       length, and its header beat comes in start order. A publication follows an OKAY response of its
       context. RING_IPTR moves forward by one in the cycle after a start, and any other move of it is a
       rewind to RING_WPTR (``bhr_mem_writer.bounded``).
     - ``bhr_mem_writer``
     - Two contexts, rings of four entries, packets of one or two rays, OKAY responses
     - 16 cycles
     - Pass
     - 52 s
   * - The in-flight count of each epoch is exact. A commit fires in exactly the cycles that the commit
       rule allows, so only when the other bank has no ray in flight, and a commit that moves the ring
       finds it empty in its own cycle. EPOCH, COMMIT_PENDING, ABORT_BUSY, the retire, the active ring
       and RING_RPTR follow the specification (``bhr_ctx.prove``).
     - ``bhr_ctx_context``
     - One context at full size
     - Unbounded (k-induction, depth 3)
     - Pass
     - 3 s
   * - The fill ends within DEPTH cycles. An offered entry is in the list, ``count`` equals the entries
       in the list, and a listed entry is offered within two cycles (``bhr_bin_free.depth4``).
     - ``bhr_bin_free``
     - 4 entries
     - Unbounded
     - Pass
     - 43 s
   * - The same properties (``bhr_bin_free.depth8``)
     - ``bhr_bin_free``
     - 8 entries
     - 20 cycles
     - Pass
     - 18 s
   * - A store entry is written only while free, read only while it holds a ray and never both in one
       cycle, and ``used`` equals the entries holding rays. Every ray leaves once, by a packet or the
       abort stream, in arrival order within its (context, epoch, bin) list. A packet starts with
       ``sop``, ends with ``eop`` and keeps one context, epoch and bin (``bhr_bin.bounded``).
     - ``bhr_bin``
     - 4 entries in two banks, 2 bins, one release slot
     - 15 cycles
     - Pass
     - 433 s under a load of about 50
   * - The release chains follow a model of packets and groups. Every release is linked in the cycle
       after it, a join goes behind the newest waiting packet of its list in an open group of its
       context, and a release joins whenever its list's record is open in its context and cannot close
       in the release cycle. Every packet starts at the front of its chain, each chain's valid bit,
       head, size and tail and every link between waiting packets match the model, and no packet is
       passed by more than 2 x DEPTH rays released after it (``bhr_bin.chain``). The links are those that
       the drain reads, with the write registered in the cycle before in place of its entry.
     - ``bhr_bin``
     - 4 entries in two banks, 2 bins, one release slot, contexts 0 and 1
     - 12 cycles (the drain of a joined packet needs 17)
     - Pass
     - 312 s under a load of about 50
   * - Two busy MSHRs that have not failed hold one line only when a commit has blocked one of them.
       Only a free MSHR opens, and the two banks never open the same one (``bhr_ncache_mshr.bounded``).
     - ``bhr_ncache_mshr``
     - Full size (32 MSHRs, 256 slots), lines 0 to 3
     - 7 cycles
     - Pass
     - 118 s
   * - A line is valid in at most one way of its set, in every cycle (``bhr_ncache_bank.bounded``).
     - ``bhr_ncache_bank``
     - Full size (64 sets, 4 ways), lines of sets 0 and 1 with 8 tags each, MSHRs 0 and 1
     - 12 cycles
     - Pass
     - 175 s

In ``.ci/run`` on four cores of a clean clone of commit ``ee22c2c``, all 30 tasks, ``bhr_bin.chain`` included,
passed in 110 s. In an earlier ``make formal`` with ``JOBS=2`` on the shared machine under a load of about 20
to 25, all 29 tasks then declared passed
in 6 min 54 s. The times of ``bhr_ctx.prove``, ``bhr_mem_writer.bounded`` and ``bhr_ncache_bank.bounded`` in
the table come from that run, in which the ``bhr_bin`` tasks took 39 and 54 seconds and the
``bhr_ncache_mshr`` tasks 82 and 215 seconds. The writer's proof took 47 seconds before its two new
assertions, on a less loaded machine. After the timing fixes of the node cache bank and the writer's room
registers, ``make formal-run/bhr_ncache_bank.bounded`` passed in 180 s and
``make formal-run/bhr_mem_writer.bounded`` in 123 s, run together under a load of about 30. Under a load of
about 65 both took longer than their 300 s limit (700 s and 577 s with the limit raised), as did the RTL
before the fixes (568 s and 433 s). The times of the ``bhr_bin`` and ``bhr_ncache_mshr`` tasks in the
table are their wall time in an earlier run of ``make formal`` with ``JOBS=2`` on a loaded machine, 7
minutes for the 26 tasks of that time. The other times come from a run with ``JOBS=8``, 56 seconds in all,
and the same tasks took 2 to 83 seconds each in the loaded runs.

``bhr_ctx.prove`` checks that a commit which moves the ring finds it empty in its own cycle, although the
commit rule reads the ring's empty state from a register of the cycle before. That holds only if the ring
pointers move as the memory port moves them, so the harness assumes the port's pointer rules. Each rule is
a property that ``bhr_mem_writer.bounded`` proves and the writer's checker asserts in ``formal_mem_sort``:

.. list-table::
   :header-rows: 1

   * - Assumption of ``bhr_ctx_formal``
     - Property of the packet writer
   * - Both pointers are 0 in the first cycle after reset.
     - ``a_wptr``, ``a_iptr``
   * - RING_WPTR moves by one in exactly the cycles of a publication.
     - ``a_wptr``
   * - RING_IPTR holds, moves forward by one after a start, or moves back to RING_WPTR.
     - ``a_iptr``, ``a_rewind``
   * - A publication carries a ray count that is not zero.
     - ``a_publish_order`` (the count of the entry started, from a packet of at least one ray)
   * - In the cycle that RING_IPTR moves forward, the context has rays in flight.
     - ``a_publish_order`` (the entry that started a cycle before cannot yet be published)

The last rule also needs the rays of a started packet to be counted and not retired. That is the
accounting of the bin manager (every ray leaves once, by a packet or the abort stream) and of this unit,
not a property of the memory port, and no proof joins the two. The register block's rule for RING_RPTR
writes is an assumption of the same kind. The writer's proof is bounded at 16 cycles with OKAY
responses only, so ``a_rewind`` is checked there only where no rewind happens, and it runs through the
error injection of ``tb_mem_sort``. The earlier partial rule, which kept both pointers still in a cycle
after one with no ray in flight, is not a property of the port and was removed. Without the last rule of
the table the induction fails on ``a_commit_ring_empty``, so the proof depends on it.

The cover tasks (``*.cover``, ``bhr_mem.full_cover`` and ``bhr_mem.sort_cover``) all pass, the earlier
ones in 3 to 12 seconds each, ``bhr_bin.cover`` in 21 seconds and ``bhr_ncache_mshr.cover`` in 57
seconds of the loaded run. Within 4 to 30 cycles they reach a full FIFO that takes and gives in one
cycle, a full skid buffer that drains, the last grant a requester may lose, a full age matrix whose
oldest request is not entry 0, four bursts waiting for their data, a commit held by rays of the other
bank, a retire after the commit cycle, a free list emptied and refilled, two entries of each of two
contexts in flight while one is published, a bin manager packet of two rays and one of the second
epoch, two open MSHRs of one line, and an install that evicts a way of a full set and one that finds
its line present (``bhr_ncache_bank.cover``, 11 seconds, within 7 cycles).

``bhr_bin.chain`` checks the release chains of ``bhr_bin_chain`` against the model in
``bhr_bin_formal_chain``, bound into the chain module for contexts 0 and 1, the only ones that the harness
drives (``a_chain_idle`` holds the others idle). It removes the port and store assertions, which
``bhr_bin.bounded`` proves. The model compares the links of waiting packets with the link arrays as the
drain reads them, that is with the write registered in the cycle before in place of the array entry it
goes to. ``bhr_bin.cover`` first reaches a join, and a join that passes a waiting packet, in the 10th
cycle (``c_chain_join``, ``c_chain_join_passes``), and the start of a joined packet, which the drain finds
through the join's link, in the 16th (``c_chain_join_drained``). A proof that reaches the drain of a joined
packet therefore needs 17 cycles, and the proof stops at 12. With the link writes registered and under a
load of about 40 to 50, a run to 17 cycles with abc's bmc3 passed cycles 0 to 11 in 41 seconds and had not
finished cycle 12 after 7 more minutes, and a run with the SMT engine (yices) passed cycles 0 to 12 in
227 seconds and had not finished cycle 13 after 8 more minutes. Both were stopped. On commit ``0bebdf6``,
whose chain RTL is the same, under a load of about 10 to 18, the run to 17 cycles with bmc3 passed cycle 12
after 27 s, cycle 13 after 166 s and cycle 14 after 969 s, each cycle five to six times as long as the one
before. It was stopped 11 minutes into cycle 15, and at that rate cycles 15 and 16 would take hours. ``bhr_bin.chain`` itself passed in 9 s in the same tree. The
task stays at 12 cycles, because ``make formal`` runs first in a CI run that must end within 90 minutes
on two cores. The proof therefore checks the links and chain registers after the first joins but not the
drain of a joined packet, and a join that lands late is caught in simulation (``join_pick`` in ``bin_full`` and ``bin_sort``, with the chain
properties bound). A copy of the RTL in the build folder whose drain reads the next pointer and size from
the arrays alone, without the registered writes, was run with ``bin_full`` seed 1 and ``+test=join_pick``. It
passed the trials whose join was linked 17 to 1 cycles after the pick and failed the one linked in the
cycle of the pick, first on ``a_chain_state`` of the chain properties and then on ``a_decide_front`` of
``bhr_bin_chk``. Applied to copies of an earlier design, the mutants ``m081``, ``m083`` and ``m085`` were
checked to fail the proof (``a_chain_join`` in cycle 9, ``a_chain_links`` in cycle 11). ``m083`` and
``m085`` have since left the table with their lines. The cover task removes the chain model's assertions,
which the proof checks. ``bhr_bin.join_drained`` holds ``c_chain_join_drained`` on its own, at 17 cycles
and with a time limit of 1,800 s, because the cover task would take several times as long with it. It is
not in the task list of ``make formal`` and runs with ``make formal-run/bhr_bin.join_drained
FORMAL_TIMEOUT=2000``. On the first design with registered link writes (commit ``dc07235``), a run of the
cover task to 26 cycles reached ``c_chain_join_drained`` in the 16th cycle after 5 minutes 15 seconds
under a load of about 20 to 40. On the present design ``bhr_bin.join_drained`` first ran out of its 1,800 s in
the 16th cycle under a load of 50 to 70, and then passed in 231 s under a load of about 13, reaching
``c_chain_join_drained`` in the 16th cycle. On commit ``0bebdf6``, beside the deeper chain run above, it
passed in 280 s and reached the cover in the same cycle.

On the present design, ``make formal FORMAL_PROOFS="bhr_bin.chain bhr_bin.cover bhr_bin.bounded"`` with
``JOBS=2`` under a load of about 50 passed ``bhr_bin.chain`` in 312 s and ``bhr_bin.bounded`` in 433 s,
and ``bhr_bin.cover`` ran out of its 480 s in the 14th cycle. Run again alone under a load of about 13,
``make formal FORMAL_PROOFS="bhr_bin.cover"`` passed in 83 s. Before the change, under a load of about 15,
the three tasks passed in 56, 23 and 54 seconds.
The bin manager tests assert the same properties at full size in every run (``bhr_bin_chain_sva``).

Assumptions and reductions
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumptions
   * - ``bhr_age_matrix``
     - An insert uses an index below N whose entry is free or removed in the same cycle.
   * - ``bhr_mem``
     - A requester holds a request and its payload until it is taken. Burst lengths are below 4.
       ``cfg.init_done`` stays set until the next reset. The read channels are idle.
   * - ``bhr_mem_writer``
     - Packets of one or two rays of contexts 0 and 1, the first ray with ``sop``, each ray held until
       taken. Rings of four entries at address 0, read by a model of software one entry at a time. The
       slave answers only a burst whose address and last beat it has taken, always with OKAY.
   * - ``bhr_ctx_context``
     - Register writes use aligned offsets, and a RING_RPTR write never moves it backward or past
       RING_WPTR. The in-flight counts stay within 0 to 4,095, and a ray leaves only after it was
       counted. The ring pointers move as the memory port moves them (see below).
   * - ``bhr_bin_free``
     - The store frees only entries it holds, and uses the list only after the fill.
   * - ``bhr_bin``
     - Rays of contexts 0 and 1, each tagged with its arrival number, stamped with its context's epoch and
       held until taken. One bank setting for every context and epoch, held from reset, with an age
       limit of 1 to 8 cycles and a store high-water mark of 1 to 4. No abort. A commit flips the
       epoch from the next cycle, and fires only while the bank it reopens holds no ray and no ray of
       its context is offered. ``take``, ``ready`` and ``flush`` are free.
   * - ``bhr_ncache_mshr``
     - Each bank searches lines of its own parity among lines 0 to 3. An install names an MSHR whose
       read completed without error, and carries its line. A read completes once, only for an MSHR
       that opened it. A reissue comes only with ``reissue_ok``, from one bank at a time, and a replay
       or install head is popped only while valid.
   * - ``bhr_ncache_bank``
     - Operations of any kind, context and MSHR 0 or 1, for lines of sets 0 and 1 with 8 tags each, so
       that installs evict. ``commit`` and the two MSHRs' blocked masks are free. Nothing enters the
       hold queue, and the data array's read data is cut, so fill data is not checked.

In the ``bhr_mem`` proofs the outputs of the four-entry order queue are cut and tied by assumptions to a
reference queue. The ``bhr_fifo`` proof shows that the FIFO behaves as that queue, and its logic does not
depend on its data (9 bits there, 4 bits in the FIFO proof). Without the cut, PDR did not finish the WLAST
and burst-count properties in 300 seconds. The ``bhr_mem`` harness also proves helper assertions
(``h_*``) that tie the reference queues to the port's skid buffers and beat counter. In the sort-only
build the packet writer's address and data outputs are cut, so the port is proved for any writer that
holds its requests, and the writer has its own proof. That proof cuts the read data of the tag RAM, so the
RAM drops out and FAULT results are not checked.

Simulation of the properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every property of the table is also written as concurrent SVA in a checker bound to the unit
(``dv/formal/<unit>_sva.sv``), on the same reference model. The assumptions become ``assume property``
and so are checked against the testbench. The helper assertions and the order-queue cut of ``bhr_mem``
are proof devices and are not in the checkers. The checkers run in the units' own testbenches, with
their file lists extended in ``dv/formal``. The writer's checker also follows a context through a write
error, where its open entries are dropped when the writer rewinds its issue pointer, because the
testbench injects errors. There ``a_iptr`` and ``a_rewind`` also run through the write errors, which the
bounded proof with OKAY responses never reaches. The run does not count the rewinds that it reaches. The
bin manager's checker cannot number the rays as the harness does, so it
keeps the tags of every list in arrival order and checks each leaving ray against the head of its list.
It judges the order at the clock edge, before the lists move, and asserts the verdict one cycle later.
To show that these two checks can fail, a copy of the checker that never freed an entry and put each
arrival at the front of its list was run once on ``bhr_bin_tb`` (seed 1): ``a_write_free``, ``a_used``,
``a_packet_order`` and ``a_aborted_order`` all fired.

.. list-table::
   :header-rows: 1

   * - Test (``make test``)
     - Testbench
     - Seeds
     - Result
   * - ``formal_fifo``, ``formal_skid``, ``formal_rr_arb``, ``formal_age_matrix``
     - ``dv/common`` testbenches, at their own sizes (up to 64 entries)
     - 1, 2
     - Pass
   * - ``formal_mem_full``, ``formal_mem_sort``
     - ``tb_mem_full``, ``tb_mem_sort`` (port and packet writer checkers)
     - 1, 2
     - Pass
   * - ``formal_ctx``
     - ``bhr_ctx_tb``, four contexts
     - 1, 2
     - Pass
   * - ``formal_bin``
     - ``bhr_bin_tb``, full build (free list, store accounting, arrival order and packet checkers)
     - 1
     - Pass
   * - ``formal_ncache_mshr``
     - ``bhr_ncache_tb``, random test with commits and fill errors
     - 1, 2
     - Pass
   * - ``formal_ncache_bank``
     - ``bhr_ncache_tb``, random test, every set of both banks checked in every cycle
     - 1, 2
     - Pass

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

To show that the proofs can fail, each of these deliberate test bugs was applied by hand to a copy of the
RTL in the build folder, never to the design, and the named task was run on the copy. Every one failed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Deliberate test bug
     - Task
     - Assertion that failed
   * - ``bhr_fifo``
     - ``in_ready`` without ``out_ready``
     - ``depth3``
     - ``a_in_ready``
   * - ``bhr_fifo``
     - Read pointer not wrapped at DEPTH - 1
     - ``depth3``
     - ``a_order``
   * - ``bhr_fifo``
     - Count falls on a pop with a push
     - ``depth4``
     - ``a_count``
   * - ``bhr_skid``
     - Output loaded only on ``out_ready``
     - ``prove``
     - ``a_in_ready``
   * - ``bhr_skid``
     - Skid entry loaded without ``in_ready``
     - ``prove``
     - ``a_order``
   * - ``bhr_rr_arb``
     - Priority mask keeps the winner
     - ``n4``
     - ``a_fair``
   * - ``bhr_age_matrix``
     - Blocking bit read transposed
     - ``n4``
     - ``a_earliest``
   * - ``bhr_age_matrix``
     - Removal wins over an insert of the same entry
     - ``n4``
     - ``a_earliest``
   * - ``bhr_mem``
     - WLAST one beat early
     - ``full``
     - ``a_w_after_aw``
   * - ``bhr_mem``
     - Address taken with the order queue full
     - ``full``
     - ``a_four_bursts``
   * - ``bhr_mem``
     - Spill beat taken for a packet burst
     - ``sort``
     - ``a_w_after_aw``
   * - ``bhr_mem``
     - Wrong strobes on packet beats
     - ``sort``
     - ``a_w_order``
   * - ``bhr_mem_writer``
     - Publication reads the wrong table entry
     - ``bounded``
     - ``a_publish_order``
   * - ``bhr_mem_writer``
     - Ring room checked with ``<=``
     - ``bounded``
     - ``a_ring_room``
   * - ``bhr_mem_writer``
     - Burst length one too long
     - ``bounded``
     - ``a_aw``
   * - ``bhr_mem_writer``
     - Header count one too high
     - ``bounded``
     - ``a_header``
   * - ``bhr_ctx_context``
     - Commit waits for the current bank instead of the other
     - ``prove``
     - ``a_commit_drained``
   * - ``bhr_ctx_context``
     - ABORT_BUSY clears when epoch 0 alone is empty
     - ``prove``
     - ``a_abort``
   * - ``bhr_ctx_context``
     - A publication of 16 rays not counted
     - ``prove``
     - ``a_abort``
   * - ``bhr_ctx_context``
     - Ring empty ignores the issue pointer
     - ``prove``
     - ``a_commit_rule``
   * - ``bhr_bin_free``
     - Prefetch buffer allowed to overfill
     - ``depth8``
     - ``a_count``
   * - ``bhr_bin_free``
     - A freed entry written with its lowest bit flipped
     - ``depth4``
     - ``a_offer_held``
   * - ``bhr_bin``
     - Store entries never returned to their free list after a read
     - ``bounded``
     - ``a_used``
   * - ``bhr_bin``
     - Every packet beat marked ``sop``
     - ``bounded``
     - ``a_packet_frame``
   * - ``bhr_ncache_mshr``
     - Bank 1 takes the lowest free MSHR, as bank 0 does
     - ``bounded``
     - ``a_open_apart``
   * - ``bhr_ncache_mshr``
     - A miss never merges, and opens an MSHR of its own
     - ``bounded``
     - ``a_one_per_line``

The prefetch overfill cannot happen with 4 entries, because the prefetch buffer then holds the whole
list, so only the bounded 8-entry task finds it.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

- The bin manager is proved at 4 entries, 2 bins and one release slot, and only to 15 cycles. The
  first packet can leave 12 cycles after reset and the first packet of two rays ends in cycle 14, so the
  bound holds a few packets at most. Each further cycle took ABC several times as long as the one
  before, and at 8 entries the 17th cycle did not finish in 300 seconds. Its properties are black-box: the
  store's entries, the rays in and out and the packets. The list links themselves and the rule of
  ``bhr_bin_chk`` that every entry sits in exactly one list are checked only in simulation, and the
  release chains' order only to the depth of ``bhr_bin.chain`` (see Results). Aborts are not in the
  proof, and age releases need more cycles than the bound (the age margin alone is 40 cycles), so only
  flush, threshold, high-water and commit releases are reached.
- The MSHR table and the bank have no size parameters, so they are proved at full size and only to the
  depths in the table. The bank's proof uses two sets and 8 tags of each. A copy of the bank that
  installs into an empty or the pseudo-LRU way without looking for the line was checked to fail it in
  5 cycles.
- A progress bound is proved only for the free list (an entry is offered within two cycles). The bin
  manager's release by age and the MSHRs' hold-back of a spare entry have bounds in their documents, but
  they lie beyond the depths that the bounded proofs reach.
- The 8-entry free list is bounded at 20 cycles, because PDR did not finish it in 300 seconds.
- The packet writer is bounded at 16 cycles. Its four contexts and 32-bit ring pointers are fixed by
  the package, and neither PDR nor a deeper bounded run finished in 300 seconds. Write errors, the rewind
  of the issue pointer and the FAULT results are not in the proof, only in its simulation checker.
- The read path of ``bhr_mem`` is not proved. Each build has a single write source, so the arbitration
  between spills and ring entries never happens and is not proved either.
- Of the context manager, only one context's count, commit, abort and retire logic is proved. The APB
  decoding of ``bhr_ctx``, the fault records, the counters, the ring watermark and the interrupt are not.
- The context proof assumes the memory port's pointer rules. The port side of each rule is proved only
  within the writer's 16-cycle bound, and the rule that a started packet's rays are still counted joins
  the bin manager's accounting to the port's, which no proof does.

Coverage
--------

``make coverage`` builds every declared test under Verilator with line and branch coverage and runs the
first seed of each. The other seeds are not run, to keep the target within the time of CI, and neither are
three kinds of test that can add no design coverage:

- the ``formal_*`` tests, which run unit testbenches again with the proof checkers bound in
  (``COVERAGE_SKIP`` in ``dv/coverage/coverage.mk``);
- a test whose file list holds no design module, such as the model and BFM tests. They call functions of
  the RTL package, but Verilator gives package functions no coverage points, so they add none;
- a test with the file list, top, parameters, arguments and pre-step of an earlier test, apart from its
  own output folder, which differs only in its seed (``sort_random_init`` and ``full_random_init``, whose
  random initial state is a feature of the simulator's runs and not of these).

Tests that share a file list, top and parameters share one Verilator build. ``dv/coverage/coverage.py plan``
writes a makefile with a rule for every build and every run (``build/coverage/runs.mk``), and make runs it
with ``JOBS`` slots, which the C++ compiles share. A test runs as soon as its model is built, through the
test runner (``dv/run_tests.py``) with its pre-step, so it passes and fails as in ``make test``. A model is
built again only when one of its sources, file lists or cover checkers is newer than it, so a second ``make
coverage`` on unchanged sources only runs the tests. ``coverage.py report`` then merges and measures the data
of the passing runs with ``verilator_coverage``.

Every model links one copy of the Verilator runtime. Before the first build, an empty module is translated
with the flags of the models and its runtime objects are compiled in ``build/coverage/obj/runtime``. Each
build copies them in before its own compile, which otherwise compiles the same runtime again for every
model. A model's evaluation code compiles at ``-O1`` and its start-up code, which registers the coverage
points and runs once, at ``-O0``. The C++ files are five times Verilator's default size (``--output-split
100000``), because every compile first loads the model's precompiled header, which is 138 MB for the full
build's top-level model. Each build prints the CPU time, user and system, of its translation and of its
compile, so the cost of every model can be read from the output of ``make coverage``.

The data of the passing runs is merged per shipped build. A test whose parameters or file list select the
sort-only build counts toward that build, one that selects the full build counts toward the full build,
and every other test counts toward both. Each build is then measured over the design files of its file
list (``rtl/bhr_full.f`` or ``rtl/bhr_sort.f``). The bound checkers (``*_chk.sv``) and the testbenches
are not measured. A line is reached when every block that holds it ran, and a branch is an arm of an
``if``, a ``case`` or a conditional operator.

The goal is 90% of lines and 90% of branches in each build. A test that fails under Verilator fails the
target unless it is listed in ``dv/known_issues.list``, and its data is not merged. With
``COVERAGE_ENFORCE=1``, as CI runs it, a build below the goal also fails the target, unless
``dv/known_issues.list`` lists it as ``coverage_full`` or ``coverage_sort`` with its figures.

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with its reason. An entry without a reason,
or one that matches no coverage point, fails the target.

Running coverage
~~~~~~~~~~~~~~~~

.. code-block:: sh

   make BUILD=build JOBS=8 coverage
   make BUILD=build coverage-report

The second command reports the data of the last run again without building anything, for instance after
a change of the exclusions. The outputs are in ``build/coverage``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``summary.txt``
     - Lines and branches per unit and build, the verdict of each build, cover points and exclusions
   * - ``missed_full.txt``, ``missed_sort.txt``
     - Every line and branch not reached, as ``file:line``
   * - ``merged_full.dat``, ``merged_sort.dat``
     - The merged data of the passing runs of each build
   * - ``annotated/``
     - The sources with the count of every point, written by ``make coverage-annotate``
   * - ``runs.mk``, ``plan.tsv``
     - The rules of the builds and runs, and what became of every declared test
   * - ``obj/``, ``logs/``
     - The Verilator models, and the Verilator and compile log of every build
   * - ``runs/``
     - The pre-step and run log of every test, and its result

Cover points
~~~~~~~~~~~~

The test plan's cover points are the conditions below. Each is a concurrent ``cover property`` of the same
name in a checker module of ``dv/coverage``, bound to its unit with ``bind``. The checkers read the unit's
ports and interfaces, and internal signals by name only where a condition is not seen at the ports (the
release reasons and store count of the bin manager, the slot and quota counts of the scheduler's admission
and the steps of its slots, the MSHR table, the facing of the triangle tester, and the line kinds and times
of the instance transformer). They are compiled only into the coverage builds. A checker goes into a build when
the source of every module it binds is in the build's file list.

``make coverage`` reports every point of the table for each build that the table names, with its count of
hits summed over every instance and run. A point of the table that no run of its build holds, a checker's
cover property that the table does not name, and a table that cannot be read all fail the target. With
``COVERAGE_ENFORCE=1`` a point with no hit fails it too, unless ``dv/known_issues.list`` lists the point
by name with its reason.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Condition
     - Builds
     - Checker
   * - ``top_ray_stall``
     - The ray intake holds ``ray_ready`` low against an offered ray after the first ray of the reset was taken
     - Both
     - ``bhr_top_cover.sv``
   * - ``top_hit_stall``
     - A result waits on the hit port because ``hit_ready`` is low
     - Both
     - ``bhr_top_cover.sv``
   * - ``top_cand_stall``
     - A candidate waits on the candidate port because ``cand_ready`` is low
     - Full
     - ``bhr_top_cover.sv``
   * - ``top_verdict_stall``
     - A verdict waits because ``verdict_ready`` is low
     - Full
     - ``bhr_top_cover.sv``
   * - ``top_apb_error``
     - An APB access completes with PSLVERR
     - Both
     - ``bhr_top_cover.sv``
   * - ``top_irq``
     - The interrupt rises
     - Both
     - ``bhr_top_cover.sv``
   * - ``top_reset_in_traffic``
     - Reset is asserted while a ray, a result or an AXI address is valid
     - Both
     - ``bhr_top_cover.sv``
   * - ``top_ray_after_reset``
     - A ray is offered in the first cycle after reset ends
     - Both
     - ``bhr_top_cover.sv``
   * - ``ctx_commit_other_accept``
     - A commit of one context fires in a cycle that accepts a ray of another
     - Both
     - ``bhr_ctx_cover.sv``
   * - ``ctx_commit_held``
     - A pending commit waits at least one cycle for the old epoch to drain, then fires
     - Both
     - ``bhr_ctx_context_cover.sv``
   * - ``ctx_commit_meets_ray``
     - A commit fires in a cycle that accepts a ray of its own context
     - Both
     - ``bhr_ctx_context_cover.sv``
   * - ``ctx_second_commit``
     - COMMIT is written again while a commit of the context is pending
     - Both
     - ``bhr_ctx_context_cover.sv``
   * - ``ctx_retire_late``
     - An old epoch retires after the cycle of its commit
     - Both
     - ``bhr_ctx_context_cover.sv``
   * - ``ctx_abort_commit_held``
     - A commit is pending while the context's abort is busy
     - Both
     - ``bhr_ctx_context_cover.sv``
   * - ``ctx_fault_repeat``
     - A fault arrives while the context's fault record already holds one
     - Both
     - ``bhr_ctx_context_cover.sv``
   * - ``ctx_ring_watermark``
     - A ring reaches its watermark
     - Sort-only
     - ``bhr_ctx_context_cover.sv``
   * - ``key_nan``
     - An accepted ray has a NaN field
     - Both
     - ``bhr_key_cover.sv``
   * - ``key_reversed``
     - An accepted ray without NaN has tmin greater than tmax
     - Both
     - ``bhr_key_cover.sv``
   * - ``key_zero_dir``
     - An accepted ray without NaN, in order, has a zero direction
     - Both
     - ``bhr_key_cover.sv``
   * - ``key_negative_zero``
     - A valid ray has a direction component of -0
     - Both
     - ``bhr_key_cover.sv``
   * - ``key_denormal``
     - A valid ray has a denormal direction component
     - Both
     - ``bhr_key_cover.sv``
   * - ``key_bypass``
     - A valid ray is accepted for a context in bypass mode
     - Both
     - ``bhr_key_cover.sv``
   * - ``key_time_nan``
     - An accepted ray has a NaN pattern in bits 321:290 and is otherwise valid (INVALID in the full build,
       valid in the sort-only build)
     - Both
     - ``bhr_key_cover.sv``
   * - ``key_time_outside``
     - A valid ray has a time that is negative, -0 included, or above 1
     - Full
     - ``bhr_key_cover.sv``
   * - ``key_keyed_stall``
     - A keyed ray waits because the bin manager is not ready
     - Both
     - ``bhr_key_cover.sv``
   * - ``key_invalid_stall``
     - An INVALID result waits because the return arbiter is not ready
     - Both
     - ``bhr_key_cover.sv``
   * - ``bin_threshold_8``
     - A list releases at a threshold of 8 rays
     - Both
     - ``bhr_bin_cover.sv``
   * - ``bin_threshold_16``
     - A list releases at a threshold of 16 rays
     - Both
     - ``bhr_bin_cover.sv``
   * - ``bin_age``
     - A list releases at its age limit
     - Both
     - ``bhr_bin_cover.sv``
   * - ``bin_watermark``
     - A list releases because the store passed its high watermark
     - Both
     - ``bhr_bin_cover.sv``
   * - ``bin_flush``
     - A list releases on a flush
     - Both
     - ``bhr_bin_cover.sv``
   * - ``bin_abort``
     - A list releases on an abort
     - Both
     - ``bhr_bin_cover.sv``
   * - ``bin_commit``
     - An old-epoch list releases on a commit
     - Both
     - ``bhr_bin_cover.sv``
   * - ``bin_conflict``
     - A list releases because a ray of another context hashes to its bin
     - Both
     - ``bhr_bin_cover.sv``
   * - ``bin_two_releases``
     - Two lists release in one cycle
     - Both
     - ``bhr_bin_cover.sv``
   * - ``bin_store_full``
     - Every store entry holds a ray
     - Both
     - ``bhr_bin_cover.sv``
   * - ``bin_packet_16``
     - A packet of 16 rays starts to drain
     - Both
     - ``bhr_bin_cover.sv``
   * - ``bin_packet_stall``
     - A packet beat waits because its consumer is not ready
     - Both
     - ``bhr_bin_cover.sv``
   * - ``bin_aborted_stall``
     - An ABORTED result of the drain waits on the return arbiter
     - Both
     - ``bhr_bin_cover.sv``
   * - ``sched_all_slots_busy``
     - All 256 slots hold a ray
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_quota_full``
     - A context with a packet waiting has all the slots of its quota
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_quota_over``
     - A context that holds no slot has a packet larger than its quota taken
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_quota_zero``
     - A context's packet waits, not taken, behind a quota of 0
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_packet_passed``
     - A context's packet is passed over while another context's packet is taken
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_dual_issue``
     - Both banks take a lookup in one cycle
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_spill``
     - A stack spill is issued
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_refill``
     - A stack refill is issued
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_spill_error``
     - A spill write returns SLVERR or DECERR
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_refill_error``
     - A refill read returns SLVERR or DECERR
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_stack_overflow``
     - A push beyond the spill area ends a ray with FAULT
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_inst_leave``
     - A ray looks up a TLAS node again after a BLAS lookup of the same ray
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_procedural``
     - A procedural leaf is sent to the hit unit
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_terminate_first``
     - A leaf ends a ray that terminates on its first hit
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_motion_line1``
     - Line 1 of a motion record is looked up
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_motion_mask_fail``
     - Line 0 of a motion record answers with a failed mask
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_motion_next_record``
     - Line 0 of a motion record is looked up after a failed mask or a BLAS of the same leaf
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_motion_blas_empty``
     - A BLAS node names a hit motion instance child, which counts as empty
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_motion_abort``
     - A ray ends ABORTED between the two lines of a motion record
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_qtri_index0``
     - A quantized triangle step with triangle index 0 is looked up
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_qtri_index1``
     - A quantized triangle step with triangle index 1 is looked up
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_qtri_index2``
     - A quantized triangle step with triangle index 2 is looked up
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_qtri_index3``
     - A quantized triangle step with triangle index 3 is looked up
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_qtri_next_line``
     - A quantized leaf goes on from triangle 3 of its line to triangle 0 of the next line
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_qtri_leaf8``
     - The first step of a quantized leaf of eight triangles is looked up
     - Full
     - ``bhr_sched_cover.sv``
   * - ``sched_qtri_blas``
     - A quantized triangle step is looked up in a BLAS
     - Full
     - ``bhr_sched_cover.sv``
   * - ``ncache_hit_under_miss``
     - A lookup hits while a fill is in flight
     - Full
     - ``bhr_ncache_cover.sv``
   * - ``ncache_lookup_stall``
     - A lookup waits because its bank is not ready
     - Full
     - ``bhr_ncache_cover.sv``
   * - ``ncache_fill_slverr``
     - A fill beat returns SLVERR
     - Full
     - ``bhr_ncache_cover.sv``
   * - ``ncache_fill_decerr``
     - A fill beat returns DECERR
     - Full
     - ``bhr_ncache_cover.sv``
   * - ``ncache_fill_fault``
     - A failed fill ends a waiting ray
     - Full
     - ``bhr_ncache_cover.sv``
   * - ``ncache_motion_replay``
     - A lookup of a line of a motion record waits on an MSHR and is answered by its replay
     - Full
     - ``bhr_ncache_cover.sv``
   * - ``ncache_merge``
     - A miss merges into the MSHR of its line
     - Full
     - ``bhr_ncache_mshr_cover.sv``
   * - ``ncache_mshr_full``
     - All 32 MSHRs are busy
     - Full
     - ``bhr_ncache_mshr_cover.sv``
   * - ``ncache_miss_waits``
     - A miss finds no MSHR it may take and waits
     - Full
     - ``bhr_ncache_mshr_cover.sv``
   * - ``ncache_commit_open``
     - A commit arrives while line reads are open
     - Full
     - ``bhr_ncache_mshr_cover.sv``
   * - ``box_four_hits``
     - All four children of a node are hit
     - Full
     - ``bhr_box_cover.sv``
   * - ``box_tie``
     - Two hit children have the same entry distance and are sorted by child order
     - Full
     - ``bhr_box_cover.sv``
   * - ``tri_cull_back``
     - A back-facing triangle that the edges hit is culled
     - Full
     - ``bhr_tri_cover.sv``
   * - ``tri_back_hit``
     - A back-facing triangle is hit
     - Full
     - ``bhr_tri_cover.sv``
   * - ``tri_quant_after_fp32``
     - A quantized triangle line reaches the triangle tester in the cycle after an FP32 record
     - Full
     - ``bhr_tri_cover.sv``
   * - ``tri_fp32_after_quant``
     - An FP32 record reaches the triangle tester in the cycle after a quantized triangle line
     - Full
     - ``bhr_tri_cover.sv``
   * - ``tri_quant_index0``
     - Triangle 0 of a quantized line is picked
     - Full
     - ``bhr_tri_cover.sv``
   * - ``tri_quant_index1``
     - Triangle 1 of a quantized line is picked
     - Full
     - ``bhr_tri_cover.sv``
   * - ``tri_quant_index2``
     - Triangle 2 of a quantized line is picked
     - Full
     - ``bhr_tri_cover.sv``
   * - ``tri_quant_index3``
     - Triangle 3 of a quantized line is picked
     - Full
     - ``bhr_tri_cover.sv``
   * - ``tri_quant_forced_miss``
     - A quantized triangle names vertex 6 or 7
     - Full
     - ``bhr_tri_cover.sv``
   * - ``tri_quant_overflow``
     - A scaled offset overflows to +infinity
     - Full
     - ``bhr_tri_cover.sv``
   * - ``tri_quant_denormal``
     - A scaled offset is a denormal
     - Full
     - ``bhr_tri_cover.sv``
   * - ``inst_enter``
     - A ray enters an instance
     - Full
     - ``bhr_inst_cover.sv``
   * - ``inst_mask_miss``
     - A ray skips a static or motion instance by its mask
     - Full
     - ``bhr_inst_cover.sv``
   * - ``inst_line0_more``
     - A line 0 passes the mask test and asks for its line 1
     - Full
     - ``bhr_inst_cover.sv``
   * - ``inst_time_negative``
     - A line 1 is loaded for a ray whose time is negative, -0 included
     - Full
     - ``bhr_inst_cover.sv``
   * - ``inst_time_end``
     - A line 1 is loaded for a ray whose time is exactly +0 or 1
     - Full
     - ``bhr_inst_cover.sv``
   * - ``inst_time_above``
     - A line 1 is loaded for a ray whose time is above 1
     - Full
     - ``bhr_inst_cover.sv``
   * - ``inst_time_inside``
     - A line 1 is loaded for a ray whose time is strictly between 0 and 1
     - Full
     - ``bhr_inst_cover.sv``
   * - ``inst_line1_after_line0``
     - A line 1 leaves the queue in the cycle after a line 0
     - Full
     - ``bhr_inst_cover.sv``
   * - ``inst_line0_after_row``
     - A line 0 leaves the queue three cycles after a static record or a line 1
     - Full
     - ``bhr_inst_cover.sv``
   * - ``inst_row_after_row``
     - A static record or a line 1 leaves the queue three cycles after another
     - Full
     - ``bhr_inst_cover.sv``
   * - ``inst_line0_run``
     - Line 0 records leave the queue in two consecutive cycles
     - Full
     - ``bhr_inst_cover.sv``
   * - ``hit_verdict_accept``
     - An ACCEPT verdict is taken
     - Full
     - ``bhr_hit_cover.sv``
   * - ``hit_verdict_ignore``
     - An IGNORE verdict is taken
     - Full
     - ``bhr_hit_cover.sv``
   * - ``hit_verdict_terminate``
     - A TERMINATE verdict is taken
     - Full
     - ``bhr_hit_cover.sv``
   * - ``hit_cand_procedural``
     - A procedural candidate is taken
     - Full
     - ``bhr_hit_cover.sv``
   * - ``hit_result_invalid``
     - An INVALID result is returned
     - Both
     - ``bhr_hit_cover.sv``
   * - ``hit_result_aborted``
     - An ABORTED result is returned
     - Both
     - ``bhr_hit_cover.sv``
   * - ``hit_result_fault``
     - A FAULT result is returned
     - Both
     - ``bhr_hit_cover.sv``
   * - ``hit_return_contention``
     - Two or more sources offer a result to the return arbiter in one cycle
     - Both
     - ``bhr_hit_cover.sv``
   * - ``hit_abort_waiting``
     - A verdict arrives for a ray that an abort has already returned
     - Full
     - ``bhr_hit_cand_cover.sv``
   * - ``hit_abort_presented``
     - A candidate is on the port while its ray is aborted
     - Full
     - ``bhr_hit_cand_cover.sv``
   * - ``mem_r_slverr``
     - A read beat returns SLVERR
     - Full
     - ``bhr_mem_cover.sv``
   * - ``mem_r_decerr``
     - A read beat returns DECERR
     - Full
     - ``bhr_mem_cover.sv``
   * - ``mem_b_slverr``
     - A write response is SLVERR
     - Both
     - ``bhr_mem_cover.sv``
   * - ``mem_b_decerr``
     - A write response is DECERR
     - Both
     - ``bhr_mem_cover.sv``
   * - ``mem_ar_stall``
     - A read address waits for ARREADY
     - Full
     - ``bhr_mem_cover.sv``
   * - ``mem_aw_stall``
     - A write address waits for AWREADY
     - Both
     - ``bhr_mem_cover.sv``
   * - ``mem_w_stall``
     - A write beat waits for WREADY
     - Both
     - ``bhr_mem_cover.sv``
   * - ``mem_r_interleave``
     - A read beat of one ID arrives inside an unfinished burst of another
     - Full
     - ``bhr_mem_cover.sv``
   * - ``mem_read_contention``
     - Fills and refills ask for the read address channel in one cycle
     - Full
     - ``bhr_mem_cover.sv``
   * - ``mem_ring_full``
     - A context has a packet waiting and its ring is full
     - Sort-only
     - ``bhr_mem_writer_cover.sv``
   * - ``mem_packet_16``
     - A ring entry of 16 rays (49 beats) is issued
     - Sort-only
     - ``bhr_mem_writer_cover.sv``
   * - ``mem_packet_fault``
     - A ray of a failed or later packet returns with FAULT
     - Sort-only
     - ``bhr_mem_writer_cover.sv``

Results
~~~~~~~

These figures come from ``make coverage`` in ``.ci/run`` of commit ``d50e9bc`` on a clean clone, with
``COVERAGE_ENFORCE=1`` and two cores shared with the other stages of CI. It built 31 models and ran the
first seed of 100 tests in 3,529 s, and all of them passed.

.. list-table::
   :header-rows: 1

   * - Build (``make coverage``)
     - Runs merged
     - Lines
     - Branches
     - Goal
     - Cover points hit
   * - Full
     - 79
     - 3,823 of 3,842 (99.5%)
     - 1,128 of 1,137 (99.2%)
     - Met
     - 117 of 117
   * - Sort-only
     - 66
     - 2,070 of 2,079 (99.6%)
     - 654 of 657 (99.5%)
     - Met
     - 47 of 47

.. list-table:: Lines and branches reached per unit, same run
   :header-rows: 1

   * - Unit
     - Lines, full build
     - Branches, full build
     - Lines, sort-only build
     - Branches, sort-only build
   * - ``bin``
     - 553 of 558
     - 182 of 184
     - 558 of 558
     - 184 of 184
   * - ``box``
     - 313 of 313
     - 71 of 71
     -
     -
   * - ``common``
     - 114 of 114
     - 62 of 62
     - 114 of 114
     - 62 of 62
   * - ``ctx``
     - 321 of 321
     - 104 of 104
     - 321 of 321
     - 104 of 104
   * - ``fp``
     - 327 of 327
     - 88 of 88
     - 327 of 327
     - 88 of 88
   * - ``hit``
     - 358 of 358
     - 116 of 116
     - 358 of 358
     - 116 of 116
   * - ``inst``
     - 98 of 98
     - 28 of 28
     -
     -
   * - ``key``
     - 120 of 120
     - 19 of 19
     - 120 of 120
     - 19 of 19
   * - ``mem``
     - 60 of 68
     - 19 of 22
     - 270 of 279
     - 81 of 84
   * - ``ncache``
     - 520 of 525
     - 187 of 191
     -
     -
   * - ``sched``
     - 793 of 794
     - 210 of 210
     -
     -
   * - ``setup``
     - 69 of 69
     - 10 of 10
     -
     -
   * - ``top``
     - 2 of 2
     - none measured
     - 2 of 2
     - none measured
   * - ``tri``
     - 175 of 175
     - 32 of 32
     -
     -

The cover points hit fewer than ten times in a build are a reset in traffic (``top_reset_in_traffic``, 6
times in the full build and 3 times in the sort-only build), a ray in the first cycle after a reset
(``top_ray_after_reset``, 4 times in the sort-only build), a PSLVERR (``top_apb_error``, once and 3 times),
the interrupt of the full build (``top_irq``, twice) and the write errors of the sort-only build
(``mem_b_slverr`` and ``mem_b_decerr``, 7 each).

In an earlier run, before the tests without a design module and the repeated runs were left out, the target
built 32 models and ran 80 tests. The two repeated runs were run once more and merged with the rest, and the
line, branch and cover point figures did not change. The three design-free tests have no point in the design
files.

Of the units, only ``bhr_mem`` is below 90% on its own, in the full build. The lines it misses there are the
packet writer's arms of the write arbitration, which the full build has no writer to take, and in the
sort-only build the traversal's read arms, for the same reason. The packet writer is not instantiated in the
full build, so it is measured only in the sort-only build. The other lines not reached are in the full
build's bin manager (5), the node cache (5) and the scheduler (1). The missed points are listed in
``missed_full.txt`` and ``missed_sort.txt``.

Verilator measures only procedural code and conditional operators, so a continuous assignment without
a conditional operator has no line point, and the lines measured (3,842 in the full build) are about a
quarter of the code lines of the design files. Toggle coverage is not measured. The cover properties of
the proof checkers (``c_long_packet`` of ``bhr_bin_sva``, ``c_two_of_line`` of ``bhr_ncache_mshr_sva``) run
only in the ``formal_*`` tests of the simulator and are not in these runs.
