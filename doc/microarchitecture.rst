Microarchitecture
=================

The engine is a bus side (``ej_reg``, ``ej_jobq``, ``ej_dma``, ``ej_res``) and a
compute chain (``ej_prep``, ``ej_cov``, ``ej_jac``, ``ej_mdl``, ``ej_spec``)
that shares three resources: the four lanes of ``ej_rot``, the CORDIC
``ej_cordic`` and the matrix store ``ej_mstore``. ``ej_top`` contains the unit
instances, the reset synchronizer and the owner multiplexers of the shared
resources, and nothing else. Widths, opcodes and field positions are defined
once in ``rtl/include/ej_defs.vh``, ``ej_layout.vh`` and ``ej_regmap.vh``.
Bit-exact arithmetic is specified in the arithmetic document, and what is seen
at the ports and registers in the interface document.

.. code-block:: text

                 APB                                           AXI4
                  |                                              |
              +--------+    config, tables, doorbells     +--------------+
              | ej_reg |--------------------------------->|    ej_dma    |
              +--------+<---+ ring indices, events        +--------------+
                 | irq      |                              ^    |    ^
                 |      +---------+  descriptor, snapshot  |    |    | record
                 |      | ej_jobq |<---------------------->+    |    |
                 |      +---------+                             |    |
                 |           | context FIFO          snapshot   |    |
                 |           v                       buffers    v    |
                 |   prep --> cov --> jac --> mdl --> spec --> ej_res
                 |     \       \       |  \       \     /  \
                 |      +-------+------+---+-------+---+    +--- cordic
                 |          lanes (ej_rot)    mstore (ej_mstore)

Job context
-----------

A job travels down the chain as one context word of ``EJ_CTX_W`` bits whose
fields are given by the ``EJ_X_*`` positions in ``ej_layout.vh``. Each hop is
a valid/ready handshake (``<unit>_ctx_valid_o``, ``<next>_ctx_ready_o``,
``<unit>_ctx_o``). The context word is held in a register of the sending unit
and is stable while valid is high. A unit copies every field it does not own.

.. list-table:: Context fields and their writers
   :header-rows: 1

   * - Field
     - Written by
     - Meaning
   * - TAG, L, M, KREQ, START, STEP, COUNT, CALSET, RING, INDEX, BUF
     - ej_jobq
     - Descriptor fields, ring of origin and index, snapshot buffer number
   * - CODE
     - ej_jobq, any chain unit (ABORTED)
     - Status code (``EJ_CODE_*``)
   * - FLAG
     - ej_jac (SWEEP_CAP), ej_spec (FEWER_PEAKS), ej_cov (ZERO_SIGNAL)
     - Status flags (``EJ_FLAG_*``)
   * - EXP
     - ej_prep, ej_cov
     - Block exponent of A
   * - TRACE
     - ej_cov
     - Trace of A as written, in A LSBs
   * - SWEEPS
     - ej_jac
     - Sweeps run
   * - K, NOISE, EIG, EIGIDX
     - ej_mdl
     - Model order, mean noise eigenvalue, the K largest eigenvalues and
       their column indices in V
   * - ANGLE, PEAKM, PEAKE
     - ej_spec
     - Angles, peak mantissas and exponents, strongest first
   * - SAT
     - ej_spec
     - Lane saturation count of the job, from ``rot_sat_count_i``

A context whose code is not OK passes through every unit without work and
without any request to a shared resource. Its result fields stay zero.

Ownership
---------

A chain unit holds a job from the cycle after its input handshake until its
output handshake completes, and ``<unit>_own_o`` is high for exactly that
time. ``ej_top`` forms ``own`` from the five bits and uses it as the select of
an AND-OR multiplexer in front of each shared resource, so at most one bit may
be set. A unit that does not own the chain drives every request output to
zero. A unit hands its context on only after every lane and CORDIC result it
requested has returned, because the next owner sees every result that
arrives. The results of the lanes and the CORDIC are broadcast to all units,
which tell theirs apart by ownership and tag.

``ej_prep`` accepts a new context only while ``own_i`` is zero, so the compute
chain holds one job at a time and the side buses between units
(``prep_snap_o``, ``jac_eig_o``) stay stable until the next job reaches their
writer. ``ej_res`` is outside the chain: it can format and write one record
while the next job runs.

``ej_prep`` pulses ``prep_sat_clear_o`` when it starts a job with code OK,
which clears the lane saturation count.

``ej_jobq`` holds one job context, because it fetches one job ahead. A
snapshot buffer is released once per job. ``ej_prep`` pulses
``prep_buf_release_o`` with the job's BUF field for every context it takes
with code OK (also when it turns the code into ABORTED), after its last
snapshot read. ``ej_jobq`` frees the buffer itself for a context whose code is
not OK when it leaves the queue.

Abort
-----

``jobq_abort_i`` is high from the ABORT write until the abort completes. A
chain unit holding a job whose code is OK stops at its next step boundary
(a snapshot pass in prep, a subarray group in cov, a Jacobi step, the model
order, a spectrum bin), waits for its outstanding results, sets the code to
ABORTED and hands the context on. A unit that receives a context with code OK
while ``jobq_abort_i`` is high sets ABORTED at once. A context that has
reached ``ej_res`` keeps its code.

Lanes (ej_rot)
--------------

One request per cycle carries an operation, a tag and, for each lane, two
24-bit operands (``a0``, ``a1``) and four 18-bit operands (``b0`` to ``b3``).
Every result appears ``EJ_ROT_LAT`` cycles later with ``rot_valid_o`` and the
same tag, in request order, whatever the operation.

