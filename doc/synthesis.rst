Synthesis, layout and gate-level check
======================================

The engine is synthesized for the ASAP7 PDK in the OpenROAD flow, with one
clock of 2,778 ps (360 MHz) and timing at the slow corner (WC) for setup and
the fast corner (BC) for hold. ``make synth`` reads the files of
``rtl/ej_top.f`` with the slang frontend of Yosys under the define
``EJ_RAM_MACRO``, so that ``ej_ram_1r1w`` builds its arrays from the
register-file macros ``fakeregfile_32x46`` and ``fakeregfile_64x64`` wherever
the shape fits. It keeps each unit as a module of its own, maps the design to
the ASAP7 standard cells and times the netlist with OpenSTA. The whole design
is too large for one layout on the project's machines, so ``make pnr`` lays
out the units one at a time from the same configuration and constraints.
``make gls`` runs one job on the synthesized netlist in Icarus Verilog.

Running
-------

.. code-block:: sh

   make synth
   make pnr UNIT=ej_cordic
   make pnr
   make gls-rtl
   make gls

.. list-table::
   :header-rows: 1

   * - target
     - what it does
   * - ``make synth``
     - synthesis of ``ej_top``, timing of the netlist and a summary of area,
       macros, cells, multipliers and slack
   * - ``make pnr UNIT=<unit>``
     - layout of one unit, or of every unit in turn without ``UNIT``, and one
       result line per unit
   * - ``make pnr-report``
     - the result lines again, from the reports already written
   * - ``make gls-rtl``
     - the gate-level testbench on the RTL with the macro models
   * - ``make gls-rtl-flops``
     - the same on the RTL with flip-flop arrays
   * - ``make gls``
     - the gate-level testbench on the netlist of ``make synth``

``BUILD`` selects the output folder (``build``), ``NUM_CORES`` the threads
given to the flow (4) and ``FLOW_HOME`` the flow (``/opt/orfs/flow``).
Synthesis took 17 minutes in the last run, most of it in ABC on one core. A unit
layout of 5,000 cells takes about 40 minutes on 4 cores. Only one layout should run at a time, because a layout of
30,000 cells takes up to 9 GB. None of these targets is part of continuous
integration.

The reports of ``make synth`` are placed in
``$(BUILD)/flow/reports/asap7/ej_top/base`` and those of a unit layout in
``$(BUILD)/pnr/<unit>/reports/asap7/<unit>/base``:

.. list-table::
   :header-rows: 1

   * - report
     - contents
   * - ``synth_stat.txt``
     - cells and area of each module, macros included
   * - ``synth_mults.txt``
     - multiply, divide and modulo operators on signals, by module
   * - ``synth_slack.txt``
     - worst setup slack at WC and worst hold slack at BC
   * - ``synth_setup_paths.rpt``
     - the 20 worst setup paths at WC
   * - ``synth_setup_endpoints.rpt``
     - setup slack at WC of every register data pin and output
   * - ``synth_unit_paths.rpt``
     - the worst setup path that ends in each unit
   * - ``synth_hold_endpoints.rpt``
     - the 20 worst hold checks at BC
   * - ``route_slack.txt``
     - worst setup and hold slack of a routed unit at WC and BC, and the
       number of signal nets without a wire
   * - ``route_paths.rpt``
     - the worst path of each of those four checks

A missing report, section or figure fails ``make synth`` and the unit's line
of ``make pnr``.

Configuration
-------------

The flow settings are in ``syn/config.mk``:

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``DESIGN_NAME``
     - ``ej_top``, or the unit given by ``UNIT``
     - one configuration for the block and every unit
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the same frontend as the elaboration check
   * - ``VERILOG_DEFINES``
     - ``-D EJ_RAM_MACRO``
     - arrays built from the register-file macros
   * - ``SYNTH_ARGS``
     - ``-noabc -booth``
     - ABC runs once, in the flow's own mapping step, and the multipliers
       are Booth encoded
   * - ``SYNTH_HIERARCHICAL``
     - ``1``
     - area is reported per unit
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeregfile_32x46``, ``fakeregfile_64x64``
     - the macros' abstracts and timing, also added to ``WC_LIB_FILES`` and
       ``BC_LIB_FILES``
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros have no layout in the platform
   * - ``MACRO_PLACE_HALO``
     - ``2 2``
     - room for the pins and power straps around each macro
   * - ``ADDER_MAP_FILE``
     - empty
     - adders are left to ABC
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - setup at the slow corner, hold at the fast corner
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 55 % (20 % for ``ej_mdl`` and ``ej_res``), 0.60
     - layout only. The two units have more ports than a die at 55 % has pin
       positions
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
     - layout only, see below

