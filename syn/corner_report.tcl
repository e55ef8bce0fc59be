# Worst slack at each corner and the count of unrouted nets, for the layout table
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  puts $report "$corner setup [format %.2f [worst_slack -max -corner $corner]]"
  puts $report "$corner hold [format %.2f [worst_slack -min -corner $corner]]"
}

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report
