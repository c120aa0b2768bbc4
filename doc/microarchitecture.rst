Microarchitecture
=================

The engine is a bus side (``ej_reg``, ``ej_jobq``, ``ej_dma``, ``ej_res``) and a
compute chain (``ej_prep``, ``ej_cov``, ``ej_jac``, ``ej_mdl``, ``ej_esp``,
``ej_spec``)
that shares three resources: the four lanes of ``ej_rot``, the CORDIC
``ej_cordic`` and the matrix store ``ej_mstore``. ``ej_top`` contains the unit
instances, the reset synchronizer and the owner multiplexers of the shared
resources (``ej_top_rot_mux``, ``ej_top_cor_mux`` and ``ej_top_ms_mux``), and
nothing else. Widths, opcodes and field positions are defined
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
                 |           | job context           snapshot   |    |
                 |           v                       buffers    v    |
                 |   prep --> cov --> jac --> mdl --> esp --> spec --> ej_res
                 |     \       \      | ^ \       \   |  \    /  \
                 |      \       \     | +--\-------\--+   \  /    +--- cordic
                 |       +-------+----+----+--------+------+-+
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
   * - TAG, KREQ, COUNT, CALSET, NX, RING, INDEX, BUF
     - ej_jobq
     - Descriptor fields, ring of origin and index, snapshot buffer number
   * - L, M, START, STEP
     - ej_jobq, ej_prep (arm 1)
     - Length, subarray size and grid of the arm being computed
   * - ALT_L, ALT_M, ALT_START, ALT_STEP
     - ej_jobq, ej_prep (arm 1)
     - Length, subarray size and grid of the other arm of a 2-D job, all
       zero in a 1-D job
   * - ARM
     - ej_prep
     - 0 for a 1-D job and for arm 0 (x) of a 2-D job, 1 for arm 1 (y)
   * - JOB_EXP
     - ej_prep
     - Exponent 2 s_job + 12 of the job shift that the pairing fills use
   * - CODE
     - ej_jobq, any chain unit (ABORTED), ej_jac, ej_esp and ej_spec
       (STORE_ERROR)
     - Status code (``EJ_CODE_*``)
   * - FLAG
     - ej_jac and ej_esp (SWEEP_CAP), ej_esp and ej_spec (FEWER_PEAKS),
       ej_cov (ZERO_SIGNAL)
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
     - ej_mdl, ej_spec (K of arm 1)
     - Model order, mean noise eigenvalue, the K largest eigenvalues and
       their column indices in V
   * - ANGLE, PEAKM, PEAKE
     - ej_spec
     - Angles, peak mantissas and exponents, strongest first
   * - ANGLE_Y
     - ej_spec (arm 1)
     - v of each pair
   * - WEAK_PAIR
     - ej_spec (arm 1)
     - A reported pair has a pair power that is not positive
   * - SAT
     - ej_spec
     - Lane saturation count of the job, from ``rot_sat_count_i``
   * - METHOD
     - ej_jobq
     - 0 for MUSIC, 1 for TLS-ESPRIT
   * - PASS
     - ej_esp
     - 1 in the context that ``ej_esp`` hands to ``ej_jac`` for the second
       solve, 0 everywhere else
   * - SWEEPS2, QR2, NANG
     - ej_esp
     - Sweeps of the second solve, QR steps and the number of ESPRIT angles

A context whose code is not OK passes through every unit without work and
without any request to a shared resource. Its result fields stay zero.

A 2-D job is marked by ALT_M not zero, and ``ej_jobq`` loads ALT_L from
``Y_ARM.LY`` and ALT_M, ALT_START and ALT_STEP from ``MY``, ``START_Y`` and
``STEP_Y``. It travels down the chain twice, as arm 0 and then as arm 1. For
arm 1 ``ej_prep`` swaps L with ALT_L, M with ALT_M, START with ALT_START and
STEP with ALT_STEP, so ALT_* then hold the x arm. ``ej_cov``, ``ej_jac`` and
``ej_spec`` up to the end of its scan treat each arm as a 1-D job of the size
in L and M. ``ej_mdl`` differs in one point: in a 2-D context a non-zero KREQ
limits its estimate (K = min(estimate, KREQ)) instead of replacing it. In the
context of arm 1 that leaves ``ej_spec``, ANGLE holds u of each pair, PEAKM
and PEAKE the pair powers, ANGLE_Y v of each pair and K the number of pairs,
in pair order.

An ESPRIT context goes from ``ej_mdl`` to ``ej_esp``. For K of 2 or more
``ej_esp`` hands a copy to ``ej_jac`` with PASS set, M set to 2K and TRACE set
to the trace of the 2K x 2K matrix it has written, and ``ej_jac`` solves it as
any matrix of that size, so the kept, zeroed and checked elements follow 2K.
``ej_jac`` hands a context with PASS set back to ``ej_esp`` instead of
``ej_mdl``. ``ej_esp`` takes CODE and SWEEPS (as SWEEPS2) from the returned context,
ORs its SWEEP_CAP into its own flags and takes every other field from its
own copy, so M, TRACE and
SWEEPS of the first solve reach the record. ``ej_jac`` accepts a context
from ``ej_cov`` or from ``ej_esp`` with one ready, because the chain holds
one job and only one of the two can offer. A MUSIC context passes
``ej_esp`` with no work, and an ESPRIT context passes the scan of
``ej_spec`` with no work.

Ownership
---------

A chain unit holds a job from the cycle after its input handshake until its
output handshake completes, and ``<unit>_own_o`` is high for exactly that
time. ``ej_top`` forms ``own`` from the six bits and uses it as the select of
an AND-OR multiplexer in front of each shared resource, so at most one bit may
be set. ``ej_top_rot_mux`` serves the lanes and ``ej_top_ms_mux`` the read and
write ports of the matrix store, both without a register.
``ej_top_cor_mux`` registers the CORDIC request after its multiplexer, which
takes the path from a unit's state through its owner bit out of the CORDIC
input stage. The units match CORDIC results by tag, so the extra cycle needs
no change in them. A unit that does not own the chain drives every request output to
zero. A unit hands its context on only after every lane and CORDIC result it
requested has returned, because the next owner sees every result that
arrives. The results of the lanes and the CORDIC are broadcast to all units,
which tell theirs apart by ownership and tag.

``ej_prep`` accepts a new context only while ``own_i`` is zero, so the compute
chain holds one job at a time and the side buses between units
(``prep_snap_o``, ``jac_eig_o``) stay stable until the next job reaches their
writer. ``prep_ctx_ready_o`` follows ``own_i`` in the same cycle, so prep takes
a waiting job in the first cycle in which the chain is free. The cycle counts
of back-to-back jobs and the fetch timing of later descriptors depend on it,
which is why this path has a budget of its own in ``syn/constraint.sdc``. ``ej_res`` is outside the chain: it can format and write one record
while the next job runs.

``ej_prep`` pulses ``prep_sat_clear_o`` when it starts a job with code OK,
which clears the lane saturation count. It does not pulse it for arm 1 of a
2-D job, so SAT of arm 1 counts both arms and pairing.

``ej_prep`` hands arm 0 of a 2-D job on as it hands a 1-D job. When the chain
is empty again after arm 0 has left ``ej_spec``, prep reads
``spec_arm0_stop_i``, which ``ej_spec`` drives from a register as
``spec_arm0_stop_o``. If it is low, prep hands on arm 1 as it would take a
new job. If it is high, arm 0 has ended the job and prep hands nothing more.
A 2-D context whose code is not OK when prep takes it is handed on as arm 0
only. Prep takes the next job only after arm 1 has left ``ej_spec`` or after
a stop, and ``prep_ctx_ready_o`` stays low until then. The chain therefore
still holds one arm at a time, and the store, the lanes and the CORDIC see no
difference.

``ej_res`` takes a context of arm 0 of a 2-D job whose code is OK and whose
ZERO_SIGNAL flag is clear without writing a record. It keeps SWEEPS, EXP,
NOISE and the SWEEP_CAP and FEWER_PEAKS flags of that context and needs no
ring space for it, so it takes such a context while it writes an earlier
record, whenever it holds no arm 0 already. Every other context gives a
record and needs a free slot. An arm 0 that ends the job (code not OK or
ZERO_SIGNAL) gives the record of the job, and arm 1 gives the 2-D record
from its own fields and the fields held from arm 0. The held fields are
cleared when that record is formed, so nothing of a 2-D job reaches a later
record. ``ej_spec`` decodes an arm 0 to hold from the registers of its
outgoing context and offers it with the context as ``spec_ctx_hold_o``, so
the ready of ``ej_res`` has one gate after its input port instead of the
decode of four context fields.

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
order, a spectrum bin, the end of the peak search or a snapshot of pairing),
waits for its
outstanding results, sets the code to ABORTED and hands the context on. A unit that receives a context with code OK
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

