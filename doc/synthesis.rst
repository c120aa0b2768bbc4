Synthesis, layout and gate-level check
======================================

The engine is synthesized for the ASAP7 PDK in the OpenROAD flow, with one
clock of 2,778 ps (360 MHz) and timing at the slow corner (WC) for setup and
the fast corner (BC) for hold. ``make synth`` reads the files of
``rtl/ej_top.f`` with the slang frontend of Yosys under the define
``EJ_RAM_MACRO``, so that ``ej_ram_1r1w`` builds its arrays from the
register-file macros ``fakeregfile_32x46``, ``fakeregfile_64x64`` and
``fakeregfile_128x64`` wherever the shape fits. It keeps each unit as a module of its own, maps the design to
the ASAP7 standard cells and times the netlist with OpenSTA. ``DFFHQx4`` is on
the list of cells not used (``DONT_USE_CELLS`` in ``syn/config.mk``), because
Yosys otherwise maps every flip-flop without reset to it (0.365 um²), while
``DFFHQNx1`` with an inverter takes 0.335 um². The whole design
is too large for one layout on the project's machines, so ``make pnr`` lays
out the units one at a time from the same configuration and constraints.
``make gls`` runs three jobs, two 1-D jobs and one 2-D job, on the
synthesized netlist in Icarus Verilog.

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
   * - ``make feedthrough``
     - the paths from an input port to an output port of each unit that pass
       no flop (see Feed-through paths)
   * - ``make gls-rtl``
     - the gate-level testbench on the RTL with the macro models
   * - ``make gls-rtl-flops``
     - the same on the RTL with flip-flop arrays
   * - ``make gls``
     - the gate-level testbench on the netlist of ``make synth``

``BUILD`` selects the output folder (``build``), ``NUM_CORES`` the threads
given to the flow (every core of the machine, as ``nproc`` counts them) and
``FLOW_HOME`` the flow (``/opt/orfs/flow``). Synthesis takes about 10
minutes, most of it in ABC on one core. A unit layout of 5,000 cells takes
10 to 20 minutes, and one of 40,000 to 48,000 cells one to two hours. The
detailed routing of ``ej_spec`` took 13.4 GB, and a second large layout or a
build of the top-level testbench beside it exhausts a machine of 24 GB, so
``make pnr`` lays out one unit at a time. None of these targets is part of
continuous integration.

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
     - ``fakeregfile_32x46``, ``fakeregfile_64x64``, ``fakeregfile_128x64``
     - the macros' abstracts and timing, also added to ``WC_LIB_FILES`` and
       ``BC_LIB_FILES``. ``ej_cov`` reads a copy of the ``fakeregfile_64x64``
       liberty that ``syn/macro_lib.py`` writes with a clock tree path of
       150 ps on ``rclk`` and ``wclk`` (see Layout)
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
     - 55 %, 0.60 by default
     - layout only. ``ej_mdl``, ``ej_res`` and ``ej_prep`` are placed at 20 %
       because they have more ports than a die at 55 % has pin positions.
       ``ej_jac``, ``ej_esp``, ``ej_spec`` and ``ej_cordic`` are placed at
       40 % with a density of 0.50 and one free site on each side of a cell
       (``CELL_PAD_IN_SITES_DETAIL_PLACEMENT``), to ease detailed routing.
       ``ej_cov`` is placed at 40 % with a density of 0.60. The owner
       multiplexers of ``ej_top`` are placed at 4 % to 30 % for their pins,
       and ``ej_rst_sync`` has a fixed die (``DIE_AREA``, ``CORE_AREA``)
   * - ``ROUTING_LAYER_ADJUSTMENT``, ``FASTROUTE_TCL``
     - 0.20 and ``syn/fastroute.tcl`` for ``ej_prep`` and ``ej_dma``
     - layout only. The platform reduces every routing layer by a fixed 25 %,
       at which the global routing of ``ej_prep`` ended with an overflow of 6
       and that of ``ej_dma`` with an overflow of 1
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps, 40 ps for ``ej_prep`` and ``ej_spec``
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

In a unit run every port delay is taken from the clock at one flop of the
unit (the first register clock pin by name, given to ``set_input_delay`` and
``set_output_delay`` as ``-reference_pin``), not from the ideal clock edge.
The neighbouring units and the bus agents sit on the same balanced tree, so
their flops see the same insertion delay as the unit's own. Against the ideal
edge the unit's own insertion delay (90 to 390 ps at WC) became a hold
requirement on every input, and the hold repair of clock tree synthesis ran
out of buffers on ``ej_res``, ``ej_dma`` and ``ej_cov``. Before clock tree
synthesis the reference pin sees the ideal edge. The run of ``ej_top`` keeps
the ideal edge. The shares hold only for paths that are registered on at
least one side of the port.

