# Timing constraints of lbs_top. ASAP7 libraries are in picoseconds.

set clk_period 2350
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Ports are registered on both sides; the neighbour gets 60% of the cycle
set io_max [expr {$clk_period * 0.4}]
set io_min 20

set reset_inputs [get_ports -quiet {rst_n preset_n}]
set data_inputs [delete_from_list [all_inputs] [concat [get_ports clk] $reset_inputs]]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# Both reset inputs go through two-flop synchronizers before any use
set_input_delay -clock clk -max $io_max $reset_inputs
set_input_delay -clock clk -min $io_min $reset_inputs
set_false_path -from $reset_inputs

set_load 2 [all_outputs]
set_max_fanout 32 [current_design]
