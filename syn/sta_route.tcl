source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
}
set_propagated_clock [all_clocks]

# worst setup and hold slack at each corner over every path group
set summary [open $::env(REPORTS_DIR)/route_slack.txt w]
set paths_report $::env(REPORTS_DIR)/route_paths.rpt
close [open $paths_report w]
foreach scene {WC BC} {
  foreach check {max min} {
    set worst none
    foreach path [find_timing_paths -path_delay $check -scenes $scene] {
      set slack [get_property $path slack]
      if { $worst == "none" || $slack < $worst } {
        set worst $slack
      }
    }
    puts $summary "$check $scene $worst"
    report_checks -path_delay $check -scenes $scene >> $paths_report
  }
}
close $summary

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] != "SIGNAL" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
set summary [open $::env(REPORTS_DIR)/route_slack.txt a]
puts $summary "unrouted nets $unrouted"
close $summary
