source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

# data pins only (core_clock group), because the reset tree is not buffered
# before placement
set endpoints [concat [all_registers -data_pins] [all_outputs]]

report_checks -path_delay max -scenes WC -path_group core_clock -to $endpoints \
  -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout} \
  > $::env(REPORTS_DIR)/synth_setup_paths.rpt
report_checks -path_delay max -scenes WC -path_group core_clock -to $endpoints \
  -group_path_count 1000000 -endpoint_path_count 1 -format end \
  > $::env(REPORTS_DIR)/synth_setup_endpoints.rpt
report_checks -path_delay min -scenes BC -path_group core_clock -to $endpoints \
  -group_path_count 20 -format end > $::env(REPORTS_DIR)/synth_hold_endpoints.rpt

# worst slack of each check
set summary [open $::env(REPORTS_DIR)/synth_slack.txt w]
foreach {check scene} {max WC min BC} {
  set worst none
  foreach path [find_timing_paths -path_delay $check -scenes $scene -path_group core_clock \
                  -to $endpoints] {
    set slack [get_property $path slack]
    if { $worst == "none" || $slack < $worst } {
      set worst $slack
    }
  }
  puts $summary "$check $scene $worst"
}
close $summary

# worst path into each unit
set unit_pins [dict create]
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set unit [lindex [split [lindex [split $name /] 0] .] 0]
  if { ![string match u_* $unit] } {
    set unit ej_top
  }
  dict lappend unit_pins $unit $pin
}
set unit_report $::env(REPORTS_DIR)/synth_unit_paths.rpt
close [open $unit_report w]
foreach unit [lsort [dict keys $unit_pins]] {
  report_checks -path_delay max -scenes WC -path_group core_clock \
    -to [dict get $unit_pins $unit] >> $unit_report
}
