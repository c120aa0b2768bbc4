Test plan
=========

Esja-DOA is verified against one bit-exact reference model of the whole job,
written in C from the interface and arithmetic specifications and called from
the testbenches over DPI. The top-level testbench (``tb_top``) drives the APB
slave through a bus functional model, serves the AXI master from a memory
model with random waits and injected errors, and compares every record with
the model. The hardest units also have testbenches of their own, which check
the unit against the model of its phase and against the arithmetic of the
specification. Every testbench runs on fixed seeds with assertions enabled.

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Make target
     - Units
     - Scope
   * - ``test-cordic``
     - ej_cordic
     - Every operation and gain against the model and against double
       precision, quadrant and fold boundaries, the whole reciprocal seed
       table, back-to-back requests
   * - ``test-rot``
     - ej_rot
     - Every lane operation, rounding ties, saturation, and the saturation
       count with its limit and its clear
   * - ``test-front``
     - ej_prep, ej_cov, ej_rot, ej_mstore
     - Channel map, calibration, normalization, smoothing, unitary transform,
       loading, directed corners, abort and reset in mid-job
   * - ``test-jac``
     - ej_jac and its submodules, ej_rot, ej_cordic, ej_mstore
     - Every M with random matrices, symmetry of A after every step, skipped
       and equal pivots, equal eigenvalues, zero matrix, sweep cap, abort
   * - ``test-back``
     - ej_mdl, ej_spec and its submodules, ej_rot, ej_cordic, ej_mstore
     - Model order, spectrum scan, minima and refinement on random and
       directed jobs, abort in either unit
   * - ``test-dma``
     - ej_dma, ej_res
     - Descriptor, snapshot and record transfers under random waits, bus
       errors, 4 KB splits, abort drain, result ring limits, reset in
       mid-traffic
   * - ``test-jobq``
     - ej_reg, ej_jobq
     - Register reset values and access rules, calibration port, channel
       map maximum, descriptor checks, ring choice, abort, random traffic
   * - ``test-top-<name>``
     - ej_top
     - One top-level test per name in ``TOP_NAMES``, selected with
       ``+test=<name>``

The SymbiYosys proofs in ``dv/formal`` and the accuracy and resolution runs
in ``dv/scen`` have no make target yet, so they are not part of the suite or
of the coverage measurement.

Coverage
--------

``make coverage`` rebuilds every testbench once with line and user coverage
under ``build/cover``, runs the tests in parallel (``nproc`` at a time), merges
the data and writes an annotated copy of the sources to
``build/cover/annotated``. The top-level tests share one build, and a run never
rebuilds a testbench, so a failed build fails its runs without starting
another build. Line and branch figures are taken per file of
``rtl/ej_top.f`` and ``rtl/include`` and in total. Lines are those of
procedural blocks, and branches are the arms of ``if``, ``case`` and
conditional operators, as Verilator instruments them, so a file without
procedural code (``ej_top.v``) has no points. The whole design is also
elaborated once with the same options to list all points, so a point that no
test reaches is counted as missed. The target fails when either total is below
90%, when a test run fails or leaves no data, or when a cover point named in
this plan was never hit.

Exclusions are listed in ``dv/cover/exclusions.txt``, one line each with the
file, a line range or a pattern, and the reason. A range removes the points
that start in it, and a pattern removes the points whose source lines it
matches. An exclusion that matches no point is an error.

The cover points are written in ``dv/cover/ej_cover.sv``, which is bound into
``ej_top`` and into the units. A name starting with ``cp_`` is a
``cover property``. A name starting with ``cg_`` is a covergroup coverpoint,
and all of its bins must be hit. Points bound into a unit are reached by the
unit testbench and by the top-level tests.

``COVER_TOP`` selects the top-level tests of the measurement and defaults to
all ``test-top-*`` simulation targets, the random seeds included, less those
listed in ``dv/known_failures.txt``. ``make coverage COVER_TOP=`` measures the
unit testbenches alone and reports the points bound into ``ej_top`` as
missed. The data of a failing test are merged if the run leaves any, and the
target fails.

A point that no compliant stimulus can reach is not a cover point of this
plan. An EXOKAY read response is such a case: the block issues no exclusive
access, so a compliant memory never returns EXOKAY, and ``ej_cover.sv`` has no
point for it.

Continuous integration
----------------------

``make ci`` runs ``dv/ci.sh``, which runs every check as a make target of its
own and prints its wall-clock time. It works in three stages, each ``nproc``
targets at a time (``CI_JOBS`` overrides the count):

