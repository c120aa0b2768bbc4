Synthesis and timing
====================

The engine is synthesized for the ASAP7 PDK in the OpenROAD flow, with one
clock of 2,778 ps (360 MHz) and timing at the slow corner (WC). ``make synth``
reads the files of ``rtl/ej_top.f`` with the slang frontend of Yosys, keeps
each unit as a module of its own, maps the design to the ASAP7 standard cells
and times the netlist with OpenSTA. ``make pnr`` continues from the same
configuration through floorplan, placement, clock tree and routing.

Running
-------

.. code-block:: sh

   make synth BUILD=build NUM_CORES=3
   make pnr BUILD=build NUM_CORES=3

``BUILD`` selects the output folder and ``NUM_CORES`` the number of threads
given to the flow. The flow is expected in ``/opt/orfs/flow`` and another
location is given with ``FLOW_HOME``. Synthesis of the whole design takes
about 30 minutes, most of it in ABC, which runs on one core. A layout takes
well over an hour and is not part of continuous integration. ``make synth``
prints the total area, the multiplier count and the worst slack of each unit.
Its reports are placed in ``$(BUILD)/flow/reports/asap7/esja_doa/base``:

.. list-table::
   :header-rows: 1

   * - report
     - contents
   * - ``synth_stat.txt``
     - cells and area of each module and of the whole design
   * - ``synth_mults.txt``
     - multiply, divide and modulo operators on signals, by module
   * - ``synth_setup_paths.rpt``
     - the 20 worst setup paths at WC
   * - ``synth_setup_endpoints.rpt``
     - setup slack at WC of every register data pin and output
   * - ``synth_unit_paths.rpt``
     - the worst setup path that ends in each unit
   * - ``synth_hold_endpoints.rpt``
     - the 20 worst hold checks at the fast corner (BC)

Configuration
-------------

The flow settings are in ``syn/config.mk``:

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the same frontend as the elaboration check
   * - ``SYNTH_ARGS``
     - ``-noabc -booth``
     - ABC runs once, in the flow's own mapping step, and the multipliers
       are Booth encoded, which makes the lanes smaller and faster than
       the default array multipliers
   * - ``SYNTH_HIERARCHICAL``
     - ``1``
     - area is reported per unit; modules under about 1,000 gate
       equivalents (``ej_res``, ``ej_rst_sync``) are merged into their parent
   * - ``ADDER_MAP_FILE``
     - empty
     - adders are left to ABC
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - setup at the slow corner, hold at the fast corner
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 55 %, 0.60
     - layout only

The constraints are in ``syn/constraint.sdc``. The clock ``core_clock`` on
``clk`` has a period of 2,778 ps. Every other input and every output has a
maximum external delay of 833 ps (30 % of the period) and a minimum of 20 ps
on inputs and -20 ps on outputs. The reset input ``rst_n`` only reaches the
synchronizer and is timed like any input. There is no timing exception.

``syn/sta.tcl`` times the synthesized netlist. Before placement the reset
tree is not buffered, so only register data pins and outputs are reported.
Wires carry no load before placement, and the slack after placement will be
smaller than the figures below.

Results
-------

The figures are for the full-size design (four lanes, M up to 16) as it is in
this revision.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - target
     - measured by
   * - standard-cell area
     - 49,584 µm²
     - at most 35,000 µm²
     - ``make synth``, ``synth_stat.txt``
   * - flip-flop area
     - 17,338 µm² (46,873 flip-flops)
     -
     - ``make synth``, ``synth_stat.txt``
   * - cells
     - 377,905
     -
     - ``make synth``, ``synth_stat.txt``
   * - multipliers
     - 19 (16 in ``ej_rot``, 3 in ``ej_cordic``)
     - at most 20
     - ``make synth``, ``synth_mults.txt``
   * - divide and modulo operators on signals
     - 0
     - 0
     - ``make synth``, ``synth_mults.txt``
   * - worst setup slack, WC, 2,778 ps
     - +291 ps
     - at least 0
     - ``make synth``, ``synth_setup_paths.rpt``
   * - failing setup endpoints
     - 0 of 47,131
     - 0
     - ``make synth``, ``synth_setup_endpoints.rpt``
   * - worst hold slack, BC, ideal clock
     - +14 ps
     - at least 0
     - ``make synth``, ``synth_hold_endpoints.rpt``

The area is 14,584 µm² (42 %) over the target. The storage arrays built from
flip-flops in ``ej_ram_1r1w`` account for 18,108 µm² of it: the matrix store
(10,147 µm²), the calibration table (3,067 µm²), the covariance group buffer
(2,068 µm²), the snapshot buffers (1,557 µm²) and the prepared snapshot
(1,269 µm²).

