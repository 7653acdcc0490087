# gatesyn script for one synthesis run, driven by synth_one.sh through the environment.

proc words_of {name} {
  global env
  if {![info exists env($name)]} {
    return {}
  }
  return $env($name)
}

set top [words_of SYNTH_TOP]
set out_dir [words_of SYNTH_OUT]

# LIBRARIES
foreach lib [words_of SYNTH_LIBS] {
  read_liberty $lib
}
foreach pattern [words_of SYNTH_DONT_USE] {
  set_dont_use -quiet $pattern
}
set_thread_count [words_of SYNTH_THREADS]
if {[words_of SYNTH_MEMORY_LIMIT] ne {}} {
  set_memory_limit [words_of SYNTH_MEMORY_LIMIT]
}

# SOURCES
set read_options [list -top $top -language 1364-2005]
foreach dir [words_of SYNTH_INCDIRS] {
  lappend read_options -include $dir
}
foreach assignment [words_of SYNTH_PARAMS] {
  lappend read_options -parameter $assignment
}
read_rtl {*}$read_options {*}[words_of SYNTH_SOURCES]
set_reset_inputs rst_n
set_design_rules -same_polarity
link_design $top
read_sdc [words_of SYNTH_SDC]

# BUILD
synthesize -effort [words_of SYNTH_EFFORT]

# REPORTS
write_netlist $out_dir/netlist.v
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count [words_of SYNTH_PATHS] -digits 1 > $out_dir/paths.rpt
report_checks -path_count 200 -format end -digits 1 > $out_dir/endpoints.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

# Whole builds also list the worst endpoints of each unit under ideal clocks,
# because the estimate above names only the latest paths of the whole design.
foreach unit [words_of SYNTH_UNITS] {
  report_checks -to $unit.* -path_count 10 -format end -digits 1 > $out_dir/unit_[string map {. _} $unit].rpt
}