Each bank is one ``ej_ram_1r1w`` of 32 words of 46 bits, which fills one
32 x 46 register-file macro. A word holds both matrices at one element: A in
bits 23 to 0, V in bits 44 to 24 and the parity bit of A in bit 45, each
matrix written under its own part of the write mask. The A and V requests therefore share the bank's one read port and one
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

Store parity
------------

Every write of A or V stores one parity bit per element by the rule of the
interface specification (Matrix-store faults): the XOR of the element's data
bits and the five bits of the bank address of the write (``a_wr_addr`` or
``v_wr_addr``, the address at the macro whenever that field is written). While
``ms_a_wr_inject_i`` or ``ms_v_wr_inject_i`` is high, every element of that
write gets the inverted bit. A's bit is bit 45 of the bank word, written under
A's part of the mask. V's bits are a flip-flop array of 8 banks by 32 words
beside the macros, written under V's mask and read into a register with the
same enable and address as the macro, so a V field and its bit arrive in the
same cycle. The array has no reset, because an element is checked only after
the job has written it.

Because the array is read from the named word, the address term of V's check
cancels when a bank macro returns another word, and such a read passes V's
check whenever the two V values have the same parity. A V read therefore also
checks A's bit of the word it receives, which is written with the word
address. The A error bit of a bank is registered when either read keeps the
bank's element, and an error of A found by a V read is reported as field A
with the phase of the V read. A V element that a job reads always has its A
element written in the same job (``v_kept_a_written`` in
``ej_mstore_keep_chk`` and the schedule proofs).

.. list-table:: Parity ports of ``ej_mstore``
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Meaning
   * - ``ms_a_rd_keep_i[7:0]``, ``ms_v_rd_keep_i[7:0]``
     - in
     - Elements of the read, in data-bus order, that the pass keeps (row and
       column below M). Only they are checked.
   * - ``ms_a_rd_off_i``
     - in
     - The A read belongs to the off-norm pass
   * - ``ms_a_wr_inject_i``, ``ms_v_wr_inject_i``
     - in
     - Store the inverted parity bit for every element of this write
   * - ``ms_perr_valid_o``
     - out
     - A read of two cycles earlier found at least one error
   * - ``ms_perr_field_o``, ``ms_perr_bank_o[2:0]``, ``ms_perr_word_o[4:0]``,
       ``ms_perr_phase_o[1:0]``
     - out
     - The error reported, A before V and then the lowest bank

A read with request in cycle R is checked as follows:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - R
     - Each bank takes the keep bit of the element it holds, element
       (b - line) mod 8 of the access, and ANDs it with the read enable. These
       check bits are registered with the line, half, direction and off bit.
   * - R + 1
     - The macro word and the V parity register arrive. One XOR tree per field
       and bank works on them and on the bank's read address, formed again
       from the registered place. The A error bit of a bank is registered
       when the A or the V check bit of the bank is set, the V error bit when
       the V check bit is set.
   * - R + 2
     - The report is selected from the error registers and
       ``ms_perr_valid_o`` is high for this cycle only.

The report is high ``EJ_MS_LAT`` + 1 cycles after the request, one cycle after
the data reaches the units, and no path from the macro's 218 ps access reaches
a unit without a register. Each bank's read address is formed again from the
registered line, half and direction (2 line + half for a row, 2 (8 half +
element) + line / 8 for a column), so the eight bank addresses need no
register. The check takes this copy rather than the address at the macro, so
a fault in the address logic of a bank does not move the expected address
with the word. The reported word is the copy of the reported bank, the word
that the read named. The phase comes from the port and the direction:
an A read is the A pass, or the off-norm pass with ``ms_a_rd_off_i``, a V row
read is the V pass and a V column read is the spectrum. An A read and a V read
in the same cycle name one word in every bank, share the macro read and are
checked together, and an error in A is then reported before one in V. An
error in A takes the phase of the A read when the cycle had one, and that of
the V read otherwise. The OR of the two check bits is taken after their
registers, so the path from the macro's read data to the error registers is
the XOR tree and one AND-OR gate.

The readers set the keep bits of the elements they use and of no other
(see Jacobi passes and the store, and Spectrum (ej_spec)). Elements M to 15 of a line and
the phantom's row at odd M are read with their keep bits low, because no pass
writes them and their parity bits are left from power-up or an earlier job.

``ms_perr_valid_o`` goes to ``ej_jac``, ``ej_spec`` and ``ej_reg``. The unit
that owns the chain marks its job and ends it at its next step boundary with
code ``EJ_CODE_STORE_ERROR``, as it would for an abort but taking precedence
over ABORTED. ``ej_reg`` holds ``STORE_FAULT``, ``STORE_COUNT`` and the
interrupt cause.

``ej_reg`` drives the ``STORE_INJECT`` field on ``reg_inject_o[1:0]``.
``ej_cov`` raises ``cov_ms_a_wr_inject_o`` or ``cov_ms_v_wr_inject_o`` with
every write of the chosen field while it holds a job that it took with code
OK, and pulses ``cov_inject_done_o`` in the cycle after it hands that job on,
which clears the field. ``ej_jac`` never injects, so ``ej_top`` multiplexes
the inject bits with the other write request fields.

The simulation models of the macros have two fault hooks. The task
``flip_bit(addr, bit_index)`` inverts one stored bit at once. The task
``misread(addr, other)`` makes the next read with ``ren_in`` high at
``addr`` return the word at ``other``, as a fault on the macro's address lines
would, and then disarms. Each flip and each arming adds one to
``flip_count``, and each misread served adds one to ``misread_count`` in the
cycle of its read. Testbenches corrupt words through the hooks, and the
checkers bound to the store read the counts.

.. list-table:: Checks bound into ej_mstore for parity
   :header-rows: 1

   * - Assertion or cover point
     - Rule
   * - ``no_false_error``
     - No report unless a macro model has flipped a bit or armed a misread,
       or an inject write has been seen since reset
   * - ``a_parity_written``, ``v_parity_written``
     - Every parity bit written XORs to zero with the element's data, its
       bank address and the inject bit
   * - ``report_follows_parity``
     - A report two cycles after a read exactly when a kept element of the
       words that the banks returned fails the XOR with the address that the
       read named, A's XOR for an element kept by either read and V's for one
       kept by the V read, and then of the field and bank that the priority
       gives
   * - ``report_after_kept_a``, ``report_after_kept_v``
     - The reported bank held a kept element two cycles earlier, of any read
       for an error of A and of a V read for an error of V, at the reported
       word and in the reported phase
   * - ``a_read_data``, ``v_read_data``
     - Every read returns the last write of each known element. A bank whose
       bits were flipped is forgotten until its elements are written again,
       and a read served by a misread is not compared.
   * - ``perr_a_apass``, ``perr_a_off``, ``perr_a_vpass``, ``perr_a_spec``,
       ``perr_v_vpass``, ``perr_v_spec``
     - Cover points of an error in A and in V in each phase that checks them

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

Every read request carries keep bits, registered with it. Bit t of
``jac_ms_a_rd_keep_o`` or ``jac_ms_v_rd_keep_o`` is set when the line and
element 8 half + t of the line are both below M, so the phantom's row at odd M
and the elements M to 15 of a line are never checked. The off-norm pass keeps
the diagonal, which it reads but does not sum, and raises
``jac_ms_a_rd_off_o`` with each of its reads.

.. list-table:: Store reads of the Jacobi unit
   :header-rows: 1
   :widths: 25 75

   * - Pass
     - Reads
   * - A pass, and the first pass of the job that takes the pivots
     - Rows p and q of every pair in pair order, each once per half. At odd M
       this includes the phantom's row, read with no keep bit set. Pair 0 of
       step 0 is {0, M - 1} at even M and {0, M} at odd M, so the first read
       of a job is row 0, half 0, word 0 in every bank.
   * - V pass
     - Rows 0 to M - 1 in order, each once per half, from row 0, half 0
   * - Off-norm pass
     - Rows 0 to M - 1 in order, each once per half
   * - Sort
     - None. The diagonal is held in registers loaded by the last A pass.

Each pass therefore reads every row below M exactly once per half, M reads up
to M = 8 and 2M above, and every one of them finds an error when a whole field
was written with inverted parity.

The pass counters, the store read requests with their keep bits, the tags
that go with the read data to the row buffers and the lane issue slots are in
``ej_jac_pass``. The sequencer of ``ej_jac`` starts each pass with a one-cycle
pulse and takes the end of each pass from it. The row buffers, crossbars,
lane requests, row writes and pivots are in ``ej_jac_rows``, and the angle
requests to the CORDIC are in ``ej_jac_angle``.

