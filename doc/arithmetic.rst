==========
Arithmetic
==========

This document fixes every arithmetic step of the engine bit for bit, so that
the reference model and the RTL compute the same record from the same
descriptor, snapshot and registers. The shared lanes and the CORDIC come
first, because every phase uses them, and the phases follow in job order.

Formats
=======

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Format
   * - Snapshot input
     - 2 x 16
     - complex int16, real part first in memory
   * - Calibration gain
     - 2 x 16
     - complex Q2.14
   * - Calibrated sample z
     - 2 x 24
     - input LSB with five fraction bits
   * - Prepared snapshot x
     - 2 x 16
     - block-floating, shared shift s
   * - Unitary subarray vector y
     - 2 x 17
     - signed integer
   * - Covariance of one snapshot
     - 40
     - signed integer, lane accumulator
   * - Covariance summed over the snapshots
     - 43
     - signed integer
   * - Trace and loaded diagonal
     - 47
     - unsigned integer
   * - A
     - 24
     - Q1.23 with the block exponent EXP, loaded trace in [1/4, 1/2)
   * - V
     - 21
     - Q1.20, identity diagonal 2^20 - 1
   * - sin θ
     - 18
     - signed, LSB 2^-17
   * - 1 - cos θ
     - 18
     - unsigned, LSB 2^-19
   * - CORDIC angle
     - 24
     - binary angle, 2^24 is one turn
   * - CORDIC ROTATE output
     - 24
     - Q2.22
   * - RECIP quotient
     - 24 and 6
     - Q2.22 mantissa and signed exponent
   * - Steering component
     - 24
     - Q2.21 lane operand
   * - Eigenvector operand
     - 18
     - Q1.17 lane operand
   * - Grid and result angles
     - 16
     - Q1.15 sine
   * - Peak value
     - 16 and 8
     - mantissa and signed exponent

Lanes
=====

The four lanes of ``ej_rot`` are identical and independent except for the
shared saturation count. Lane ``l`` takes its operands from bits
``24 l + 23`` to ``24 l`` of ``rot_a0_i`` and ``rot_a1_i`` and bits
``18 l + 17`` to ``18 l`` of ``rot_b0_i`` to ``rot_b3_i``, and drives the same
positions of ``rot_r0_o``, ``rot_r1_o`` and bits ``40 l + 39`` to ``40 l`` of
``rot_acc0_o`` and ``rot_acc1_o``.

In the formulas below every value is an integer of unlimited width,
``a >> n`` is ``floor(a / 2^n)`` and ``a << n`` is ``a * 2^n``.

Operand formats
---------------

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
--------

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
-----------------------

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
----------------

``rot_sat_count_o`` is a 16-bit count of saturations over all four lanes, so
one request adds 0 to 8. The count stops at 65535. A result's saturations
are included from the cycle after the result is presented. A cycle with
``rot_sat_clear_i`` high sets the count to zero and discards the
saturations of the result presented in that cycle.

Timing
------

Every result appears ``EJ_ROT_LAT`` = 4 cycles after its request, with
``rot_valid_o`` and the request's tag, whatever the operation. The stages are
the operand select, the products, the sums with the rounding constant, and
the rounding, saturation and accumulation. Back-to-back DOTACC requests
accumulate correctly, because the accumulator is read and written in the
last stage. r0 and r1 are valid only while ``rot_valid_o`` is high.

CORDIC
======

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
-------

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
-----------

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
---------------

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
-----------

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
--------------------------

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
-------------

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
--------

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
------

Every result appears ``EJ_COR_LAT`` = 17 cycles after its request, with
``cor_valid_o`` and the request's tag, whatever the op. Stage 1 holds the
fold and the leading-one positions, stage 2 the normalization shift and
micro-rotation 0, stages 3 to 13 micro-rotations 1 to 11, stage 14 the seed
lookup or the angle conversion, stage 15 the products Px and Py (X zr and
Y zr for ROTATE), stage 16 the product G and the ROTATE result, and stage 17
the final sum and rounding. The results are valid only while
``cor_valid_o`` is high.

Preparation and covariance
==========================

``ej_prep`` maps and calibrates the virtual channels of every snapshot of the
job and normalizes them into block-floating snapshots of 16-bit parts with
one exponent for the job, or for each arm of a 2-D job. ``ej_cov`` forms the real covariance of the unitary
model summed over those snapshots, adds the diagonal loading,
scales the result into 24-bit A codes with a shared exponent, and sets V to
the identity. Every product runs on the lanes, so the lane section fixes each
rounding. All sums are exact integers, so the order in which the hardware
forms them does not change any result.

Notation
--------

All quantities are integers of unlimited width unless a width is given.
``x >> s`` is floor(x / 2^s). ``rnd(x, s)`` is x / 2^s rounded to nearest
with ties away from zero, the rounding of the lane section:

.. code-block:: text

   rnd(x, 0) = x
   rnd(x, s) = (x + 2^(s-1) - (x < 0 ? 1 : 0)) >> s        for s >= 1

``clamp(x, lo, hi)`` limits x to the closed range. ``Re v`` and ``Im v`` are
the two parts of a complex integer v. L, M, ``NX``, ``MY`` and the
calibration set are the descriptor's, ``LY`` is the field of ``Y_ARM``,
``map`` is the channel map and ``LOAD`` the loading field of ``JOB_CFG``. A
snapshot has C channels, C = L in a 1-D job and C = L + LY - 1 in a 2-D job. A job has the snapshots n = 0 .. ``NX``, and a
superscript (n) marks a value of snapshot n. With ``NX`` = 0 every formula
below is that of a single snapshot.

Preparation (ej_prep)
---------------------

Calibration
~~~~~~~~~~~

For each snapshot n and virtual channel m = 0 .. C - 1, let X be channel
map[m] of snapshot n (real and imaginary int16 as they sit in memory), z the
result z^(n)[m] below, and G be calibration word
m of the selected set (real part in bits 15:0, imaginary part in bits 31:16,
each a signed Q2.14 value). The complex product is exact:

.. code-block:: text

   P_r = Re X Re G - Im X Im G
   P_i = Re X Im G + Im X Re G
   z_r = rnd(P_r, 9)
   z_i = rnd(P_i, 9)

P_r and P_i are at most 2^31 in magnitude, so each part of z is at most 2^22
in magnitude and never saturates. z carries five fraction bits of the input LSB: a unity gain
(16384 + 0j) gives z = 32 X exactly.

Block exponent
~~~~~~~~~~~~~~

The normalization shift of a 1-D job comes from the redundant sign bits of
every part of z over the first L channels of every snapshot, so one shift
serves the job:

.. code-block:: text

   u(v) = v            for v >= 0
   u(v) = -v - 1       for v < 0
   U    = OR over n <= NX, m < L of (u(z_r^(n)[m]) | u(z_i^(n)[m]))
   n    = 0 if U = 0, else floor(log2 U) + 1          (0 .. 23)
   s    = n - 15                                      (-15 .. 8)

Every part of z then lies in -2^n .. 2^n - 1.

Normalization
~~~~~~~~~~~~~

Each prepared snapshot x = x^(n) has 32 channels of 16-bit signed parts,
formed from z = z^(n) with the shift s of the job:

.. code-block:: text

   s >= 0:  x_r[m] = clamp(rnd(z_r[m], s), -2^15, 2^15 - 1)   (same for x_i)
   s <  0:  x_r[m] = z_r[m] << -s                             (same for x_i)
   x[m] = 0 for m = L .. 31

A left shift is exact and cannot overflow. The clamp acts only on a positive
part that rounds up to 2^15, so -32768 is kept. Unless the snapshot is zero,
the largest part magnitude over the prepared snapshots lies in 2^14 .. 2^15.
Every input at -32768
with unity gain gives z = -2^20, s = 5 and x = -32768 on every part, and every
input at +32767 gives x = 32767. An all-zero snapshot (or all-zero gains) gives
U = 0, s = -15 and x = 0. A snapshot of a job with several snapshots can be
quieter than the others and then keeps fewer significant bits.

The calibrated sample in input LSBs, X G / 2^14, is approximately
x^(n)[m] 2^(s - 5). Prep writes its share of the block exponent into the EXP field
of the context:

.. code-block:: text

   E_prep = 2 s + 12

Arms of a 2-D job
~~~~~~~~~~~~~~~~~

A 2-D job is prepared three times from the same calibrated values z, once for
each arm and once for pairing, and each preparation has its own shift. Arm 0
(x) has the elements m = 0 .. L - 1, which are channels 0 .. L - 1. Arm 1 (y)
has the elements j = 0 .. LY - 1, which are channel 0 (the corner) for j = 0
and channel L - 1 + j for j >= 1. The corner belongs to both arms. The three
ORs are formed as U above, each over its own channels and over every
snapshot:

.. code-block:: text

   U_x   = OR over n <= NX, m < L of (u(z_r^(n)[m]) | u(z_i^(n)[m]))
   U_y   = OR over n <= NX of (u(z_r^(n)[0]) | u(z_i^(n)[0]))
           | OR over n <= NX, L <= m <= L + LY - 2 of (u(z_r^(n)[m]) | u(z_i^(n)[m]))
   U_job = U_x | U_y

and each gives its shift (s_x, s_y and s_job) exactly as U gives s. U_job is
the OR over all C channels, so s_job = max(s_x, s_y). The exponent of the job
shift is

.. code-block:: text

   JOB_EXP = 2 s_job + 12

Each arm's window is normalized as a 1-D snapshot with the arm's own shift:

