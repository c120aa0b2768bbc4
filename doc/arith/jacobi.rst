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

The threshold uses the TRACE field T of the context and the register value e
(``reg_thresh_i``, 0 to 31):

T_c = min(T, 2^22 - 1),

thr = (T_c (T_c >> 6)) >> 2e.

The job has converged when off(A) ≤ thr, as an unsigned integer compare. This
is the test off(A) ≤ trace^2 2^-2e of the plan, with the same 18-bit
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
