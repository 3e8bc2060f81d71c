# worst slack of each corner, which the flow's metrics give only as the worst of all corners
set figures [open $::env(REPORTS_DIR)/6_pnr_figures.rpt w]
foreach corner $::env(CORNERS) {
  puts $figures "setup_slack $corner [worst_slack -max -corner $corner]"
  puts $figures "hold_slack $corner [worst_slack -min -corner $corner]"
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "unrouted_nets $unrouted"
close $figures