.. code-block:: text

   arm 0:  x[m] = norm(z[m], s_x)            for m = 0 .. L - 1
   arm 1:  x[0] = norm(z[0], s_y)
           x[j] = norm(z[L - 1 + j], s_y)    for j = 1 .. LY - 1
   x[m] = 0 above the arm's last element

where norm(v, s) is the normalization of one part given above. From here on
each arm is a 1-D job of L_arm elements and subarray size M_arm (L and M for
arm 0, LY and MY for arm 1) through the covariance pass, the eigensolver and
the model order, with its own grid in the scan. E_prep, EXP and the zero-signal
test of each arm come from its own shift and window, so an arm far weaker than
the other keeps its full precision. The pairing window holds every channel at
the job shift:

.. code-block:: text

   pairing:  x[m] = norm(z[m], s_job)        for m = 0 .. C - 1
             x[m] = 0                        for m = C .. 31

Lane operands
~~~~~~~~~~~~~

Calibration is one CMUL pass on the lanes, with the operands below. The
normalization is formed in ``ej_prep`` without the lanes, as written above, so
z is rounded twice.

.. list-table::
   :header-rows: 1

   * - Pass
     - a0, a1 (24-bit)
     - b0, b1 (18-bit)
     - b2, b3
     - shift
     - r0, r1
   * - calibration
     - Re X, Im X, sign-extended
     - Re G, Im G, sign-extended
     - 0
     - 9
     - z_r, z_i

The pass cannot saturate the 24-bit lane outputs, so prep adds nothing to the
saturation count.

Covariance (ej_cov)
-------------------

Unitary transform
~~~~~~~~~~~~~~~~~

The covariance is smoothed over the P = L - M + 1 subarrays of M consecutive
channels of every snapshot. With h = floor(M / 2), subarray p = 0 .. P - 1
of snapshot n forms the real vectors Re y and Im y (y^(n,p)) of length M from
channels p .. p + M - 1 of x = x^(n). For each
pair i = 0 .. h - 1, with lo = p + i and hi = p + M - 1 - i:

.. code-block:: text

   Re y[2i]     = Re x[lo] + Re x[hi]        Im y[2i]     = Im x[lo] + Im x[hi]
   Re y[2i + 1] = Im x[lo] - Im x[hi]        Im y[2i + 1] = Re x[hi] - Re x[lo]

For odd M the center channel c = p + h gives the last element:

.. code-block:: text

   Re y[M - 1] = rnd(K Re x[c], 16)          Im y[M - 1] = rnd(K Im x[c], 16)
   K = 92682 = 2^16 + 2^14 + 2^13 + 2^11 + 2^9 + 2^3 + 2^1

K is sqrt 2 × 2^16 rounded, and the product is formed as the sum of the seven
shifted copies of x[c]. Every part of y fits 17 bits signed: a sum lies in
-65536 .. 65534, a difference in -65535 .. 65535 and a center part in
-46341 .. 46341.

These formulas are y = sqrt 2 Q^H x_p, where x_p is the subarray vector and Q
is the unitary matrix whose conjugate-transposed rows are, with e_k the unit
vector of subarray element k:

.. list-table::
   :header-rows: 1

   * - Row of Q^H
     - Value
     - For a plane wave
   * - 2i (cosine coordinate)
     - (e_lo + e_hi)^T / sqrt 2
     - sqrt 2 cos φ_i
   * - 2i + 1 (sine coordinate)
     - j (e_hi - e_lo)^T / sqrt 2
     - sqrt 2 sin φ_i
   * - M - 1, odd M only (center)
     - e_c^T
     - 1

The last column is Q^H a(u) for the steering vector of the subarray,
a_k(u) = exp(j π (k - (M - 1) / 2) u), which is real. φ_i = π (i - (M - 1)/2) u
is the phase of the lower element of pair i, so element offset
d = (M - 1)/2 - i has its cosine part at index 2i and its sine part, taken
with the phase -π d u, at index 2i + 1. The spectrum must use this order and
these signs. A source at sine u gives channel m the phase π m u relative to
channel 0 (plus a common phase that cancels in the covariance).

Accumulation
~~~~~~~~~~~~

.. code-block:: text

   C[j][k] = sum over n <= NX and p < P of
             (Re y^(n,p)[j] Re y^(n,p)[k] + Im y^(n,p)[j] Im y^(n,p)[k])    j, k < M

This is the real part of the sum of y y^H, which equals the unitary form of
the forward-backward averaged covariance, so no separate averaging pass
exists. Every part of y is at most 2^16 in magnitude, so one subarray adds at
most 2^33 to an entry. The sum of one snapshot is below 29 × 2^33 < 2^38 in
magnitude and exact in the 40-bit lane accumulators, which never saturate
here. The sum over eight snapshots is below 2^41 and exact in 43 bits.

Each lane request is a DOT (first subarray) or DOTACC (the others) with:

.. list-table::
   :header-rows: 1

   * - Operand
     - Value (17-bit part, sign-extended)
   * - a0, a1
     - Re y[j], Im y[j]
   * - b0, b1
     - Re y[k], Im y[k]
   * - b2, b3
     - Re y[k + 1], Im y[k + 1]

so acc0 ends at the sum of one snapshot for C[j][k] and acc1 for
C[j][k + 1], where k is even. The sums of the snapshots are added in 43 bits.

Trace and loading
~~~~~~~~~~~~~~~~~

The trace and the loaded values are unsigned and carried in 47 bits.

.. code-block:: text

   T     = sum over j < M of C[j][j]
   delta = 0                               for LOAD = 0
   delta = (T + 2^(LOAD - 1)) >> LOAD      for LOAD = 1 .. 63
   C'[j][j] = C[j][j] + delta
   C'[j][k] = C[j][k]                      for j != k
   T_L   = T + M delta

T is the unloaded trace, and delta is T shifted right with rounding to
nearest, ties up (T is never negative). delta is 0 for LOAD of 45 or more.
Per subarray the diagonal sums to twice the squared norm of x_p, plus a little
for the rounded center, so the trace of one snapshot is below
272 × 2^32 + 2^18 < 2^40.1 and T is below 2^43.1 with eight snapshots. With
LOAD = 1 and M = 16, T_L is below 9 T + 8 < 2^46.3, which is why 47 bits are
needed.

Exponent and A codes
~~~~~~~~~~~~~~~~~~~~

If T_L is 0 the job is a zero signal (below). Otherwise:

