Instance transformer
====================

The instance transformer (``bhr_inst``) takes an instance record from the node cache, tests the instance
mask, transforms the ray of the record's slot into the instance's object space and sets up that ray for the
box and triangle testers. It answers the scheduler with the outcome of every record, whether the ray enters
the instance or not. The transform follows the Instance transform of the interface specification operation
by operation, and the setup is the shared ray setup (``bhr_ray_setup``), so the instance-space rays match a
reference model bit for bit.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``inst_in``
     - ``bhr_credit_if.dst`` of ``inst_in_t``
     - Instance records from the node cache, with the slot of the ray
   * - ``world_ray``
     - ``bhr_pipe_if.dst`` of ``world_ray_wr_t``
     - World ray (origin, direction, ``tmin``, mask and flags) of each admitted ray, from the scheduler
   * - ``inst_ray_wr``
     - ``bhr_pipe_if.src`` of ``ray_setup_wr_t``
     - Instance box ray and triangle ray of an entered instance, to the box and triangle testers
   * - ``result``
     - ``bhr_pipe_if.src`` of ``inst_res_t``
     - Slot, ``enter``, instance index, instance flags and BLAS root of every record, to the scheduler

Flow control
------------

The transformer owns an input queue of 16 records (``TESTER_QUEUE_DEPTH``). You start with 16 credits, send
a record only while you hold one, and get a credit back (``inst_in.credit``) in every cycle in which the
transformer takes a record from the queue. It takes a record every three cycles, because its transform
datapath handles one row of the matrix a cycle. Neither output has a ready, so the receivers must take every
beat.

Operation
---------

The world rays are kept in a 256-entry RAM indexed by slot and written from ``world_ray`` in the cycle they
arrive. A record may enter the queue from the cycle after its slot's world ray was written.

When a record leaves the queue its slot's world ray is read, and in the next cycle the record and the ray
are held for the transform. The ray enters the instance when its mask AND the instance mask is nonzero. The
rows of the matrix then go through one row datapath in three consecutive cycles. For row *r* it computes

- ``o'_r = add(add(add(mul(m[r][0], o_x), mul(m[r][1], o_y)), mul(m[r][2], o_z)), m[r][3])``
- ``d'_r = add(add(mul(m[r][0], d_x), mul(m[r][1], d_y)), mul(m[r][2], d_z))``

with six multipliers and five adders, each rounding to nearest even, in the order written. The row that
issues next is registered a cycle ahead, from the held matrix or, for row 0, from the record just loaded, so
that the issue state drives no multiplier. Row 2 reaches the end 13 cycles after it started. The three rows then go to the ray setup with the world ``tmin``, the ray
flags, the instance index and the instance flags.

The setup output and the result leave in the same cycle, 33 cycles after the record left the queue. The
instance ray is written on ``inst_ray_wr`` only for an entered instance. The result leaves for every record,
so the scheduler can go on to the next record or pop its stack. Because the result and the write come
together, the scheduler's next box step for the slot always finds the instance rays in the testers.

The transformer does not restore the world-space ray. The testers keep world and instance rays in separate
RAMs, and the level of each step picks the RAM.

Verification
------------

``make test TESTS=inst`` runs the unit testbench (``dv/inst``) on 6,000 records from
``dv/inst/gen_inst_vectors.py``, which computes the transform with softfloatpy and the reciprocal, the
dominant axis and the shear constants of the ray setup with its own integer arithmetic, all written from the
interface specification. The records mix rotations, scales, translations, random bit patterns, zeros,
denormals, infinities and NaNs, and masks that do and do not match. The testbench compares every result and
every instance ray with the expected values, checks that an instance ray is written only for an entered
instance, counts the credits, resets the block in mid-traffic, and measures the rate and the latency. The
bound checker (``bhr_inst_chk``) checks the credit-fed queue, the spacing of the records, the row order and
the result queue beside the ray setup.
