Instance transformer
====================

The instance transformer (``bhr_inst``) takes the instance records of a leaf from the node cache, tests the
instance mask, transforms the ray of the record's slot into the instance's object space and sets up that ray
for the box and triangle testers. A motion instance takes two records, line 0 and line 1 of its 128-byte
record, and its matrix is interpolated at the ray's time before the transform. Every record is answered,
whether the ray enters the instance or not, and every record leaves exactly 43 cycles after it left the
input queue, so records never meet in the datapath or on the outputs. The interpolation and the transform
follow the Instance transform of the interface specification operation by operation, and the setup is the
shared ray setup (``bhr_ray_setup``), so the instance-space rays match a reference model bit for bit.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``inst_in``
     - ``bhr_credit_if.dst`` of ``inst_in_t``
     - Instance records from the node cache, with the slot of the ray and the line kind (static, motion
       line 0 or motion line 1)
   * - ``world_ray``
     - ``bhr_pipe_if.dst`` of ``world_ray_wr_t``
     - World ray (origin, direction, ``tmin``, mask, flags and time) of each admitted ray, from the
       scheduler
   * - ``inst_ray_wr``
     - ``bhr_pipe_if.src`` of ``ray_setup_wr_t``
     - Instance box ray and triangle ray of an entered instance, to the box and triangle testers
   * - ``result``
     - ``bhr_pipe_if.src`` of ``inst_res_t``
     - Slot, ``enter``, ``more``, instance index, instance flags and BLAS root of every record, to the
       scheduler

Flow control
------------

The transformer owns an input queue of 16 records (``TESTER_QUEUE_DEPTH``). You start with 16 credits, send
a record only while you hold one, and get a credit back (``inst_in.credit``) in every cycle in which the
transformer takes a record from the queue. The datapath handles one row of a matrix a cycle, so a record
with a matrix to transform holds the queue for three cycles and a line 0 for one.

.. list-table::
   :header-rows: 1

   * - Records
     - Cycles of the queue
   * - Static record
     - 3
   * - Motion line 0
     - 1
   * - Motion line 1
     - 3
   * - Motion instance (line 0 and line 1)
     - 4

Neither output has a ready, so the receivers must take every beat. Results can leave in consecutive cycles
when line 0 records follow each other.

A slot may have one record in the transformer at a time, from the cycle it is sent to the cycle of its
result. The world ray of a slot is written when the ray is admitted, and a record may enter the queue from
the cycle after that write. It must not be written again while a record of the slot is in the transformer,
because the origin and direction are read ten cycles after the record leaves the queue.

Answers
-------

The ray passes the mask test when its mask AND the instance mask is nonzero. A motion instance is tested on
line 0, and its line 1 is sent only when line 0 answered ``more``.

.. list-table::
   :header-rows: 1

   * - Record
     - Mask test
     - ``enter``
     - ``more``
     - Instance ray written
     - Fields in the answer
   * - Static record
     - passes
     - 1
     - 0
     - yes
     - the record's own
   * - Static record
     - fails
     - 0
     - 0
     - no
     - the record's own
   * - Line 0
     - passes
     - 0
     - 1
     - no
     - the record's own
   * - Line 0
     - fails
     - 0
     - 0
     - no
     - the record's own
   * - Line 1
     - passed on line 0
     - 1
     - 0
     - yes
     - line 0's, from the stash, with flag bits 7:4 zero

Line 1 holds the time-1 matrix in bytes 0 to 47. The rest of the line is never read.

Bits 7:4 of the instance flags are reserved, and no unit reads them. A static record or a line 0 answers
with all eight bits of its own flags byte, and a line 1 with bits 3:0 of its line 0 and bits 7:4 zero,
because the stash keeps only the four defined bits. The instance ray carries the same flags as the
answer.

Stash
-----

A passing line 0 writes its matrix, which is the time-0 matrix, its BLAS root, its instance index and flag
bits 3:0 into a per-slot stash of 256 entries of 454 bits. The stash is a 1R1W RAM behind the RAM wrapper.
It is written in the cycle after the line 0 leaves the queue, and it is read only by a line 1, three cycles
after the line 1 leaves the queue. Because a slot has one record in flight and its line 1 follows the answer
to its line 0, the two never meet on one entry.

An abort, fault or reset between the two lines leaves the entry stale. It needs no clean-up, because only a
line 1 reads the stash and a new ray of the slot always sends its own line 0 first.

Pipeline
--------

The world rays are kept in two 256-entry RAMs indexed by slot and written from ``world_ray`` in the cycle they
arrive. One holds the time and mask, which are read when a record leaves the queue. The other holds origin,
direction, ``tmin`` and the ray flags, which are read when the record's rows reach the transform, so that
no delay line carries them.

Stages are counted in cycles after the record leaves the queue.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - Pop. Time and mask read
   * - 1
     - Record loaded, mask test, time clamped, stash written by a passing line 0
   * - 2 to 4
     - Rows of the loaded matrix multiplied by ``t``, one a cycle. ``sub(1, t)`` begins
   * - 3
     - Stash read by a line 1
   * - 5 to 7
     - Rows of the stashed matrix multiplied by ``sub(1, t)``
   * - 9 to 11
     - Products summed into the interpolated rows
   * - 10
     - Origin, direction, ``tmin`` and flags read
   * - 12 to 14
     - Interpolated rows enter the transform
   * - 25 to 27
     - Transformed rows leave. Row 2 goes to the ray setup with rows 0 and 1
   * - 43
     - Result, and the instance ray of an entered instance