Constraints
-----------

The constraints are in ``syn/constraint.sdc``. The clock ``core_clock`` on
``clk`` has a period of 2,778 ps. There is no false path, multicycle path or
other timing exception.

The bus ports (APB, AXI and ``irq``) have a maximum external delay of 833 ps
(30 % of the period) and a minimum of 20 ps on inputs and -20 ps on outputs.
They keep these delays in the runs of ``ej_top``, ``ej_reg`` and ``ej_dma``.
The reset input ``rst_n`` of ``ej_top`` only reaches the synchronizer and is
timed like a bus input.

In a unit run every other port lies between two units. Its path has a sending
unit, the owner multiplexers and other glue of ``ej_top``, and a receiving
unit, and the period is split between them:

.. list-table::
   :header-rows: 1

   * - part of an inter-unit path
     - share of the period
     - constraint in the unit run
   * - sending unit, from its clock to its output port
     - 40 % (1,111 ps)
     - output delay, maximum 1,667 ps, minimum -20 ps
   * - glue in ``ej_top``
     - 20 % (556 ps)
     - in both delays
   * - receiving unit, from its input port to its flops
     - 40 % (1,111 ps)
     - input delay, maximum 1,667 ps, minimum 20 ps

The unit ports are timed against a virtual clock ``unit_clock`` with a source
latency of 120 ps, the insertion delay of a unit's clock tree at WC, because
the flops of the neighbouring unit sit on the same tree. The shares hold only
for paths that are registered on at least one side of the port. A path that
runs through a unit from an input port to an output port without a flop gets
no share at all and fails the unit run, although the whole netlist may meet
the period.

``syn/sta.tcl`` times the synthesized netlist of ``ej_top``, in which every
inter-unit path is complete but has no wires. Before placement the reset tree
is not buffered, so only the ``core_clock`` group (register data pins and
outputs) is reported. ``syn/sta_route.tcl`` times a routed unit with its
extracted parasitics and propagated clock, over every path group.

Synthesis results
-----------------

The figures are for the full-size design (four lanes, M up to 16) with every
array of the storage plan in macros: the matrix store (eight
``fakeregfile_32x46``), the calibration table, the two snapshot buffers, the
covariance group buffer and prep's normalized words (eleven
``fakeregfile_64x64``). The read tracker of ``ej_dma`` and the other small
arrays stay in flip-flops.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - target
     - measured by
   * - standard-cell area, macros excluded
     - 30,931 µm²
     - at most 35,000 µm²
     - ``make synth``
   * - macros
     - 19, 3,179 µm² (8 ``fakeregfile_32x46``, 660 µm², and 11
       ``fakeregfile_64x64``, 2,523 µm²)
     -
     - ``make synth``
   * - cells
     - 243,276 standard cells and 19 macros
     -
     - ``make synth``
   * - multipliers
     - 19 (16 in ``ej_rot``, 3 in ``ej_cordic``)
     - at most 20
     - ``make synth``
   * - divide and modulo operators on signals
     - 0
     - 0
     - ``make synth``
   * - worst setup slack, WC, 2,778 ps, data pins
     - +301 ps
     - at least 0
     - ``make synth``
   * - failing setup endpoints, WC
     - 0
     - 0
     - ``make synth``
   * - worst hold slack, BC, ideal clock, data pins
     - -30 ps
     -
     - ``make synth``

The hold figure has no target before placement. The macros need 50 ps of hold
on their write data, which the hold repair of the layout provides.

Area and cells by unit
~~~~~~~~~~~~~~~~~~~~~~

