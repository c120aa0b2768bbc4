Design review
=============

Each row below is a failing case found in the plan before design work, with
the fix taken into the plan or the specification and the test or run that
covers it. Rows 1 to 13 were found by working cases through the requirements
and the plan, rows 14 and 15 in a second reading, rows 16 to 19 when the
arrays moved into register-file macros, rows 20 to 24 in the review of
matrix-store parity and Doppler-neighbour snapshots, and rows 25 to 31 in the
review of 2-D angle on an L-shaped subarray, and rows 32 to 38 in the review
of TLS-ESPRIT. Rows 25 and 26 were checked with a float64 model of the
planned pairing at 20 dB per channel, and rows 32 to 38 with float64 models
of the planned ESPRIT steps.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - M = 5. The real index paired with the phantom belongs to no real pair,
       so its row of A is never written and A loses symmetry. A skipped pair
       (a_pq = 0) whose lanes pass data through loses symmetry the same way.
     - serious
     - Every row of A and V is read, updated and written in every step. A
       skipped pair and the phantom's partner take the identity as their own
       rotation and still take the other pairs' rotations on their columns.
     - ``make test-jac`` (every M from 4 to 16, a skipped pair among rotating pairs, exact symmetry after every step) and ``make test-top-every_m``
   * - 2
     - The channel map is set for L = 32 (map[0] = 31) and a job with L = 8
       follows. Prep reads a snapshot channel that was never fetched, so the
       record depends on earlier jobs.
     - serious
     - MALFORMED when any of the first L map entries is at or above L, checked
       against the running maximum that ej_reg keeps.
     - ``make test-top-desc_checks`` (a map entry at L - 1 and at L) and ``make test-top-rerun`` (a job run twice after different earlier jobs)
   * - 3
     - M = L = 16 without loading leaves 14 eigenvalues at zero or a few LSB
       below, and log2 has no value there. An all-zero snapshot has a zero
       trace and no exponent.
     - serious
     - Eigenvalues below 1 LSB count as 1 LSB in MDL and the noise mean. A zero
       trace sets ZERO_SIGNAL, leaves A zero, skips Jacobi and the scan and
       reports K = 0.
     - ``make test-front`` (M = L for every M, an all-zero snapshot with and without loading), ``make test-back`` (zero signal, M = L) and ``make test-top-corners``
   * - 4
     - A 20-bit V with sin and 1 - cos rounded independently reaches
       max|V^T V - I| = 2^-13.9 in about one job in 400, and the trace drifts
       by up to 84 LSB of A.
     - serious
     - V is 21-bit Q1.20 and 1 - cos is 18-bit unsigned with LSB 2^-19.
     - ``make test-top-accuracy`` (200 seeded jobs against numpy.linalg.eigh on the bit-exact model) and ``make test-jac`` (max|V^T V - I| at most 2^-14 on every job)
   * - 5
     - D0 clamped at zero with D- = 0.20 and D+ = 0.21 gives a parabola vertex
       of -3e-5, so the reciprocal receives a negative operand.
     - serious
     - The vertex value is clamped at zero before the reciprocal, and zero
       gives the largest peak code.
     - ``make test-back`` (directed vertex case with D0 = 0 and unequal neighbours, compared with the model)
   * - 6
     - Every input at -32768 with M = 16 and L = 32 gives a trace of 2^40.09,
       which overflows a 40-bit accumulation, and loading makes it worse.
     - serious
     - The trace and the loaded diagonal are carried in 44 bits, and the
       exponent is taken from them. Doppler-neighbour snapshots widen them to
       47 bits.
     - ``make test-front`` (every input at -32768 and at +32767 with loading fields 0, 1 and 4) and ``make test-top-corners``
   * - 7
     - ABORT written three cycles after a descriptor read is issued. The record
       carries the tag at low read latency and no tag at high latency, so the
       record depends on bus timing.
     - serious
     - Descriptor beats of accepted jobs are always captured. Only snapshot
       beats are discarded by the drain.
     - ``make test-top-abort`` (abort after a descriptor read, identical records over three wait patterns)
   * - 8
     - ABORT while idle. No last record is ever written, so ABORT_DONE never
       rises and ENABLE never clears.
     - serious
     - With no job in flight the abort completes at once.
     - ``make test-top-abort`` and ``make test-jobq`` (abort while idle)
   * - 9
     - 512 bins with a step of 1/128 span 4 in sine, so one source is reported
       twice.
     - serious
     - MALFORMED when (count - 1) x step reaches 2, checked with shifts and
       adds.
     - ``make test-top-desc_checks`` and ``make test-model`` (both sides of the span limit)
   * - 10
     - COAL_COUNT = 4 and six records. The handler reads the producer index
       after the fourth and clears DONE after the sixth is written, so the
       sixth never raises an interrupt.
     - minor
     - DONE follows the pending count (producer minus consumer index), so only
       consuming records clears it. A count of 0 acts as 1.
     - ``make test-top-coalesce`` (COAL_COUNT = 4 with six records and that handler sequence, and a count of 0)
   * - 11
     - A descriptor ring based at an address ending in 0xFF0 makes descriptor 0
       a burst across 4 KB.
     - minor
     - Ring bases ignore their low 5 bits (descriptor rings) or 6 bits (result
       ring).
     - ``make test-jobq`` (low base bits read back as zero) and the 4 KB assertion of the AXI memory model in every top-level test
   * - 12
     - The storage tally left out the prepared snapshot, which fits in neither
       snapshot buffer, and its operand selection.
     - minor
     - A 32-word prepared-snapshot register read through a shift window is
       added to the plan and the tally.
     - ``make synth`` area report (doc/synthesis.rst)
   * - 13
     - A CORDIC latency of 18 to 21 cycles makes a Jacobi step 110 to 127
       cycles, not 110.
     - minor
     - The budget is corrected. The targets still hold at the sweep cap.
     - ``make test-jac`` (122.9 cycles per step on average and 162 at worst at M = 16) and ``make test-top-speed``
   * - 14
     - M = L = 16 with automatic source count. One subarray gives a rank-2
       matrix, the fourteen clamped eigenvalues act as a very quiet noise
       floor, and MDL picks K = 2 for one source (K = 4 at L = M + 1).
     - serious
     - MDL runs on the r = min(M, 2(L - M + 1)) largest eigenvalues only, with
       r in place of M and k at most min(4, r - 1).
     - ``make test-back`` (review_rank and review_rank_l17, compared with the model)
   * - 15
     - A full-circle grid (count x step = 2). The first and last bins are
       neighbours in phase, but the scan treats them as open ends, so a source
       between them is found twice and can displace a weaker source, and with
       K = 1 it is not refined.
     - serious
     - When COUNT x STEP is exactly 2, the first and last bins are neighbours in
       the minimum test and in the parabola, and the refined angle wraps.
     - ``make test-back`` (review_wrap_k1 and review_wrap_k2, compared with the model)
   * - 16
     - A and V in one macro word per bank, M = 8, step 0 (pairs {0,7} {1,6}
       {2,5} {3,4}). The V pass starts before the last A rows are written, so
       V row 3 is read at word 6 of a bank in the cycle that A row 3 is
       written there, and the macro returns unknown data. Steps 3 and 6, and
       step 4 at M = 5 and 6, meet the same way. M = 4 and M of 9 or more are
       clear.
     - serious
     - For M up to 8 the V pass starts after the last A write of the step,
       hidden by the angle latency. The off-norm pass starts after the last V
       write. The bank rule is extended to no read and write of one macro word
       in a cycle, at every M.
     - ``make formal-mstore-sched4`` to ``make formal-mstore-sched6`` (schedule proof with ``ej_jac`` at M = 4, 5 and 6), the same rule as SVA in ``ej_mstore_map_chk.sv`` and ``ej_mstore_chk.sv``, ``make test-jac`` and ``make test-top-every_m`` (every M from 4 to 16 with the macro models)
   * - 17
     - Covariance group buffer (8 x 320) in a register-file macro. A pop
       reads one word and the writer takes its eight values over the next
       eight cycles with the read enable low. The macro's data is unknown
       from the second cycle, so 7 of every 8 elements of A are wrong.
     - serious
     - The writer keeps the read enable high on the popped word in all eight
       cycles that take its values, and the slot is given back only after
       the last of them, so no capture writes that word meanwhile. Every
       macro model gives unknown data after a cycle without a read enable.
     - ``make test-front`` (a_buf_read_held, a_buf_same_word and
       a_buf_no_write_to_read in ej_cov_group_chk, the wrapper's bound checker) and
       the top-level tests, all with the macro models
   * - 18
     - Area. Moving only the matrix store, the calibration table and the
       snapshot buffers into macros leaves about 34,800 µm² of standard
       cells, and removing the reset from data-path registers saves at most
       about 2,100 µm², so the target would be met by a few hundred µm² at
       best.
     - serious
     - The covariance group buffer and prep's normalized words move into
       macros as well.
     - ``make synth`` (standard-cell area without the macros against
       35,000 µm², in the synthesis document)
   * - 19
     - Units laid out one at a time with the block's port delays on every
       unit port give a path from one unit to the next 1,945 ps on each side
       of a 2,778 ps clock, and the owner multiplexers of ej_top are in no
       run. Every unit passes while the block misses 360 MHz (ej_jac state
       through the owner multiplexer into the CORDIC input fold is 1,734 ps
       over 34 levels before wiring).
     - serious
     - The unit runs split each inter-unit budget so that both sides and the
       glue of ej_top add up to the period, and the whole netlist is timed in
       make synth. The CORDIC request is registered after its owner
       multiplexer. The lane and store requests are not, because ej_jac and
       ej_spec time their passes on the lane and store latencies. Wires
       between units are not timed after placement.
     - ``make synth`` (whole-netlist setup slack at the slow corner) and ``make pnr`` per unit with the split budgets
   * - 20
     - N = 2, M = 16, L = 32. The window ``prep_snap_q`` holds one snapshot
       and is filled through the lanes, which cov owns by the time the second
       snapshot is needed, so no cycle is left to fill it. Holding all eight
       snapshots costs about 5,900 µm² and breaks the area target. A
       snapshot-outer loop with the 8-word group buffer deadlocks, because
       the group words wait for the exponent that only the last snapshot
       gives, and eight words of 43-bit sums do not fit five macros.
     - serious
     - Snapshot-outer loop. Prep calibrates every snapshot first, so the
       shift is known for the job, and then fills the window for each
       snapshot through a shifter on the read path of its normalized words,
       without the lanes. The group buffer holds the 18 words of M = 16 at
       344 bits in six 64x64 macros, and each snapshot's sums are added in by
       read, add, write.
     - ``make test-top-doppler_basic`` (N = 1 to 8 at several M and L),
       ``make test-top-doppler_corners`` (every input at -32768 and at
       +32767 with N = 8 and loading 0, 1 and 4, M = L with N = 8),
       ``make test-top-doppler_full_scale`` (full-scale patterns and the
       largest gains with N = 8 at small and square geometries),
       ``make test-front`` (every window and pulse against the model),
       ``make test-top-speed_n8`` and ``make synth``
   * - 21
     - M = 12. A row read takes the whole line, so elements 12 to 15 of words
       2i + 1 are read although no pass writes them, and at odd M the
       phantom's row is never written. Their parity bits are random after
       power-up, so the first M = 12 job would end STORE_ERROR and the
       no-false-error assertion would fire in every random-initial-state run.
     - serious
     - Each read carries a keep mask from its reader, and a bank checks its
       element only when the element's row and column are both below M.
     - ``make test-top-store_power_up`` (every M from 4 to 16 from random
       store contents, no error), ``make test-jac`` (the same in the cluster,
       and flips at index M and above), the no-false-error assertion of
       ``ej_mstore_chk`` in every simulation, and
       ``make formal-mstore-sched4`` to ``make formal-mstore-sched6`` (every
       checked element of A and V was written in the job before it is read,
       at M = 4, 5 and 6)
   * - 22
     - Inject A. The first A write of a job, at row 0 and columns 0 and 1, is
       written again in the next cycle by the column segment, and (0, 1) once
       more by row 1, each time with fresh parity, so the injected job ends
       OK and STORE_FAULT never sets. Every diagonal 2x2 block is written
       twice, at every M.
     - serious
     - Every write of the chosen field in the covariance pass of the job that
       takes the injection stores the inverted parity bit, and the field
       clears when that job leaves the pass. A ZERO_SIGNAL job and a job
       aborted in the pass use the injection up.
     - ``make test-top-store_inject`` (A, V and both at M = 4, 5, 12 and 16,
       after a ZERO_SIGNAL job and after a MALFORMED job, and an abort in the
       covariance pass), ``make test-top-store_doppler`` (the same on jobs
       of two to eight snapshots, and an abort at a change of snapshot),
       ``make test-front`` (every write of the field carries the inversion)
       and ``make test-jac``
   * - 23
     - M = L = 16, seven extra snapshots, stride 0. C is eight times the
       single-snapshot C, but MDL counts 16 observations instead of 2, so the
       largest K rises from 1 to 4 and clamped residue eigenvalues are taken
       for sources.
     - minor
     - A zero stride with extra snapshots is MALFORMED.
     - ``make test-top-doppler_malformed`` (stride 0 with NX 0 and with
       NX 1) and ``make test-jobq``
   * - 24
     - Prep reads one mapped channel a cycle (about 40 cycles a snapshot at
       L = 32, not 16), and cov needs 18 groups of 17 subarrays (306 cycles a
       snapshot, above 300), so the plan's budgets for each snapshot could
       not be met.
     - minor
     - Budgets of about 15 + 40 and 40 + 320 cycles a snapshot, so a job of
       eight snapshots takes about 14,500 cycles, and about 23,700 at the
       sweep cap against 28,000.
     - ``make test-top-speed_n8`` (mean over 200 jobs at N = 8) and
       ``make test-top-speed_n8_cap_forced`` (worst at the forced sweep cap)
   * - 25
     - L = LY = 16, M = MY = 12, one snapshot, three equal in-phase sources
       at (u, v) = (0, 0), (0.3, 0) and (-0.3, 0.3), so Fx = 3 and Fy = 2.
       The y-arm beam at v = 0 holds two sources, so P of u = -0.3 with
       v = 0 is 512 against 256 with v = 0.3, and pairing each angle by its
       largest P drops v = 0.3. All three pairs were right in 47 % of
       random-phase trials.
     - serious
     - Least-squares pairing. The map from the long arm's angles onto the
       short arm's with the largest L_long × sum of P minus L_short × sum of
       G is taken, and with equal counts the permutation with the largest
       sum of P. The same model was right in 92 % of the trials.
     - ``test-top-two_d_sources`` (three sources on two v at N = 1, 2 and 4,
       against the model) and ``make resolution-2d``
   * - 26
     - Sources at (0, 0) and (0, 0.3) with K = 2 in the descriptor. The x
       arm's second eigenvector is noise, its scan gives a spurious u more
       than 0.05 away in 2,000 of 2,000 trials, and pairing matches it with
       a true v.
     - serious
     - In a 2-D job a non-zero K is the upper limit of each arm's MDL
       estimate, not an override.
     - ``test-top-two_d_sources`` (two sources at one u, K = 2 and K = 0,
       against the model), ``make resolution-2d-same-u`` and
       ``make resolution-2d-same-u-auto``
   * - 27
     - L = LY = 16, M = MY = 12, channels 16 to 30 at -32768 and the x arm
       zero except channel 8 at 1. One shift for the job leaves arm 0 with a
       trace of 10 A LSBs, so its renormalization shift is -18, outside the
       7 to 25 that cov covers, and u is undefined.
     - serious
     - Each arm is normalized with its own shift and has its own exponent in
       the record. Pairing uses the job shift, so that P and G share one
       scale.
     - ``test-top-two_d_sources`` (one arm 15 dB and 90 dB under the
       other) and ``test-top-two_d_basic`` (an arm 90 dB under the other and
       every input at -32768), against the model
   * - 28
     - NX = 7, K = 2, an abort as pairing starts. Pairing runs about 1,350
       cycles (1,900 at K = 4 and 32 channels) before the job can end, past
       the abort bound of 512 cycles.
     - serious
     - Each snapshot of pairing is a step boundary for an abort.
     - ``test-top-two_d_abort``: an abort landing in each phase of both
       arms and in pairing at NX = 7, each record against the model and the
       latency checked against 512 cycles
   * - 29
     - ADDR = 2^40 - 64, NX = 0, L = LY = 16. A reach check that adds 4L = 64
       passes the job, and the second burst of the 31-channel snapshot wraps
       to address 0 with status OK.
     - serious
     - Every length-dependent step of ej_jobq and ej_dma (burst length,
       4 KB split, reach check) uses 4(L + LY - 1) bytes.
     - ``test-top-two_d_malformed`` (both sides of the top of the address
       space with a 2-D length), ``test-top-two_d_basic`` (2-D snapshots
       split at 4 KB), ``test-jobq`` and ``test-dma``
   * - 30
     - The fields first planned for the eigenvalue bytes of a 2-D record
       need 24 or 25 bytes against 16, and the y arm's NOISE has no exponent
       of its own.
     - minor
     - Pair powers in the PEAKM and PEAKE bytes, the y arm's SWEEPS and EXP
       in bytes 36 and 37, v in bytes 40 to 47 and the y arm's NOISE in
       bytes 48 to 51.
     - Every record of the top-level 2-D tests compared with the model byte
       for byte, and ``test-dma`` for the record image of ``ej_res``
   * - 31
     - At L = 16, word 0 of the y-arm window must hold channels 0, 16, 17
       and 18, which the per-word fill shifter cannot place.
     - minor
     - A four-channel rotator with a one-word carry on the read path of
       ej_prep.
     - ``test-top-two_d_basic`` at every L mod 4 and LY mod 4 against the
       model, and ``test-front``
   * - 32
     - Resolution case (M = 16, L = 32, K = 2, 20 dB, 0.1 apart). The first
       Givens angle of the QR steps has a median of 81°, and 97 % of jobs
       need a 1 - cos θ above the 0.293 that the lane format assumes. A
       saturated rotation is not orthogonal and moves the eigenvalues of N.
     - serious
     - An angle beyond ±45° is applied as an exact quarter turn (a swap with
       one negation) and a remainder of at most 45°.
     - ``make test-esp-qr`` (rotations near 0°, ±45°, ±90° and 180°, every
       1 - cos operand checked against 0.293 × 2^19), the bound checker of
       ``ej_esp`` in every testbench, ``make test-top-esprit_basic`` and
       ``make test-top-esprit_edges``
   * - 33
     - Two equal-power sources at u = ±0.2 without noise give
       N = [[0, b], [c, 0]]. The plain shift makes every step an exact swap,
       so the block never deflates.
     - serious
     - An exceptional shift (last diagonal plus the magnitude of the last
       subdiagonal) whenever the last subdiagonal did not at least halve. The
       cap and the budget come from a float64 model of the exact rule at
       20 dB and at 40 dB with eight snapshots.
     - ``make test-top-esprit_edges`` (the noise-free pair), ``make
       test-esp-qr``, ``make esprit-qr-study`` (step counts in the
       microarchitecture document)
   * - 34
     - K = 2 with sources at 0.3 and near u = 1. det(E22) goes to 0, N
       collapses to rank 1 and the source at 0.3 is reported anywhere.
     - serious
     - The pencil is rotated by the φ of K + 1 equally spaced values with the
       largest |det E22'|, and 2φ/π is added back to each angle.
     - ``make test-top-esprit_edges`` (u = 1, -1 and 1 - 2^-15 beside 0.3 for
       K = 2, 3 and 4), ``make test-esp-pen`` (end-fire and d = 0 cases)
   * - 35
     - A noise-only cell with the automatic model order gives K = 0, and G
       would be empty.
     - minor
     - K = 0 passes ``ej_esp`` with no angle, no new flag and no request to a
       shared resource.
     - ``make test-top-esprit_edges`` (noise-only cells with automatic K)
   * - 36
     - M = 4 with K = 3 gives a 6 x 6 G. Keyed on M, rows 4 and 5 would be
       zeroed and never checked for parity.
     - minor
     - The size of the current solve (2K in the context of the second solve)
       sets the kept, zeroed and checked elements.
     - ``make test-top-esprit_store`` (flips beyond M at M = 4 to 7) and
       ``make test-top-esprit_edges``
   * - 37
     - An ESPRIT descriptor with COUNT = 0, a field the method does not read,
       would be MALFORMED.
     - minor
     - With METHOD 1 the grid fields are neither used nor checked.
     - ``make test-top-esprit_malformed``
   * - 38
     - Bytes 38 and 39 might overlap EIG in a 1-D ESPRIT record.
     - none
     - Bytes 36 to 39 are reserved in the 1-D record and EIG is at 40 to 55,
       so no change.
     - Every ESPRIT top-level test, whose records are compared with the
       model's field by field

Departures from the plan
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plan
     - Specification and reason
   * - V held as 20 bits in the matrix store
     - V is 21-bit Q1.20 (row 4), because a 20-bit V misses the orthogonality
       target of max|V^T V - I| at most 2^-14 in about one job in 400. The
       store keeps A and V in one 46-bit word, so the extra bit costs no macro.
   * - A two-entry job context FIFO
     - ej_jobq holds one context, because it fetches exactly one job ahead and
       a second entry could never fill.
   * - A rotation is skipped when a_pq = 0
     - A pair is skipped when the magnitude of a_pq is below 4 LSB and its pivot is written as
       zero. A rank-1 matrix at the largest threshold otherwise ran to the sweep
       cap with max|V^T V - I| = 2^-12.95, above the 2^-14 target.
   * - MDL over all M eigenvalues
     - MDL over the r = min(M, 2(L - M + 1)(NX + 1)) largest eigenvalues
       (row 14).
   * - 18-bit steering vector
     - The steering component enters the lanes as a 24-bit Q2.21 operand and
       the eigenvector as an 18-bit Q1.17 operand, so one lane serves two
       eigenvectors and the squares are exact.
   * - Prep in about 40 cycles, covariance in 17 groups
     - Prep takes more than 40 cycles at L = 32 because the calibration
       table gives one word a cycle. The covariance takes 18 groups because
       column pairs are aligned, which keeps the operand multiplexers at 8
       to 1. The cycles of both phases, for one snapshot and for each
       further one, are given in the microarchitecture document and measured
       by ``make test-front``. The job budget still holds.
   * - The sweep cap reached by hard matrices
     - With exact zeros in the diagonal blocks every matrix tried converged
       before the cap (random matrices within 8 sweeps, the slowest found by
       search in the tenth), so the cap is tested by forcing the convergence
       test false.
