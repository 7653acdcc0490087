# Repair hold on the extracted wires of the routed design, and route what the repair touched.

# Hold slack that the repair aims for, in ps, and the most repair rounds. The
# margin covers the fill cells and the small changes of the final extraction.
set routed_hold_margin 5
set routed_hold_rounds 3

proc extract_routed_wires {} {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef $::env(RESULTS_DIR)/5_2_route_hold.spef
  write_spef $spef
  read_spef $spef
  file delete $spef
}

proc report_routed_hold {label} {
  set slacks {}
  foreach corner {WC BC} {
    set setup [worst_slack -max -corner $corner]
    set hold [worst_slack -min -corner $corner]
    lappend slacks $hold
    puts [format "Routed %s %s: setup %.1f ps, hold %.1f ps" $label $corner $setup $hold]
  }
  return [tcl::mathfunc::min {*}$slacks]
}

# REPAIR ROUNDS
set_propagated_clock [all_clocks]
for {set round 1} {$round <= $routed_hold_rounds} {incr round} {
  extract_routed_wires
  if {[report_routed_hold "before round $round"] >= 0} {
    break
  }

  global_route -start_incremental
  repair_timing -hold -hold_margin $routed_hold_margin -verbose
  detailed_placement
  check_placement -verbose
  global_route -end_incremental
  detailed_route {*}$::all_args
}

# RESULT
if {$round > $routed_hold_rounds} {
  extract_routed_wires
  report_routed_hold "after $routed_hold_rounds rounds"
}
