set clk_period 2778

# the owner multiplexers of ej_top have no clock port, so their layouts are
# timed against a virtual clock
if { [llength [get_ports -quiet clk]] > 0 } {
  create_clock -name core_clock -period $clk_period [get_ports clk]
  set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports clk]]
} else {
  create_clock -name core_clock -period $clk_period
  set data_inputs [all_inputs]
}
set data_outputs [all_outputs]

# In a unit layout every port delay is taken from the clock at one of the
# unit's own flops rather than from the ideal edge. The neighbouring units and
# the bus agents sit on the same balanced tree, so their flops see the same
# insertion delay. Against the ideal edge the unit's own tree delay (90 to
# 390 ps after clock tree synthesis) turns into a hold requirement on every
# input, and the hold repair ran out of buffers on ej_res, ej_dma and ej_cov.
# Before clock tree synthesis the reference pin sees the ideal edge.
set port_reference [list -clock core_clock]
if { $::env(DESIGN_NAME) != "ej_top" } {
  set clock_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend clock_pins [get_full_name $pin]
  }
  if { [llength $clock_pins] > 0 } {
    lappend port_reference -reference_pin [get_pins [lindex [lsort $clock_pins] 0]]
  }
}

# bus ports: 30 percent of the period outside the block, 20 ps hold margin
set bus_share 0.3
if { $::env(DESIGN_NAME) == "ej_top" } {
  set bus_inputs $data_inputs
  set bus_outputs $data_outputs
} else {
  # the APB ports by name, because a pattern such as p*_i also takes every prep_ port
  set bus_inputs [get_ports -quiet {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i axi_*_i rst_n_i}]
  set bus_outputs [get_ports -quiet {prdata_o pready_o pslverr_o irq_o axi_*_o}]
}
if { [llength $bus_inputs] > 0 } {
  set_input_delay -max [expr $clk_period * $bus_share] {*}$port_reference $bus_inputs
  set_input_delay -min 20 {*}$port_reference $bus_inputs
}
if { [llength $bus_outputs] > 0 } {
  set_output_delay -max [expr $clk_period * $bus_share] {*}$port_reference $bus_outputs
  set_output_delay -min -20 {*}$port_reference $bus_outputs
}

# Ports between units split the period: 40 percent to the sending unit, 20 to
# the owner multiplexers of ej_top and 40 to the receiving unit, so that a path
# between two unit layouts closes at the block clock. The wires between units
# are not in either share.
set send_share 0.4
set glue_share 0.2
set unit_inputs [delete_from_list $data_inputs $bus_inputs]
set unit_outputs [delete_from_list $data_outputs $bus_outputs]
if { [llength $unit_inputs] > 0 } {
  set_input_delay -max [expr $clk_period * ($send_share + $glue_share)] {*}$port_reference $unit_inputs
  set_input_delay -min 20 {*}$port_reference $unit_inputs
}
if { [llength $unit_outputs] > 0 } {
  set_output_delay -max [expr $clk_period * (1 - $send_share)] {*}$port_reference $unit_outputs
  set_output_delay -min -20 {*}$port_reference $unit_outputs
}

# The owner multiplexers of ej_top are laid out like a unit, with the glue
# share as their own. Their inputs arrive at 40 percent from the sending
# units, and their outputs leave by 60 percent to the receiving units.
if { [lsearch -exact {ej_top_rot_mux ej_top_ms_mux ej_top_cor_mux} $::env(DESIGN_NAME)] >= 0 } {
  set_input_delay -max [expr $clk_period * $send_share] {*}$port_reference $unit_inputs
  set_output_delay -max [expr $clk_period * (1 - $send_share - $glue_share)] \
    {*}$port_reference $unit_outputs
}