The reset input ``rst_n`` of a unit is driven by the second flop of
``ej_rst_sync`` in ``ej_top``, which is on the same clock tree, so it is timed
as a unit input like any other. Its recovery check leaves the unit 40 % of the
period for its reset tree, and its removal check sees the reset 20 ps after
the clock at the reference flop. It needs no constraint of its own.

Feed-through paths
~~~~~~~~~~~~~~~~~~

A path that runs through a unit from an input port to an output port without a
flop would get no share of the period in a unit run, because both of its ends
take the default port delays. ``make feedthrough`` lists these paths. It reads
each unit of ``make pnr`` with the slang frontend of Yosys, at the size of its
layout and with the macros as cells without contents, maps it to single-bit
gates, and follows the output cone of every input port through combinational
cells only, so that a flop or a macro ends it. It prints one line per unit and
group of inputs that reach the same outputs, or ``none``, and leaves the lines
in ``$(BUILD)/feedthrough/<unit>.txt``. The thirteen units take about 12 s one
after the other (``make feedthrough``). The owner multiplexers of ``ej_top``
are left out, because every path through them is combinational by design. The
list is structural, like static timing, so a path that logic never sensitizes
is still listed.

``ej_jac``, ``ej_esp``, ``ej_rot``, ``ej_cov``, ``ej_spec``, ``ej_cordic``,
``ej_mstore`` and ``ej_mdl`` have no such path. Every remaining path is specified to act in
the cycle of its input and has a budget in ``syn/constraint.sdc``. The budget
gives the latest arrival of the input and the latest departure of the output,
as shares of the period from the clock at the reference flop.

.. list-table::
   :header-rows: 1

   * - unit
     - from
     - to
     - budget
     - why same-cycle
   * - ``ej_jobq``
     - ``reg_enable_i``, ``reg_abort_i``
     - ``jobq_desc_req_valid_o``
     - arrive at 30 %, leave by 40 %
     - No descriptor is accepted after the cycle in which a write of
       ``ENABLE`` as 0 or of ``ABORT`` completes, so the request must drop in
       the next cycle.
   * - ``ej_jobq``
     - ``reg_abort_i``
     - ``jobq_snap_req_valid_o``
     - arrive at 30 %, leave by 40 %
     - No snapshot request is accepted after the cycle in which a write of
       ``ABORT`` completes, so the request must drop in the next cycle.
   * - ``ej_dma``
     - ``jobq_desc_req_valid_i``
     - ``dma_snap_req_ready_o``
     - arrive at 60 %, leave by 70 %
     - A descriptor request takes the AR register ahead of a snapshot request
       in the same cycle.
   * - ``ej_reg``
     - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``
     - ``pready_o``, ``pslverr_o``
     - arrive at 30 %, leave by 70 % (bus delays)
     - Every access completes without wait states, and a refused write has
       ``pslverr`` high in the cycle in which it completes.
   * - ``ej_reg``
     - ``pstrb_i``, ``pwdata_i``
     - ``pslverr_o``
     - arrive at 30 %, leave by 70 % (bus delays)
     - A write that its strobes or data make invalid (a partial write, a ring
       size or an index out of range) is refused in the cycle in which it
       completes.
   * - ``ej_reg``
     - ``res_prod_i``
     - ``pslverr_o``
     - arrive at 30 %, leave by 70 %
     - The range check of a ``RES_CONS`` write uses the producer index of the
       cycle in which the write completes.
   * - ``ej_reg``
     - ``jobq_busy_i``, ``jobq_abort_i``
     - ``pslverr_o``
     - arrive at 30 %, leave by 70 %
     - A configuration write is refused while ``BUSY`` or ``ABORTING`` is set,
       also in the cycle after the last descriptor accepted before ``ENABLE``
       cleared.
   * - ``ej_reg``
     - ``rst_live_i``
     - ``pready_o``, ``pslverr_o``, ``prdata_o``
     - arrive at 30 %, leave by 70 %
     - The APB outputs are 0 in reset, and an access held over reset completes
       in the first cycle after it. The live flag is a copy of the last
       synchronizer stage.
   * - ``ej_res``
     - ``reg_res_cons_i``, ``reg_res_size_i``
     - ``res_ctx_ready_o``
     - arrive at 30 %, leave by 70 %
     - Freed result slots are seen from the cycle after the ``RES_CONS``
       write.
   * - ``ej_res``
     - ``spec_ctx_hold_i``
     - ``res_ctx_ready_o``
     - arrive at 60 %, leave by 70 %
     - The held arm 0 of a 2-D job is taken without ring space and while a
       record write is in progress, so ready depends on the hold flag that
       ``ej_spec`` offers with the context.
   * - ``ej_prep``
     - ``own_i``
     - ``prep_ctx_ready_o``
     - arrive at 30 %, leave by 50 %
     - A job is taken in the cycle in which the chain becomes free, and the
       fetch timing of later descriptors follows from it. A registered ready
       would start every job one cycle later and shift the ring choices that
       the random traffic tests cover.