Area by unit
~~~~~~~~~~~~

Each unit includes its submodules and its ``ej_ram_1r1w`` instances
(``make synth``, ``synth_stat.txt``). The arrays of ``ej_mstore`` are merged
into it, so the whole unit is counted as arrays.

.. list-table::
   :header-rows: 1

   * - unit
     - area (µm²)
     - of which arrays (µm²)
   * - ``ej_mstore``
     - 10,147
     - 10,147
   * - ``ej_jac`` (with ``ej_jac_rows`` 6,099)
     - 8,355
     -
   * - ``ej_rot``
     - 7,762
     -
   * - ``ej_cov`` (with ``ej_cov_scale`` 976)
     - 6,288
     - 2,068
   * - ``ej_reg``
     - 3,967
     - 3,067
   * - ``ej_spec`` (with ``ej_spec_vbuf`` 1,021)
     - 3,370
     -
   * - ``ej_cordic``
     - 3,240
     -
   * - ``ej_prep``
     - 2,670
     - 1,269
   * - ``ej_dma``
     - 2,016
     - 1,557
   * - ``ej_mdl``
     - 821
     -
   * - ``ej_top`` (with ``ej_res`` and ``ej_rst_sync``)
     - 534
     -
   * - ``ej_jobq``
     - 414
     -
   * - total
     - 49,584
     - 18,108

Worst paths
~~~~~~~~~~~

The worst setup path that ends in each unit at WC (``make synth``,
``synth_unit_paths.rpt``), and the worst path to an output. Levels count the
cells between the start point and the end point, buffers included. Paths from
an input port start 833 ps into the cycle.

.. list-table::
   :header-rows: 1

   * - unit
     - slack (ps)
     - levels
     - start point
     - end point
   * - outputs
     - 291
     - 18
     - ``pwdata[2]``
     - ``pslverr``
   * - ``ej_reg``
     - 685
     - 28
     - ``pwdata[2]``
     - ``u_reg/u_cal_ram/mem[10][31]``
   * - ``ej_rot``
     - 922
     - 35
     - ``u_rot/g_lane[2].nshift_s3[1]``
     - ``u_rot/g_lane[0].r0_s4[0]``
   * - ``ej_cordic``
     - 1,044
     - 34
     - ``u_jac/jac_state_q[0]``
     - ``u_cordic/cor_ctl_s1[4]``
   * - ``ej_cov``
     - 1,075
     - 37
     - ``u_cov/cov_ctx_o[39]``
     - ``u_cov/u_scale/scale_high_s1[38]``
   * - ``ej_jac``
     - 1,340
     - 28
     - ``u_jac/jac_wide_q``
     - ``u_jac/u_rows/row_ms_a_wr_data_o[41]``
   * - ``ej_mdl``
     - 1,596
     - 24
     - ``u_mdl/mdl_k_s4[2]``
     - ``u_mdl/mdl_rot_a1_o[19]``
   * - ``ej_dma``
     - 1,620
     - 6
     - ``rvalid``
     - ``u_dma/trk_rd_ptr_q[3]``
   * - ``ej_mstore``
     - 1,797
     - 19
     - ``u_jac/jac_state_q[0]``
     - ``u_mstore/g_bank[7].u_a_ram.mem[2][17]``
   * - ``ej_spec``
     - 1,805
     - 17
     - ``u_rot/g_lane[1].acc0_q[5]``
     - ``u_spec/spec_proj_q[125]``
   * - ``ej_jobq``
     - 1,945
     - 16
     - ``u_jobq/l_q[1]``
     - ``u_jobq/code_q[1]``
   * - ``ej_res``
     - 2,049
     - 13
     - ``u_reg/reg_res_size_o[7]``
     - ``u_res.res_rec_data_o[131]``
   * - ``ej_prep``
     - 2,053
     - 14
     - ``u_jac/jac_state_q[0]``
     - ``u_prep/prep_snap_o[1000]``

The lanes and the CORDIC meet the period with their present depths
(``EJ_ROT_LAT`` = 4, ``EJ_COR_LAT`` = 17). The full 24x19 product of a lane
is formed in one stage with at least 940 ps to spare, and the lane's worst
path is the rounding stage (variable shift, increment and saturation). The
CORDIC's worst path runs from the Jacobi sequencer through the owner
multiplexer of ``ej_top`` into the input fold.

Note that ``ej_rot`` registers its decoded operation and round mask in each
lane, but Yosys merges identical registers, so the netlist holds one copy that
ABC buffers to every lane.

Not yet run
-----------

``make pnr`` has not been run on this revision, so there are no figures after
placement, clock tree or routing, and no setup check at the fast corner or
hold check with a real clock tree. The gate-level test of the synthesized
netlist has not been run.