A report on ``ms_perr_valid_i`` while the unit owns a job sets
``jac_perr_q``, which is cleared when the next job is taken. The mark is tested
at every step boundary, before the abort:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Boundary
     - Decision
   * - End of the first A pass, and of every step but the last of a sweep
     - In S_STEP, once both passes, their lane results and the next angles are
       done. A marked job ends instead of starting the next step.
   * - End of the last step of a sweep
     - In S_OFF, once both passes are done. A marked job skips the off-norm
       pass and ends through S_STEP.
   * - End of an off-norm pass
     - In S_STEP when the sweep is not the last, or in S_DRAIN before the
       sort when it is.

A marked job leaves with code ``EJ_CODE_STORE_ERROR``, SWEEPS zero, SWEEP_CAP
clear and the eigenvalue outputs still cleared from the start of the job, after its outstanding lane and
CORDIC results have returned, as an aborted job does. STORE_ERROR wins when an
abort is pending at the same boundary.

The report of a read is in the mark three cycles after the request,
``EJ_MS_LAT`` + 1 cycles in the store and one more in the mark. Every boundary
waits for the lane results of its pass, which follow the data of the pass's
last read by at least ``EJ_ROT_LAT`` + 1 cycles, so the report of that read is
always in the mark before the decision. From the last read request to the
decision there are at least 23 cycles at the end of the first A pass, 13 at
the end of a step and 9 at the end of an off-norm pass, at every M. The
checker bound to the unit asserts that no read lies in the last two cycles
before any decision (``report_before_boundary``) and that no report arrives
once the job is in the sort or handed on (``no_late_report``).

Reset in the eigensolver, lanes, CORDIC and model order
-------------------------------------------------------

Every register of ``ej_jac``, ``ej_rot``, ``ej_cordic`` and ``ej_mdl`` that
steers control has an asynchronous reset. These are the state machines,
counters and valid bits, the operation, tag, shift and V-saturation fields
that travel beside a valid, the flags decoded from them, the pair and column
tables of the current step, the observation count, rank, order limit and
chosen order of ``ej_mdl``, and the job contexts of ``ej_jac`` and
``ej_mdl``. Registers that are always written before they are
read have no reset: lane and multiplier operands, products, sums, rounding
constants and masks, the CORDIC x, y and z values and their normalization
shifts, row buffers, rotation coefficients, pivots, the off-norm sum and the
threshold, and the sums, logarithms, criterion and noise result of
``ej_mdl``.

Preparation (ej_prep)
---------------------

Prep calibrates every snapshot of a job before it normalizes any of them,
because the shift s of the block exponent belongs to the whole job. The
calibration pass reads one virtual channel a cycle, snapshot 0 first and
snapshot NX last, without a gap between snapshots. Each read takes the
snapshot-buffer word ``{buffer, snapshot, channel group}`` through the channel
map and the gain of the channel from the calibration table. Every four
channels go to the lanes as one CMUL request whose tag is the word
``{snapshot, channel group}``. Channels at or above C (L, or L + LY - 1 in
a 2-D job) are read as zero. The buffer is released two cycles after the
last snapshot read, once per job.

The lane results (24-bit parts) are written at the word of their tag into the
calibrated-word array, and the redundant sign bits of every part are ORed
into one running value. When the result of the last word has returned, the
leading one of that value gives n and s = n - 15, and E_prep is written into
the EXP field of the context.

A 2-D job keeps three running values instead of one: the OR over the x arm
(channels 0 to L - 1), over the y arm (channel 0 and channels L to
L + LY - 2) and over the job (all C channels). The corner counts for both
arms. They give s_x, s_y and s_job, and s_job = max(s_x, s_y). Prep writes
2 s_job + 12 into JOB_EXP of both arm contexts, 2 s_x + 12 into EXP of arm 0
and 2 s_y + 12 into EXP of arm 1. The calibration pass runs once per job, so
arm 1 and pairing use the calibrated words of arm 0's pass.

Prep then fills the prepared snapshot ``prep_snap_q`` with snapshot 0 and
hands the context on with ``prep_snap_valid_o`` high. A fill reads one word of
four channels a cycle from the calibrated-word array and passes it through a
shifter of eight parts on the read path. The lanes are not used, because cov
owns them when the later snapshots are filled.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - read
     - Read enable and address ``{snapshot, word}`` of the calibrated-word
       array
   * - add
     - Each 24-bit part z plus the rounding constant of rnd(z, s), which is
       2^(s-1) for z >= 0 and 2^(s-1) - 1 for z < 0 when s > 0, and 0
       otherwise, into a 25-bit register
   * - shift
     - The sum, placed 15 bits up, shifted right by n = s + 15 (bits n to
       n + 16 are taken), then clamped to -2^15 .. 2^15 - 1, and the four
       channels written into their word of ``prep_snap_q``

The shift by n gives floor(sum / 2^s) for s >= 0 and z × 2^-s for s < 0, so
the window holds exactly the prepared snapshot x of the arithmetic
specification for every s. The words at or above ceil(L / 4) are cleared
when a job is taken and never written, so channels L to 31 stay zero.

Every fill has a layout and a shift. A 1-D job and arm 0 use the x layout at
s (s_x for arm 0), in which window word w holds virtual channels 4w to
4w + 3 and channels at or above L are zero. Arm 1 uses the y layout at s_y,
in which window word w holds arm elements 4w to 4w + 3. Element 0 is the
corner (channel 0), element j from 1 to LY - 1 is channel L - 1 + j, and
elements at or above LY are zero. Pairing uses the pairing layout at s_job,
in which word w holds channels 4w to 4w + 3 and channels at or above C are
zero.

Words of the calibrated-word array start at channel 4w, so a y-layout word
takes its channels from up to two neighbouring array words whenever
(L - 1) mod 4 is not zero (at L = 16, window word 0 holds channels 0, 16, 17
and 18, and word 1 channels 19 to 22). Prep therefore reads the array words
in ascending order, turns each one by (L - 1) mod 4 channels in a
four-channel rotator on the read path, and completes it with the channels
carried over from the word before. Element 0 of window word 0 is the corner
in place of channel L - 1. The rotator and the carry sit before the
normalizing shifter, so the shifter sees four channels a cycle as in the
other layouts.

A 2-D job is handed on twice with the window in the x layout and then in the
y layout, each time with snapshot 0 and ``prep_snap_valid_o`` high, and
``cov_snap_next_i`` asks for the further snapshots of the arm as in a 1-D
job. After the scan of arm 1, ``ej_spec`` owns the job and asks for the
snapshots of pairing on ``spec_pair_next_i`` with the snapshot index on
``spec_pair_snap_i``. Prep clears ``prep_snap_valid_o`` from the next cycle,
fills that snapshot in the pairing layout and sets ``prep_snap_valid_o`` in
the cycle in which the last word is written, as for ``cov_snap_next_i``.

After the handoff ``prep_own_o`` is low and prep serves the window for cov.
A pulse on ``cov_snap_next_i`` clears ``prep_snap_valid_o`` from the next
cycle, and prep fills the window with the next snapshot and sets
``prep_snap_valid_o`` in the cycle in which the last word is written. Prep
takes its next job only when ``own_i`` is zero and no fill is running, so the
window belongs to one job at a time. A job that cov ends early gets no
further pulse, and the window simply keeps its last snapshot.

.. list-table:: Window ports
   :header-rows: 1

   * - Port
     - Direction
     - Rule
   * - ``prep_snap_o``
     - prep to cov and spec
     - Element m of the window's layout in bits 32 m + 31 down to 32 m, real
       part in the low half, stable while ``prep_snap_valid_o`` is high
   * - ``prep_snap_valid_o``
     - prep to cov and spec
     - High while the window holds the snapshot that cov or spec uses or
       will use next, from the handoff of an arm with code OK, low in the
       cycle after each pulse of ``cov_snap_next_i`` or ``spec_pair_next_i``
       until the next fill is complete, and cleared when a job or arm 1 is
       taken
   * - ``cov_snap_next_i``
     - cov to prep
     - One-cycle pulse, only while ``prep_snap_valid_o`` is high and only for
       a snapshot index below NX
   * - ``spec_pair_next_i``
     - spec to prep
     - One-cycle pulse, only while ``prep_snap_valid_o`` is high and only
       while spec owns arm 1 of a 2-D job after its scan
   * - ``spec_pair_snap_i``
     - spec to prep
     - Snapshot index (``EJ_SNAP_IDX_W`` bits) to fill in the pairing
       layout, 0 to NX, valid with the pulse of ``spec_pair_next_i``
   * - ``spec_arm0_stop_i``
     - spec to prep
     - Register loaded at spec's output handshake of an arm-0 context of a
       2-D job (ALT_M not zero and ARM 0), high when its code is not OK or
       its ZERO_SIGNAL flag is set, and held until spec's next such
       handshake

The calibrated-word array is an ``ej_ram_1r1w`` of 64 words of 192 bits,
word ``{snapshot, channel group}``, three ``fakeregfile_64x64`` side by side
in the macro build. Each read has its read enable high in the cycle of the
address, and its data is taken in the next cycle only. The array is written
only by the calibration pass and read only by fills. The first fill starts
after the last calibration result has returned, and a job, whose
calibration writes the array, is taken only when no fill is running, so no
read meets a write.

