set out $::env(SYN_OUT)
set here [file dirname [info script]]
set top [expr {[info exists ::env(SYN_TOP)] ? $::env(SYN_TOP) : "cj_dfr"}]

foreach lib [concat $::env(SYN_CELL_LIBS) $::env(SYN_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc $here/cj_dfr.sdc

# Data pins only before placement, so recovery and removal at the asynchronous resets are left out
set sta_recovery_removal_checks_enabled 0

set report $out/timing.rpt
set file [open $report w]
puts $file "== unclocked"
close $file
check_setup -verbose -no_clock >> $report
set file [open $report a]
puts $file "== wns"
close $file
report_wns -max -digits 0 >> $report
set file [open $report a]
puts $file "== tns"
close $file
report_tns -max -digits 0 >> $report
set file [open $report a]
puts $file "== counts"
puts $file "endpoints [sta::endpoint_count]"
puts $file "failing [sta::endpoint_violation_count max]"
puts $file "== endpoints"
close $file
report_checks -path_delay max -group_path_count 400 -endpoint_path_count 1 -format end -digits 0 >> $report
set file [open $report a]
puts $file "== paths"
close $file
report_checks -path_delay max -group_path_count 400 -endpoint_path_count 1 -format full -fields {fanout} \
  -digits 0 >> $report
set file [open $report a]
puts $file "== end"
close $file