Each unit includes its submodules. The area is that of the standard cells,
without the macros (``make synth``, ``synth_stat.txt``).

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (µm²)
     - macros
   * - ``ej_jac`` (``ej_jac_rows`` 44,644 cells)
     - 61,909
     - 8,139
     -
   * - ``ej_rot``
     - 64,932
     - 7,664
     -
   * - ``ej_cov``
     - 29,859
     - 3,652
     - 5 x 64x64
   * - ``ej_spec``
     - 22,958
     - 3,191
     -
   * - ``ej_cordic``
     - 23,933
     - 3,133
     -
   * - ``ej_prep``
     - 9,485
     - 1,380
     - 3 x 64x64
   * - ``ej_reg``
     - 7,056
     - 873
     - 1 x 64x64
   * - ``ej_mdl``
     - 6,020
     - 786
     -
   * - ``ej_mstore``
     - 7,253
     - 717
     - 8 x 32x46
   * - ``ej_dma``
     - 3,154
     - 454
     - 2 x 64x64
   * - ``ej_jobq``
     - 3,310
     - 403
     -
   * - ``ej_top`` glue, ``ej_res`` and ``ej_rst_sync``
     - 3,396
     - 538
     -
   * - total
     - 243,276
     - 30,931
     - 19

Worst paths
~~~~~~~~~~~

The worst setup path at WC that ends in each unit (``make synth``,
``synth_unit_paths.rpt``). Levels count the cells between start and end
point. Paths from an input port start 833 ps into the cycle.

.. list-table::
   :header-rows: 1

   * - slack (ps)
     - levels
     - start point
     - end point
   * - 724
     - 12
     - ``paddr[2]``
     - ``u_reg/reg_chmap_o[152]``
   * - 814
     - 38
     - ``u_rot/g_lane[2].sum1_s3[44]``
     - ``u_rot/g_lane[2].r1_s4[10]``
   * - 933
     - 39
     - ``u_cov/cov_ctx_o[38]``
     - ``u_cov/u_scale/scale_high_s1[39]``
   * - 1,068
     - 15
     - ``u_jac/jac_state_q[0]``
     - ``u_mstore/g_bank[2].u_ram`` (macro)
   * - 1,205
     - 32
     - ``u_cordic/cor_prod_x_s15[14]``
     - ``u_cordic/cor_prod_g_s16[39]``
   * - 1,324
     - 31
     - ``u_jac/u_rows/aw_pair_q[1]``
     - ``u_jac/u_rows/row_piv_apq_o[69]``
   * - 1,537
     - 11
     - ``rvalid``
     - ``u_dma/u_trk_ram.rd_data_o[4]``
   * - 1,548
     - 25
     - ``u_mdl/mdl_index_q[1]``
     - ``u_mdl/mdl_noise_sum_q[25]``
   * - 1,673
     - 20
     - ``u_rot/g_lane[0].acc1_q[6]``
     - ``u_spec/spec_proj_q[81]``
   * - 1,915
     - 15
     - ``u_jobq/starve_count_q[0]``
     - ``u_jobq/jobq_desc_req_addr_o[38]``
   * - 2,097
     - 13
     - ``u_res.res_prod_o[3]``
     - ``u_res.res_rec_data_o[341]``
   * - 2,148
     - 12
     - ``u_cov/cov_state_q[1]``
     - ``u_prep/prep_state_q[1]``
   * - 2,294
     - 8
     - ``u_jac/jac_state_q[1]``
     - ``cor_req_valid_q`` (``ej_top``)

The CORDIC request is registered in ``ej_top`` after its owner multiplexer, so
the path from the Jacobi sequencer into the CORDIC input fold, 1,734 ps over
34 levels before that register was added, now ends at the register with
2,294 ps of slack.

Layout
------

``make pnr`` runs the stock flow from synthesis to the final report once per
unit, with ``DESIGN_NAME`` set to the unit, and then ``syn/sta_route.tcl``.
``syn/pnr_report.py`` prints one line per unit from the flow's metrics and
``route_slack.txt``. A unit passes when every signal net is routed, the
router reports no DRC violation, and no setup or hold slack is negative at WC
or BC.

