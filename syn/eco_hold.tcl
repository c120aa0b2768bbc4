source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
}
set_propagated_clock [all_clocks]
if { [env_var_exists_and_non_empty DONT_USE_CELLS] } {
  set_dont_use $::env(DONT_USE_CELLS)
}

proc report_corner_slack { when } {
  foreach scene {WC BC} {
    foreach check {max min} {
      set worst none
      foreach path [find_timing_paths -path_delay $check -scenes $scene] {
        set slack [get_property $path slack]
        if { $worst == "none" || $slack < $worst } {
          set worst $slack
        }
      }
      puts "eco $when $check $scene $worst"
    }
  }
  puts "eco $when hold violations [sta::endpoint_violation_count min]"
}

report_corner_slack before

# hold buffers need free sites, and the filler cells are placed again after routing
remove_fillers

set_placement_padding -global \
  -left $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT) \
  -right $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT)

log_cmd repair_timing -hold -hold_margin $::env(ECO_HOLD_MARGIN) -verbose

log_cmd global_route -start_incremental
log_cmd detailed_placement
check_placement -verbose
log_cmd global_route -end_incremental \
  -congestion_report_file $::env(REPORTS_DIR)/congestion_eco_hold.rpt

report_corner_slack repaired

# The flow's detailed route keeps the design loaded here. Nets that kept
# their wires are left alone in its first iterations, so only the new and
# moved nets are routed before the usual repair of violations.
source $::env(SCRIPTS_DIR)/detail_route.tcl