The array, the fill path and the window are placed in ``ej_prep_fill``,
which takes the layout, the number of elements, the snapshot and n of a fill
when the fill starts. A fill in the y layout first reads word 0 of the
snapshot and keeps its channel 0 as the corner, then reads the array words
from floor((L - 1) / 4) upwards. The first of these only loads the carry, so
the fill takes ceil(LY / 4) + 2 reads. The word address wraps within the
snapshot, and a word read past word 7 supplies only elements at or above LY,
which are zeroed. If ``jobq_abort_i`` is high when prep starts arm 1, the
context gets ABORTED and is handed on without a fill.

.. list-table:: Cycles at M = 16, L = 32 (``make test-front``)
   :header-rows: 1

   * - Work
     - Cycles
   * - Job held by prep, N = 1
     - 51 (32 channel reads, 8 word reads)
   * - Each further snapshot held by prep
     - 32
   * - Job held by prep, N = 8
     - 275
   * - Window fill after a pulse (``prep_snap_valid_o`` low)
     - 10
   * - Arm 1 held by prep, LY = 16
     - 9
   * - Window fill in the y layout after a pulse, LY = 16
     - 8
   * - Pairing fill after a pulse, C = 32
     - 10

.. list-table:: Checks bound into ej_prep
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_release_once``, ``a_release_before_handoff``
     - One buffer release for every job taken with code OK, before its
       handoff
   * - ``a_snap_read_in_job``
     - Every snapshot read is in the buffer of the held job and below its
       snapshot NX + 1
   * - ``a_next_while_valid``, ``a_next_drops_valid``
     - A pulse of ``cov_snap_next_i`` comes only while the window is valid
       and clears it in the next cycle
   * - ``a_next_not_past_last``
     - No pulse asks for a snapshot above NX
   * - ``a_window_stable``
     - The window does not change while it is valid
   * - ``a_window_at_handoff``
     - A job handed on with code OK has snapshot 0 in a valid window
   * - ``a_window_for_job``
     - The window is valid only after a job with code OK has been taken
       since reset
   * - ``a_fill_not_owned``
     - No job is taken while a fill after the handoff is running
   * - ``a_take_when_free``
     - No job is taken while a 2-D job waits for its arm 1
   * - ``a_arm1_after_chain``, ``a_arm1_not_stopped``
     - Arm 1 starts only when no unit owns the chain and no fill runs, and
       never after a stop
   * - ``a_arm1_from_arm0``, ``a_arm1_swapped``
     - Prep waits for arm 1 only after arm 0 of a 2-D job left with code OK,
       and arm 1 carries the tag, JOB_EXP and swapped geometry of arm 0
   * - ``a_pair_in_job``, ``a_pair_drops_valid``
     - A pulse of ``spec_pair_next_i`` comes only while the window is valid
       and prep holds a 2-D job after the handoff of arm 1, and clears the
       window's valid in the next cycle

Covariance (ej_cov)
-------------------

Cov issues groups of four lane slots, one slot for each lane, where a slot is
one row of C and a column pair. A group runs over every subarray of one
snapshot, one a cycle, through this operand pipeline:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - q1
     - Center channel of an odd M selected from ``prep_snap_i``
   * - q2
     - Center part scaled by √2 in one carry-save stage, subarray window
       reloaded at the first subarray of a group and shifted by one channel
       after it
   * - request
     - Unitary transform of the window, with taps fixed by M, and the
       operands of each lane selected from it. DOT for the first subarray,
       DOTACC for the others

The center channel, the window, the transform and the lane operands are
placed in ``ej_cov_ops``. The valid, first, last and snapshot flags and the
slot descriptors that travel beside them stay in ``ej_cov``, which also
drives the operation and tag of each request.

.. list-table:: Submodules of ej_cov
   :header-rows: 1

   * - Module
     - Contents
   * - ``ej_cov_ops``
     - Center channel of an odd M and its √2 scaling, subarray window,
       unitary transform and the lane operands of every request
   * - ``ej_cov_group``
     - Group buffer, its capture of the lane sums, the pops and the writer
       that passes the values on one a cycle
   * - ``ej_cov_scale``
     - Trace, loading, exponent and shift, the rounding of every value into
       a 24-bit code, and the row and column writes of A

``ej_cov`` itself holds the job state machine, the two slot walks, the group
and snapshot sequence, the count of lane results in flight, the identity
pass of V and the parity injection.

Every snapshot runs the same groups in the same order, the slots of the
diagonal first. A group is issued only while ``prep_snap_valid_i`` is high.
After the last group of a snapshot below NX, issue stops. When the last
subarray of that group has left stage q1, the last stage that reads
``prep_snap_i``, cov pulses ``cov_snap_next_o`` for one cycle. The first
group of the next snapshot is issued when ``prep_snap_valid_i`` is high
again. The change of snapshot costs 13 cycles at L = 32. A job with NX = 0
gives no pulse.

The group buffer is an ``ej_ram_1r1w`` of 384 bits, six
``fakeregfile_64x64`` side by side in the macro build. It spans the 32 words
of its 5-bit address, so that no read falls outside it, and the 18 groups of
M = 16 use words 0 to 17. Word g holds the
eight sums of group g (acc0 of lanes 0 to 3, then acc1 of lanes 0 to 3) as
43-bit values in bits 343 to 0. The last result of a group carries tag bit
0. The word of the group is read ``EJ_ROT_LAT`` - 1 cycles after the last
request of the group, so that its data arrive with the last result. In that
cycle the eight 40-bit lane sums are sign-extended, added to the word and
written back. The first snapshot writes the sums without adding the read
data, so the stale words of the previous job are never used. In its capture
cycles the read port takes the word of a pop or of the writer if either
reads, and otherwise word 31, which no group uses and which is written with
zero during reset and in the first cycle after it. The sums do not depend on
that word, but the gate models pass an unknown macro word through the
synthesized adder, and the zero word keeps the netlist check free of unknown
values. The write data come from the adders and not straight from
flip-flops. Their hold time against the macro clock depends on how the clock
tree places that clock, which ``doc/synthesis.rst`` describes for the layout
of ``ej_cov``.

The diagonal sums of every snapshot are added into the 47-bit trace as their
groups end, because the trace of C is the sum of the traces of the
snapshots. The loading, e and sh follow the diagonal groups of the last
snapshot exactly as for a single snapshot, with sh from 7 to 25.

The buffer is read for the A codes only once the exponent is known, and a
word only after its write in the last snapshot. A pop reads one word, and
the writer then takes its eight values in eight cycles. The macro gives
unknown data after a cycle without a read enable, so the read enable stays
high on the same word in every cycle that takes a value. The read for a
capture has priority over the writer. The writer then takes no value in the
next cycle and reads its word again, which costs at most one cycle for each
group of the last snapshot. A word is read one cycle before it is written,
and the writer reads only words whose last write has been done, so no word
is read in the cycle in which it is written.

Each value is loaded (diagonal only), rounded and shifted by
``ej_cov_scale`` into a 24-bit code. The two codes of a column pair are
written to their row and, in the next cycle, to their column, so A is exactly
symmetric. With one snapshot the pops overlap the non-diagonal groups as
before. With more snapshots they overlap the non-diagonal groups of the last
one.

V is set to the identity by a pass that starts with the job and writes one
row a cycle for M up to 8 and one half-row a cycle above, so it takes M or 2M
cycles. A and V of an element share a write port in the matrix store, so no
buffer word is popped before the last V row is written. The first A write
then always comes later than the last V write, at every M and L.

A job that cov takes with code OK while ``jobq_abort_i`` is low latches
``reg_inject_i`` and drives its two bits on ``cov_ms_a_wr_inject_o`` and
``cov_ms_v_wr_inject_o`` until the handoff. Every A and V write of the pass,
the second write of each diagonal block included, therefore stores the
inverted parity bit of the chosen field. Both outputs come straight from
flip-flops, so they add nothing to the write path. ``cov_inject_done_o`` is a
flip-flop that is high in the cycle after the handoff of every such job, also
when it ends ZERO_SIGNAL or ABORTED, and ``ej_reg`` clears ``STORE_INJECT`` at
the end of that cycle. A job taken with another code, or in a cycle with
``jobq_abort_i`` high, writes nothing, gives no pulse and leaves the
injection pending.

The done flag is registered because the path from ``jac_ctx_ready_i``
through the handoff into ``ej_reg`` did not meet the clock. ``STORE_INJECT``
therefore still holds its bits in the cycle after the handoff, in which cov
is idle again and could take a job. In the engine no job reaches cov in that
cycle, because prep takes a job only while no unit owns the chain, and cov
owns its job up to the handoff and jac from the next cycle. Cov still masks
``reg_inject_i`` with its done flag when it takes a job, so that the
injection stays with one job without relying on that rule. The mask changes
no handshake and no job timing.