The APB paths keep the bus delays of their ports. The other paths are split
in ``syn/constraint.sdc``. Their sending ends are flops behind a gate or two
and get 10 % of the period, every hop through ``ej_top`` keeps its 20 %, and
the rest is shared between the unit that the path runs through and the unit
that receives it. The affected ports have these delays in their unit runs
(maximum delays, from the reference pin):

.. list-table::
   :header-rows: 1

   * - unit
     - ports
     - constraint
   * - ``ej_reg``
     - ``reg_enable_o``, ``reg_abort_o``, ``reg_res_cons_o``,
       ``reg_res_size_o``
     - leave by 10 % (output delay 2,500 ps)
   * - ``ej_jobq``
     - ``jobq_busy_o``, ``jobq_abort_o``
     - leave by 10 % (output delay 2,500 ps)
   * - ``ej_res``
     - ``res_prod_o``
     - leaves by 10 % (output delay 2,500 ps)
   * - ``ej_prep``, ``ej_cov``, ``ej_jac``, ``ej_mdl``, ``ej_esp``,
       ``ej_spec``
     - ``prep_own_o``, ``cov_own_o``, ``jac_own_o``, ``mdl_own_o``,
       ``esp_own_o``, ``spec_own_o``
     - leave by 10 % (output delay 2,500 ps)
   * - ``ej_jobq``
     - ``reg_enable_i``, ``reg_abort_i``
     - arrive at 30 % (input delay 833 ps)
   * - ``ej_reg``
     - ``res_prod_i``, ``jobq_busy_i``, ``jobq_abort_i``, ``rst_live_i``
     - arrive at 30 % (input delay 833 ps)
   * - ``ej_res``
     - ``reg_res_cons_i``, ``reg_res_size_i``
     - arrive at 30 % (input delay 833 ps)
   * - ``ej_prep``
     - ``own_i``
     - arrives at 30 % (input delay 833 ps)
   * - ``ej_dma``
     - ``dma_snap_req_ready_o``
     - leaves by 70 % (output delay 833 ps)
   * - ``ej_jobq``
     - ``dma_snap_req_ready_i``
     - arrives at 90 % (input delay 2,500 ps)
   * - ``ej_res``
     - ``res_ctx_ready_o``
     - leaves by 70 % (output delay 833 ps)
   * - ``ej_prep``
     - ``prep_ctx_ready_o``
     - leaves by 50 % (output delay 1,389 ps)
   * - ``ej_jobq``
     - ``prep_ctx_ready_i``
     - arrives at 70 % (input delay 1,945 ps)
   * - ``ej_spec``
     - ``res_ctx_ready_i``
     - arrives at 70 % (input delay 1,945 ps)
   * - ``ej_rot``, ``ej_jac``
     - ``rot_acc0_o``, ``rot_acc1_o``, ``jac_eig_o``
     - leave by 10 % (output delay 2,500 ps)
   * - ``ej_cov``
     - ``rot_acc0_i``, ``rot_acc1_i``
     - arrive at 30 % (input delay 833 ps)
   * - ``ej_mdl``
     - ``jac_eig_i``
     - arrives at 30 % (input delay 833 ps)

``res_ctx_ready_o`` leaves by 70 %, the arrival that ``ej_spec`` gives
``res_ctx_ready_i``, because the two ports meet on a plain wire of ``ej_top``
with no glue. The hold flag from ``ej_spec`` keeps the usual arrival at
60 %, so ``ej_res`` has 10 % of the period from the flag to its ready.
``ej_spec`` decodes the flag from the code, the arm, the y-arm size and the
ZERO_SIGNAL flag in the registers of its outgoing context. When ``ej_res``
decoded these fields itself, the path missed setup by 15 ps at WC in its
layout, with five gates and the input and output buffers in 293 ps.

The accumulators of ``ej_rot`` and the sorted eigenvalues of ``ej_jac`` leave
their flops with no logic after them and reach ``ej_cov`` and ``ej_mdl``
through wires only. Their receiving paths (the scaling tree of ``ej_cov`` and
the noise sum of ``ej_mdl``) missed their 40 % share by 120 ps and 61 ps at
synthesis, so these ports get the split of a sending end instead.

