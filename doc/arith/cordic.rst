CORDIC
------

``ej_cordic`` is a circular CORDIC of 12 micro-rotation stages followed by a
one-step tail. The micro-rotations settle the upper half of the result bits,
and the tail finishes the rotation with one multiply by the residual angle or,
for vectoring, one multiply by a reciprocal. This is the low-latency hybrid
scheme of section 3.2 (DSP-enabled CORDIC arithmetic cell modification for
Vector and Rotation modes) of the thesis on a CORDIC-based SVD and QR
accelerator. The reciprocal comes from a 256-entry seed table and one Newton
step, and RECIP uses the same tail with the micro-rotations bypassed.

In the formulas below every value is an integer of unlimited width,
``a >> n`` is ``floor(a / 2^n)``, ``a << n`` is ``a * 2^n`` and ``lead(v)``
is the position of the most significant one of ``v > 0`` (``lead(1) = 0``).

Formats
~~~~~~~

An angle is a 24-bit binary angle in which 2^24 is one full turn. It may be
read as signed (-2^23 is a half turn) or unsigned, because the CORDIC wraps.

.. list-table::
   :header-rows: 1

   * - Op
     - Operands
     - ``cor_x_o``
     - ``cor_y_o``
     - ``cor_z_o``
     - ``cor_shift_o``
   * - ROTATE (0)
     - z angle, ``cor_gain_i`` (0 for g = 1, 1 for g = √2)
     - g cos z, Q2.22
     - g sin z, Q2.22
     - 0
     - 0
   * - VECTOR (1)
     - x, y signed 24-bit, any common scale
     - 0
     - 0
     - atan(y / x), angle
     - 0
   * - RECIP (2)
     - x (divisor), y (dividend), signed 24-bit
     - 0
     - quotient mantissa q, Q2.22
     - 0
     - exponent e, signed 6-bit

RECIP returns y / x as ``q * 2^(e - 22)``. Operands that an op does not use
are ignored. Op 3 is reserved and returns zeros.

Input stage
~~~~~~~~~~~

ROTATE folds the angle into a half turn around zero. With z read as unsigned,
if bits 23 and 22 of z differ, ``z' = z XOR 0x800000`` and ``s = -1``,
otherwise ``z' = z`` and ``s = 1``. Then z' is read as signed and

.. code-block:: text

   x0 = s * C[g]    y0 = 0    z0 = z' << 8

VECTOR and RECIP fold the vector into the right half plane. If x < 0, x and
y are replaced by -x and -y, so x lies in 0 to 2^23 and y in -2^23 to 2^23.
The fold leaves y / x and the angle atan(y / x) unchanged.

VECTOR then normalizes by the larger of ``|x|`` and ``|y|``, which keeps the
angle:

.. code-block:: text

   p  = lead(x OR |y|)
   x0 = x << (26 - p)    y0 = y << (26 - p)    z0 = 0

so the larger component lies in 2^26 to 2^27 - 1, a quarter to a half in a
Q2.28 reading. RECIP normalizes x and y separately:

.. code-block:: text

   px = lead(x)    py = lead(|y|)
   xr = x << (28 - px)    yr = y << (28 - py)

Micro-rotations
~~~~~~~~~~~~~~~

Stages i = 0 to 11 work on x and y in 30 bits (Q2.28) and on z in 32 bits,
with z in units of 2^-32 turn. ROTATE steers by the sign of z and VECTOR by
the sign of y:

.. code-block:: text

   ROTATE, z_i >= 0 or VECTOR, y_i < 0:
     x_i+1 = x_i - (y_i >> i)   y_i+1 = y_i + (x_i >> i)   z_i+1 = z_i - A[i]
   otherwise:
     x_i+1 = x_i + (y_i >> i)   y_i+1 = y_i - (x_i >> i)   z_i+1 = z_i + A[i]

RECIP passes xr and yr through the stages unchanged. x12, y12 and z12 are
the values after stage 11. ``A[i] = round(atan(2^-i) * 2^32 / (2 pi))``:

.. list-table::
   :header-rows: 1

   * - i
     - A[i]
     - i
     - A[i]
   * - 0
     - 536870912
     - 6
     - 10679838
   * - 1
     - 316933406
     - 7
     - 5340245
   * - 2
     - 167458907
     - 8
     - 2670163
   * - 3
     - 85004756
     - 9
     - 1335087
   * - 4
     - 42667331
     - 10
     - 667544
   * - 5
     - 21354465
     - 11
     - 333772

The gain of the 12 stages, K = 1.6467602 (the product of
``sqrt(1 + 2^-2i)``), is folded into the ROTATE start vector:
``C[g] = round(g * 2^28 / K)``, so C[0] = 163008225 for g = 1 and
C[1] = 230528443 for g = √2.

After stage 11 the residual angle of ROTATE and the residual y of VECTOR
correspond to less than atan(2^-11) rad.