An abort is taken at a group boundary, also while cov waits for the next
window. No group is issued after it, no further pulse is given, and the job
leaves when its outstanding lane results have returned.

.. list-table:: Cycles at M = 16, L = 32, 18 groups of 17 subarrays (``make test-front``)
   :header-rows: 1

   * - Job
     - Cycles held by cov
   * - N = 1
     - 335
   * - Each further snapshot
     - 319 (306 subarray cycles and 13 for the change of snapshot)
   * - N = 8
     - 2,568

.. list-table:: Checks bound into ej_cov
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_buf_capture_on_time``, ``a_buf_sum_read``
     - The last result of a group arrives in the cycle after the read of its
       word, which is enabled on that word except in the first snapshot
   * - ``a_buf_read_held``, ``a_buf_same_word``
     - Every value taken by the writer comes from a read enabled in the
       previous cycle on the word of the pop
   * - ``a_buf_capture_read_first``, ``a_buf_hold_not_pop``
     - A capture read excludes the reads of the writer in its cycle
   * - ``a_buf_no_write_to_read``
     - No capture writes the word that is being read
   * - ``a_buf_bound``, ``a_buf_no_overflow``, ``a_buf_no_underflow``
     - Captures stay within the 18 words of M = 16, and pops take only
       words of the last snapshot that are written
   * - ``a_group_with_window``
     - Every group is issued with ``prep_snap_valid_i`` high
   * - ``a_next_single``, ``a_next_owned``, ``a_next_before_last``,
       ``a_next_every_snapshot``
     - ``cov_snap_next_o`` is a one-cycle pulse of an owned job that is not
       aborting, while the window is valid, at most NX times a job and
       exactly NX times for a job handed on with code OK
   * - ``a_v_apart_from_a``
     - No V write falls in the cycle of an A write
   * - ``a_column_follows_row``, ``a_column_after_row``
     - Every row write is followed by its column write with the same data
   * - ``a_inject_taken``, ``a_inject_a_from_register``,
       ``a_inject_v_from_register``
     - The inject outputs are high only for a job taken with code OK and no
       abort, and only with their ``reg_inject_i`` bit
   * - ``a_inject_done_after_handoff``, ``a_inject_done_every_ok_job``
     - ``cov_inject_done_o`` pulses in the cycle after the handoff of exactly
       those jobs
   * - ``a_inject_not_after_done``
     - A job taken while ``cov_inject_done_o`` is high injects nothing
   * - ``a_shift_range``
     - sh lies in 7 .. 25 for a job that is not a zero signal

The checks of the group buffer (``a_buf_*``) are bound into
``ej_cov_group``, in the same checker file.

Data-path registers of prep and cov that are always written before they are
read, such as the contexts, the lane operands, the shifter sums and the
values of the scaling pipeline, have no reset. State machines, counters,
pointers and valid bits keep their reset. In cov, every flag, slot, index and
address that travels beside a valid is reset as well (the slot descriptors,
the snapshot flags of the operand pipeline, the capture word and flags of the
group buffer, and the flags, rows and write mask of the scaling pipeline).
``ej_cov_ops`` holds only data-path registers and has no reset input.

Spectrum (ej_spec)
------------------

``ej_spec`` is a sequencer. Its state machine takes a job through the column
load, the scan, the drain, the reciprocal, offset and vertex passes and the
peak pass, and it holds the job context, the code and the parity mark. Each
phase does its work in a submodule of its own, and the requests of all phases
reach the shared lanes and CORDIC through one issue stage.

.. list-table:: Submodules of ej_spec
   :header-rows: 1

   * - Module
     - Contents
   * - ``ej_spec_vbuf``
     - Column reads of V and the buffer of the K signal columns, 18 bits an
       element
   * - ``ej_spec_scan``
     - Bin and element counters, phase accumulator, steering results from
       the CORDIC, projection sums, and the operands of the dot-product and
       square requests
   * - ``ej_spec_min``
     - D(u) from the squares, the window over the last bins, and the K
       smallest minima with their parabola terms
   * - ``ej_spec_peak``
     - Quotient, offset, angle and vertex of each minimum, the operands of
       the reciprocal, offset, vertex and peak requests, and ``ej_spec_rank``,
       which orders the reported peaks
   * - ``ej_spec_issue``
     - Request registers of the lanes and the CORDIC and the counts of
       outstanding results

The scan and the refinement each decode their own results from the returning
tags. Both tag layouts are defined in ``rtl/include/ej_spec_defs.vh``.

Before the scan, spec loads the K signal columns of V into its own buffer
with two reads a column, one for each half, in column order. Each read
carries ``spec_ms_v_rd_keep_o``, registered with the request, in which bit t
is set when element 8 half + t of the column is below M. The store checks
only those elements.

A parity report on ``ms_perr_valid_i`` while spec owns a job marks the job,
and the mark is cleared when the next job is taken. At the end of the column
load, at every bin end and at the end of the peak search, a marked job stops
as an aborted job does. Spec waits for its outstanding lane and CORDIC
results and hands the context on with code STORE_ERROR and no peaks. The
mark is tested before the abort, so STORE_ERROR wins when both hit one job.

The report of a read arrives ``EJ_MS_LAT`` + 1 cycles after the request, one
cycle after the data. The load counts returned data, so it ends in the very
cycle in which the report of its last read arrives, and that report is seen
first at the end of the first bin. A bin takes M/2 cycles, at least two, so
the mark is always in place before that boundary, and the reports of all
earlier reads end the job at the end of the load. Spec reads no store word
after the load, so no report arrives for a job that has moved on.

.. list-table:: Checks bound into ej_spec for the store
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_keep``
     - Every keep bit equals the read enable and the element being below M
   * - ``a_store_error_reported``, ``a_reported_not_ok``
     - A job ends STORE_ERROR only if it arrived so or a parity report
       marked it, and every marked job that spec computes ends so

State, counters, valid bits and every flag or tag that travels beside a valid
have an asynchronous reset. In spec these are also the opcodes, tags and gain
flag of the lane and CORDIC requests, the first, last and element fields of a
steering result, the line, half and slot of a column read, the fine flag of a
candidate minimum, and the code, half, odd and wrap flags of the job. The
request opcodes reset to those that spec drives between requests (RECIP and
DOT), and the others to zero. The job context, the saturation count, the phase
accumulator, the request operands, the buffered columns and the window,
minimum and peak values are always written before they are read and have no
reset.

Pairing (ej_spec_pair)
~~~~~~~~~~~~~~~~~~~~~~

``ej_spec`` pairs the angles of the two arms of a 2-D job in a phase of its
own after arm 1's peaks. ``ej_spec_pair`` holds the x-arm angles, fetches the
pairing windows, forms the steering values and beams and completes arm 1's
outgoing context. ``ej_spec_pair_map`` sums P and G over the snapshots in an
``ej_ram_1r1w`` array, runs the map search and orders and formats the pairs.
Their lane and CORDIC requests pass through ``ej_spec_issue`` like those of the
scan.

.. list-table:: Pairing ports of ej_spec
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``spec_arm0_stop_o``
     - out
     - Loaded at the output handshake of a 2-D arm-0 context, high when its
       code is not OK or its ZERO_SIGNAL flag is set, held until the next
       such handshake
   * - ``spec_pair_next_o``
     - out
     - One-cycle request for the pairing window of a snapshot, given only
       while ``prep_snap_valid_i`` is high
   * - ``spec_pair_snap_o``
     - out
     - Snapshot index of the request, valid with it
   * - ``prep_snap_i``
     - in
     - The window, channel c in bits 32c + 31 to 32c (real part low)
   * - ``prep_snap_valid_i``
     - in
     - Low from the cycle after a request until the fill is complete

At the output handshake of a 2-D arm-0 context (ALT_M non-zero, ARM = 0)
``ej_spec_pair`` keeps the context's ANGLE field and the number of reported
angles as Fx. An arm-1 context that arrives with code OK, without ZERO_SIGNAL
and without an abort is a pairing job. Its scan runs as in a 1-D job, and
when the peaks are done spec enters the pairing state instead of the output
state. A pairing job with K = 0 enters it directly.

Each snapshot n = 0 .. ``NX`` is taken in these steps:

#. Spec requests window n and waits for ``prep_snap_valid_i``.
#. The steering requests are issued one a cycle: for every x-arm element
   one ROTATE for each x angle, then for every y-arm element one for each y
   angle, with one phase register a lane. The lane of an angle is its index
   in its arm, so the x beams sit on lanes 0 to Fx - 1 and then the y beams
   on lanes 0 to Fy - 1.
#. When the last angle of an element returns, spec issues one lane request
   for the element: DOT for element 0 and DOTACC for the others, with the
   element's window channel in a0 and a1 of every used lane. Spec reads
   the window only in these requests.
