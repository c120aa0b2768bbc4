Lanes
-----

The four lanes of ``ej_rot`` are identical and independent except for the
shared saturation count. Lane ``l`` takes its operands from bits
``24 l + 23`` to ``24 l`` of ``rot_a0_i`` and ``rot_a1_i`` and bits
``18 l + 17`` to ``18 l`` of ``rot_b0_i`` to ``rot_b3_i``, and drives the same
positions of ``rot_r0_o``, ``rot_r1_o`` and bits ``40 l + 39`` to ``40 l`` of
``rot_acc0_o`` and ``rot_acc1_o``.

In the formulas below every value is an integer of unlimited width,
``a >> n`` is ``floor(a / 2^n)`` and ``a << n`` is ``a * 2^n``.

Operand formats
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Operation
     - a0, a1
     - b0
     - b1
     - b2, b3
   * - ROTATE
     - x, y, signed 24-bit
     - 1 - cos θ, unsigned 18-bit, LSB 2^-19
     - sin θ, signed 18-bit, LSB 2^-17
     - unused
   * - CMUL
     - real and imaginary part of a, signed 24-bit
     - real part of b, signed 18-bit
     - imaginary part of b, signed 18-bit
     - unused
   * - DOT, DOTACC
     - signed 24-bit
     - signed 18-bit
     - signed 18-bit
     - signed 18-bit

The scale of a0 and a1 is the caller's. ROTATE returns r0 and r1 at the
scale of x and y, and CMUL returns its products shifted right by
``rot_shift_i``.

Products
~~~~~~~~

Each lane has four multipliers. Each takes a 24-bit signed operand and an
18-bit operand, which is read as unsigned for the products with 1 - cos θ of
ROTATE and as signed in every other case.

.. list-table::
   :header-rows: 1

   * - Product
     - ROTATE
     - CMUL
     - DOT, DOTACC
   * - m0
     - a0 × b0 (b0 unsigned)
     - a0 × b0
     - a0 × b0
   * - m1
     - a1 × b1
     - a1 × b1
     - a1 × b1
   * - m2
     - a1 × b0 (b0 unsigned)
     - a1 × b0
     - a1 × b3
   * - m3
     - a0 × b1
     - a0 × b1
     - a0 × b2

The sums and the shift n applied to them are:

.. list-table::
   :header-rows: 1

   * - Operation
     - S0
     - S1
     - n
   * - ROTATE
     - (a0 << 19) - m0 - (m1 << 2)
     - (a1 << 19) - m2 + (m3 << 2)
     - 19
   * - CMUL
     - m0 - m1
     - m2 + m3
     - ``rot_shift_i``, 0 to 63
   * - DOT, DOTACC
     - m0 + m1
     - m2 + m3
     - none

Because sin θ has two fraction bits fewer than 1 - cos θ, ROTATE scales its
sine products by 4 so that both terms carry 19 fraction bits. S0 and S1 are
exact. They need at most 46 bits.

Rounding and saturation
~~~~~~~~~~~~~~~~~~~~~~~

ROTATE and CMUL round each sum once, to nearest with ties away from zero:

.. code-block:: text

   rnd(S, 0) = S
   rnd(S, n) = (S + 2^(n-1) - (S < 0 ? 1 : 0)) >> n        for n >= 1

For n of 46 or more the rounded value is 0. The rounded value is then
clamped to the output range, and the clamped value is sign-extended to 24
bits.

.. list-table::
   :header-rows: 1

   * - ``rot_vsat_i``
     - Range of r0 and r1
   * - 0
     - -2^23 to 2^23 - 1 (A width)
   * - 1
     - -2^20 to 2^20 - 1 (V width)

An output whose rounded value lies outside the range is one saturation.

DOT and DOTACC leave r0 and r1 at zero and write the two 40-bit accumulators
of the lane, which saturate rather than wrap:

.. code-block:: text

   DOT:     acc0 = sat40(S0)          acc1 = sat40(S1)
   DOTACC:  acc0 = sat40(acc0 + S0)   acc1 = sat40(acc1 + S1)

``sat40`` clamps to -2^39 to 2^39 - 1, and every accumulator that is clamped
is one saturation. ROTATE and CMUL leave the accumulators unchanged. The
accumulators are cleared by reset only. ``rot_acc0_o`` and ``rot_acc1_o``
always show the current accumulator values, which in the cycle of a result
include that request.

Saturation count
~~~~~~~~~~~~~~~~

``rot_sat_count_o`` is a 16-bit count of saturations over all four lanes, so
one request adds 0 to 8. The count stops at 65535. A result's saturations
are included from the cycle after the result is presented. A cycle with
``rot_sat_clear_i`` high sets the count to zero and discards the
saturations of the result presented in that cycle.

Timing
~~~~~~

Every result appears ``EJ_ROT_LAT`` = 4 cycles after its request, with
``rot_valid_o`` and the request's tag, whatever the operation. The stages are
the operand select, the products, the sums with the rounding constant, and
the rounding, saturation and accumulation. Back-to-back DOTACC requests
accumulate correctly, because the accumulator is read and written in the
last stage. r0 and r1 are valid only while ``rot_valid_o`` is high.
