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

# Endpoints of one register or port bus form a kind. We list the worst slack and the failing
# count of every kind and the worst path of the worst kinds, so that one wide failing bus does
# not fill the report on its own.
set worst [dict create]
set failing [dict create]
set total 0
foreach pin [sta::endpoints] {
  set slack [sta::endpoint_slack $pin core_clock max]
  if {$slack > 1e20} {
    continue
  }
  incr total
  regsub {/[^/\[\]]+$} [get_full_name $pin] {} kind
  regsub {_[A-Za-z0-9]+x[0-9]+(p[0-9]+)?_ASAP7.*$} $kind {} kind
  regsub -all {\[[0-9]+\]} $kind {[*]} kind
  if {![dict exists $worst $kind] || $slack < [lindex [dict get $worst $kind] 0]} {
    dict set worst $kind [list $slack $pin]
  }
  dict incr failing $kind [expr {$slack < 0}]
}
set kinds [lsort -real -index 1 [lmap {kind entry} $worst {list $kind [lindex $entry 0]}]]

set file [open $report a]
puts $file "== counts"
puts $file "endpoints $total"
puts $file "failing [sta::endpoint_violation_count max]"
puts $file "== kinds"
foreach item $kinds {
  lassign $item kind slack
  puts $file [format "%.0f %d %s" $slack [dict get $failing $kind] $kind]
}
puts $file "== paths"
close $file
foreach item [lrange $kinds 0 59] {
  set kind [lindex $item 0]
  set file [open $report a]
  puts $file "kind $kind"
  close $file
  report_checks -path_delay max -to [lindex [dict get $worst $kind] 1] -format full -fields {fanout} \
    -digits 0 >> $report
}
set file [open $report a]
puts $file "== end"
close $file