#. The result of an arm's last element is rounded into 18-bit beams, x
   beams in slots 0 to 3 and y beams in slots 4 to 7.
#. 22 DOT requests form the products of the snapshot (table below), eight
   P01, eight P23 and six G. Each request repeats its kind's operands, and
   only one of its results is kept, so the results reach the sums one a
   cycle. They are added into P and G, or loaded for snapshot 0.
#. After the last snapshot the map search runs.

.. list-table:: Product requests of a snapshot, lane l
   :header-rows: 1

   * - Request
     - a
     - b0, b1
     - b2, b3
     - acc0, acc1
   * - P01
     - x beam l
     - y beam 0
     - y beam 1
     - P[l][0], P[l][1]
   * - P23
     - x beam l
     - y beam 2
     - y beam 3
     - P[l][2], P[l][3]
   * - G
     - long beam 0, 0, 1, 2 on lanes 0 to 3
     - long beam 1, 3, 2, 3
     - long beam 2, none, 3, none
     - G01 and G02, G03, G12 and G13, G23

P and G are held in an ``ej_ram_1r1w`` of 32 words of 38 bits, which the
macro build maps to one register-file macro. The n-th result of a snapshot
(n = 0 to 21, counted as the results come back) is taken from the lanes and
written to the word below. A result is registered with its word while that
word is read, and the next cycle writes the old sum plus the result through
the one adder of the array. Snapshot 0 writes the result alone and skips the
read. The search starts only after the write of the last result.

.. list-table:: Results of a snapshot and their words
   :header-rows: 1

   * - n
     - Result
     - Word
   * - 0 to 7
     - acc0 or acc1 (n bit 0) of lane n / 2 of P01
     - 4 (n / 2) + n bit 0, that is P[l][0] and P[l][1]
   * - 8 to 15
     - acc0 or acc1 (n bit 0) of lane (n - 8) / 2 of P23
     - 4 ((n - 8) / 2) + 2 + n bit 0, that is P[l][2] and P[l][3]
   * - 16 to 21
     - G01, G02, G03, G12, G13, G23 from the lanes of the G row above
     - n

The CORDIC tag of a steering request carries kind 3, the lane, the arm, the
first and last element and the last lane of the element. The lane tag of a
pairing request carries op field 3 in bits 5 to 4, the arm, the last element
and the request kind (beam, P01, P23, G) in bits 7 to 6, and never sets the
bits that the scan decodes (bits 0 and 3).

The map search is a sequencer over the map vector, one digit of two bits for
each long-arm angle. A vector that is not onto takes one cycle. A candidate
takes one cycle to start and one array read for each term, F_long P terms
when Fx equals Fy, or six steps of a P read and a G read when Fx differs from
Fy. One cycle adds the last word read, six cycles form L_long sum P - L_short
sum G from the bits of the two lengths with one shift and add a cycle, and one
compare ends the candidate. The chosen map's powers stay in the array. They
are ranked by one signed compare, which takes the index pairs of the G table in
order in two reads each (the first power is held) and counts the pair's weaker
power one place down, so an equal power keeps the lower index first. A pair
whose second index is not below F_long takes no read. The powers are then read
again one a cycle and formatted in the next cycle with a 37-bit leading-one
search into the slot of their rank.

Each window request is a step boundary. A stop (``jobq_abort_i`` or the
parity mark) seen there ends the pairing: no window is requested, the
outstanding results are drained and spec hands on the context with the stop
code. The search also takes a stop before every map vector. Pairing reads no
store word, so the parity mark can only come from the y arm's column load,
which the scan's own boundaries have already acted on.

At L = LY = 16 with two angles on each arm a snapshot takes 64 steering
cycles, about 25 cycles of CORDIC and lane latency and about 30 for the 22
product requests and their results, plus the window fill. The search of two
angles on two takes about 40 cycles. The back-end testbench, whose window fill
takes six cycles, measures 167 cycles of pairing for one snapshot, and each
further snapshot adds about 90. The longest search (four angles onto three)
takes 36 candidates of 21 cycles and 45 vectors of one cycle, about 820 cycles
with the ranking and format. Because the stop is taken before every vector,
the abort latency of pairing is at most one snapshot. The search takes no stop
after its last vector, so ``ej_spec`` also ends the job ABORTED (or
STORE_ERROR) when the abort is still pending as the pairing finishes, and an
abort that arrives during the last candidate, the ranking or the format
therefore gives the same record as one taken at a vector.

.. list-table:: Checks bound into ej_spec_pair
   :header-rows: 1

   * - Rule
     - Meaning
   * - ownership
     - No steering, lane or window request without the chain
   * - window
     - One request at a time, only while the window is filled, a pulse of one
       cycle, and no beam request during a fill
   * - step boundary
     - No window request in the cycle after a stop, and no request at all
       once the pairing has stopped
   * - handoff
     - The pairing ends only with no result outstanding, and the search
       starts only when the 22 product results of the last snapshot are back

The state, counters, tags, request flags, Fx, the weak flag and the arm-0 stop
bit have an asynchronous reset. The kept angles, phases, steering values,
beams, the array words, the sums and scores of the search, the chosen map, the
held power, ranks, mantissas and exponents are written before they are read and
have no reset.
The angles of the pairs are selected from the kept angles by rank and map
when the context leaves, so they take no register.

Snapshot fetch
--------------

``ej_jobq`` fetches one job at a time. After the descriptor read it runs the
descriptor checks, picks the free snapshot buffer and issues one snapshot
request for each snapshot n = 0 to ``NX``, in that order. A snapshot has C
channels, L in a 1-D job and L + LY - 1 in a 2-D job, and every step below
that depends on its length uses C: the request of ceil(C / 4) beats, the 4 KB
split and the reach check. ``ej_dma`` turns
each request into one read burst, or into two bursts in address order if the
snapshot crosses a 4 KB boundary, and sends one done report for each snapshot
after the last beat of its last burst. The job goes to ``ej_prep`` only when
every snapshot is in.

The address of snapshot 0 is ``ADDR``. A second register holds the address
of the next snapshot, loaded with ``ADDR`` plus the sign-extended ``STRIDE``
during the descriptor checks. Each accepted request moves it into the address
register and adds ``STRIDE`` to it again. The snapshot ready arrives late in
the cycle, so it only drives the select of both registers (``ej_late_sel``, a
module that synthesis keeps) and never passes through the adder. The
descriptor checks have shown that every requested snapshot lies inside the
40-bit space. Only the address summed after the last request can wrap, and
it is never used.

``ej_dma`` accepts a request only when its read address register is free, no
second half of a split is waiting and fewer than eight bursts are
outstanding, and a waiting descriptor request goes first. The limit of eight
outstanding reads therefore covers descriptor reads and both halves of a
split. ``ej_jobq`` issues the requests of a job back to back as ``ej_dma``
accepts them, so the reads of a job with eight short snapshots fill the
tracker.

``ej_jobq`` counts the requests it has issued and the done reports it has
received for the job. The job is ready for ``ej_prep`` in the cycle after the
done report that brings the two counts level. Its code is SNAP_ERROR if any
report carried the error bit, because every beat of every snapshot is still
received after an error.

While ``jobq_abort_i`` is high, ``ej_jobq`` issues no further request, waits
for the reports of the requests already issued, and ends the job ABORTED, or
SNAP_ERROR if a report carried the error bit. A job with no request issued
ends at once. ``ej_dma`` drops every snapshot beat that reaches the buffer
while ``jobq_abort_i`` is high, and it still sends the done report. The
abort stays high until the job's record is written, so every burst of the job
is drained with its data discarded. The prefetch of the next job works as
before: it uses the buffer that ``ej_prep`` does not hold, and an abort during
the prefetch ends that job in the same way. ``ej_jobq`` frees the buffer of a
job whose code is not OK when ``ej_prep`` takes its context.

The reach check runs in the cycles of the span check, with one 42-bit adder.
The sum starts at ``ADDR``. In the first cycle 4C is added, which gives the
end of snapshot 0 (one past its last byte). In the next three cycles
``STRIDE``, 2 ``STRIDE`` and 4 ``STRIDE`` are added under bits 0, 1 and 2 of
``NX``, which gives the end of snapshot ``NX``. A job is MALFORMED if either
end is above 2^40, or if the final sum is below 4C, in which case snapshot
``NX`` starts below address 0. The address is linear in n, so the snapshots in
between need no check. A job with ``NX`` above 7 is MALFORMED by its own
check, and only the low three bits of ``NX`` reach the sum.

TLS-ESPRIT (ej_esp)
-------------------