The longest chain runs from the enable flop of ``ej_reg`` through ``ej_jobq``
and ``ej_dma`` back to the buffer flags of ``ej_jobq``, and its shares add up
to 10 + 20 + 10 + 20 + 10 + 20 + 10 %. After synthesis every piece meets its
share on the ideal clock. The smallest slack is 11 ps, from
``dma_snap_req_ready_i`` into the buffer flags of ``ej_jobq``, which the clock
insertion of a layout raises by about 120 ps. The flop-to-port pieces have at
least 148 ps, which the same insertion lowers by about 120 ps. In the whole
netlist the pieces of a chain add up to at most 1,035 ps (from the producer
flop of ``ej_res`` to ``pslverr_o``, which may take 1,945 ps), well inside the
period. These figures come from the unit runs.

``syn/sta.tcl`` times the synthesized netlist of ``ej_top``, in which every
inter-unit path is complete but has no wires. Before placement the reset tree
is not buffered, so only the ``core_clock`` group (register data pins and
outputs) is reported. ``syn/sta_route.tcl`` times a routed unit with its
extracted parasitics and propagated clock, over every path group.

Synthesis results
-----------------

The figures are for the full-size design (four lanes, M up to 16) with every
array of the storage plan in macros: the matrix store and the pairing sums
of ``ej_spec`` (nine ``fakeregfile_32x46``), the calibration table, the
covariance group buffer and prep's normalized words (ten
``fakeregfile_64x64``), and the snapshot buffers (two ``fakeregfile_128x64``).
The read tracker of ``ej_dma`` and the other small
arrays stay in flip-flops.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - target
     - measured by
   * - standard-cell area, macros excluded
     - 40,055 µm², a miss (README, Known issues)
     - at most 35,000 µm²
     - ``make synth``
   * - macros
     - 21, 3,585 µm² (9 ``fakeregfile_32x46``, 742 µm², 10
       ``fakeregfile_64x64``, 2,293 µm², and 2 ``fakeregfile_128x64``,
       550 µm²)
     -
     - ``make synth``
   * - cells
     - 338,541 standard cells and 21 macros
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
     - +269 ps (``pwdata`` to ``pslverr`` through ``ej_reg``)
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
   * - ``ej_jac``
     - 65,700
     - 7,968
     -
   * - ``ej_rot``
     - 60,469
     - 7,180
     -
   * - ``ej_spec``
     - 44,617
     - 5,226
     - 1 x 32x46
   * - ``ej_esp``
     - 44,150
     - 5,131
     -
   * - ``ej_cov``
     - 37,751
     - 4,276
     - 6 x 64x64
   * - ``ej_cordic``
     - 25,634
     - 3,136
     -
   * - ``ej_prep``
     - 18,245
     - 2,128
     - 3 x 64x64
   * - ``ej_mstore``
     - 10,353
     - 1,119
     - 8 x 32x46
   * - ``ej_reg``
     - 8,065
     - 1,013
     - 1 x 64x64
   * - ``ej_mdl``
     - 7,818
     - 972
     -
   * - ``ej_jobq``
     - 5,688
     - 656
     -
   * - ``ej_dma``
     - 3,912
     - 472
     - 2 x 128x64
   * - ``ej_top`` glue with its owner multiplexers, ``ej_res`` and ``ej_rst_sync``
     - 6,139
     - 779
     -
   * - total
     - 338,541
     - 40,055
     - 21

The units add up to the totals that ``make synth`` prints, within the
rounding of ``synth_stat.txt``. The area of a
macro wrapper's tie cells is counted with its unit.

Worst paths
~~~~~~~~~~~

The worst setup path at WC that ends in each unit (``make synth``,
``synth_unit_paths.rpt``), and first the worst path of the design, which
ends at an output port (``synth_setup_paths.rpt``). Levels count the cells between start and end
point. Paths from an input port start 833 ps into the cycle.

