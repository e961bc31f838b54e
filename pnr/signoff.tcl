# worst slack per corner and unrouted nets, read by check_reports.py
set report $::env(REPORTS_DIR)/6_signoff.rpt
close [open $report w]

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set out [open $report a]
    puts $out "corner $corner $delay"
    close $out
    report_checks -path_delay $delay -corner $corner -format slack_only -digits 2 >> $report
  }
}

set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] ne "SIGNAL" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
set out [open $report a]
puts $out "signal nets $signal_nets"
puts $out "unrouted nets $unrouted"
close $out

# clock tree depth per corner, which the port delays count from
set latency $::env(REPORTS_DIR)/6_clock_latency.rpt
close [open $latency w]
foreach corner $::env(CORNERS) {
  set out [open $latency a]
  puts $out "corner $corner"
  close $out
  report_clock_latency -corner $corner -digits 1 >> $latency
}
