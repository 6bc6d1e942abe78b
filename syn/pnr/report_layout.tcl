set report $::env(REPORTS_DIR)/6_layout.rpt
set handle [open $report w]

# the final report reads the extracted parasitics only when extraction ran
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef] && [file size $spef] > 0 && [env_var_exists_and_non_empty RCX_RULES]} {
  puts $handle "parasitics extracted"
} else {
  puts $handle "parasitics estimated"
}
close $handle

# worst slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set handle [open $report a]
    puts $handle "corner $corner $check"
    close $handle
    report_checks -path_delay $delay -corner $corner -format slack_only -digits 3 >> $report
  }
}

# signal nets with two or more pins and no wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}

set handle [open $report a]
puts $handle "signal nets $signal_nets"
puts $handle "unrouted nets $unrouted_nets"
close $handle