ROTATE tail
~~~~~~~~~~~

The residual angle is converted to radians with LSB 2^-27, using
25736 / 2^12 for 2π, and the rotation by it is done to first order:

.. code-block:: text

   zr  = (z12 * 25736) >> 17
   X   = x12 >> 6               Y = y12 >> 6
   x_o = ((x12 << 21) - Y * zr + 2^26) >> 27
   y_o = ((y12 << 21) + X * zr + 2^26) >> 27

x_o and y_o never exceed 1.4143 × 2^22 in magnitude, so no saturation is
needed.

Reciprocal and Newton step
~~~~~~~~~~~~~~~~~~~~~~~~~~

VECTOR first brings x12 into 2^28 to 2^29 - 1 (one to two):

.. code-block:: text

   k = 0 if x12 >= 2^28, else 1 if x12 >= 2^27, else 2
   X = (x12 << k) >> 6      Y = y12 << k

RECIP takes ``X = xr >> 6`` and ``Y = yr >> 6``. In both ops X lies in 2^22
to 2^23 - 1 (Q2.22, one to two), and ``|Y|`` is below 2^23. The seed table is
read with the eight bits below the leading one of X, and one Newton step
follows:

.. code-block:: text

   R  = SEED[(X >> 14) AND 255]
   Px = X * R               Py = Y * R
   D  = (2^36 - 1 - Px) >> 11
   F  = Py >> 14
   G  = F * D

``SEED[i] = round(2^23 / (513 + 2 i))`` is the reciprocal of the middle of
the interval 1 + i / 256 to 1 + (i + 1) / 256 with 14 fraction bits. It runs
from 16352 (i = 0) down to 8200 (i = 255), and no tie can occur because
513 + 2 i is odd. D is 1 - x r0 with LSB 2^-25 and always lies within
-2^17 to 2^17 - 1. F + G / 2^25 is y r0 (2 - x r0), the Newton-corrected
quotient.

.. code-block:: text

   VECTOR:  z_o = ((z12 << 12) + (F + (G >> 25)) * 10430 + 2^19) >> 20
   RECIP:   q   = clamp(F + ((G + 2^24) >> 25), -2^23, 2^23 - 1)
            e   = py - px

For VECTOR, F + (G >> 25) is the residual angle in radians with LSB 2^-28,
and 10430 / 2^12 converts it to units of 2^-32 turn. z_o is the low 24 bits
of the rounded sum and lies within -2^22 to 2^22, because the fold gives
x >= 0. For RECIP, q 2^-22 is (y / x) 2^-e, whose magnitude lies between one
half and two. Because of the reciprocal error, q can fall up to 2 LSB below
2^21 when the normalized divisor is close to two. e lies within -23 to 23.

Special cases
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Op
     - Operands
     - Result
   * - VECTOR
     - x = 0 and y > 0
     - z_o = 2^22 (a quarter turn)
   * - VECTOR
     - x = 0 and y < 0
     - z_o = -2^22
   * - VECTOR
     - x = 0 and y = 0
     - z_o = 0
   * - RECIP
     - x = 0
     - q = 2^23 - 1 if y >= 0, else -(2^23 - 1), and e = 31
   * - RECIP
     - y = 0 and x ≠ 0
     - q = 0 and e = 0

Every other operand pair follows the general formulas, including
-2^23 in x or y.

Accuracy
~~~~~~~~

The errors below are against double precision over random operands.

.. list-table::
   :header-rows: 1

   * - Op
     - Maximum error
     - RMS error
   * - ROTATE, g = 1
     - 1.05 LSB of 2^-22
     - 0.33 LSB
   * - ROTATE, g = √2
     - 1.26 LSB of 2^-22
     - 0.37 LSB
   * - VECTOR
     - 0.62 LSB of 2^-24 turn
     - 0.28 LSB
   * - RECIP
     - 2^-17.8 relative
     - 2^-19 relative

The ROTATE error is dominated by the first-order tail, whose error
x (1 - cos zr) reaches 0.7 LSB at g = √2. The RECIP error is the square of
the seed error, which the 8-bit index bounds by about 2^-9. The testbench
limits are 1.5 LSB for ROTATE, 1 LSB for VECTOR and 2^-17 relative for
RECIP.

Timing
~~~~~~

Every result appears ``EJ_COR_LAT`` = 17 cycles after its request, with
``cor_valid_o`` and the request's tag, whatever the op. Stage 1 holds the
fold and the leading-one positions, stage 2 the normalization shift and
micro-rotation 0, stages 3 to 13 micro-rotations 1 to 11, stage 14 the seed
lookup or the angle conversion, stage 15 the products Px and Py (X zr and
Y zr for ROTATE), stage 16 the product G and the ROTATE result, and stage 17
the final sum and rounding. The results are valid only while
``cor_valid_o`` is high.
