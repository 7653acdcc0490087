# Time the ports against the clock tree at each corner, then repair and report as the clock tree stage would have.

# REFERENCE CLOCK PIN
# The register whose latest clock arrival is nearest the mean of all clock pins
# stands for the registers on the far side of every port.
# The clock pins of hardened blocks are left out, because each arrives earlier
# than the block's own registers by the insertion delay inside the block.
set block_masters {}
if {[info exists ::env(PNR_BLOCK_MODULES)]} {
  set block_masters $::env(PNR_BLOCK_MODULES)
}
set arrivals {}
set total 0.0
set block_pins 0
foreach pin [all_registers -clock_pins] {
  if {$block_masters ne {} && [lsearch -exact $block_masters [get_property [get_cells -of_objects $pin] ref_name]] >= 0} {
    incr block_pins
    continue
  }
  set arrival [get_property $pin arrival_max_rise]
  if {[string is double -strict $arrival]} {
    lappend arrivals $pin $arrival
    set total [expr {$total + $arrival}]
  }
}
if {$block_masters ne {} && $block_pins == 0} {
  error "port_latency.tcl: no clock pin of the blocks $block_masters"
}
set sinks [expr {[llength $arrivals] / 2}]
if {$sinks == 0} {
  error "port_latency.tcl: no clock pin with a clock arrival"
}
set mean [expr {$total / $sinks}]
set reference ""
foreach {pin arrival} $arrivals {
  if {$reference eq "" || abs($arrival - $mean) < $distance} {
    set reference $pin
    set distance [expr {abs($arrival - $mean)}]
  }
}
set reference_name [get_full_name $reference]

# MOVE PORT DELAYS
# A latency on the virtual clock is one value for every corner. A delay counted
# from the arrival at a clock pin takes that pin's arrival at each corner and
# for each edge instead, so the delays move there with their budgets unchanged.
set sdc_file $::env(RESULTS_DIR)/4_port_delays.sdc
write_sdc $sdc_file
set sdc [open $sdc_file]
set text [read $sdc]
close $sdc
file delete $sdc_file

set virtual_clock {-clock [get_clocks {clk_io}]}
set tree_clock "-clock \[get_clocks {clk}\] -reference_pin \[get_pins [list $reference_name]\]"
set moved 0
foreach line [split [string map [list "\\\n" " "] $text] "\n"] {
  if {[regexp {^set_(input|output)_delay } $line] && [string first $virtual_clock $line] >= 0} {
    eval [string map [list $virtual_clock $tree_clock] $line]
    incr moved
  }
}
if {$moved == 0} {
  error "port_latency.tcl: no port delay against clk_io"
}
unset_input_delay -clock clk_io [all_inputs -no_clocks]
unset_output_delay -clock clk_io [all_outputs]
delete_clock [get_clocks clk_io]

puts [format "Port delays timed from %s, clock arrival %.1f to %.1f ps over the corners, mean %.1f ps of %d clock pins, %d block clock pins left out, %d delays moved" \
  $reference_name [get_property $reference arrival_min_rise] [get_property $reference arrival_max_rise] \
  $mean $sinks $block_pins $moved]

# REPAIR
repair_timing_helper
detailed_placement
check_placement -verbose

# STAGE REPORT
# The stage writes its report and metrics before this hook, with the ports on
# the ideal virtual clock and no repair, so both are written again here.
estimate_parasitics -placement
report_metrics 4 "cts final"