.. list-table::
   :header-rows: 1

   * - slack (ps)
     - levels
     - start point
     - end point
   * - 269
     - 20
     - ``pwdata[0]``
     - ``pslverr`` (output)
   * - 661
     - 20
     - ``u_jac/jac_state_q[2]``
     - ``u_mstore/g_bank[0].u_ram/g_small.u_rf`` (macro)
   * - 700
     - 14
     - ``paddr[2]``
     - ``u_reg/prdata_q[1]``
   * - 741
     - 40
     - ``u_esp/u_tls/tls_sh_q[0]``
     - ``u_esp/u_tls/tls_x_q[23]``
   * - 1,079
     - 35
     - ``u_rot/g_lane[2].nshift_s3[1]``
     - ``u_rot/g_lane[2].r1_s4[0]``
   * - 1,190
     - 30
     - ``u_cov/u_group/u_group_buf/g_wide.g_tile[0].u_rf`` (macro)
     - ``u_cov/u_scale/scale_wb_val_q[45]``
   * - 1,351
     - 28
     - ``u_cordic/cor_mb_s14[5]``
     - ``u_cordic/cor_prod_x_s15[40]``
   * - 1,353
     - 31
     - ``u_jac/u_rows/aw_pair_q[1]``
     - ``u_jac/u_rows/row_piv_apq_o[185]``
   * - 1,487
     - 22
     - ``u_spec/u_pair/u_map/u_sums/g_small.u_rf`` (macro)
     - ``u_spec/u_pair/u_map/u_sums/g_small.u_rf`` (macro)
   * - 1,533
     - 24
     - ``u_mdl/mdl_index_q[1]``
     - ``u_mdl/mdl_noise_sum_q[16]``
   * - 1,618
     - 8
     - ``rvalid``
     - ``u_dma/u_trk_ram.rd_data_o[5]``
   * - 1,635
     - 20
     - ``u_jobq/check_step_q[2]``
     - ``u_jobq/reach_q[37]``
   * - 1,676
     - 24
     - ``u_spec/u_min/min_used_q[1]``
     - ``u_res/res_rec_data_o[160]``
   * - 1,793
     - 17
     - ``u_jac/jac_state_q[2]``
     - ``u_prep/u_fill/fill_step_last_q[3]``
   * - 2,271
     - 6
     - ``u_jac/jac_state_q[1]``
     - ``u_cor_mux.cor_req_z_o[0]``
   * - 2,625
     - 1
     - ``u_rst_sync.sync_q[0]``
     - ``u_rst_sync.live_o``

The CORDIC request is registered after its owner multiplexer
(``ej_top_cor_mux``), so the path from the Jacobi sequencer ends at that
register with 2,271 ps of slack. The parity trees on the write data of the
matrix store, which include the word address, add levels to the path from
the Jacobi sequencer into the store macros, which keeps 661 ps of slack. The
worst path of the design is the range check of an APB write, from ``pwdata``
through ``ej_reg`` to ``pslverr`` in the same cycle.

Layout
------

``make pnr`` runs the stock flow from synthesis to the final report once per
unit, with ``DESIGN_NAME`` set to the unit, and then ``syn/sta_route.tcl``.
``syn/pnr_report.py`` prints one line per unit from the flow's metrics and
``route_slack.txt``. A unit passes when every signal net is routed, the
router reports no DRC violation, and no setup or hold slack is negative at WC
or BC.

The units are ``ej_jac``, ``ej_esp``, ``ej_spec``, ``ej_cov``, ``ej_rot``,
``ej_cordic``, ``ej_prep``, ``ej_mstore``, ``ej_mdl``, ``ej_reg``,
``ej_jobq``, ``ej_dma`` and ``ej_res``, each with its submodules, and the
modules of ``ej_top`` itself: the owner multiplexers ``ej_top_rot_mux``,
``ej_top_ms_mux`` and ``ej_top_cor_mux`` and the reset synchronizer
``ej_rst_sync``. ``ej_top`` holds nothing else but instances and wires, so
every cell of the design is in one of these layouts. The wires between them
are not timed after placement. Those paths are timed only in ``make synth``,
without wires.

A multiplexer run takes its inputs at 40 % of the period, the departure of a
sending unit, and its outputs leave by 60 %, the arrival at a receiving unit,
so that it is held to the glue's share. The owner bits arrive at 10 %, as the
units send them. Two of the multiplexers have no clock, so their runs are
timed against a virtual clock of the same period. ``ej_rst_sync`` takes the
reset of the block as a bus input, and its copy of the last synchronizer
stage (``live_o``) leaves by 30 %, the arrival that ``ej_reg`` gives
``rst_live_i``. The multiplexers are a few gates per port bit, so their dies
are sized by their pins (3,492 on ``ej_top_rot_mux``, 1,662 on
``ej_top_ms_mux``) at a utilization of 4 % and 6 %, and ``ej_rst_sync`` gets
a die of 12 µm by 12 µm because a core sized by utilization is too small for
the power grid.

``ej_rot`` and ``ej_jac`` are above the 40,000 cells at which one layout fits
the machine (63,992 and 62,335 cells when synthesized alone at full size).
Each has a module parameter that sets its size, and ``syn/config.mk`` passes
a reduced value to the unit run through ``VERILOG_TOP_PARAMS``. ``ej_top``
leaves both parameters at their defaults, which give the same logic as the
full-size design.