#. the testbenches that several checks share, with their coverage builds and
   the coverage inventory;
#. the mutants, the coverage runs, every target in ``TESTS``, ``lint`` and
   ``elab``, longest first, where no check rebuilds a shared testbench;
#. the coverage report (``cover-report``).

The formal proofs and the eqy proofs of mutants need no shared build. They
start with the first stage and run beside all three on a quarter of the
slots (at least one), because the longest of them would otherwise set the
length of the whole run.

A check that fails, cannot run or reaches the wall-clock backstop
(``CHECK_TIMEOUT``, 3600 s) counts as failed. A target listed in
``dv/known_failures.txt`` is run and reported but not counted. The last line of the output is
``N passed, N failed``, and ``.ci/run`` installs what the checks use and then
calls ``make ci``.

Features
--------

Each test named below is a target of the suite. Top-level tests are named
where they exist, whether or not they pass yet, so a feature whose only test
is a top-level one is not covered until that test passes.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Feature
     - Tests
     - Cover points
   * - Job flow: one record per accepted descriptor, in acceptance order,
       with the next job fetched ahead into the second snapshot buffer
     - ``test-top-smoke_m4``, ``test-jobq``, ``test-dma``
     - ``cg_record.code``, ``cp_jobq_both_buffers``, ``cp_jobq_ring_wrap``
   * - Records independent of bus timing
     - ``test-top-smoke_m4_waits``, ``test-top-rerun``, ``test-dma``
     - ``cp_dma_outstanding_max``, ``cp_dma_split_4k``
   * - Descriptor checks, each rule alone
     - ``test-top-desc_checks``, ``test-jobq``
     - ``cp_jobq_check_m``, ``cp_jobq_check_l``, ``cp_jobq_check_k``,
       ``cp_jobq_check_calset``, ``cp_jobq_check_count``,
       ``cp_jobq_check_span``, ``cp_jobq_check_map``,
       ``cp_jobq_check_format``
   * - Bus errors on descriptor, snapshot and record transfers, and the stop
       after a record write error
     - ``test-top-bus_errors``, ``test-dma``, ``test-jobq``
     - ``cp_jobq_desc_error``, ``cp_jobq_snap_error``, ``cp_dma_r_slverr``,
       ``cp_dma_r_decerr``, ``cp_dma_b_slverr``,
       ``cp_dma_b_decerr``, ``cp_top_rec_error``, ``cp_jobq_stop``
   * - Abort at each fetch state and with each chain unit owning the job
     - ``test-top-abort``, ``test-jobq``, ``test-dma``, ``test-jac``,
       ``test-back``
     - ``cp_jobq_abort_fetch_idle``, ``cp_jobq_abort_desc_wait``,
       ``cp_jobq_abort_check``, ``cp_jobq_abort_snap_wait``,
       ``cp_jobq_abort_ready``, ``cp_jobq_abort_malformed``,
       ``cp_dma_abort_drop``, ``cp_jac_abort_step``, ``cp_top_abort_prep``,
       ``cp_top_abort_cov``, ``cp_top_abort_jac``, ``cp_top_abort_mdl``,
       ``cp_top_abort_spec``
   * - Ring priority and the anti-starvation count
     - ``test-top-priority``, ``test-jobq``
     - ``cp_jobq_pick_urgent``, ``cp_jobq_pick_starved``
   * - Result ring full
     - ``test-top-res_full``, ``test-dma``
     - ``cp_res_ring_full``
   * - Interrupt coalescing by count and by timeout
     - ``test-top-coalesce``, ``test-jobq``
     - ``cp_reg_done_count``, ``cp_reg_done_timeout``,
       ``cp_reg_done_consumed``, ``cp_reg_error_clear_race``, ``cp_top_irq``
   * - Register access rules
     - ``test-jobq``, ``test-top-cfg_busy``
     - ``cp_reg_config_locked``, ``cp_reg_partial_write``,
       ``cp_reg_unmapped``, ``cp_reg_res_cons_bad``, ``cp_reg_cal_stall``,
       ``cp_reg_map_then_enable``
   * - Reset in mid-traffic and an access in the first cycle after reset
     - ``test-top-reset``, ``test-dma``, ``test-front``, ``test-jobq``
     - ``cp_top_reset_busy``, ``cp_top_apb_in_reset``,
       ``cp_top_apb_after_reset``
   * - Preparation: channel map, calibration sets, normalization
     - ``test-front``
     - ``cg_prep.calset``
   * - Covariance: smoothing, forward-backward averaging, unitary
       transform, loading
     - ``test-front``
     - ``cp_cov_no_smoothing``, ``cp_cov_max_smoothing``,
       ``cp_cov_loading``
   * - Jacobi eigensolver: tournament ordering, skipped pivots, quarter
       turns, convergence, sort
     - ``test-jac``
     - ``cp_ang_phantom``, ``cp_ang_skip``, ``cp_ang_skip_mixed``,
       ``cp_ang_quarter_turn``, ``cp_ang_diff_sat``, ``cp_jac_one_sweep``
   * - Lanes
     - ``test-rot``
     - ``cg_rot.op``, ``cp_rot_back_to_back``, ``cp_rot_vsat``,
       ``cp_rot_saturated``
   * - CORDIC
     - ``test-cordic``
     - ``cg_cordic.op``, ``cg_cordic.gain``, ``cp_cordic_back_to_back``,
       ``cp_cordic_vector_zero``, ``cp_cordic_vector_x_negative``
   * - Model order, automatic and given
     - ``test-back``
     - ``cp_mdl_automatic``, ``cp_mdl_given``, ``cg_record_ok.kreq``,
       ``cg_record_ok.k``
   * - Spectrum scan, minima and refinement
     - ``test-back``
     - ``cp_min_single_bin``, ``cp_min_wrap``
   * - Every M from 4 to 16
     - ``test-top-every_m``, ``test-jac``
     - ``cg_record_ok.m``, ``cg_jac.m``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Case
     - Tests
     - Cover points
   * - M = L, so no smoothing
     - ``test-top-corners``, ``test-front``
     - ``cp_cov_no_smoothing``, ``cp_top_m_equals_l``
   * - Two exactly equal eigenvalues
     - ``test-jac``
     - None. The test builds the matrix and checks the order of the
       indices.
   * - All-zero snapshot
     - ``test-top-corners``, ``test-front``, ``test-jac``
     - ``cp_cov_zero_trace``, ``cp_jac_bypass``, ``cp_top_zero_signal``
   * - Every input at -32768
     - ``test-top-corners``, ``test-front``
     - None. The test checks the exponent and the record.
   * - Sweep cap reached, flag set and record written
     - ``test-top-sweep_cap``, ``test-jac``
     - ``cp_jac_sweep_cap``, ``cp_top_sweep_cap``
   * - Minimum in the first or last grid bin
     - ``test-back``
     - ``cp_min_first_bin``, ``cp_min_last_bin``
   * - Two minima in adjacent bins
     - ``test-back``
     - ``cp_min_flat_pair``, ``cp_top_fewer_peaks``