``ej_esp`` sits between ``ej_mdl`` and ``ej_spec``. Its owner bit is high
from the cycle after it takes a context from ``ej_mdl`` up to the cycle in
which ``ej_jac`` takes the context of the second solve, and again from the
cycle after it takes the return up to the cycle in which ``ej_spec`` takes
the context. ``esp_jac_ready_o`` is high in every cycle in which it waits for
the second solve and low otherwise, and ``esp_ctx_ready_o`` is low from the
input handshake until ``ej_spec`` takes the context. Every lane of a ROTATE
request of ``ej_esp`` carries the c' and s of that rotation, or zero.
Its work is split into four modules that run one after the other and share
the unit's lane, CORDIC and store requests through an OR, because only the
active module drives them:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Work
   * - ``ej_esp_tls``
     - Reads V rows 0 .. M - 1 (phase 4), forms the rows of Cx and Cy from a
       window of four V rows, accumulates G on the lanes, scales it, and
       either writes AG into A with V set to the identity (K ≥ 2) or gives the
       angle of K = 1 from one VECTOR operation
   * - ``ej_esp_pen``
     - Reads E from V rows 0 .. 2K - 1 (phase 5) for each of the K + 1 pencil
       rotations, forms the rotated E22' with CMUL, its minors and
       determinant with DOT, keeps the rotation of the largest |d|, reads E
       again for that rotation to form the cofactors, then forms N and the
       scaled H
   * - ``ej_esp_qr``
     - Reduces H in place in the pencil registers of ``ej_esp_pen`` and runs
       the Hessenberg reduction, the QR steps, the deflation and the
       complex-pair test, one Givens rotation (VECTOR, ROTATE, row pass,
       column pass) at a time. Its submodule ``ej_esp_givens`` issues the
       VECTOR and ROTATE operations of one rotation and rounds the
       coefficients.
   * - ``ej_esp_ang``
     - Aligns each eigenvalue with d, takes its angle from one VECTOR
       operation, adds PHI_m and sorts the angles. It reads K, m, q, d and
       the eigenvalues where ``ej_esp`` holds them until it is done.

Lane results arrive at ``ej_esp`` late in the cycle, and its lane requests
must leave early, so that every path through its ports fits the share of a
unit. ``ej_esp_tls`` registers the z sums of a pair (cx and cy of each signal
column) in the cycle in which the pair is in the window, so a lane request
leaves one cycle after its pair is complete, and it selects the lane
accumulator of the next trace or write step one cycle ahead into a register.
The lane accumulators hold still during those steps, because every result has
returned and nothing is issued until the next pass. A TLS job takes 2K + 1
cycles more, one for each pass. ``ej_esp_qr`` shifts H after a 2 x 2 test and
shifts it back after the last column pass of a step in states of its own,
from registers, and a row or column result only selects between the written
pass and the unchanged H. A QR step takes two cycles more. No module counts on
a fixed lane latency: each waits for its tagged results or for its count of
pending requests.

.. list-table:: Ports of ej_esp beyond those every chain unit has
   :header-rows: 1
   :widths: 34 10 56

   * - Port
     - Dir
     - Meaning
   * - ``mdl_ctx_valid_i``, ``mdl_ctx_i``, ``esp_ctx_ready_o``
     - in, in, out
     - Context from ``ej_mdl``
   * - ``esp_ctx_valid_o``, ``esp_ctx_o``, ``spec_ctx_ready_i``
     - out, out, in
     - Context to ``ej_spec``
   * - ``esp_jac_valid_o``, ``esp_jac_ctx_o``, ``jac_ctx_ready_i``
     - out, out, in
     - Context of the second solve to ``ej_jac`` (PASS set)
   * - ``jac_esp_valid_i``, ``jac_ctx_i``, ``esp_jac_ready_o``
     - in, in, out
     - Context returned by ``ej_jac`` after the second solve
   * - ``jac_eig_idx_i``
     - in
     - Sorted indices of the solve that ``ej_jac`` last ran
   * - ``esp_ms_v_rd_en_o``, ``_line_o``, ``_half_o``, ``_keep_o``,
       ``esp_ms_rd_phase_o``
     - out
     - V row reads, with keep bits for elements below the size of the read
       (M or 2K) and the STORE_FAULT phase (4 or 5) that a report of the read
       carries
   * - ``esp_ms_a_wr_*``, ``esp_ms_v_wr_*``
     - out
     - Row and column writes of AG and row writes of the identity V

The other ports (``esp_own_o``, ``jobq_abort_i``, ``ms_perr_valid_i``, the
lane request and result ports ``esp_rot_*`` and ``rot_*``, the CORDIC ports
``esp_cor_*`` and ``cor_*``, and ``ms_v_rd_data_i``) follow ``ej_spec``, except that ``ej_esp`` has no
``cor_shift_i`` and no read column bit, because it issues no RECIP and reads
rows only. ``ej_jac`` gains ``esp_jac_valid_i``,
``esp_jac_ctx_i``, ``jac_esp_valid_o`` and ``esp_jac_ready_i``. Its
``jac_ctx_valid_o`` is raised only for a context with PASS clear and
``jac_esp_valid_o`` only for one with PASS set, both with ``jac_ctx_o``, and
``jac_ctx_ready_o`` serves both of its inputs.

.. list-table:: Store reads of ej_esp
   :header-rows: 1
   :widths: 25 75

   * - Pass
     - Reads
   * - Accumulation pass of G (phase 4), 2K + 1 per job: two for the
       diagonal, then one for each row i < 2K - 1 of G
     - Rows 0 to M - 1 of V in order, half 0 and then, for M above 8, half 1
       of each row, once per accumulation pass
   * - Pencil pass (phase 5), one for each m = 0 .. K, one more for the
       chosen m before the cofactors, then one for N
     - For i = 0 .. K - 1 in turn, row i and then row K + i of V, half 0

Each pass reads every row it needs exactly once, so a word written with
inverted parity is reported once by the first pass that reads it, and the
job ends at the end of that pass.

A store read of ``ej_esp`` carries its phase to ``ej_mstore`` on
``ms_v_rd_phase_i`` through the store multiplexer, and a parity report of
that read gives that phase. Every other read drives the input to zero and
reports as before.

A report on ``ms_perr_valid_i`` while the unit owns a job marks it. The mark
and the abort are tested at every step boundary: the end of each lane pass
(one accumulation pass of G, the CMUL and DOT passes of one pencil rotation,
the cofactor and N passes), the end of each Givens rotation and the end of
each angle. A marked job leaves with STORE_ERROR, an aborted one with ABORTED,
STORE_ERROR winning as elsewhere, after every outstanding lane and CORDIC
result has returned, with ANGLE, NANG, SWEEPS2 and QR2 zero.

QR steps
~~~~~~~~

The QR cap of 16 steps and the deflation threshold of 8 units were checked
with a float64 model of the exact rule of ``ej_esp_qr``
(``dv/scen/esprit_qr_study.py``, ``make esprit-qr-study``) at L = 32 and M =
16, with equal-power uncorrelated sources and the pencil, scaling, shifts and
deflation of the hardware. The table gives the steps that each set needs
without a cap and the RMS difference of its angles from the numpy eigenvalues
of the float64 TLS-ESPRIT. No K = 2 trial needs more than 9 steps, and a run
with 20,000 trials a set (``--trials 20000``) needs at most 14, so no K = 2
trial of either run reaches the cap. That run reaches the cap in 1 trial of K
= 3 at 20 dB and 4 trials of K = 4 at 40 dB. Such a job sets SWEEP_CAP and
reports the diagonal, which put two angles off by about 0.1 in two of the
three capped trials of the 2,000-trial run. The step counts do not depend on
the sign convention of the Givens rotations, because a change of sign is a
similarity by a diagonal of ±1. With the working matrix rounded to whole units
after every rotation (``--round``) the K = 2 step counts are unchanged, the K
= 4 maximum rises by one or two, and the angles stay within 2e-5 of the
float64 ones, below one LSB of Q1.15. A threshold of 64 units moves them by up
to 5e-5, so 8 units lies above the rounding floor and below the angle
resolution. The pencil rotation with index 0 (no rotation) is taken in 43 to
46 % of the random trials at K = 2 and 27 to 30 % at K = 3 and 4, and never
with a source at end-fire. Note that for a noise-free source exactly at u = 1
the float64 reference fails, because E22 is singular, while the rotated pencil
gives every angle to within 1e-6.