.. list-table::
   :header-rows: 1

   * - unit
     - parameter
     - full size
     - layout size
     - cells at layout size
     - simulated by
   * - ``ej_rot``
     - ``LANES``
     - 4
     - 2
     - 33,191
     - ``make test-rot-layout``
   * - ``ej_jac``
     - ``M_MAX``
     - 16
     - 8
     - 34,423 (``ej_jac_rows`` 23,360)
     - ``make test-jac-layout``

The lanes of ``ej_rot`` are identical, so two lanes have the paths of four,
except that the saturation count adds four flags per request instead of eight.
At ``M_MAX`` = 8 a row of ``ej_jac`` fits in one store line, so its row
buffers, crossbars and pivot tables hold half as many elements and the logic
for rows that span both halves of a line is removed. Its multiplexers are one
level shallower than at full size, so the slack of this layout is optimistic
for the full unit. At this size the unit takes jobs up to M = 8 only.
``make test-jac-layout`` runs the testbench of ``make test-jac`` with its
full-size jobs at M = 8 and counts the 16 jobs above M = 8 without running
them.

The cell counts are from ``synth_stat.txt`` of the flow's synthesis step, run
on its own with ``EJ_UNIT`` set to the unit.

The table gives the line that ``syn/pnr_report.py`` printed for each layout
of ``make pnr``. The cells include the buffers, tap and filler cells of the
layout. The lines marked "this tree" were laid out from the present sources,
and the others at the release or commit that the last column names.

.. list-table::
   :header-rows: 1

   * - unit
     - size
     - cells
     - area (µm²)
     - util.
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - DRC
     - routed
     - result
     - run
   * - ``ej_jac``
     - M up to 8
     - 42,577
     - 5,043
     - 43 %
     - +45 / +172
     - +21 / +17
     - 0
     - yes
     - pass
     - this tree
   * - ``ej_esp``
     - full
     - 48,437
     - 5,404
     - 42 %
     - +40 / +174
     - +35 / +22
     - 0
     - yes
     - pass
     - this tree
   * - ``ej_spec``
     - full
     - 48,273
     - 5,536
     - 43 %
     - +54 / +182
     - +59 / +35
     - 0
     - yes
     - pass
     - this tree
   * - ``ej_cov``
     - full
     - 42,194
     - 4,610
     - 42 %
     - +97 / +197
     - +46 / +22
     - 0
     - yes
     - pass
     - 97a68d4
   * - ``ej_rot``
     - 2 lanes
     - 31,189
     - 3,699
     - 56 %
     - +55 / +178
     - +26 / +19
     - 0
     - yes
     - pass
     - release 1.2
   * - ``ej_cordic``
     - full
     - 26,078
     - 3,165
     - 41 %
     - +33 / +619
     - +33 / +21
     - 0
     - yes
     - pass
     - release 1.2
   * - ``ej_prep``
     - full
     - 23,677
     - 2,514
     - 23 %
     - +14 / +156
     - +64 / +20
     - 0
     - yes
     - pass
     - f081df9
   * - ``ej_mstore``
     - full
     - 11,538
     - 1,185
     - 57 %
     - +106 / +589
     - +33 / +22
     - 0
     - yes
     - pass
     - this tree
   * - ``ej_mdl``
     - full
     - 10,337
     - 1,123
     - 23 %
     - +66 / +185
     - +32 / +20
     - 0
     - yes
     - pass
     - this tree
   * - ``ej_reg``
     - full
     - 9,489
     - 1,051
     - 61 %
     - +80 / +188
     - +35 / +17
     - 0
     - yes
     - pass
     - this tree
   * - ``ej_jobq``
     - full
     - 6,568
     - 696
     - 60 %
     - +18 / +157
     - +32 / +25
     - 0
     - yes
     - pass
     - this tree
   * - ``ej_dma``
     - full
     - 5,772
     - 601
     - 63 %
     - +164 / +225
     - +22 / +14
     - 0
     - yes
     - pass
     - this tree
   * - ``ej_res``
     - full
     - 4,139
     - 422
     - 25 %
     - +87 / +192
     - +23 / +22
     - 0
     - yes
     - pass
     - this tree
   * - ``ej_top_rot_mux``
     - full
     - 6,620
     - 533
     - 8 %
     - +239 / +402
     - +90 / +44
     - 0
     - yes
     - pass
     - this tree
   * - ``ej_top_ms_mux``
     - full
     - 2,460
     - 206
     - 14 %
     - +411 / +488
     - +66 / +33
     - 0
     - yes
     - pass
     - this tree
   * - ``ej_top_cor_mux``
     - full
     - 716
     - 74
     - 47 %
     - +1529 / +1606
     - +35 / +27
     - 0
     - yes
     - pass
     - this tree
   * - ``ej_rst_sync``
     - full
     - 77
     - 4
     - 6 %
     - +681 / +765
     - +30 / +22
     - 0
     - yes
     - pass
     - this tree

