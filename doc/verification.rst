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

Mutants
-------

Mutation testing shows whether the unit tests notice a wrong line of RTL. Every mutant is a deliberate test
bug, a one-line change that is applied to a copy of the sources in ``build/mutants/<id>/`` and never to the
design itself. The mutants are listed in ``dv/mutants/mutants.tsv``, one row each, with the file and line, the
old and the new text, the kind (control or datapath), the operator, the tests that must catch the mutant with
their seeds, and a status of ``live`` or ``waived:`` followed by the reason.

Running the mutants
~~~~~~~~~~~~~~~~~~~

You run every row with ``make mutants`` (``JOBS`` mutants at a time, ``MUTANT_TIMEOUT`` seconds for each
simulation, 300 by default). The runner first runs the named tests on an unmutated copy, and stops if any of
them fails, because a failing test proves nothing about a mutant. For each row it then copies the sources,
checks that the line still reads as the old text, writes the new text and builds every named bench with the
simulator's elaboration command from the tool include (``sim_elab_cmd``). It runs the tests through ``make
test`` in the copy, so the simulator command, the pre-steps and the pass criteria are those of the test
runner. A mutant is killed when a run fails after a clean build, whether a check of the testbench, a bound
checker or the cycle watchdog fires. A build error, a wall-clock time-out, a line that is gone and a surviving
mutant that is not waived all fail the target. The closing line counts killed and waived mutants as passed.
The results of the last run are in ``build/mutants/results.tsv``.

At most two rows may be waived, and only for a mutant that is equivalent to the design. The runner proves
each waived survivor equivalent again on every run with eqy (``dv/mutants/prove.py``), which matches the
registers of the two designs by name and proves every partition between them, so the proof is not bounded.
A waiver whose proof fails counts as a survivor.

Drawing rows
~~~~~~~~~~~~

``dv/mutants/draw.py`` draws the rows and only ever appends to the table. It accepts a unit only when its RTL
is committed without local changes and its own tests pass. The candidates are the logic lines of the unit's
design files: assignments, conditions, case-item statements and port connections that carry an expression.
Checkers, interfaces, the shared package, declarations, constants, functions that only constants call,
structure such as ``begin`` and ``end``, and tie-offs of a bare constant are left out. The rows are shared out
over the units in proportion to their logic lines, and half of each share is control logic. A line is control
when it is a condition, a reset branch, a counter stepped by one, or an assignment to a handshake, strobe,
pointer or state signal, and datapath otherwise. One ``shuf`` over all candidates, with a random source made
from the seed text, picks the lines, so a draw from the same commit always gives the same rows.

Each line gets the first operator of this list that applies to it.

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - ``reset_value``
     - In a reset branch, flips the lowest bit of a literal reset value, or inverts any other value
   * - ``relational``
     - Swaps ``<`` with ``<=`` and ``>`` with ``>=``
   * - ``equality``
     - Swaps ``==`` and ``!=``
   * - ``logical``
     - Swaps ``&&`` and ``||``
   * - ``add_sub``
     - Swaps a binary ``+`` and ``-``
   * - ``constant``
     - Flips the lowest bit of a literal
   * - ``bit_index``
     - Moves a number in a select by one toward the inside of the vector
   * - ``negation``
     - Drops a ``!`` or ``~``
   * - ``mux_arms``
     - Swaps the two arms of ``?:``

When a unit's tests first pass, you draw its rows with, for example, ``python3 dv/mutants/draw.py --units box
tri --count 4`` and commit the table before the first run. A row leaves the table only when its line is gone
or the mutant does not build.

Results
~~~~~~~

The first draw took 30 rows from the primitives, the FP32 library, the context manager, the key generator and
the memory port, 15 of them control logic.

.. list-table::
   :header-rows: 1

   * - Unit (``make mutants``)
     - Rows
     - Killed
     - Waived
   * - Primitives, ``rtl/common``
     - 3
     - 3
     - 0
   * - FP32 library, ``rtl/fp``
     - 8
     - 7
     - 1
   * - Context manager, ``rtl/ctx``
     - 8
     - 8
     - 0
   * - Key generator, ``rtl/key``
     - 3
     - 3
     - 0
   * - Memory port, ``rtl/mem``
     - 8
     - 8
     - 0

The waived row ``m012`` changes ``s1_exp < 1 - SHIFT_MAX`` to ``<=`` in ``bhr_fp_mul``. At the boundary both
arms of the select give a right shift of ``SHIFT_MAX``, so the mutant is equivalent, and eqy proves it.
Two kills are narrow. The bound checker of ``bhr_key``, not the testbench's own scoreboard, caught ``m023``
(one more invalid ray admitted than the queue holds), and only with seed 3 of ``key_full``. The mutant
``m011`` reads past the single row of a macro tiling. Slang refuses that select, but the simulator builds it,
and the RAM testbench catches the unknown read data.