# Feed-through paths. Each path below runs from an input port to an output port
# of a unit without a flop, because its same-cycle behaviour is specified, so
# the period is split along the whole path. make feedthrough lists every such
# path of the units. The sending ends are flops behind a gate or two and get
# 10 percent, every glue hop keeps its 20 percent, and the rest goes to the
# unit that the path passes through and to the receiving unit. Each value is
# the arrival of an input or the departure of an output as a fraction of the
# period.
#   reg_enable_i, reg_abort_i to jobq_desc_req_valid_o, and reg_abort_i to
#     jobq_snap_req_valid_o: no descriptor is accepted after the cycle in
#     which a write of ENABLE as 0 or of ABORT completes, and no snapshot
#     request after the cycle in which a write of ABORT completes.
#   jobq_desc_req_valid_i to dma_snap_req_ready_o: a descriptor request takes
#     the AR register ahead of a snapshot request of the same cycle.
#   res_prod_i to pslverr_o: the range check of a RES_CONS write uses the
#     producer index of the cycle in which the write completes.
#   jobq_busy_i, jobq_abort_i to pslverr_o: a configuration write in the
#     cycle after the last descriptor accepted before ENABLE cleared must
#     already be refused.
#   reg_res_cons_i, reg_res_size_i to res_ctx_ready_o: freed result slots are
#     seen from the cycle after the RES_CONS write.
#   spec_ctx_hold_i to res_ctx_ready_o: the held arm 0 of a 2-D job is taken
#     without ring space and past a record write in progress, so ready depends
#     on the hold flag offered with the context. The flag keeps the usual
#     arrival, and ready leaves by 70 percent, the arrival that ej_spec gives
#     res_ctx_ready_i, because the two ports meet on a plain wire of ej_top
#     with no glue.
#   own_i to prep_ctx_ready_o: prep takes a job in the cycle in which the chain
#     becomes free, and the fetch timing of later descriptors follows from it.
#   rst_live_i to pready_o, pslverr_o, prdata_o: the APB response is held at 0
#     in reset, and an access held over reset completes in the first cycle
#     after it.
# The APB paths of ej_reg (psel_i, penable_i, pwrite_i, paddr_i to pready_o and
# pslverr_o, pstrb_i and pwdata_i to pslverr_o) keep the bus delays, which let
# them arrive at 30 percent and leave by 70. An access completes without wait
# states, and a refused write has pslverr high in that cycle.
# Two inputs come straight from flops of the sending unit with no glue
# logic but a wire, so they arrive at 30 percent like the sending ends above
# and leave their long receiving paths the rest: rot_acc0_i and rot_acc1_i
# (the accumulators of ej_rot, into the scaling tree of ej_cov) and jac_eig_i
# (the sorted eigenvalues of ej_jac, into the noise sum of ej_mdl).
set feed_arrivals {
  ej_jobq {reg_enable_i 0.3 reg_abort_i 0.3 dma_snap_req_ready_i 0.9 prep_ctx_ready_i 0.7}
  ej_prep {own_i 0.3}
  ej_reg {res_prod_i 0.3 jobq_busy_i 0.3 jobq_abort_i 0.3 rst_live_i 0.3}
  ej_res {reg_res_cons_i 0.3 reg_res_size_i 0.3}
  ej_spec {res_ctx_ready_i 0.7}
  ej_cov {rot_acc0_i 0.3 rot_acc1_i 0.3}
  ej_mdl {jac_eig_i 0.3}
  ej_top_rot_mux {own_i 0.1}
  ej_top_ms_mux {own_i 0.1}
  ej_top_cor_mux {own_i 0.1}
}
set feed_departures {
  ej_reg {reg_enable_o 0.1 reg_abort_o 0.1 reg_res_cons_o 0.1 reg_res_size_o 0.1}
  ej_jobq {jobq_busy_o 0.1 jobq_abort_o 0.1}
  ej_dma {dma_snap_req_ready_o 0.7}
  ej_res {res_prod_o 0.1 res_ctx_ready_o 0.7}
  ej_prep {prep_own_o 0.1 prep_ctx_ready_o 0.5}
  ej_cov {cov_own_o 0.1}
  ej_jac {jac_own_o 0.1 jac_eig_o 0.1}
  ej_rot {rot_acc0_o 0.1 rot_acc1_o 0.1}
  ej_mdl {mdl_own_o 0.1}
  ej_spec {spec_own_o 0.1}
  ej_esp {esp_own_o 0.1}
  ej_rst_sync {live_o 0.3}
}
if { [dict exists $feed_arrivals $::env(DESIGN_NAME)] } {
  dict for {port share} [dict get $feed_arrivals $::env(DESIGN_NAME)] {
    set_input_delay -max [expr $clk_period * $share] {*}$port_reference [get_ports $port]
  }
}
if { [dict exists $feed_departures $::env(DESIGN_NAME)] } {
  dict for {port share} [dict get $feed_departures $::env(DESIGN_NAME)] {
    set_output_delay -max [expr $clk_period * (1 - $share)] {*}$port_reference [get_ports $port]
  }
}
