Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time by reading alone. Each row is a
failing case that a reviewer worked through, the fix taken into the plan or the
specification, and the test or run that covers it. A row whose test column
reads "not yet covered" has no passing test in the suite yet.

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
     - not yet covered
   * - 2
     - The channel map is set for L = 32 (map[0] = 31) and a job with L = 8
       follows. Prep reads a snapshot channel that was never fetched, so the
       record depends on earlier jobs.
     - serious
     - MALFORMED when any of the first L map entries is at or above L, checked
       against the running maximum that ej_reg keeps.
     - not yet covered
   * - 3
     - M = L = 16 without loading leaves 14 eigenvalues at zero or a few LSB
       below, and log2 has no value there. An all-zero snapshot has a zero
       trace and no exponent.
     - serious
     - Eigenvalues below 1 LSB count as 1 LSB in MDL and the noise mean. A zero
       trace sets ZERO_SIGNAL, leaves A zero, skips Jacobi and the scan and
       reports K = 0.
     - not yet covered
   * - 4
     - A 20-bit V with sin and 1 - cos rounded independently reaches
       max|V^T V - I| = 2^-13.9 in about one job in 400, and the trace drifts
       by up to 84 LSB of A.
     - serious
     - V is 21-bit Q1.20 and 1 - cos is 18-bit unsigned with LSB 2^-19.
     - not yet covered
   * - 5
     - D0 clamped at zero with D- = 0.20 and D+ = 0.21 gives a parabola vertex
       of -3e-5, so the reciprocal receives a negative operand.
     - serious
     - The vertex value is clamped at zero before the reciprocal, and zero
       gives the largest peak code.
     - not yet covered
   * - 6
     - Every input at -32768 with M = 16 and L = 32 gives a trace of 2^40.09,
       which overflows a 40-bit accumulation, and loading makes it worse.
     - serious
     - The trace and the loaded diagonal are carried in 44 bits, and the
       exponent is taken from them.
     - not yet covered
   * - 7
     - ABORT written three cycles after a descriptor read is issued. The record
       carries the tag at low read latency and no tag at high latency, so the
       record depends on bus timing.
     - serious
     - Descriptor beats of accepted jobs are always captured. Only snapshot
       beats are discarded by the drain.
     - not yet covered
   * - 8
     - ABORT while idle. No last record is ever written, so ABORT_DONE never
       rises and ENABLE never clears.
     - serious
     - With no job in flight the abort completes at once.
     - not yet covered
   * - 9
     - 512 bins with a step of 1/128 span 4 in sine, so one source is reported
       twice.
     - serious
     - MALFORMED when (count - 1) x step reaches 2, checked with shifts and
       adds.
     - not yet covered
   * - 10
     - COAL_COUNT = 4 and six records. The handler reads the producer index
       after the fourth and clears DONE after the sixth is written, so the
       sixth never raises an interrupt.
     - minor
     - DONE follows the pending count (producer minus consumer index), so only
       consuming records clears it. A count of 0 acts as 1.
     - not yet covered
   * - 11
     - A descriptor ring based at an address ending in 0xFF0 makes descriptor 0
       a burst across 4 KB.
     - minor
     - Ring bases ignore their low 5 bits (descriptor rings) or 6 bits (result
       ring).
     - not yet covered
   * - 12
     - The storage tally left out the prepared snapshot, which fits in neither
       snapshot buffer, and its operand selection.
     - minor
     - A 32-word prepared-snapshot register read through a shift window is
       added to the plan and the tally.
     - not yet covered
   * - 13
     - A CORDIC latency of 18 to 21 cycles makes a Jacobi step 110 to 127
       cycles, not 110.
     - minor
     - The budget is corrected. The targets still hold at the sweep cap.
     - not yet covered
   * - 14
     - M = L = 16 with automatic source count. One subarray gives a rank-2
       matrix, the fourteen clamped eigenvalues act as a very quiet noise
       floor, and MDL picks K = 2 for one source (K = 4 at L = M + 1).
     - serious
     - Settled in the arithmetic specification (model order section).
     - not yet covered
   * - 15
     - A full-circle grid (count x step = 2). The first and last bins are
       neighbours in phase, but the scan treats them as open ends, so a source
       between them is found twice and can displace a weaker source, and with
       K = 1 it is not refined.
     - serious
     - Settled in the arithmetic specification (spectrum section).
     - not yet covered