Design review
-------------

The numbers are those of the design review table.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Row
     - Tests
     - Cover points
   * - 1
     - ``test-jac`` (skipped pair among rotating ones, every M),
       ``test-top-every_m``
     - ``cp_ang_phantom``, ``cp_ang_skip_mixed``
   * - 2
     - ``test-top-desc_checks``, ``test-top-rerun``, ``test-jobq``
     - ``cp_jobq_check_map``
   * - 3
     - ``test-top-corners``, ``test-front``
     - ``cp_cov_zero_trace``, ``cp_top_m_below_l``
   * - 4
     - ``test-jac`` checks max|V^T V - I| per job. The accuracy run over
       200 jobs is not yet covered.
     - ``cp_jac_sweep_cap``
   * - 5
     - ``test-back``
     - ``cp_spec_vertex_clamp``
   * - 6
     - ``test-top-corners``, ``test-front``
     - ``cp_cov_loading``
   * - 7
     - ``test-top-abort``, ``test-jobq``
     - ``cp_jobq_abort_desc_wait``
   * - 8
     - ``test-top-abort``, ``test-jobq``
     - ``cp_jobq_abort_idle``, ``cp_reg_abort_idle``
   * - 9
     - ``test-top-desc_checks``, ``test-jobq``
     - ``cp_jobq_span_edge_ok``, ``cp_jobq_span_edge_bad``
   * - 10
     - ``test-top-coalesce``, ``test-jobq``
     - ``cp_reg_done_count``, ``cp_reg_done_count_zero``
   * - 11
     - ``test-jobq`` (base alignment), ``test-dma`` (no burst crosses 4 KB,
       asserted by the DMA checker)
     - None
   * - 12
     - ``make synth``
     - None
   * - 13
     - ``test-top-speed``, ``test-top-speed_cap``
     - None
   * - 14
     - ``test-top-corners``, ``test-back``
     - ``cp_top_m_equals_l``, ``cp_mdl_automatic``
   * - 15
     - ``test-back``
     - ``cp_min_wrap``
