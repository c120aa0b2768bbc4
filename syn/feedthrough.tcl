set unit $::env(EJ_UNIT)
set report $::env(EJ_REPORT)
set params {}
foreach {name value} $::env(EJ_PARAMS) {
  lappend params -G $name=$value
}

# the macros are cells without contents, as in synthesis
yosys read_verilog -lib dv/macros/fakeregfile_32x46.v dv/macros/fakeregfile_64x64.v \
  dv/macros/fakeregfile_128x64.v
yosys read_slang -D EJ_RAM_MACRO -f rtl/ej_top.f --top $unit {*}$params
yosys hierarchy -check -top $unit
yosys tee -q -o $report.ports select -list i:*

# Cells off every path from an input to an output are removed first at word
# level and again at bit level, which keeps the run short. The cones at word
# level include those at bit level.
yosys proc
yosys flatten
yosys memory
yosys select -set through i:* %coe* o:* %cie* %i
yosys delete t:* @through %d
yosys techmap
yosys opt -fast
yosys splitnets -ports -format @
yosys select -set through i:* %coe* o:* %cie* %i
yosys delete t:* @through %d

# output cone of each input port through combinational cells only, so flops
# and macros end it
set reached [dict create]
set file [open $report.ports]
foreach line [split [read $file] \n] {
  if { $line == "" } {
    continue
  }
  set port [lindex [split $line /] 1]
  yosys tee -q -o $report.cone select -list w:$port w:$port@* %u %coe* o:* %i
  set cone [open $report.cone]
  set outputs {}
  foreach bit [split [read $cone] \n] {
    if { $bit != "" } {
      lappend outputs [lindex [split [lindex [split $bit /] 1] @] 0]
    }
  }
  close $cone
  if { [llength $outputs] > 0 } {
    dict lappend reached [lsort -unique $outputs] $port
  }
}
close $file

# inputs that reach the same outputs on one line
set file [open $report w]
if { [dict size $reached] == 0 } {
  puts $file "$unit none"
}
dict for {outputs inputs} $reached {
  puts $file "$unit [join $inputs ,] -> [join $outputs ,]"
}
close $file
file delete $report.ports $report.cone