.. code-block:: text

   e  = floor(log2 T_L)                    (28 .. 46)
   sh = e - 21                             (7 .. 25)
   A[j][k] = rnd(C'[j][k], sh)             j, k < M

so T_L / 2^sh lies in [2^21, 2^22), which is [1/4, 1/2) in Q1.23. e is at
least 28 because, unless every snapshot is zero, some prepared snapshot has a
part of magnitude 2^14 or more in a channel below L, and that part alone adds
at least 2^29 to T.
Every C'[j][k] is at most T_L in magnitude, so every code is at most 2^22 in magnitude and
no clamp is applied. A[j][k] and A[k][j] are written from one computed value,
so A is exactly symmetric. Elements outside the leading M × M block are not
written.

Context fields
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - TRACE
     - sum over j < M of A[j][j], unsigned, in A LSBs
   * - EXP
     - E_prep + sh = 2 s + 12 + sh, signed 8-bit (-9 .. 53)
   * - FLAG ZERO_SIGNAL
     - 0

An A code a stands for the real number a 2^(EXP - 23) in squared input LSBs,
the (j, k) element of the sum over n and p of Re(Q^H w_p w_p^H Q) plus the
loading on the diagonal, where w_p is the calibrated subarray vector
X G / 2^14 of snapshot n. The
identity follows from x = w 2^(5 - s) and y = sqrt 2 Q^H x, which give
C = 2^(11 - 2s) times that sum.

V is set to the identity over the leading M × M block: V[j][j] = 2^20 - 1,
the largest 21-bit code, and V[j][k] = 0 for j != k.

Zero signal
~~~~~~~~~~~

T_L is 0 exactly when the first L channels of every prepared snapshot are
zero, whatever LOAD is. In a 2-D job the test is made on each arm's own
window. Every C'[j][k] is then 0 and A is written as zeros
(sh is taken as 0). ej_cov sets the ZERO_SIGNAL flag, TRACE = 0 and EXP = 0,
and V is still set to the identity. Downstream units skip the eigensolver and
the scan and report K = 0.

Order of work
-------------

This section is informative. The entries of the upper triangle are taken in
slots of two, row j and columns k, k + 1 with k even, and four slots (one per
lane) form a group that accumulates over all P subarrays. The first M slots
hold the diagonal, the slot of row j being the one with k = 2 floor(j / 2).
The remaining slots follow row by row, columns ascending. The group results
wait in a small buffer until the loaded trace, and so sh, is known. Each slot
is then written as a row segment (row j) and a column segment (column j) of
the matrix store, which places C'[j][k] at (j, k) and (k, j). For M = 16 and
L = 32 there are 18 groups of 17 requests for each snapshot. The groups of a
snapshot all run before those of the next, and each group's sums are added to
those of the earlier snapshots.

Model entry point
-----------------

A covariance-only entry point avoids running the eigensolver in unit tests:

.. code-block:: c

   void ej_dpi_prep_cov(const int *cfg, const unsigned char *desc,
                        const unsigned char *snap, int *snap_prep,
                        int *a_in, int *trace, int *blk_exp, int *flags);

The arguments follow ``ej_dpi_job`` and ``ej_dpi_job_trace``: ``snap`` has
1,024 bytes with snapshot n from byte 128 n, ``snap_prep`` has 512 entries
with prepared snapshot n from entry 64 n (real and imaginary part of each
channel), ``a_in`` has 256
entries at a row stride of 16 with zeros outside the leading M × M block,
``trace`` and ``blk_exp`` are the TRACE and EXP fields, and ``flags`` holds
the status flags set so far (only ZERO_SIGNAL can be set). The job is taken as
having code OK.

Jacobi eigensolver
==================

The eigensolver diagonalizes the symmetric matrix A left in the matrix store
by the covariance phase and accumulates the rotations in V. It runs cyclic
sweeps in the round-robin (tournament) ordering, in which every step rotates
up to M/2 disjoint index pairs at once, as in the parallel cyclic Jacobi
method of *FPGA Implementation of PCA Dimensionality Reduction Technique*
(section 3.2.2). The rotation angle of each pair comes from one CORDIC VECTOR
operation and its coefficients from one CORDIC ROTATE operation (section
4.1.1 of the same work). The updates themselves are lane ROTATE operations.
Everything below is integer arithmetic, and the result does not depend on
the order in which the hardware happens to compute independent values.

Formats and notation
--------------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Format
   * - a_ij
     - 24
     - signed, Q1.23
   * - v_ij
     - 21
     - signed, Q1.20, the identity diagonal is 2^20 - 1
   * - s (sin θ)
     - 18
     - signed, LSB 2^-17
   * - c' (1 - cos θ)
     - 18
     - unsigned, LSB 2^-19
   * - CORDIC angle
     - 24
     - binary angle, 2^24 is one full turn
   * - TRACE
     - 28
     - unsigned, in A LSBs, taken from the job context
   * - off(A), threshold
     - 42, 40
     - unsigned, LSB 2^-40

``>>`` is an arithmetic shift right (floor). ``sat_n(x)`` clamps x to the
n-bit signed range. ``ROT_A(x, y; c', s)`` is the lane ROTATE operation with
24-bit saturation and ``ROT_V(x, y; c', s)`` the same operation with V
saturation, both exactly as the lane section defines them, returning the pair
(x - (c'x + sy), y - (c'y - sx)) after rounding. Note that
``ROT_A(x, y; 0, 0) = (x, y)`` and ``ROT_V(x, y; 0, 0) = (x, y)`` exactly. The
pair (0, 0) is called the identity rotation.

A is held for indices 0 to M - 1. Where the ordering below uses the phantom
index (odd M), every element in its row or column reads as zero and no result
for it is kept.

Ordering
--------

Let N = M for even M and N = M + 1 for odd M, and n = N - 1. For odd M the
index n = M is the phantom. A sweep has n steps, s = 0 to n - 1, and step s
has N/2 pairs numbered k = 0 to N/2 - 1:

.. list-table::
   :header-rows: 1

   * - Pair
     - Indices
   * - k = 0
     - {s, n}
   * - 1 ≤ k < N/2
     - {(s + k) mod n, (s - k) mod n}

Within a pair, p_k is the smaller index and q_k the larger, so p_k < q_k. The
mod gives a result in 0 to n - 1. Every unordered pair of indices below N
appears in exactly one step of a sweep, and the pairs of one step are
disjoint. For odd M, pair 0 holds the phantom (q_0 = M), and its real index
s is the phantom's partner. The pair number k is the pair index used by the
update order below.

Example for M = 4 (N = 4, n = 3): step 0 has {0, 3} and {1, 2}, step 1 has
{1, 3} and {0, 2}, step 2 has {2, 3} and {0, 1}.

Rotation coefficients
---------------------

The coefficients of step s are computed from A as it stands after step s - 1
(after the previous sweep's last step for s = 0, and from the input A for the
first step of the job). For each pair k:

1. If q_k is the phantom, or ``|a_pq| < 4`` (p = p_k, q = q_k), the pair is
   skipped and (c'_k, s_k) = (0, 0). No CORDIC operation is issued for it.
2. Otherwise one VECTOR operation is applied to

   x = sat_24(a_qq - a_pp), y = sat_24(2 a_pq).

   It returns z, the angle atan(y/x) in [-2^22, 2^22] (with x folded to be
   non-negative, x = 0 gives plus or minus a quarter turn by the sign of y),
   so z is 2θ with ``|2θ| ≤ π/2``. The saturations never act while every
   ``|a_ij| < 1/2``, which holds for a matrix whose trace is below 1/2 and which
   is positive semidefinite up to rounding.
3. θ = z >> 1, as a 24-bit angle.
4. One ROTATE operation with gain select 0 is applied to θ. It returns
   C = cos θ (on x) and S = sin θ (on y) as 24-bit Q2.22 values.
5. The coefficients are rounded to nearest, ties away from zero, and clamped:

   s_k = sat_18(round(S / 2^5)),

   c'_k = min(max(round((2^22 - C) / 2^3), 0), 2^18 - 1),

   where ``round(u) = sign(u) floor(|u| + 1/2)`` for a rational u.

a_pp = a_qq gives x = 0 and a quarter turn for 2θ, so θ is an eighth of a
turn and no division by zero arises anywhere.

The two coefficients are rounded independently from the same CORDIC output.
Deriving c' from the rounded s would make each rotation closer to orthogonal,
but it needs a square root or a multiply outside the lanes for no gain in the
required bounds.

A pivot of at most three LSB is skipped, not only a zero one, because its
rotation only moves rounding noise. In the null space of a rank-deficient A
(a_pp and a_qq near zero) such pivots would keep turning pairs of columns of V
by an eighth of a turn in every sweep, which can push ``max|V^T V - I|`` above the
required bound at the sweep cap. The skipped pivot is still set to zero by the
A update below, which changes that element by at most three LSB.

The rotation of pair k is the matrix J_k with J_k(p, p) = J_k(q, q) = 1 - c'_k
2^-19, J_k(p, q) = s_k 2^-17 and J_k(q, p) = -s_k 2^-17 on rows and columns
(p_k, q_k). ROT applied to the pair (x, y) computes (x, y) J_k. With the VECTOR
operands above, (J^T A J)_pq = 0 in exact arithmetic.

A update
--------

Each step replaces A by a new matrix computed entirely from the A at the start
of the step. The matrix is split into 2x2 blocks B(k, l), rows (p_k, q_k) and
columns (p_l, q_l), for every k and l in 0 to N/2 - 1 (a phantom row or column
is zero). Every block, including the blocks of skipped pairs and of the
phantom's partner, is updated as J_k^T B J_l by two passes of ROT_A, with the
pass of the smaller pair index first:

.. list-table::
   :header-rows: 1

   * - Block
     - First pass
     - Second pass
   * - k ≤ l
     - rows: for c in (p_l, q_l), (b_pc, b_qc) ← ROT_A(b_pc, b_qc; J_k)
     - columns: for r in (p_k, q_k), (b_r,pl, b_r,ql) ← ROT_A(b_r,pl, b_r,ql; J_l)
   * - k > l
     - columns with J_l
     - rows with J_k

The second pass takes the rounded results of the first. After the two passes
of a diagonal block (k = l), a_pq and a_qp of that pair are set to exactly
zero, whether the pair rotated or was skipped.

Every ROT application in this section and the next is one lane operation
whose saturations count towards the job's saturation total, including the
results of a diagonal block that are then set to zero. A skipped pair, the
phantom and its zero elements never saturate.

Block (l, k) is then bit for bit the transpose of block (k, l), because the
same ROT operations are applied to the same operand pairs in the same order,
so A stays exactly symmetric. A skipped pair keeps its own rows unchanged by
its identity rotation but takes the other pairs' rotations on its columns.

V update
--------

After the A update of step s, every row i < M of V is replaced using the
coefficients of the same step:

(v_i,pk, v_i,qk) ← ROT_V(v_i,pk, v_i,qk; J_k) for every pair k.

The pairs are disjoint, so the order over k does not matter. A phantom column
reads as zero and its result is dropped. V starts as the identity written by
the covariance phase (2^20 - 1 on the diagonal, zero elsewhere).

Convergence
-----------

After the last step of each sweep the off-diagonal measure is

off(A) = sum over i ≠ j, i, j < M, of a_ij (a_ij >> 6),

in units of 2^-40. Each term uses the full 24-bit a_ij and its top 18 bits
(``a_ij >> 6``), so every term is non-negative, and the sum equals twice the
sum over i < j because A is exactly symmetric. For a positive semidefinite A
with trace below 1/2 the sum is below 2^38.

The lanes accumulate the terms in four 40-bit accumulators that saturate at
2^39 - 1: the terms of elements 8h + 2j and 8h + 2j + 1 of every row (half h)
go to lane j. Every request that clamps an accumulator counts one saturation,
as the lane section defines. The convergence decision is still that of the
exact sum, because a saturated accumulator already exceeds the largest
possible threshold.

The requests take the rows in ascending order and, within a row, half 0
before half 1. The order matters only for the saturation count of a matrix
far from positive semidefinite. A from ``ej_cov`` has a loaded trace below 1/2
and is positive semidefinite up to its rounding, so its off(A) stays below
2^38 and no accumulator clamps.

The threshold uses the TRACE field T of the context and the register value e
(``reg_thresh_i``, 0 to 31):

T_c = min(T, 2^22 - 1),

thr = (T_c (T_c >> 6)) >> 2e.

The job has converged when off(A) ≤ thr, as an unsigned integer compare. This
is the test off(A) ≤ trace^2 2^-2e, with the same 18-bit
truncation of one factor on both sides.

.. list-table::
   :header-rows: 1

   * - Outcome
     - SWEEPS
     - SWEEP_CAP
   * - converged after sweep n (n = 1 to 10)
     - n
     - 0
   * - not converged after sweep 10
     - 10
     - 1
   * - job not run (ZERO_SIGNAL set, or code not OK on arrival)
     - 0
     - 0
   * - aborted at a step boundary
     - 0
     - 0

The test is made only after complete sweeps, so even a diagonal A runs one
sweep (all pairs skipped) and reports SWEEPS = 1. A and V are left as they
stand after the last sweep run. With the exact zeros of the A update an
ordinary matrix reaches off(A) = 0 within a few sweeps, so the cap is a guard
rather than an expected outcome.

Sorted eigenvalues
------------------

The eigenvalues are the final diagonal a_ii, i < M. They are sorted in
descending order as signed values, and equal values keep ascending index
order. Entry r of ``jac_eig_o`` is the r-th value of that list and entry r of
``jac_eig_idx_o`` its index i, so that the eigenvector is column i of V.
Entries r ≥ M are zero with index zero. For a job that is not run, every entry
and index is zero.

Trace drift
-----------

Let ε_k = (1 - c'_k 2^-19)^2 + (s_k 2^-17)^2 - 1, computed exactly from the
codes of a rotating pair. A rotation changes a_pp + a_qq in exact arithmetic
by ε_k (a_pp + a_qq), and the two roundings on each diagonal element add at
most 1/2 LSB each, the first scaled by at most ``1 - c'_k 2^-19 + |s_k| 2^-17``.
A diagonal element lies in the diagonal block of its own pair, so no other
rotation of the step changes it. The design therefore guarantees, for every
step in which no lane saturated:

.. code-block:: text

   |trace(A after) - trace(A before)| <= sum over rotating pairs k of
       |ε_k| (|a_pp| + |a_qq|) + (1 - c'_k 2^-19) + |s_k| 2^-17 + 1   (in LSB)

with a_pp and a_qq taken before the step. Skipped pairs and the phantom's
partner contribute nothing, because the identity rotation is exact. The drift
of a job is bounded by the sum of its step bounds. ``|ε_k|`` is at most about
2^-17 for a large angle (the rounding of s dominates) and shrinks with θ, so
the bound is loose for the first sweep and close to 2 LSB per rotation once
the angles are small.

Model order and spectrum
========================

``ej_mdl`` takes the sorted eigenvalues from ``ej_jac``, chooses the number
of sources K with the MDL criterion (or takes the descriptor's source count)
and forms the mean noise eigenvalue. ``ej_spec`` scans the grid with the
signal-subspace form of the MUSIC pseudo-spectrum, keeps the K deepest minima,
refines each with a parabola and reports the angle and the peak value 1/D of
each. Every product runs on the lanes and every steering value and reciprocal
on the CORDIC, with the operands given below, so the results follow bit for bit
from the lane and CORDIC sections.

Notation
--------

All quantities are integers. ``x >> s`` is an arithmetic shift right
(floor of x / 2^s). ``rnd(x, s)`` is x / 2^s rounded to nearest with ties
away from zero, the rounding of the lane results. ``clamp(x, lo, hi)`` limits
x to the closed range. ``lg`` is the logarithm defined below, and ``log2`` is
the exact logarithm, used only to define tables.

Model order (ej_mdl)
--------------------

Inputs
~~~~~~

Entry r of ``jac_eig_i`` is the r-th largest diagonal element of A after
Jacobi (24-bit signed code), and entry r of ``jac_eig_idx_i`` is its column in
V. M, L and ``NX`` are taken from the context. With

* N = 2(L - M + 1)(``NX`` + 1), the number of real snapshot vectors, at
  most 464,
* r = min(M, N), the number of eigenvalues that can carry power,
* kmax = min(4, r - 1),

every eigenvalue code below 1 is taken as 1: lambda_i = max(eig_i, 1) for
i = 0 .. M - 1.

The matrix has rank at most N, so when N < M the M - N smallest eigenvalues
are rounding residue, mostly clamped to 1. Counting them as
noise makes a very quiet noise floor, and the criterion then reports noise
eigenvalues as sources. The criterion therefore runs on the r largest
eigenvalues only. For one snapshot with M = L = 16 (N = 2) it can report
K = 0 or 1, and for L = M + 1 (N = 4) at most K = 3. Extra snapshots raise N,
so that M = L = 16 with eight snapshots (N = 16) can report up to K = 4.

Logarithm
~~~~~~~~~

For an integer v >= 1 below 2^27, let e be the position of its leading one
(v in [2^e, 2^(e+1))) and f the six bits below the leading one, filled with
zeros where v has fewer bits:

  f = ((v << 6) >> e) - 64,   lg(v) = 4096 e + T[f]

T has 64 entries, T[f] = round(4096 log2(1 + f / 64)), 12 bits unsigned. The
values are generated by ``rtl/gen/ej_mdl_tables.py`` into
``rtl/include/ej_mdl_tables.vh`` and are, for f = 0 to 63 in rows of eight:

.. code-block:: text

   0, 92, 182, 271, 358, 445, 530, 613,
   696, 778, 858, 937, 1016, 1093, 1169, 1244,
   1319, 1392, 1465, 1536, 1607, 1677, 1746, 1814,
   1882, 1949, 2015, 2080, 2145, 2208, 2272, 2334,
   2396, 2457, 2518, 2578, 2637, 2696, 2754, 2812,
   2869, 2926, 2982, 3037, 3092, 3146, 3200, 3254,
   3307, 3359, 3412, 3463, 3514, 3565, 3615, 3665,
   3715, 3764, 3812, 3861, 3908, 3956, 4003, 4050

For v below 128 the mantissa bits are exact, and lg(v) / 4096 is log2 v to
within the rounding of T. Above that, lg(v) / 4096 is low by at most 0.023.

MDL
~~~

For k = 0 .. kmax, with n_k = r - k:

* S_k = sum of lambda_i for i = k .. r - 1 (27 bits unsigned),
* G_k = sum of lg(lambda_i) for i = k .. r - 1,
* X_k = n_k lg(S_k) - C[n_k] - G_k,
* P_k = k (2r - k),
* W_k = 2N X_k + P_k lg(N).

C[n] = round(4096 n log2 n) is a 16-entry table:

.. list-table::
   :header-rows: 1

   * - n
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - C[n]
     - 0
     - 8192
     - 19476
     - 32768
     - 47553
     - 63528
     - 80492
     - 98304
   * - n
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
     - 16
   * - C[n]
     - 116856
     - 136066
     - 155868
     - 176208
     - 197041
     - 218329
     - 240039
     - 262144

W_k is 8192 times the criterion N n_k (log2 of the arithmetic mean minus the
mean of log2 over the n_k smallest) + k(2r - k)/2 log2 N. The estimate is the k
with the smallest W_k, ties going to the smaller k. Both products are DOT
requests, X_k on lane 0 and W_k on lane 1, one of each per k:

.. list-table::
   :header-rows: 1

   * - Result
     - Lane
     - a0
     - b0
     - a1
     - b1
   * - X_k = acc0
     - 0
     - lg(S_k)
     - n_k
     - -(C[n_k] + G_k)
     - 1
   * - W_k = acc0
     - 1
     - X_k
     - 2N
     - lg(N)
     - P_k

Every operand is inside its lane width (``|X_k|`` < 2^21, lg(S_k) < 2^17,
C[n_k] + G_k < 2^21, 2N <= 928, lg(N) < 2^16, P_k <= 112), and W_k is exact
in the 40-bit accumulator.

A non-zero KREQ in the context overrides the estimate, K = KREQ, and no MDL
requests are made. The descriptor checks keep KREQ at or below min(4, M - 1),
so M - K >= 1.

In a 2-D job (ALT_M not zero) each arm runs the criterion on its own
eigenvalues, with L and M of the arm, so N = 2(L_arm - M_arm + 1)(``NX`` + 1).
A non-zero KREQ is then an upper limit, not an override: the MDL requests are
always made, and K = min(estimate, KREQ). With KREQ = 0, K is the estimate as
in a 1-D job. The descriptor checks keep KREQ at or below
min(4, M - 1, MY - 1), so M_arm - K >= 1 in both arms.

Noise mean
~~~~~~~~~~

SN = sum of lambda_i for i = K .. M - 1 (clamped values, all M, not only r).
With n = M - K, one CMUL request on lane 0 forms

  NOISE = rnd(min(SN, 2^23 - 1) R[n], s[n])

with a0 = min(SN, 2^23 - 1), b0 = R[n], a1 = b1 = 0 and shift s[n]. R[1] = 65536
with s[1] = 16, and R[n] = round(2^17 / n) with s[n] = 17 for n = 2 .. 16:

.. list-table::
   :header-rows: 1

   * - n
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - R[n]
     - 65536
     - 65536
     - 43691
     - 32768
     - 26214
     - 21845
     - 18725
     - 16384
   * - n
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
     - 16
   * - R[n]
     - 14564
     - 13107
     - 11916
     - 10923
     - 10082
     - 9362
     - 8738
     - 8192

The sum of the eigenvalues is the trace, which is below 2^22, so the limit at
2^23 - 1 does not act on a real matrix.

Context
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - K
     - the estimate, or KREQ when it is non-zero (min(estimate, KREQ) in a
       2-D job)
   * - NOISE
     - the noise mean above, 24 bits
   * - EIG[j], j < K
     - eig_j, the unclamped code of the j-th largest eigenvalue
   * - EIGIDX[j], j < K
     - entry j of ``jac_eig_idx_i``
   * - EIG[j], EIGIDX[j], j >= K
     - zero

A context with ZERO_SIGNAL set gets K = 0, NOISE = 0 and zero EIG and EIGIDX,
and ``jac_eig_i`` is not read because Jacobi did not run. A context whose code
is not OK passes unchanged. If ``jobq_abort_i`` is high when ``ej_mdl``
receives a job or when it has formed K, the code is set to ABORTED and K,
NOISE, EIG and EIGIDX are zero.

Spectrum (ej_spec)
------------------

Grid and phase
~~~~~~~~~~~~~~

START and STEP are 16-bit codes in units of 2^-15 of sine. START is signed and
STEP unsigned (a step of 0 to 2 - 2^-15). The sine of bin b = 0 .. COUNT - 1 is

  U_b = (START + b STEP) mod 2^16, read as a signed 16-bit code,

so a grid that runs past +1 continues from -1. Arm 1 of a 2-D job scans the y
grid, with START_Y and STEP_Y in place of START and STEP and MY in place of
M. With n = floor(M/2), element
i = 0 .. n - 1 of the complex steering vector has the phase pi (i - (M - 1)/2) u,
which as a 24-bit binary angle (2^24 per turn) is

  Z_(b,i) = ((2i - M + 1) U_b 2^7) mod 2^24

with U_b taken as signed. This is exact, because the grid is already quantized.
The phase accumulator produces Z for i = n - 1, n - 2, .. 0 in that order, from
-U_b 2^7 (even M) or -U_b 2^8 (odd M), subtracting U_b 2^8 at each step.

Steering vector
~~~~~~~~~~~~~~~

One ROTATE request with ``cor_gain_i`` = 1 and z = Z_(b,i) returns x_(b,i)
and y_(b,i), the Q2.22 values of sqrt 2 cos and sqrt 2 sin of that phase. The
real steering vector is Q^H a(u) for the unitary transform Q of the covariance
section, whose element 2i is sqrt 2 Re a_i and element 2i + 1 is
sqrt 2 Im a_i. For odd M, element M - 1 is 1. The
steering values enter the lanes as 24-bit a operands with one fraction bit
dropped:

  c_(b,i) = x_(b,i) >> 1,   s_(b,i) = y_(b,i) >> 1   (LSB 2^-21)

Eigenvector operands
~~~~~~~~~~~~~~~~~~~~

For j < K the signal eigenvector e_j is column EIGIDX[j] of V. Its elements
are rounded from Q1.20 to 18-bit Q1.17:

  w_(j,m) = clamp((v_(m, EIGIDX[j]) + 4) >> 3, -2^17, 2^17 - 1)

and w_(j,m) = 0 for j >= K. The columns are read once at the start of the
scan.

Projection and D(u)
~~~~~~~~~~~~~~~~~~~

With i_c = 2i and i_s = 2i + 1, the requests of bin
b are DOT requests, one for each i = n - 1 .. 0, whose lanes 0 and 1 hold:

.. list-table::
   :header-rows: 1

   * - Lane
     - a0
     - a1
     - b0
     - b1
     - b2
     - b3
   * - 0
     - c_(b,i)
     - s_(b,i)
     - w_(0,i_c)
     - w_(0,i_s)
     - w_(1,i_c)
     - w_(1,i_s)
   * - 1
     - c_(b,i)
     - s_(b,i)
     - w_(2,i_c)
     - w_(2,i_s)
     - w_(3,i_c)
     - w_(3,i_s)

acc0 and acc1 of lane 0 are the terms of eigenvectors 0 and 1, and those of
lane 1 the terms of eigenvectors 2 and 3. ``ej_spec`` sums them in its own
registers:

  p_j = [M odd] w_(j,M-1) 2^21 + sum over i of the term of request i

p_j is e_j^T a(u_b) in units of 2^-38 (at most 4.001 in value, 42 bits
signed). Each DOT term is below sqrt 2 in value, so no lane accumulator
overflows. It is rounded to Q3.20 and split for an exact square:

  q_j = (p_j + 2^17) >> 18,   h_j = q_j >> 6,   l_j = q_j - 64 h_j

One DOT request per bin carries the squares on lanes 2 and 3 (a0 = q_0,
a1 = q_1, b0 = h_0, b1 = h_1, b2 = l_0, b3 = l_1 on lane 2, the same for
eigenvectors 2 and 3 on lane 3). With A2, B2, A3, B3 the acc0 and acc1 results
of lanes 2 and 3,

  SQ = 64 (A2 + A3) + B2 + B3,   which equals q_0^2 + q_1^2 + q_2^2 + q_3^2,

  D_b = clamp((M 2^40 - SQ + 2^21) >> 22, 0, 2^22 - 1)   (LSB 2^-18)

Lanes 0 and 1 and lanes 2 and 3 may share a request. The operands of a lane
that has no work in a request are zero.

Minima
~~~~~~

The grid is a full circle when COUNT STEP = 2^16, which for COUNT <= 512 holds
exactly when COUNT = 2^c and STEP = 2^(16 - c). On a full circle, bins 0 and
COUNT - 1 are neighbours. Bin b has a left neighbour b - 1 (for b = 0, COUNT -
1 on a full circle and none otherwise) and a right neighbour b + 1 (for
b = COUNT - 1, bin 0 on a full circle and none otherwise). Bin b is a minimum
when

  (no left neighbour or D_b < D_left) and (no right neighbour or D_b <= D_right)

so a single bin (COUNT = 1) is a minimum. Among the minima the K with the
smallest D_b are kept, ties going to the lower bin. Fewer than K minima set
FEWER_PEAKS.

Without the full-circle rule a source between the last and the first bin would
pass the one-sided test at both ends, take two of the K places and be reported
unrefined half a bin off.

Two adjacent bins b and b + 1 can hold exactly the same D, for example when a
signal eigenvector lies midway between their steering vectors. Only bin b can
then be a minimum, because the left test is strict and the right test is not,
so the pair takes one of the K places. A run of equal values is likewise
represented by its first bin.

Refinement
~~~~~~~~~~

A minimum with both neighbours is refined. With D0 = D_b, Dm = D_left and
Dp = D_right:

  num = Dm - Dp,   den = Dm - 2 D0 + Dp

den is positive, because Dm > D0 and Dp >= D0, and ``|num| <= den``. One RECIP
request with x = den and y = num returns q and e with num / den = q 2^(e - 22),
where e <= 0. The vertex offset in bins, (num / den) / 2 in Q0.17, is

  delta = clamp(rnd(q, 6 - e), -2^16, 2^16)

and the rounding can run as a CMUL request with a0 = q, b0 = 1 and shift
6 - e. A minimum without two neighbours has delta = 0 and makes no requests.

The angle and the vertex value come from one CMUL request with shift 19,
lane 0 holding a0 = 4 STEP, b0 = delta and lane 1 holding a0 = num,
b0 = delta (a1 = b1 = 0):

  ANGLE = (U_b + rnd(4 STEP delta, 19)) mod 2^16

  DV = max(D0 - rnd(num delta, 19), 0)

ANGLE is u_b + delta step rounded to Q1.15 and wrapped like the grid, so a
refined angle past +1 continues from -1. DV is the vertex value
D0 - (Dm - Dp) delta / 4, clamped at zero because a D0 of zero with unequal
neighbours gives a negative vertex (D0 = 0, Dm = 0.20, Dp = 0.21 gives about
-3e-5).

For the equal pair described under Minima, Dp = D0 gives num = den. RECIP
then returns e = 0 and q from 2^22 - 17 to 2^22 for every den, so delta is
exactly 2^16 and the clamp is not needed. The vertex lies half a bin above bin b:

  ANGLE = (U_b + rnd(STEP, 1)) mod 2^16,   DV = max(D0 - rnd(Dm - D0, 3), 0)

which is midway between the two bins, rounded up for an odd STEP.

Peak values
~~~~~~~~~~~

The peak value is 1/D at the vertex, 2^18 / DV in value. It is written as a
16-bit mantissa PEAKM with bit 15 set and a signed 8-bit exponent PEAKE,
truncated:

  1 / D = PEAKM 2^(PEAKE - 15)

One RECIP request with x = DV and y = 1 returns q and e, so that
2^18 / DV = q 2^(e - 4), and

* if q >= 2^22, PEAKM = q >> 7 and PEAKE = e + 18,
* if 2^21 <= q < 2^22, PEAKM = q >> 6 and PEAKE = e + 17,
* otherwise PEAKM = q >> 5 and PEAKE = e + 16.

The last case is needed because the rounding of RECIP can return q a few
codes below 2^21 (for example DV = 2^21 - 1).

For DV >= 1, PEAKE lies within -5 and 18. DV = 0 takes the CORDIC's result
for a zero divisor (q = 2^23 - 1, e = 31) through the same rule and gives
PEAKM = 0xFFFF and PEAKE = 49, above every other code.

Peaks are reported strongest first: by PEAKE (signed) descending, then PEAKM
descending, then the lower bin first. Entries K .. 3 and entries left empty
by FEWER_PEAKS have ANGLE, PEAKM and PEAKE zero.

Context
~~~~~~~

``ej_spec`` writes ANGLE, PEAKM, PEAKE, the FEWER_PEAKS flag, and SAT, the
value of ``rot_sat_count_i`` after its own last lane result has returned. K = 0
(a ZERO_SIGNAL job or an estimate of zero sources) runs no scan and no
request, and only SAT is written. A context whose code is not OK passes
unchanged. An abort is taken at a bin boundary: no new bin is started, the
outstanding results are drained, the code is set to ABORTED, and ANGLE, PEAKM,
PEAKE and FEWER_PEAKS are zero while SAT is still written.

Pairing
~~~~~~~

A 2-D job runs the x arm and then the y arm through the chain as two 1-D
jobs, and ``ej_spec`` then pairs the angles that the two scans found. The
beams of both arms are referred to the corner channel, so a source gives
beams of the same phase on both arms, and the pairing metric of two angles is
the real part of the product of their beams summed over the snapshots.

Inputs
^^^^^^

.. list-table::
   :header-rows: 1

   * - Symbol
     - Meaning
   * - Fx, u_0 .. u_(Fx-1)
     - the angles that the x arm (arm 0) reported, in its ANGLE order
       (strongest peak first), as signed Q1.15 codes
   * - Fy, v_0 .. v_(Fy-1)
     - the angles that the y arm's own scan reported, in the same order
   * - L, LY
     - the arm lengths (x arm and y arm)
   * - x^(n)_c
     - channel c = 0 .. L + LY - 2 of the pairing window of snapshot
       n = 0 .. ``NX``, 16-bit complex parts at the job shift s_job
   * - s_job
     - the shift of the job, from which prep forms JOB_EXP = 2 s_job + 12

The number of reported angles of an arm is min(K, number of minima) of its
scan, and 0 for K = 0. Element e of an arm is the virtual channel ch(e):
ch(e) = e on the x arm (e = 0 .. L - 1), and on the y arm ch(0) = 0 (the
corner) and ch(e) = L - 1 + e for e = 1 .. LY - 1.

Steering values
^^^^^^^^^^^^^^^

The steering value of angle code U at element e is exp(j pi e U / 2^15). Its
phase as a 24-bit binary angle is

  Z_e(U) = (e U 2^8) mod 2^24

with U read as signed. A phase accumulator produces it from 0 at e = 0,
adding U 2^8 modulo 2^24 for each further element. Element 0 is rotated like
any other. One ROTATE request with ``cor_gain_i`` = 0 (g = 1) and z = Z_e(U)
returns cos and sin in Q2.22, x_o and y_o, which are rounded to Q2.16 lane
operands:

  c_e(U) = (x_o + 2^5) >> 6,   s_e(U) = (y_o + 2^5) >> 6

Both lie within -2^16 - 1 .. 2^16 + 1, inside the 18-bit b operands.

Beams
^^^^^

The beam of an angle is the sum over its arm's elements of
conj(a_e) x_ch(e), formed with one DOT request for the first element and one
DOTACC request for each further element on one lane:

.. list-table::
   :header-rows: 1

   * - a0
     - a1
     - b0
     - b1
     - b2
     - b3
   * - Re x_ch(e)
     - Im x_ch(e)
     - c_e(U)
     - s_e(U)
     - -s_e(U)
     - c_e(U)

a0 and a1 are the window parts sign-extended to 24 bits. After the last
element, acc0 is the real part R and acc1 the imaginary part I of the beam,
with LSB 2^-16 of the window LSB. The sums are exact in any element order,
because ``|R|`` and ``|I|`` stay below 2^36.5 and the accumulators cannot
saturate. Both parts are rounded with one shift for the whole job:

  t = 15 + ceil(log2 max(L, LY))   (17 .. 20)

  B_r = (R + 2^(t-1)) >> t,   B_i = (I + 2^(t-1)) >> t

The beam magnitude is at most max(L, LY) 2^31.5 (1 + 2^-15) before the
shift, so B_r and B_i lie within -92685 .. 92685 and need no clamp. bx_i
is the rounded beam of u_i on the x arm, by_j that of v_j on the y arm, and
a superscript (n) names the snapshot.

Pair sums
^^^^^^^^^

.. code-block:: text

   P[i][j] = sum over n of  Re bx_i Re by_j + Im bx_i Im by_j
   G[i][k] = sum over n of  Re b_i Re b_k + Im b_i Im b_k     (i < k)

P is formed for every i < Fx and j < Fy. G is formed only when Fx differs
from Fy, over the beams b of the long arm defined below. Each term of a
snapshot is one DOT result, with the first beam in a0 and a1 and the second in
b0 and b1 (or b2 and b3 for acc1), and the terms are summed over the
snapshots exactly. Every term lies below 2^33.01 in magnitude, so P and G lie
below 2^36.01 and fit in 38-bit signed values. Pairing cannot saturate a
lane, so it adds nothing to SAT.

Map search
^^^^^^^^^^

The long arm is the x arm when Fx >= Fy and the y arm otherwise, and the other
arm is the short arm. F_long and F_short are their angle counts and L_long
and L_short their lengths (L or LY). A candidate is a vector
m = (m_0 .. m_(F_long - 1)) with every m_i in 0 .. F_short - 1 and every
value of 0 .. F_short - 1 taken at least once, which maps long-arm angle i to
short-arm angle m_i. P(i, m_i) is P[i][m_i] when the long arm is x and
P[m_i][i] otherwise. The score of a candidate is

.. code-block:: text

   S(m) = L_long (sum over i of P(i, m_i))
          - L_short (sum over i < k with m_i = m_k of G[i][k])

It is exact in 46-bit signed arithmetic. The products by L_long and L_short
are formed from shifts and adds. With Fx = Fy no two angles share a short-arm
angle, so no G term enters and the candidates are the permutations.

The candidates are taken in increasing order of the number
m_0 F_short^(F_long - 1) + m_1 F_short^(F_long - 2) + .. + m_(F_long - 1),
so in lexicographic order with m_0 most significant. The chosen map is the
first candidate whose score is not exceeded by any other, so a later
candidate replaces the best only with a strictly greater score. Four angles
onto three give 36 candidates and four onto four give 24.

Pairs and powers
^^^^^^^^^^^^^^^^

The job has K = F_long pairs, one for each long-arm angle i. Its angles are
(u_i, v_(m_i)) when the long arm is x and (u_(m_i), v_i) otherwise, and its
power is W = P(i, m_i). The pairs are ordered by W (signed) descending, and
equal powers keep the order of i. Pair q of that order gives ANGLE[q] = u,
ANGLE_Y[q] = v and the power fields below. Entries K .. 3 of ANGLE,
ANGLE_Y, PEAKM and PEAKE are zero.

A positive W is written as a truncated 16-bit mantissa with bit 15 set and a
signed 8-bit exponent. With e = lead(W) (0 .. 36):

.. code-block:: text

   PEAKM = (W << 15) >> e
   PEAKE = e + 2 t + 2 s_job - 42 = e + 2 t + JOB_EXP - 54     (-38 .. 50)

so that PEAKM 2^(PEAKE - 15) is W in squared input LSBs of the calibrated
samples (X G / 2^14 in the preparation section). For a single source of
amplitude a it is about L LY (``NX`` + 1) abs(a)^2. A pair with W <= 0
has PEAKM = 0 and PEAKE = 0 and sets the WEAK_PAIR flag of the context.

Context of a 2-D job
^^^^^^^^^^^^^^^^^^^^

Arm 0 leaves ``ej_spec`` with the fields of a 1-D job. Arm 1 leaves with the
fields below in place of its own scan results. SAT is written as for a 1-D
job.

.. list-table::
   :header-rows: 1

   * - Case of arm 1
     - K
     - ANGLE, ANGLE_Y, PEAKM, PEAKE
     - Flags
   * - code OK, Fx >= 1 and Fy >= 1
     - F_long
     - the pairs
     - FEWER_PEAKS of the y scan, WEAK_PAIR
   * - code OK, no ZERO_SIGNAL, Fx = 0 or Fy = 0
     - 0
     - zero
     - FEWER_PEAKS
   * - code OK with ZERO_SIGNAL
     - 0
     - zero
     - unchanged
   * - abort or parity mark before the pairs are written
     - unchanged
     - zero
     - code ABORTED or STORE_ERROR, FEWER_PEAKS and WEAK_PAIR clear
   * - code not OK on arrival
     - unchanged
     - unchanged
     - unchanged

Pairing reads no store word, so no parity report arises from it. The parity
mark is still tested with the abort at every pairing step, and STORE_ERROR
wins over ABORTED as in the scan. An arm 0 whose code is not OK or whose
ZERO_SIGNAL flag is set ends the job, so no arm 1 and no pairing follow.

Model entry point
-----------------

The reference model provides the whole of both phases, from the eigenvalues
and V to the fields of the context, for the unit testbench:

.. code-block:: systemverilog

   import "DPI-C" function void ej_dpi_back_nx(
     input int m, input int l, input int nx, input int kreq,
     input int flags, input int start, input int step, input int count,
     input int eig[16], input int idx[16], input int v[256],
     output int k, output int noise, output int eig_out[4],
     output int eigidx[4], output int angle[4], output int peakm[4],
     output int peake[4], output int flags_out);

Verilator gives it the C prototype below, which the model implements with C
linkage:

.. code-block:: c

   void ej_dpi_back_nx(int m, int l, int nx, int kreq, int flags, int start,
                       int step, int count, const int *eig, const int *idx,
                       const int *v, int *k, int *noise, int *eig_out,
                       int *eigidx, int *angle, int *peakm, int *peake,
                       int *flags_out);

eig and idx are the 16 entries of ``jac_eig_i`` and ``jac_eig_idx_i`` (entries
at and above M are ignored), and v[16 i + j] is the Q1.20 code of element
(i, j) of V. nx is the ``NX`` field of the context (0 to 7), which enters
the observation count of the model order. start, step and count are the
descriptor codes, and flags is the FLAG field on entry, of which only
ZERO_SIGNAL is read. The outputs are the context fields as integers (angle
and peake sign-extended from 16 and 8 bits), and flags_out is flags with
FEWER_PEAKS set when it applies. ``ej_dpi_back`` takes the same arguments
without nx and computes the job of one snapshot.

TLS-ESPRIT
==========

A job with METHOD 1 takes its angles from the rotational invariance of the
signal subspace instead of the MUSIC scan. ``ej_esp`` reads the K signal
columns of V after the model order, forms the two invariance products, solves
the 2K x 2K total-least-squares matrix (in closed form for K = 1, on ``ej_jac``
for K = 2 to 4), rotates the matrix pencil away from a singular point, forms
the pencil matrix N without a division, finds the eigenvalues of N with
shifted QR steps of Givens rotations and turns each into an angle. Every
product runs on the lanes and every angle, sine and cosine on the CORDIC,
with the operands given below, so the results follow bit for bit from the
lane and CORDIC sections. A job with K = 0 (and so every ZERO_SIGNAL job) and
a job whose code is not OK pass ``ej_esp`` with no work and no angle.

Notation
--------

All quantities are integers of unlimited width unless a width is given.
``x >> s`` is floor(x / 2^s), ``rnd(x, s)`` the rounding of the lane section
(to nearest, ties away from zero), ``clamp(x, lo, hi)`` limits x to the closed
range and ``sat_n(x)`` clamps x to the n-bit signed range. ``sgn(x)`` is -1 for
x < 0 and +1 otherwise. ``lead(v)`` is the position of the leading one of
v > 0. ``sat40`` is the accumulator clamp of the lane section. K is the model
order of the context (1 to 4) and M the subarray size.

Two reductions of a value to a lane b operand are used:

.. code-block:: text

   b(x) = rnd(x, 5)                                    (G pass)
   t(x) = clamp(rnd(x, 4), -(2^17 - 1), 2^17 - 1)      (pencil passes)

Both are odd functions, so a product with a negated factor is the negated
product. A product sum is written

.. code-block:: text

   P(x0, y0; x1, y1; ...) = rnd(S, 16)
   S = sum over pairs k of sat40(x_2k t(y_2k) + x_2k+1 t(y_2k+1))

where the terms are taken in pairs in the order written, a missing last term
is zero and the pair sums are added exactly. Each pair is the acc0 (or acc1)
result of one lane DOT request whose other b operands are zero, so the
saturations of these requests count towards SAT as in every other phase.
With the bounds below no accumulator clamps on a job whose V columns are
orthonormal to rounding.

Invariance matrices
-------------------

With J2 selecting the last M - 1 elements of the subarray and Q_n the unitary
matrix of the covariance section for size n, W = Q_(M-1)^H J2 Q_M. The real
matrices K1 = 2 Re W and K2 = 2 Im W ((M - 1) x M) satisfy, for the real
steering vector d(u) = Q_M^H a(u) of the covariance section,

.. code-block:: text

   tan(pi u / 2) K1 d(u) = K2 d(u)

because J2 a_M(u) = e^(j pi u / 2) a_(M-1)(u) and the first M - 1 elements
give the conjugate factor. In the element order of ``ej_cov`` every row has
at most two non-zeros, each 1, -1, sqrt 2 or -sqrt 2. For the K signal
columns e_c of V (c = 0 .. K - 1, e_c[k] = v_(k, EIGIDX_c), Q1.20 codes) the
products Cx = K1 E and Cy = K2 E are, with w(v) = rnd(92682 v, 16) the sqrt 2
product of ``ej_cov``:

.. list-table::
   :header-rows: 1

   * - Rows
     - Cx[r][c]
     - Cy[r][c]
   * - r = 2i, for every pair i whose rows are not listed below
     - e[2i] + e[2i + 2]
     - e[2i + 3] - e[2i + 1]
   * - r = 2i + 1, same pairs
     - e[2i + 1] + e[2i + 3]
     - e[2i] - e[2i + 2]
   * - r = M - 2, even M
     - w(e[M - 2])
     - -w(e[M - 1])
   * - r = M - 3, odd M
     - e[M - 3] + w(e[M - 1])
     - -e[M - 2]
   * - r = M - 2, odd M
     - e[M - 2]
     - e[M - 3] - w(e[M - 1])

where e stands for e_c. For even M the pairs are i = 0 .. M/2 - 2 and for odd
M they are i = 0 .. (M - 5)/2. Every entry lies within -2.42 × 2^20 ..
2.42 × 2^20 and fits 23 bits signed. The reference model and the float64
reference check the identity on exact steering vectors at every M from 4 to
16.

Total least squares
-------------------

Z is the (M - 1) x 2K matrix [Cx Cy], column c of Cx being column c of Z and
column c of Cy column K + c. For i ≤ j < 2K:

.. code-block:: text

   P_n     = Z[2n][i] b(Z[2n][j]) + Z[2n + 1][i] b(Z[2n + 1][j])
   g       = sat40(P_0), then g = sat40(g + P_n) for n = 1, 2, ...
   G[i][j] = G[j][i] = g after the last row pair

so G is accumulated on one lane accumulator, with Z[M - 1][.] taken as zero
for the last pair of an even M. Each column of Z has a norm of at most 2 in
Q1.20 units, so every G[i][j] is below 2^37.1 in magnitude. The diagonal is
never negative. G is scaled as ``ej_cov`` scales C:

.. code-block:: text

   T  = sum over i < 2K of G[i][i]
   sh = lead(T) - 21                  (T > 0)
   AG[i][j] = rnd(G[i][j], sh)        sh >= 0
   AG[i][j] = G[i][j] << -sh          sh < 0

so the trace of AG lies in [1/4, 1/2) in Q1.23 up to rounding. With
orthonormal columns no accumulator clamps and G is the exact sum. The passes
and the entries each computes are those of the implementation, so the SAT of
the G passes is defined only when no accumulator clamps. T = 0 cannot
arise from orthonormal columns; it gives sh = 0 and AG = 0. AG is exactly
symmetric because each pair is computed once.

K = 1
~~~~~

The angle follows from the principal direction of the 2 x 2 matrix. One
VECTOR operation is applied to

.. code-block:: text

   x = AG[0][0] - AG[1][1]        y = 2 AG[0][1]

and returns z. The fold of the CORDIC takes x < 0 to the right half plane,
so the full-circle angle is restored:

.. code-block:: text

   z' = z + 2^23   (modulo 2^24, read signed)   for x < 0
   z' = z                                       otherwise
   ANGLE[0] = rnd(z', 8), taken modulo 2^16 and read signed

z' is pi u in binary angle, so a source at end-fire (u = 1) gives z' near
a half turn and ANGLE wraps to -1 as the grid does. x = y = 0 gives
ANGLE = 0. No second solve, pencil or QR step is run, and bytes 38 and 39 of
the record are zero.

Second solve
~~~~~~~~~~~~

For K = 2 to 4, AG is written into A at rows and columns 0 .. 2K - 1 and V is
set to the identity over the same block (2^20 - 1 on the diagonal). ``ej_jac``
solves it exactly as the Jacobi section defines for a matrix of size 2K, with
the context's TRACE set to the sum of the diagonal of AG and the threshold
register of the job. Its sweep count is SWEEPS2 and its cap sets SWEEP_CAP.
Let idx2[r] be its sorted indices. E is the 2K x K matrix whose column c is
column idx2[K + c] of the new V (the K smallest eigenvalues, in descending
order), E12 its rows 0 .. K - 1 and E22 its rows K .. 2K - 1. The solution of
Cx Psi = Cy is Psi = -E12 E22^(-1), whose eigenvalues are tan(pi u_k / 2).

Pencil rotation
~~~~~~~~~~~~~~~

For m = 0 .. K the rotated pencil is formed with the constants of the table
(the cosine and sine of phi_m = m pi / (K + 1) in units of 2^-16, phi_m
folded into (-pi/2, pi/2], and PHI_m = 2^24 phi_m / (2 pi) rounded):

.. code-block:: text

   E22'[i][c] = rnd(E22[i][c] C_m - E12[i][c] S_m, 16)
   E12'[i][c] = rnd(E12[i][c] C_m + E22[i][c] S_m, 16)

which is one lane CMUL with a0 = E22[i][c], a1 = E12[i][c], b0 = C_m,
b1 = S_m and a shift of 16 (r0 is E22', r1 is E12'), with the A range.

.. list-table::
   :header-rows: 1

   * - K
     - m
     - phi_m
     - C_m
     - S_m
     - PHI_m
   * - 2
     - 0, 1, 2
     - 0°, 60°, -60°
     - 65536, 32768, 32768
     - 0, 56756, -56756
     - 0, 2796203, -2796203
   * - 3
     - 0, 1, 2, 3
     - 0°, 45°, 90°, -45°
     - 65536, 46341, 0, 46341
     - 0, 46341, 65536, -46341
     - 0, 2097152, 4194304, -2097152
   * - 4
     - 0 .. 4
     - 0°, 36°, 72°, -72°, -36°
     - 65536, 53020, 20252, 20252, 53020
     - 0, 38521, 62328, -62328, -38521
     - 0, 1677722, 3355443, -3355443, -1677722

The angle of every source in the rotated pencil is pi u_k / 2 - phi_m. Of the
K + 1 values at least one keeps every rotated angle well inside ±90°, so the
determinant below stays away from zero when a source lies at end-fire.

Determinant and adjugate
~~~~~~~~~~~~~~~~~~~~~~~~

For a K x K matrix X (here E22'), the determinant and the cofactors are
formed from 2 x 2 minors with the product sum P:

.. list-table::
   :header-rows: 1

   * - K
     - det(X)
     - Cofactor matrix entries
   * - 2
     - P(x00, x11; -x01, x10)
     - adj = [[x11, -x01], [-x10, x00]], exact
   * - 3
     - P(x00, m0; -x01, m1; x02, m2)
     - adj[l][j] = (-1)^(j+l) M_jl
   * - 4
     - P(p01, q23; -p02, q13; p03, q12; p12, q03; -p13, q02; p23, q01)
     - adj[l][j] = (-1)^(j+l) M_jl

For K = 3, M_jl is the minor without row j and column l, formed from the
remaining rows r1 < r2 and columns c1 < c2 as
P(x[r1][c1], x[r2][c2]; -x[r1][c2], x[r2][c1]), and m_l = M_0l. For K = 4,
p_ab = P(x0a, x1b; -x0b, x1a) and q_ab = P(x2a, x3b; -x2b, x3a) for a < b
are the minors of rows 0 and 1 and of rows 2 and 3, and with c1 < c2 < c3 the
columns other than l:

.. code-block:: text

   j = 0 (r = 1) or j = 1 (r = 0):
     M_jl = P(x[r][c1], q_c2c3; -x[r][c2], q_c1c3; x[r][c3], q_c1c2)
   j = 2 (s = 3) or j = 3 (s = 2):
     M_jl = P(x[s][c1], p_c2c3; -x[s][c2], p_c1c3; x[s][c3], p_c1c2)

Because E has orthonormal columns, every minor, cofactor and determinant is
at most 1 in magnitude (2^20 in Q1.20 units) up to rounding. E22', E12',
every minor and cofactor, d and every entry of N are held as sat_22 of the
value defined here. With the columns of V orthonormal to rounding no value is
clamped.

For every m the determinant d_m = det(E22'_m) is formed. The chosen m is the
one with the largest |d_m|, the smaller m on a tie. With that m, d = d_m and

.. code-block:: text

   N[i][j] = P(-E12'[i][0], adj[0][j]; -E12'[i][1], adj[1][j]; ...)   (K terms)

so N = d Psi' for the rotated pencil, and its eigenvalues are
nu_k = d tan(pi u_k / 2 - phi_m). Every entry of N is at most 1 in magnitude.

Scaling of N
~~~~~~~~~~~~

With mx the largest |N[i][j]|:

.. code-block:: text

   q  = 18 - lead(mx)                 (mx > 0)
   H[i][j] = N[i][j] << q             q >= 0
   H[i][j] = rnd(N[i][j], -q)         q < 0

so the largest entry of H lies in [2^18, 2^19]. mx = 0 gives q = 0 and H = 0.
An orthogonal similarity keeps the Frobenius norm, so every entry of H stays
below 2^21 through the steps below, and the shifted diagonal below 2^22.

Givens rotation
~~~~~~~~~~~~~~~

A rotation is defined by the pair (x, y) whose y it zeroes. For y = 0 it is the
identity and issues no CORDIC operation. Otherwise one VECTOR operation on
(x, y) returns alpha, and the rotation angle theta = -alpha is split into a
quarter turn and a remainder that the lanes can take:

.. code-block:: text

   theta >  2^21:   turn = +1,  rho = theta - 2^22
   theta < -2^21:   turn = -1,  rho = theta + 2^22
   otherwise:       turn =  0,  rho = theta

One ROTATE operation with gain select 0 on rho returns C and S, and the
coefficients are those of a Jacobi rotation:

.. code-block:: text

   s  = sat_18(rnd(S, 5))
   c' = clamp(rnd(2^22 - C, 3), 0, 2^18 - 1)

so c' never exceeds 0.293 × 2^19. The rotation of an element pair (a, b) is
the quarter turn, exact, followed by the lane ROTATE with 24-bit saturation:

.. code-block:: text

   turn = +1:  (a, b) <- (-b, a)
   turn = -1:  (a, b) <- (b, -a)
   (a, b) <- ROT_A(a, b; c', s)

Every element of the working matrix lies below 2^22 in magnitude, so the
negation of the quarter turn is exact in practice. A negation of -2^23 gives
2^23 - 1.

A rotation of rows p and p + 1 applies this to (h[p][col], h[p + 1][col]) for
every column of its range, and a rotation of columns p and p + 1 to
(h[row][p], h[row][p + 1]) for every row of its range. The element that the
rotation was chosen to zero is then set to exactly 0.

Hessenberg reduction and QR steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For K ≥ 3, H is first reduced to upper Hessenberg form. For column
c = 0 .. K - 3 and row r = K - 1 down to c + 2, the rotation of (h[r-1][c],
h[r][c]) is applied to rows r - 1 and r over columns 0 .. K - 1, h[r][c] is
set to 0, and the same rotation is applied to columns r - 1 and r over rows
0 .. K - 1. These rotations are not QR steps.

The eigenvalues are then taken from the bottom up. The deflation threshold is
``EJ_ESP_DEFLATE`` = 8 and the step cap ``EJ_ESP_QR_CAP`` = 16. With hi = K - 1,
steps = 0 and the exceptional mark X clear, the following is repeated:

1. If hi < 0 the iteration ends. If hi = 0, h[0][0] is an eigenvalue and
   the iteration ends.
2. lo is the smallest index such that |h[i][i-1]| > 8 for every i in
   lo + 1 .. hi.
3. If lo = hi, h[hi][hi] is an eigenvalue, hi is lowered by one and X is
   cleared.
4. If hi = lo + 1, the block [[a, b], [c, e]] at rows and columns lo .. hi is
   tested for a complex pair. With D = sat_24(a - e), one lane DOT gives
   acc0 = D (D >> 6) and acc1 = b (c >> 6), and the pair is complex when
   sat40(acc0) + 4 sat40(acc1) < 0. Then (a + e) >> 1 is one eigenvalue for
   the pair, FEWER_PEAKS results, hi is lowered by two and X is cleared.
5. If steps = 16, the diagonal h[0][0] .. h[hi][hi] gives the remaining
   eigenvalues, SWEEP_CAP is set and the iteration ends.
6. Otherwise one QR step runs on the block lo .. hi with the shift
   mu = h[hi][hi], plus |h[hi][hi-1]| when X is set. Let sb = |h[hi][hi-1]|.
   Every diagonal element of the block becomes sat_24(h[j][j] - mu). For
   j = lo .. hi - 1 in turn, the rotation of (h[j][j], h[j+1][j]) is applied to
   rows j and j + 1 over columns lo .. hi and h[j+1][j] is set to 0. Then the
   same rotations, in the same order, are applied to columns j and j + 1 over
   rows lo .. hi. Every diagonal element of the block becomes
   sat_24(h[j][j] + mu), steps is raised by one, and X is set when
   2 |h[hi][hi-1]| > sb and cleared otherwise.

Each step uses the matrix as the previous rotation left it. Elements outside
the block are not changed. The exceptional shift breaks the cycle of a
matrix such as [[0, b], [c, 0]] (two sources of equal power), on which the
plain shift only swaps the rows. K = 1 runs no step. QR2 in the record is
``steps``, 0 to 16.

Angles
~~~~~~

Each eigenvalue nu, at the scale of H, is compared with d, at the scale of N:

.. code-block:: text

   q >= 0:  X = |d| << q,   Y = sgn(d) nu
   q <  0:  X = |d|,        Y = sgn(d) nu << -q
   n = the smallest n >= 0 with X >> n and Y >> n in -2^23 .. 2^23 - 1
   z = VECTOR(X >> n, Y >> n)
   u = rnd(z + PHI_m, 7), taken modulo 2^16 and read signed

z is atan(nu / d) in binary angle (2^22 is a quarter turn), so u is
(2/pi) (atan(nu / d) + phi_m) in Q1.15, wrapped into -1 .. 1 - 2^-15. d = 0
with nu > 0 gives u = 1 + 2 phi_m / pi wrapped, with nu < 0 gives -1 plus
the same, and d = nu = 0 gives u = 2 phi_m / pi. The angles are sorted in
ascending order as signed values and fill ANGLE from entry 0. With a complex
pair fewer than K angles result, the remaining entries are zero and
FEWER_PEAKS is set.

Context and record
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - ESPRIT job with code OK and K ≥ 1
   * - ANGLE
     - The angles in ascending order, NANG of them
   * - NANG
     - Number of angles, K less the number of complex pairs
   * - PEAKM, PEAKE
     - 0
   * - SWEEPS2
     - Sweeps of the second solve, 0 for K = 1
   * - QR2
     - QR steps, 0 for K = 1
   * - FLAG
     - SWEEP_CAP also from the second solve and the QR cap, FEWER_PEAKS from a
       complex pair

K, NOISE, EIG, EIGIDX, SWEEPS and EXP are those of the M x M solve and the
model order, as for MUSIC. An abort or a parity error leaves ANGLE, NANG,
SWEEPS2 and QR2 at zero.
