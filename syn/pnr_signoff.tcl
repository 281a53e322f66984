# Slack per corner and unrouted nets of the final layout
set report [open $::env(REPORTS_DIR)/6_nbf_signoff.rpt w]

foreach corner $::env(CORNERS) {
  puts $report [format "setup_wns %s %.4f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold_wns %s %.4f" $corner [worst_slack -min -corner $corner]]
}

# A signal net with two or more pins and no wire was left unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
close $report