Interpolation
-------------

The time is clamped to [0, 1]. A negative time, -0 included, counts as 0, and a time of 1 or more as 1. A NaN
time never arrives, because the key generator ends such rays as INVALID. Each element of the interpolated
matrix is the time-0 element at ``t`` = 0, the time-1 element at ``t`` = 1, and
``add(mul(sub(1, t), m0), mul(t, m1))`` strictly between, with four multiplies by ``t``, four by
``sub(1, t)`` and four adds per row.

The ends are selected by the operands rather than by a multiplexer behind the adds. At ``t`` = 0 every
product with the time-1 matrix is replaced by -0, and the time-0 element is multiplied by ``sub(1, 0)`` = 1,
so the sum is the time-0 element. At ``t`` = 1 the time-0 operands are replaced by -0, so their products are
-0 and the sum is the time-1 element. A -0 added to any value, a zero of either sign included, returns that
value, and a multiply by 1 is exact for denormals and infinities. The only difference from a plain
selection is that a NaN element comes out as the canonical NaN. The transform cannot show the difference,
because every matrix element enters a multiply or an add, which turns any NaN into the canonical NaN.

A static record runs through the same stages as a motion record at ``t`` = 1, with its matrix on the time-1
side, so every record has the same latency. A line 0 passes the stages without using a row.

Transform
---------

The interpolated rows go through one row datapath in three consecutive cycles. For row *r* it computes

- ``o'_r = add(add(add(mul(m[r][0], o_x), mul(m[r][1], o_y)), mul(m[r][2], o_z)), m[r][3])``
- ``d'_r = add(add(mul(m[r][0], d_x), mul(m[r][1], d_y)), mul(m[r][2], d_z))``

with six multipliers and five adders, each rounding to nearest even, in the order written. Row 2 leaves 13
cycles after it entered, and the three rows then go to the ray setup with the world ``tmin``, the ray flags,
the instance index and the instance flags. A line 0 also passes the setup, so that its slot and fields
reach the result at the same latency as every other record.

The setup output and the result leave in the same cycle. The instance ray is written on ``inst_ray_wr`` only
for an entered instance. Because the result and the write come together, the scheduler's next box step for
the slot always finds the instance rays in the testers. The transformer does not restore the world-space
ray. The testers keep world and instance rays in separate RAMs, and the level of each step picks the RAM.

Verification
------------

``make test TESTS=inst`` runs the unit testbench (``dv/inst``) on the records of
``dv/inst/gen_inst_vectors.py``, which computes the interpolation and the transform with softfloatpy and
the reciprocal, dominant axis and shear constants of the ray setup with its own integer arithmetic, all
written from the interface specification. The file has three sections, which the testbench sends in order:

- A random mix of static and motion records with random gaps. It starts with the limit cases of the
  interpolation (times of 0, -0, 1, their neighbours, negative times and times above 1, with signed zeros,
  denormals, infinities and NaNs in either matrix, and equal matrices) and includes line 0 records that
  are left without their line 1. The block is reset in the middle of this section.
- A stream of static records, line 0 and line 1 records, sent back to back.
- A stream of motion instances with passing masks, sent back to back, for the rate.

The testbench holds a line 1 until the answer to its line 0 has been seen, never sends a line 1 whose line 0
came before a reset, and writes a world ray only for a slot with no record in flight. It fills the reserved
bytes of every record with random bits. It compares every answer and every instance ray with the expected
values, checks the credits, and measures the latency. For the rate it times every pop whose record was
waiting in the queue, and fails if any such gap is not 1 cycle after a line 0 and 3 cycles after a static
record or a line 1, or if fewer than three quarters of the gaps of a back-to-back section were set by the
queue.

On the vectors of ``make test TESTS=inst`` (seed 1, 7,816 records), every queue-limited gap is 1 cycle after
a line 0 and 3 cycles after a static record or a line 1, which gives 4.00 cycles per motion instance and
3.00 per static record, and every record leaves 43 cycles after its pop.

The bound checker (``bhr_inst_chk``) asserts the credits and the queue count, one record per slot in flight,
no world ray written under a record in flight, the three-cycle spacing after a static record or a line 1,
that no two records share a row stage, that only a passing line 0 writes the stash and only a line 1 reads
it, that a line 1 follows a passing line 0 of the same ray, that the stash is never read and written at one
entry in one cycle, that a line 1 never carries a NaN time, and that every record answers in its own slot
exactly 43 cycles after it left the queue. The cover points of ``dv/coverage/bhr_inst_cover.sv`` are listed
in the test plan.

Synthesis
---------

``make synth-inst`` gives 109,007 cells, of which 19,519 are registers, and 38 macros in 23,616 square
micrometres at the slow corner. The stash takes 16 of the macros (two rows of eight ``fakeregfile_128x64``,
because 454 bits need eight columns of 64), the world-ray RAMs ten and the input queue twelve. The worst
register-to-register slack is 324 ps on the netlist and 414 ps by the layout estimate, with no failing
endpoint. The worst path lies in the row datapath's adder, not in the interpolation.
