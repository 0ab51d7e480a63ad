FP32 library
============

The FP32 library contains the arithmetic blocks from which the key generator, the ray setup and the testers
are built. Every block except ``bhr_fp_widen`` is a pure pipeline of fixed latency. It has no valid input, no
stall and no reset, so you carry the valid bit and any side data in a delay line of the same length. Operands
presented in cycle *t* give their result in cycle *t* + latency, one new operation in every cycle. The outputs
are registered.

.. list-table::
   :header-rows: 1
   :widths: 18 30 16 36

   * - Module
     - Ports
     - Latency
     - Result
   * - ``bhr_fp_add``
     - ``a``, ``b``, ``rm`` in, ``y`` out
     - ``FP_ADD_LAT`` (3)
     - ``a + b`` rounded in mode ``rm``
   * - ``bhr_fp_mul``
     - ``a``, ``b`` in, ``y`` out
     - ``FP_MUL_LAT`` (4)
     - ``a x b`` rounded to nearest even
   * - ``bhr_fp_rcp``
     - ``a`` in, ``y``, ``overflow`` out
     - ``FP_RCP_LAT`` (10)
     - reciprocal of ``a`` by the algorithm below
   * - ``bhr_fp_to_fixed``
     - ``a``, ``bits`` (3 bits) in, ``q`` (4 bits) out
     - ``FP_FIX_LAT`` (1)
     - ``floor(a x 2^bits)``, limited to 0 to 2^bits - 1
   * - ``bhr_fp_widen``
     - ``a``, ``down`` in, ``y`` out
     - none (combinational)
     - ``a`` moved by ``SLAB_WIDEN_ULPS`` (4) ulps

Every block also has the clock input ``clk``, except ``bhr_fp_widen``. Subtraction is an addition with the sign
bit of ``b`` inverted by you. Two combinational helpers sit inside the blocks: ``bhr_fp_csa`` reduces rows to
a sum and a carry word, and ``bhr_fp_prefix_add`` adds two words with a carry in.

Numbers
~~~~~~~

Operands and results are IEEE 754 binary32. Denormal operands are used at their value and denormal results
are delivered, never flushed to zero. There is no fused multiply-add, so a product that feeds a sum is rounded
twice. Every NaN result is the quiet NaN 0x7FC00000, whatever the sign and payload of the NaN operand. A NaN
comes from a NaN operand, from ``inf + (-inf)`` and from ``0 x inf``.

Zeros keep their IEEE 754 signs. A sum of two zeros of one sign has that sign. An exact zero sum of operands
of opposite signs, such as ``x + (-x)``, is +0 in every mode except ``RM_RDN``, where it is -0. A product
that is zero, or that underflows to zero, has the exclusive OR of the operand signs.

Rounding
~~~~~~~~

The rounding mode of ``bhr_fp_add`` is fixed for each instance. You must tie ``rm`` to a constant, because
stages 1 and 3 read it directly rather than carrying it with the operation, so no stage holds an unknown
mode before its first operation. Use one instance for each mode that you need.
``bhr_fp_mul`` and ``bhr_fp_rcp`` always round to nearest even. A result is rounded once, at the precision of
its exponent, so a denormal result is rounded at the denormal ulp. A result whose magnitude exceeds the
largest finite value after rounding is replaced as the mode requires.

.. list-table::
   :header-rows: 1
   :widths: 18 12 35 35

   * - Mode
     - Code
     - Rounds toward
     - Overflow result
   * - ``RM_RNE``
     - 0
     - nearest, ties to even
     - infinity of the result's sign
   * - ``RM_RTZ``
     - 1
     - zero
     - largest finite value (0x7F7FFFFF) of the result's sign
   * - ``RM_RDN``
     - 2
     - minus infinity
     - +0x7F7FFFFF if positive, -infinity if negative
   * - ``RM_RUP``
     - 3
     - plus infinity
     - +infinity if positive, -0x7F7FFFFF if negative

Reciprocal
~~~~~~~~~~

``bhr_fp_rcp`` computes the reciprocal from a seed table and two Newton-Raphson steps in unsigned integer
arithmetic. The result is defined bit for bit by these steps, not by the correctly rounded quotient.

1. A NaN gives 0x7FC00000, a zero gives the infinity of its sign and an infinity gives the zero of its sign.
2. A finite nonzero ``a`` is normalized to a 24-bit significand ``m`` with ``m[23]`` set and an unbiased
   exponent ``E``, so that ``|a| = m / 2^23 x 2^E``. A denormal is shifted up until its leading one reaches
   bit 23, and ``E`` is lowered by the shift (``E = -149`` for 0x00000001).
3. The seed is ``T[i]`` with ``i = m[22:16]`` (``RCP_TABLE_BITS`` = 7) and
   ``T[i] = floor((2^25 + 257 + 2i) / (2 (257 + 2i)))``, which is 2^24 / (257 + 2\ *i*) rounded half up.
   The entries run from 65281 (``i`` = 0) down to 32832 (``i`` = 127). The table is built at elaboration.
4. ``y0 = T[i] x 2^16``, a fixed-point value with 32 fraction bits.
5. Each of two steps computes ``p = floor(m y / 2^23)``, ``e = 2^33 - p`` and ``y = floor(y e / 2^32)``.
6. ``y2`` has its leading one at bit 31, or at bit 32 if ``y2`` is at least 2^32. The result is
   ``y2 / 2^32 x 2^-E`` with the sign of ``a``, rounded once to nearest even with a 24-bit significand, a guard
   bit and a sticky bit made of every lower bit. A result below the normal range is shifted right into a
   denormal before that rounding, and the bits shifted out join the sticky bit.