The units built around wide arithmetic (``ej_jac``, ``ej_esp``, ``ej_spec``
and ``ej_cordic``) are placed at 40 % with a density of 0.50 and a free site
on each side of a cell. ``ej_esp`` also needs the larger die for its 4,223
ports, which did not fit the perimeter of a die at 55 %. At 0.60 the detailed routing of ``ej_jac`` still had
about 3,500 violations after two iterations, most of them end-of-line
keep-outs on M2 between the pins of neighbouring cells. With the wider
spacing its detailed routing ended with no violation. ``ej_prep`` has 3,318
ports, which need a die perimeter of 319 µm where the die at 55 % has 262 µm,
so it is placed at 20 %. There its global routing first ended with an
overflow of 6 with the platform's 25 % capacity reduction, which
``syn/fastroute.tcl`` lowers to 20 % for this unit, and after routing one
write-data bit of its macros missed hold by 6 ps at BC with a repair margin
of 20 ps, so its margin is 40 ps. ``ej_spec`` writes its pairing macros from
flops through one gate, and with the margin of 20 ps one such bit missed hold
by 8 ps at BC after routing. With 40 ps its hold slack at BC is +34.8 ps.

The worst setup path of ``ej_jobq`` (+18 ps at WC, +157 ps at BC) runs from
``dma_snap_req_ready_i``, which arrives at 90 % of the period, through its
input buffer and five gates into the count of issued snapshot requests
``issued_q``.

The two snapshot buffers of ``ej_dma`` are ``fakeregfile_128x64`` macros.
With them its global routing at 55 % ended with an overflow of 1 on M6 at the
platform's 25 % capacity reduction, so ``ej_dma`` takes the 20 % of
``ej_prep``.

The group buffer of ``ej_cov`` is six ``fakeregfile_64x64`` macros. A word is
read one cycle before the last result of its group arrives and written back in
the result cycle with the lane sums of ``rot_acc0_i`` and ``rot_acc1_i``
added, so the write data come from those input ports through one adder. The
macros have a hold time of 50 ps, and the minimum input delay is 20 ps after
the clock at the reference flop. Clock tree synthesis balances the macro clock
pins against the average flop. With the platform's liberty the macro clocks
arrived at 191 to 259 ps at BC, up to 49 ps after the reference flop
(210 ps), and the hold repair of clock tree synthesis inserted 898 buffers.
431 of them delayed the group buffer write data (on ``rot_acc0_i``,
``rot_acc1_i`` and the adder outputs) and 465 the inputs ``prep_snap_i`` and
``prep_ctx_i``, which go straight into flops.

``ej_cov`` is therefore laid out with a copy of the macro liberty that
``syn/macro_lib.py`` writes with a clock tree path of 150 ps on ``rclk`` and
``wclk``. Clock tree synthesis subtracts the path when it balances the macros,
so they are clocked about 150 ps before the average flop at WC. At BC the
macro clocks then arrive at 181 to 237 ps against 240 ps at the reference flop
and 237 to 266 ps at the other flops. Static timing does not add the path to
the clock arrival, because the liberty does not mark the cell as a macro. The
hold repair then inserted 649 buffers, 12 of them on the write data and 634
on ``prep_snap_i`` and ``prep_ctx_i``, whose flops are clocked up to 26 ps
after the reference flop. ``ej_cov`` keeps 40 % and a density of 0.60,
the only setting at which the clock tree synthesis of the earlier group buffer,
which needed 1,206 hold buffers, found room for them beside the macros.

The path from ``jac_ctx_ready_i`` through ``ej_cov`` to ``cov_inject_done_o``,
which failed the layout of release 1.1 with -674 ps after global routing, is
now registered, and ``make feedthrough`` finds no path through ``ej_cov``. In
the layout of commit 97a68d4 clock tree synthesis inserted 628 hold buffers, and
the detailed routing took 60 minutes with a peak of 13.6 GB alone on the
machine.

Gate-level check
----------------

``dv/gls/gls_tb.v`` is a plain Verilog testbench for Icarus Verilog. It drives
the registers over APB, serves the AXI master from a simple memory without
wait states, and runs three jobs from the normal ring with the configuration
of ``cfg_default.hex`` and ``Y_ARM`` set to 8:

