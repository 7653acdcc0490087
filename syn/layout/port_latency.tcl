# Give the port clock the mean insertion delay of the clock tree, then repair
# timing as the clock tree stage would have done with the final port timing.

# MEAN INSERTION DELAY
set total 0.0
set sinks 0
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if {[string is double -strict $arrival]} {
    set total [expr {$total + $arrival}]
    incr sinks
  }
}
if {$sinks == 0} {
  error "port_latency.tcl: no clock pin with a clock arrival"
}
set latency [expr {$total / $sinks}]
set_clock_latency -source $latency [get_clocks clk_io]
puts "Port clock latency [format %.1f $latency] ps, the mean of $sinks clock pins"

# REPAIR
repair_timing_helper
detailed_placement
check_placement -verbose
