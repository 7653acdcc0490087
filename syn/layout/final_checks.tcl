# Sign-off figures of the routed design at each corner, and the nets left unrouted.

# CORNER REPORTS
foreach corner {WC BC} {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 10 \
      -endpoint_path_count 1 -format end -digits 2 > $::env(REPORTS_DIR)/6_${corner}_${delay}.rpt
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -format full -digits 2 > $::env(REPORTS_DIR)/6_${corner}_${delay}_path.rpt
  }
}

# ROUTING
# A net with two or more pins and no wire is counted as unrouted.
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
set report [open $::env(REPORTS_DIR)/6_routing.rpt w]
puts $report "routed nets $routed"
puts $report "unrouted nets $unrouted"
close $report