.. list-table:: QR steps of the ESPRIT iteration (threshold 8 units, no cap)
   :header-rows: 1
   :widths: 40 10 8 8 8 8 10 12

   * - Sources
     - Trials
     - Max
     - 99.9 %
     - 99 %
     - Mean
     - Over 16
     - RMS to numpy
   * - K = 2, 0.1 apart, 20 dB, one snapshot
     - 2,000
     - 9
     - 8
     - 6
     - 4.14
     - 0
     - 9.9e-8
   * - K = 2, 0.1 apart, 40 dB, eight snapshots
     - 2,000
     - 4
     - 4
     - 4
     - 4.00
     - 0
     - 1.6e-8
   * - K = 3, at least 0.15 apart, 20 dB, one snapshot
     - 2,000
     - 13
     - 12
     - 9
     - 5.63
     - 0
     - 2.6e-7
   * - K = 3, at least 0.15 apart, 40 dB, eight snapshots
     - 2,000
     - 12
     - 11
     - 9
     - 5.71
     - 0
     - 2.8e-7
   * - K = 4, at least 0.15 apart, 20 dB, one snapshot
     - 2,000
     - 15
     - 14
     - 12
     - 7.64
     - 0
     - 3.9e-7
   * - K = 4, at least 0.15 apart, 40 dB, eight snapshots
     - 2,000
     - 20
     - 17
     - 12
     - 7.82
     - 3
     - 3.5e-7
   * - K = 2, ±0.2, noise-free
     - 200
     - 4
     - 4
     - 4
     - 4.00
     - 0
     - 9.7e-9
   * - K = 2 to 4, u = 1 or 1 - 2^-15 beside 0.3, 20 dB, one snapshot
     - 200 each
     - 9
     - 9
     - 9
     - 4.36 to 7.13
     - 0
     - 2.5e-7 or less

Registers (ej_reg)
------------------

``ej_reg`` decodes the APB accesses and holds the configuration, the ring
registers, the channel map and the calibration table. ``ej_reg_irq`` holds
the interrupt causes and enables, the pending record count with its
coalescing timer, the ``FAULT`` index and the matrix-store fault registers.
``ej_reg`` passes it the write strobes of those registers, the pending count
that it computes for the ``RES_CONS`` check, and the ring clear and consumer
write of the result ring, and reads its registers back through the APB read
multiplexer.

A read returns the state of the other units as it is in the cycle before
the access completes. The ring clear of a base or size write goes to
``ej_jobq`` and ``ej_res`` in a register, so their indices of that ring clear
one cycle after the indices held in ``ej_reg``. In that cycle the read
multiplexer returns 0 for the consumer index of a cleared descriptor ring,
and for ``RES_PROD`` and ``STATUS.PENDING`` after a clear of the result ring.
``STATUS.PENDING`` is computed from
``RES_PROD`` and ``RES_CONS`` of the same cycle, as the ``RES_CONS`` check
is. ``ej_reg_irq`` registers that count for DONE and the coalescing timer,
which is why DONE follows the count two cycles later.

``ej_jobq`` sets its stop flag on a record write error only while it sees
``ENABLE`` high, and clears the flag in the cycle after ``ENABLE`` falls.
``STATUS.STOPPED`` returns the flag ANDed with ``CTRL.ENABLE``, so it reads 0
in that cycle.

The write checks test fields only, bits 10:0 of a ring size and bits 9:0 of
a producer index or of ``RES_CONS``, and reserved bits are ignored.

The ring reach check of a ``CTRL`` write uses one flag, registered from the
base and size registers of the three rings. For each ring the base in slot
units (bits 39:5 or 39:6) plus ``SIZE`` gives one past the last slot, which
is above 2^35 or 2^34 slots exactly when the last byte lies above 2^40 - 1.
The flag lags the registers by a cycle. A ``CTRL`` write never sees the old
value, because the access after a ring write spends that cycle in its APB
setup phase, and the registers cannot change while the engine is enabled,
busy or aborting.

Bus-side ports
--------------

.. list-table:: Snapshot requests from ``ej_jobq`` to ``ej_dma``
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``jobq_snap_req_valid_o``, ``dma_snap_req_ready_o``
     - 1
     - Request handshake. The fields below are stable while valid is high.
   * - ``jobq_snap_req_addr_o``
     - 40
     - Byte address of the snapshot, 16-byte aligned
   * - ``jobq_snap_req_beats_o``
     - 4
     - Length in beats, ceil(C / 4), 1 to 8
   * - ``jobq_snap_req_buf_o``
     - 1
     - Snapshot buffer, the same for every request of a job
   * - ``jobq_snap_req_snap_o``
     - 3
     - Snapshot index n, 0 for the first request of a job and one more for
       each following request
   * - ``dma_snap_done_valid_o``
     - 1
     - One-cycle pulse without a ready, one for each request, in request
       order
   * - ``dma_snap_done_buf_o``
     - 1
     - Buffer of the snapshot
   * - ``dma_snap_done_err_o``
     - 1
     - SLVERR or DECERR on some beat of the snapshot

The read tracker entry of a burst holds the buffer, the snapshot index and
the beat of the snapshot at which the burst starts, so the second burst of a
split snapshot continues at the beat where the first one ended. A snapshot
beat is written to buffer word ``{buffer, snapshot, beat}``.

The snapshot buffers in ``ej_dma`` are read by ``ej_prep`` one 128-bit word a
cycle with a latency of one cycle. Address ``prep_snap_rd_addr_o`` is
``{buffer, snapshot, beat}`` (``EJ_SNAP_BUF_ADDR_W`` = 7 bits). The word holds
channels 4 beat to 4 beat + 3 of that snapshot, channel c in bits
32 (c mod 4) + 31 down to 32 (c mod 4), real part in the low half, so the word
is the AXI beat as it arrived. Words past the last beat of a snapshot hold
older data.

The calibration table in ``ej_reg`` is read by ``ej_prep`` at address
``{set, channel}`` with a latency of one cycle, real part in the low half.

Read data on both ports is valid only in the cycle after the read enable, and
``ej_prep`` takes it in that cycle. The arrays behind them are register-file
macros (see Bus-side storage and reset), so a consumer must never rely on the
data holding afterwards or on a read of a word written in the same cycle.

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

Bus-side storage and reset
--------------------------

Every array of the bus side sits behind ``ej_ram_1r1w``.

.. list-table::
   :header-rows: 1

   * - Array
     - Shape
     - Macro build
   * - Snapshot buffers (``ej_dma``)
     - 128 x 128, word ``{buffer, snapshot, beat}``
     - Two 128 x 64 macros side by side
   * - Calibration table (``ej_reg``)
     - 64 x 64, word ``{set, channel[4:1]}``
     - One 64 x 64 macro
   * - Read tracker (``ej_dma``)
     - 8 x 9
     - Flip-flops

``ej_ram_1r1w`` builds a 128-word array from ``fakeregfile_128x64`` macros
when its width is a multiple of 64 bits, in the same way as the 64-word
arrays from ``fakeregfile_64x64``.

A snapshot beat is written whole in the cycle after it arrives. A buffer is
written only between its release by ``ej_prep`` and the last snapshot-done
report of the next job that uses it, and ``ej_prep`` reads it only after that
job's context arrives, so a read never meets a write of the same word.

The calibration table holds the even channel of a pair in bits 31:0 and the
odd channel in bits 63:32. An APB write updates its half under the write mask,
and ``ej_reg`` picks the half of a read with the channel's low bit, registered
with the read. A written flag per channel, cleared by reset, gives unity gain
until that channel is written, so a write of one channel leaves its neighbour
at unity. An APB read of the table is issued in a cycle in which ``ej_prep``
does not read and completes in the next cycle. The table read of an access
held over reset is issued in every cycle of the reset, the last one included,
because ``ej_prep`` shares the reset and leaves the port free. A flag that
reset sets and the first edge after reset clears lets that access complete in
the first cycle after reset, as every other held access does. Configuration
writes are refused while a job is accepted, so an APB write never meets a read
by ``ej_prep``.

The head entry of the read tracker is read again in every cycle in which its
burst is being received, so the tracker does not rely on held read data
either.

Registers of the bus side and ``ej_spec`` that are always loaded before they
are read have no reset. These are the AXI addresses, attributes
and write data, the descriptor values (address, tag, L, M, K, CALSET, START,
STEP, COUNT and ``STRIDE``), the next snapshot address, the span-check terms, the reach sum, the address
of the second half of a split snapshot read, read data behind its valid bit,
the running maximum of the map walk, the job context a unit holds, pipeline
data behind a valid bit, the CORDIC operands after the owner multiplexer,
request operands that reach a shared resource only through the owner
multiplexers, and the kept minima and peaks behind their used bits. The
written flag and half select of a table read, the APB read data register and
its table select have no reset either, because they also load in reset for
an access held over it. Valid bits and the flags, counts, indices and tags
that travel beside them keep their asynchronous reset. On the bus side these
are the ring, index, ``NX``, format and reach flags of the job that
``ej_jobq`` fetches, the burst length and the buffer, snapshot and beat of a
split read, the error, last, descriptor, final, buffer, snapshot and beat
fields of a read beat, the error of a record write and its beat count in
``ej_dma``, and the CORDIC request op, tag and gain in ``ej_top_cor_mux``.
State, ring indices, the register file and every port value given for reset
in the interface document are reset as well, except ``prdata``, which is held
at zero by the live flag of ``ej_rst_sync`` rather than by a register reset. The projection sum of ``ej_spec`` is always loaded
before it is read but keeps a reset, because the synthesized adder selects on
its old value and an unknown power-up value would otherwise reach the lane
operands in gate-level simulation.