.. list-table::
   :header-rows: 1

   * - slot
     - job
     - snapshots
   * - 0
     - job 0 of ``dv/tests/cases/smoke_m4.hex`` (M = 4, L = 4, one source)
     - one, at 0x2000
   * - 1
     - job 5 of the same file (M = 4, L = 4, automatic K)
     - two, NX = 1 and STRIDE = -512, so snapshot 0 (that of job 5) is at
       0x4200 and snapshot 1 (that of job 0) at 0x4000
   * - 2
     - job 0 of ``dv/tests/cases/gls_2d.hex``, a 2-D job on the L-shaped
       subarray with L = ``LY`` = 8 and M = ``MY`` = 6, two sources at
       (u, v) = (-0.4, 0.35) and (0.3, -0.25), K given as 2, 64 bins on
       each arm
     - one of 15 channels, at 0x6000

``dv/gls/job.py`` writes the memory image and the register writes of these
jobs and takes their expected records from the C model (``ej_model_cli``).
Each ``--job`` names one job of the case file, or a comma-separated list of
jobs whose snapshots, in that order, form one job with the descriptor fields
of the first. A ``--job`` of the form ``FILE:LIST`` takes its jobs from the
case file ``FILE`` instead. A case job with ``MY`` set gives a 2-D
descriptor, and the ``LY`` it was drawn for is written to ``Y_ARM`` before
the engine is enabled and given to the model with the configuration of every
job; a 1-D job does not read it, and the records of jobs 0 and 1 are those of
the run without the 2-D job. ``gls_2d.hex`` is written by
``dv/scen/gen_2d.py`` with a random generator of its own, so that the other
2-D sets keep their draws. The model finds both sources in the 2-D job, at
(-0.4012, 0.3493) and (0.3015, -0.2496). The testbench reads ``ID`` first
and checks that it holds 0x454A0102. Every flip-flop and macro word starts
unknown. The reset is held for 8 cycles, and from 4 cycles after its release
on, ``pready``,
``pslverr``, ``irq`` and every AXI valid and ready output must be known in
every cycle. ``COAL_COUNT`` is set to the number of jobs, so the interrupt
rises when the last record is written. The test passes when the interrupt
rises within 10,000 cycles of the doorbell (``+limit`` changes this),
``RES_PROD`` reads the number of jobs and every 64-byte record equals the
model's. The testbench prints the cycle at which each write burst completes,
counted from time zero.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - run time
     - measured by
   * - RTL, flip-flop arrays
     - pass, records written in cycles 782, 1,752 and 5,195 (722, 1,692 and
       5,135 cycles after the doorbell), interrupt 5,140 cycles after the
       doorbell
     - 5 s
     - ``make gls-rtl-flops``
   * - RTL, macro models
     - pass, records written in cycles 782, 1,752 and 5,195 (722, 1,692 and
       5,135 cycles after the doorbell), interrupt 5,140 cycles after the
       doorbell
     - 5 s
     - ``make gls-rtl``
   * - netlist of ``make synth``
     - fail, records written in cycles 782, 1,752 and 5,195, interrupt 5,140
       cycles after the doorbell, records 1 and 2 equal to the model, record
       0 with two unknown digits in the low half of its first angle (X91X
       against 0x9919)
     - 790 s
     - ``make gls``

The record of the 2-D job is written 3,443 cycles after the second.

The netlist is run with the RVT cell models and ``empty.v`` of the platform
and the project's macro models.

Every control output of ``ej_top`` (``pready``, ``pslverr``, ``irq`` and the
AXI valids, readies, IDs, lengths, sizes and bursts) is known from the fourth
cycle after reset. The AXI addresses, ``awcache``, ``awprot``, ``arcache``,
``arprot``, ``wdata`` and the low bits of ``arlen`` come from payload
registers of ``ej_dma`` without reset and are unknown until their first
transfer, while their valid is low. ``prdata`` is unknown for four cycles
after reset, while ``psel`` is low.

Before the group buffer of ``ej_cov`` had its zero word, the check failed in
the first job. The capture of the first snapshot adds nothing to the word it
reads, but it read no word, so the macro model returned unknown data. The
synthesized adder computed one sum bit as the product of a data bit and its
inverse over two cells, which is zero but unknown in the gate models, so
that bit was written unknown. The unknown A codes reached the parity report
of the store, the Jacobi state and from cycle 211 ``awvalid``, ``wvalid`` and
``bready``. The capture now reads word 31, which is written with zero in
reset, whenever no other read uses the port. A netlist of the tree before
that change still fails the check in the same way.

Before the projection sum ``spec_proj_q`` of ``ej_spec`` had a reset, the
netlist drove ``awvalid``, ``wvalid`` and ``bready`` unknown from cycle 724.
The first request of a bin replaces that sum without reading it, but the
synthesized adder selects on the old value between two inputs that are then
equal, and the gate models pass the unknown power-up value on to the lane 2
operands, the kept minima of ``ej_spec_min`` and the peak count that steps the
state machine of ``ej_spec``. No power-up value can change a result, so the
reset only removes this pessimism of the gate models.