7. A result that rounds beyond the largest finite value is the infinity of the sign of ``a``, and
   ``overflow`` is set. This happens exactly for the finite nonzero operands with bits 30:0 at most 0x00200000
   (magnitude at most 2^-128). ``overflow`` is clear for every other operand, NaNs, zeros and infinities
   included.

The hardware computes each step in the equivalent form ``y' = y + floor(y d / 2^32)`` with ``d = e - 2^32``,
which is exact because ``y 2^32`` is a multiple of 2^32. Over all significands ``d`` is small, so the
multipliers are narrow. ``d`` of step 1 lies within 25 bits with its sign, and ``d`` of step 2 lies in [0,
2^16), so only the low 39 bits of ``m y1`` are formed. The ranges below were measured over all 2^23
significands by the vector generator of the FP32 test (``make test TESTS=fp``), which stops the test if a
value leaves the width that the hardware holds. Since the steps depend on ``m`` alone, those ranges hold for
every operand.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Value
     - Width
     - Range over all significands
   * - ``m``
     - 24
     - 0x800000 to 0xFFFFFF
   * - ``T[i]``
     - 16
     - 32832 to 65281
   * - ``p``, step 1
     - not held
     - 0xFF010000 to 0x100FF0001
   * - ``d``, step 1
     - 25, signed
     - -0xFF0001 to 0xFF0000
   * - ``y1``
     - 32
     - 0x7FFFE080 to 0xFFFF01FF
   * - ``p``, step 2
     - not held
     - 0xFFFF01FF to 0x100000000
   * - ``d``, step 2
     - 16
     - 0 to 0xFE01
   * - ``y2``
     - 32
     - 0x8000007F to 0xFFFFFFFF

Every product (``m T[i]``, ``T[i] d`` of step 1 with ``y0`` beside it, the low 39 bits of ``m y1``, and ``y1 d``
of step 2 with ``y1 2^32`` beside it) is reduced by rows of full adders to a sum and a carry word, which the
next stage adds exactly. The row of the sign bit of ``d`` of step 1 holds ``-T[i] x 2^24``.
Because ``y2`` stays below 2^32, its leading one is always at bit 31 and the exponent before rounding is never
below -1, so a denormal result is shifted by one or two places.

The result is within one ulp of the correctly rounded reciprocal. Over all significands of a normal result,
16558 of the 2^23 differ from the correctly rounded value, each by one ulp.

``make test TESTS=fp_rcp_sweep`` presents ``1.m`` for all 2^23 significands to ``bhr_fp_rcp`` and compares
every result with the vectorized model of the vector generator, which is checked against the scalar model
first. Operands of other exponents and the special cases are covered by ``make test TESTS=fp``.

Pipeline stages
~~~~~~~~~~~~~~~

Each stage holds at most one carry chain or one tree of full adders, so that the blocks close at 400 MHz
inside the units that use them. The long carry chains (the magnitude and exponent compares of the adder, its
rounding increment, the product sum of the multiplier and the sums of ``y1`` and ``y2``) are parallel-prefix
adders (``bhr_fp_prefix_add``). Written as plain additions, synthesis builds them as ripple chains that fill
the cycle by its own estimate and miss it on the netlist as written.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Module
     - Stages
   * - ``bhr_fp_add``
     - 1: order by magnitude and align the operand of the lower exponent, 2: add and count the leading
       zeros, 3: normalize, round and pack
   * - ``bhr_fp_mul``
     - 1: the 24 rows of the significand product reduced to a sum and a carry word, and the exponent sum,
       2: the addition of the two words and the choice of shift, 3: shift and normalize, 4: round and pack
   * - ``bhr_fp_rcp``
     - 1: normalize and look up ``T[i]``, 2 and 3: ``d`` of step 1, 4 and 5: ``y1``, 6 and 7: ``d`` of step
       2, 8 and 9: ``y2``, 10: round for each denormal shift at once, select by the shift and pack

Conversion to fixed point
~~~~~~~~~~~~~~~~~~~~~~~~~

``bhr_fp_to_fixed`` returns ``q = floor(a x 2^bits)`` limited to 0 to 2^bits - 1, computed exactly without
rounding. The key generator uses ``bits`` of 2 to 4.

- A negative operand, -0 and -infinity included, gives 0, as do +0 and a NaN of either sign.
- An operand of at least 1.0, +infinity included, gives 2^bits - 1.
- A ``bits`` value above 4 acts as 4, and ``bits`` of 0 or 1 follow the same rule (0 always gives 0).

Widening
~~~~~~~~

``bhr_fp_widen`` moves ``a`` by ``SLAB_WIDEN_ULPS`` ulps in the order of the FP32 values, toward minus
infinity when ``down`` is 1 and toward plus infinity when it is 0. The operand is mapped to the signed
integer ``+bits[30:0]`` or ``-bits[30:0]`` by its sign, with both zeros mapped to 0. The step is added or
subtracted, and the integer is mapped back. A result of 0 is +0 and a magnitude of 0x7F800000 or more is the
infinity of the result's sign. Infinities and NaNs pass unchanged (a NaN is not replaced by 0x7FC00000 here).

.. list-table::
   :header-rows: 1
   :widths: 25 15 25 35

   * - ``a``
     - ``down``
     - ``y``
     - Note
   * - 0x00000000 (+0)
     - 1
     - 0x80000004
     - crosses zero
   * - 0x80000004
     - 0
     - 0x00000000
     - a zero result is +0
   * - 0x80000001
     - 0
     - 0x00000003
     - crosses zero
   * - 0x7F7FFFFE
     - 0
     - 0x7F800000
     - saturates to +infinity
   * - 0xFF800000
     - 0
     - 0xFF800000
     - infinities pass
