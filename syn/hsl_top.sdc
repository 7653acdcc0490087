# Clock and port constraints of the mapping block, in picoseconds (ASAP7 units).

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: both AXI ports face registered logic outside the block.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 500 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 500 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# The reset is synchronized inside the block, so its input only needs to meet the synchronizer.
set_false_path -from [get_ports rst_n]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
