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

``ray_is_valid(ray)`` applies the intake checks. ``sort_key(ray, cfg)`` and ``ray_bin(ray, cfg, build)`` give
the 17-bit key and the bin, where ``cfg`` is the ``ctx_cfg_t`` bank of the ray's (context, epoch).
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

An INSTANCE child inside a BLAS is counted in ``unsupported`` and not followed.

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
       ``lines``, ``rays`` and the verdict ``policy`` (seed, accept percentage), in hex
   * - ``mem.hex``
     - One 64-byte line per text line, its address and its value in hex (byte 0 in the low bits)
   * - ``rays.hex``
     - One 384-bit ray per line in hex; the tag is the ray index and ``user`` is filled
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

The tests generate the scenes into the build folder. Two small scenes are kept in ``dv/tests/cases``
(``scene_edges`` and ``scene_mixed``), generated by the same script with the command in their headers.

To build a scene yourself:

.. code-block:: sh

   python3 dv/scenes/gen_scene.py --scene team --out build/model/scenes/team

Model tests
-----------

``make test TESTS="model_softfloat model_selftest"`` runs both tests of the model.

``model_softfloat`` checks the arithmetic against softfloatpy. ``dv/model/check_softfloat.py`` writes random
and special vectors, with the expected results from softfloatpy, for the four rounding modes of the sum and
product, the compares, ``widen`` and ``to_fixed``. It also carries its own implementations of the reciprocal,
ray setup, box test, triangle test, instance transform and sort key, built on softfloatpy, and writes their
results. ``tb_softfloat`` runs the model on every vector and compares bit for bit. It also checks the
reciprocal of every significand against the correctly rounded value.

``model_selftest`` traces every ray of the generated scenes and of the two kept scenes, and compares with the
brute force. A ray must have the same primitive and instance, or miss in both, in at least 99% of the rays that
are not aimed at an edge, and every ``t`` must be within a relative 1e-4 of the float64 value. Every ray
aimed at an edge or vertex must hit. For every node that a ray reaches, no child that a float64 slab test hits
may be culled. ``front_face`` must follow the geometric facing of the brute force in every hit, or in none.
The test also checks the packet checker with legal and illegal packets, ``allows`` and ``allows_candidate``
with exact and changed results, and ``markov_queue`` against a simulation of the same queue.

.. list-table::
   :header-rows: 1

   * - Result (``make test``, targets ``model_softfloat`` and ``model_selftest``)
     - Value
   * - Vectors matching softfloatpy and the Python implementations
     - 146,494 of 146,494
   * - Reciprocals of all 2^23 significands in [1, 2)
     - 8,372,050 correctly rounded, the rest within 1 ulp
   * - Rays with the brute-force primitive and instance, or a miss in both
     - 3,368 of 3,368 (all scenes, rays not aimed at edges)
   * - Largest relative error of ``t``
     - 5.1e-6
   * - Rays aimed at edges and vertices that hit
     - 2,930 of 2,930
   * - Children hit in float64 and culled by the model
     - 0 of 281,064
   * - Hits whose ``front_face`` follows the geometric facing
     - 2,782 of 2,782 (2,445 front-facing, 337 back-facing)
   * - Rays whose result depends on the order of traversal (``order_safe`` low)
     - 0

A triangle is front-facing when its normal (v1 - v0) x (v2 - v0) points toward the ray origin, that is when its
vertices appear counter-clockwise from the ray origin in a right-handed frame.

The edge rays caught a copy of the model that treats a zero edge function as a miss. They did not make a copy
that computes the edge functions from the differences of the projected vertices miss, so they are a weak check
of the antisymmetry itself, which ``model_softfloat`` checks bit for bit instead.
