# Layout constraints of the mapping block and of each unit laid out alone, in picoseconds.

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are given against a virtual clock that stands for the registers
# on the other side of each port. Those registers hang on the same tree, so the
# hook after clock tree synthesis moves the delays to the clock arrival at a
# register of mean insertion delay, which differs by corner. Until then both
# clocks are ideal.
create_clock -name clk_io -period $clock_period
set_clock_uncertainty -setup 50 [get_clocks {clk clk_io}]

# Hold is checked on a single edge, so jitter does not count against it. The
# 20 ps covers what the propagated clock tree leaves unmodelled.
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

# PORT BUDGETS
# Both AXI ports and every unit port face registered logic, so each side gets 500 ps.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_io -max 500 $data_inputs
set_input_delay -clock clk_io -min 50 $data_inputs
set_output_delay -clock clk_io -max 500 [all_outputs]
set_output_delay -clock clk_io -min 50 [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# EXCEPTIONS
# At a whole-build top the reset input meets only the reset synchronizer, whose
# release is asynchronous to the clock. A unit's reset input is the output of
# that synchronizer, so it keeps the budget of a register output above.
if {[string match hsl_top* [current_design]]} {
  set_false_path -from [get_ports rst_n]
}

# The synchronized reset is one unbuffered net until placement has buffered it,
# so until then only data pins are timed. The hook before clock tree synthesis
# removes this exception, and every later stage times recovery and removal.
set_false_path -to [all_registers -async_pins]