The units are ``ej_jac``, ``ej_rot``, ``ej_cov`` (with ``ej_cov_scale``),
``ej_spec``, ``ej_cordic``, ``ej_mstore``, ``ej_reg``, ``ej_prep``,
``ej_dma``, ``ej_mdl``, ``ej_jobq`` and ``ej_res``, each with its
submodules. The wires between units and the glue of ``ej_top`` are not timed
after placement. Those paths are timed only in ``make synth``, without wires.

``ej_rot`` (65,725 cells) and ``ej_jac`` (64,486 cells) are above the 40,000
cells at which one layout fits the machine. Neither has a module parameter
that sets its size (the lane count and the largest M are localparams of the
shared include files), so neither can be laid out at a reduced size from the
same RTL. ``make pnr`` skips both and counts them as failures.

.. list-table::
   :header-rows: 1

   * - unit
     - size
     - commit
     - cells
     - area (µm²)
     - util.
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - DRC
     - routed
   * - ``ej_jobq``
     - full
     - ``0dcc370``
     - 5,262
     - 522
     - 70 %
     - -705 / -624
     - -2.8 / +3.3
     - 0
     - yes

The figures of ``ej_jobq`` were measured by ``make pnr UNIT=ej_jobq`` before
the unit ports were moved to ``unit_clock`` and before the hold margin was set.
Its setup miss is the path from ``reg_enable_i`` to ``jobq_desc_req_valid_o``,
which passes through the unit without a flop (see Constraints). Its hold miss
is the removal check of ``rst_n``, which the hold margin of 20 ps is meant to
cover.

A first layout of ``ej_spec`` stopped in clock tree synthesis when the hold
repair reached its buffer limit (5,943 buffers, worst hold -160 ps at
``spec_cos_q``), because its input ports were then timed against the ideal
clock. The virtual clock ``unit_clock`` was introduced for this reason. A first
layout of ``ej_mdl`` stopped in pin placement, because its 2,401 ports need a
die perimeter of 231 µm and the die at 55 % has 170 µm.

Gate-level check
----------------

``dv/gls/gls_tb.v`` is a plain Verilog testbench for Icarus Verilog. It drives
the registers over APB, serves the AXI master from a simple memory without
wait states, and runs the first job of ``dv/tests/cases/smoke_m4.hex``
(M = 4, L = 4, one source) with the configuration of ``cfg_default.hex``.
``dv/gls/job.py`` writes the memory image and the register writes of that job
and takes its expected record from the C model (``ej_model_cli``). Every
flip-flop and macro word starts unknown. The reset is held for 8 cycles, and
from 4 cycles after its release on, ``pready``, ``pslverr``, ``irq`` and every
AXI valid and ready output must be known in every cycle. The test passes when
the interrupt rises within 5,000 cycles of the doorbell (``+limit`` changes
this), ``RES_PROD`` reads 1 and the 64-byte record equals the model's. The
testbench prints the cycle at which each write burst completes, counted from
time zero.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - run time
     - measured by
   * - RTL, flip-flop arrays
     - pass, record written in cycle 782 (725 cycles after the doorbell),
       interrupt 730 cycles after the doorbell
     - 1 s
     - ``make gls-rtl-flops``
   * - RTL, macro models
     - pass, record written in cycle 782 (725 cycles after the doorbell),
       interrupt 730 cycles after the doorbell
     - 1 s
     - ``make gls-rtl``
   * - netlist of ``make synth``
     - pass, every control output known from 4 cycles after reset, record
       written in cycle 782 (725 cycles after the doorbell), interrupt 730
       cycles after the doorbell
     - about 30 s to compile, 91 s to run 790 cycles
     - ``make gls``

The netlist is run with the RVT cell models and ``empty.v`` of the platform
and the project's macro models. It runs the job in the same cycles as the RTL.

Before the projection sum ``spec_proj_q`` of ``ej_spec`` had a reset, the
netlist drove ``awvalid``, ``wvalid`` and ``bready`` unknown from cycle 724.
The first request of a bin replaces that sum without reading it, but the
synthesized adder selects on the old value between two inputs that are then
equal, and the gate models pass the unknown power-up value on to the lane 2
operands, the kept minima of ``ej_spec_min`` and the peak count that steps the
state machine of ``ej_spec``. No power-up value can change a result, so the
reset only removes this pessimism of the gate models.