.. list-table::
   :header-rows: 1

   * - Operation
     - Operands
     - Result
   * - ROTATE
     - x = a0, y = a1, 1 - cos = b0 (unsigned), sin = b1
     - r0 = x - (c'x + s y), r1 = y - (c'y - s x)
   * - CMUL
     - a = (a0, a1), b = (b0, b1), shift
     - r0 = (a0 b0 - a1 b1) >> shift, r1 = (a0 b1 + a1 b0) >> shift
   * - DOT
     - a0, a1, b0 to b3
     - acc0 = a0 b0 + a1 b1, acc1 = a0 b2 + a1 b3
   * - DOTACC
     - a0, a1, b0 to b3
     - acc0 += a0 b0 + a1 b1, acc1 += a0 b2 + a1 b3

The scaling, rounding and saturation of each operation are those of the
arithmetic document. ``rot_vsat_i`` selects saturation of r0 and r1 to the V
width. Each lane keeps its two 40-bit accumulators between requests, and
``rot_acc0_o`` and ``rot_acc1_o`` show their value after the request.

CORDIC (ej_cordic)
------------------

One request per cycle carries an operation (ROTATE, VECTOR, RECIP), a tag,
the gain select of ROTATE and the operands x, y and z. Every result appears
``EJ_COR_LAT`` cycles later with ``cor_valid_o`` and the same tag, in request
order. The operand and result formats are those of the arithmetic document.

``ej_top`` registers the request after the owner multiplexer, so a result
reaches the requesting unit ``EJ_COR_LAT`` + 1 cycles after the unit drives
the request. Units match results by tag only. The register takes the path
from a unit's state through its owner bit out of the CORDIC input fold. The
lane and store requests are not registered, because ``ej_jac`` and ``ej_spec``
time their passes on ``EJ_ROT_LAT`` and ``EJ_MS_LAT``.

Matrix store (ej_mstore)
------------------------

A and V each have a read request port and a write request port. An access
names a line (``line``, a row index or with ``col`` set a column index) and a
half (elements 0 to 7 or 8 to 15 along the line). Element ``t`` of the
eight-element data bus is element ``8 * half + t`` of the line, and write mask
bit ``t`` enables it. Element (i, j) is held in bank (i + j) mod 8 at word
2i + floor(j / 8), so every access touches each bank once. Read data appears
``EJ_MS_LAT`` cycles after the request and is valid in that cycle only.

Each bank is one ``ej_ram_1r1w`` of 32 words of 45 bits (one 32 x 46
register-file macro), and a word holds both matrices at one element: A in bits
23 to 0 and V in bits 44 to 24, each written under its own part of the write
mask. The A and V requests therefore share the bank's one read port and one
write port, and the units that drive the store keep to the rules below. The
bound checkers of the store assert every rule in every testbench.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in one cycle
     - Rule
   * - A read and V read
     - Same line, half and direction, so both name one word in each bank and
       one macro read serves both.
   * - A write and V write
     - In every bank that both write, the same word. The masks are merged into
       one write.
   * - Any read and any write
     - Never the same word, because the macro returns unknown data for it.
   * - V write
     - Rows only. ``ms_v_wr_col_i`` must be zero.

``ej_cov`` writes A and V rows in its own phase, ``ej_jac`` reads and writes
whole rows of A and V, and ``ej_spec`` reads V columns. Column reads of A are
served for testbenches and column writes of A come from ``ej_cov``.

Jacobi passes and the store
---------------------------

A Jacobi step reads and writes the A rows of all its pairs, then reads,
rotates and writes every V row while the CORDIC computes the next step's
angles. For M of 9 or more the V reads start when the A reads end, because the
last A rows of the step are written before the V reads reach them. For M up to
8 the V reads start only after the last A write of the step. Without the wait,
step 0 at M = 8 (pairs {0,7} {1,6} {2,5} {3,4}) reads V row 3 at word 6 of a
bank in the cycle that A row 3 is written there. The wait is hidden by the
angle latency. The off-norm pass after the last step of a sweep starts after
the last V write, and the next step's A reads start after the V pass ends.

Bus-side ports
--------------

The snapshot buffers in ``ej_dma`` are read by ``ej_prep`` one 128-bit word a
cycle with a latency of one cycle. Address ``{buffer, word}`` holds channels
4 word to 4 word + 3, channel c in bits 32 (c mod 4) + 31 down to 32 (c mod 4),
real part in the low half, so the word is the AXI beat as it arrived.

The calibration table in ``ej_reg`` is read by ``ej_prep`` at address
``{set, channel}`` with a latency of one cycle, real part in the low half.

The prepared snapshot ``prep_snap_o`` holds virtual channel m in bits
32 m + 31 down to 32 m, real part in the low half.

``jac_eig_o`` holds the diagonal of A sorted in descending order, entry r in
bits 24 r + 23 down to 24 r, and ``jac_eig_idx_o`` the original index of each
entry, so that entry r is column ``jac_eig_idx_o[r]`` of V.

``ej_res`` offers a record on ``res_rec_valid_o`` and ``dma_rec_ready_i``
with its 64-byte aligned slot address and the 512-bit image, bytes 0 to 15 in
bits 127 down to 0. It holds ``res_rec_data_o`` unchanged from the handshake
until ``dma_rec_done_valid_i``, because ``ej_dma`` takes the write beats from
it. ``dma_desc_rsp_valid_o``, ``dma_snap_done_valid_o`` and
``dma_rec_done_valid_o`` are one-cycle pulses without a ready. Snapshot beats
that reach the buffer while ``jobq_abort_i`` is high are dropped.
