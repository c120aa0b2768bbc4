Preparation and covariance
==========================

``ej_prep`` maps and calibrates the virtual channels and normalizes them into
a block-floating snapshot of 16-bit parts. ``ej_cov`` forms the real
covariance of the unitary model from that snapshot, adds the diagonal loading,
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
the two parts of a complex integer v. L, M and the calibration set are the
descriptor's, ``map`` is the channel map and ``LOAD`` the loading field of
``JOB_CFG``.

Preparation (ej_prep)
---------------------

Calibration
~~~~~~~~~~~

For each virtual channel m = 0 .. L - 1, let X be snapshot channel map[m]
(real and imaginary int16 as they sit in memory) and G be calibration word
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

The normalization shift comes from the redundant sign bits of every part of z
over the first L channels:

.. code-block:: text

   u(v) = v            for v >= 0
   u(v) = -v - 1       for v < 0
   U    = OR over m < L of (u(z_r[m]) | u(z_i[m]))
   n    = 0 if U = 0, else floor(log2 U) + 1          (0 .. 23)
   s    = n - 15                                      (-15 .. 8)

Every part of z then lies in -2^n .. 2^n - 1.

Normalization
~~~~~~~~~~~~~

The prepared snapshot x has 32 channels of 16-bit signed parts:

.. code-block:: text

   s >= 0:  x_r[m] = clamp(rnd(z_r[m], s), -2^15, 2^15 - 1)   (same for x_i)
   s <  0:  x_r[m] = z_r[m] << -s                             (same for x_i)
   x[m] = 0 for m = L .. 31

A left shift is exact and cannot overflow. The clamp acts only on a positive
part that rounds up to 2^15, so -32768 is kept. Unless the snapshot is zero,
the largest part magnitude of x lies in 2^14 .. 2^15. Every input at -32768
with unity gain gives z = -2^20, s = 5 and x = -32768 on every part, and every
input at +32767 gives x = 32767. An all-zero snapshot (or all-zero gains) gives
U = 0, s = -15 and x = 0.

The calibrated sample in input LSBs, X G / 2^14, is approximately
x[m] 2^(s - 5). Prep writes its share of the block exponent into the EXP field
of the context:

.. code-block:: text

   E_prep = 2 s + 12

Lane operands
~~~~~~~~~~~~~

Calibration and normalization are two CMUL passes. The second pass applies
the shift on the lanes, so z is rounded twice, exactly as written above.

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
   * - normalization
     - z_r, z_i
     - 2^max(0, -s), 0
     - 0
     - max(0, s)
     - x_r, x_i before the clamp

Neither pass can saturate the 24-bit lane outputs, so prep adds nothing to the
saturation count.

Covariance (ej_cov)
-------------------

Unitary transform
~~~~~~~~~~~~~~~~~

The covariance is smoothed over the P = L - M + 1 subarrays of M consecutive
channels. With h = floor(M / 2), subarray p = 0 .. P - 1 forms the real
vectors Re y and Im y of length M from channels p .. p + M - 1 of x. For each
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

   C[j][k] = sum over p of (Re y[j] Re y[k] + Im y[j] Im y[k])     j, k < M

This is the real part of the sum of y y^H, which equals the unitary form of
the forward-backward averaged covariance, so no separate averaging pass
exists. Every part of y is at most 2^16 in magnitude, so one subarray adds at
most 2^33 to an entry and C[j][k] is below 29 × 2^33 < 2^38 in magnitude. The
sum is exact in the 40-bit lane accumulators, which never saturate here.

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

so acc0 ends at C[j][k] and acc1 at C[j][k + 1], where k is even.

Trace and loading
~~~~~~~~~~~~~~~~~

The trace and the loaded values are unsigned and carried in 44 bits.

.. code-block:: text

   T     = sum over j < M of C[j][j]
   delta = 0                               for LOAD = 0
   delta = (T + 2^(LOAD - 1)) >> LOAD      for LOAD = 1 .. 63
   C'[j][j] = C[j][j] + delta
   C'[j][k] = C[j][k]                      for j != k
   T_L   = T + M delta

T is the unloaded trace, and delta is T shifted right with rounding to
nearest, ties up (T is never negative). delta is 0 for LOAD of 42 or more.
Per subarray the diagonal sums to twice the squared norm of x_p, plus a little for the rounded
center, so T is below 272 × 2^32 + 2^18 < 2^40.1. With LOAD = 1 and M = 16,
T_L is below 9 T + 8 < 2^43.3, which is why 44 bits are needed.

Exponent and A codes
~~~~~~~~~~~~~~~~~~~~

If T_L is 0 the job is a zero signal (below). Otherwise:

.. code-block:: text

   e  = floor(log2 T_L)                    (28 .. 43)
   sh = e - 21                             (7 .. 22)
   A[j][k] = rnd(C'[j][k], sh)             j, k < M

so T_L / 2^sh lies in [2^21, 2^22), which is [1/4, 1/2) in Q1.23. e is at
least 28 because a non-zero prepared snapshot has a part of magnitude 2^14 or
more in some channel below L, and that part alone adds at least 2^29 to T.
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
     - E_prep + sh = 2 s + 12 + sh, signed 8-bit (-9 .. 50)
   * - FLAG ZERO_SIGNAL
     - 0

An A code a stands for the real number a 2^(EXP - 23) in squared input LSBs,
the (j, k) element of the sum over p of Re(Q^H w_p w_p^H Q) plus the loading
on the diagonal, where w_p is the calibrated subarray vector X G / 2^14. The
identity follows from x = w 2^(5 - s) and y = sqrt 2 Q^H x, which give
C = 2^(11 - 2s) times that sum.

V is set to the identity over the leading M × M block: V[j][j] = 2^20 - 1,
the largest 21-bit code, and V[j][k] = 0 for j != k.

Zero signal
~~~~~~~~~~~

T_L is 0 exactly when the first L channels of the prepared snapshot are all
zero, whatever LOAD is. Every C'[j][k] is then 0 and A is written as zeros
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
L = 32 there are 18 groups of 17 requests.

Model entry point
-----------------

A covariance-only entry point avoids running the eigensolver in unit tests:

.. code-block:: c

   void ej_dpi_prep_cov(const int *cfg, const unsigned char *desc,
                        const unsigned char *snap, int *snap_prep,
                        int *a_in, int *trace, int *blk_exp, int *flags);

The arguments follow ``ej_dpi_job`` and ``ej_dpi_job_trace``: ``snap_prep``
has 64 entries (real and imaginary part of each channel), ``a_in`` has 256
entries at a row stride of 16 with zeros outside the leading M × M block,
``trace`` and ``blk_exp`` are the TRACE and EXP fields, and ``flags`` holds
the status flags set so far (only ZERO_SIGNAL can be set). The job is taken as
having code OK.
