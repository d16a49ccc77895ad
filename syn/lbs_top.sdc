# Timing constraints of lbs_top (ASAP7 libraries are in picoseconds)

set clk_period 2350
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port delays count from the clock at one of our own registers, which stands for the registers on
# the other side of each port. Once the tree is built, that pin's propagated latency is added at
# each corner, so port paths see the tree at both ends and hold at the ports closes without
# buffering out the whole insertion delay.
set reference [lindex [all_registers -clock_pins] 0]

# Neighbours are registered on both sides and take 40% of the cycle. Their fastest path is a
# clock-to-output delay on the inputs, and a hold time on the outputs.
set in_max [expr {$clk_period * 0.4}]
set in_min 30
set out_max [expr {$clk_period * 0.4}]
set out_min -10

set reset_inputs [get_ports -quiet {rst_n preset_n}]
set data_inputs [delete_from_list [all_inputs] [concat [get_ports clk] $reset_inputs]]
set_input_delay -clock clk -reference_pin $reference -max $in_max $data_inputs
set_input_delay -clock clk -reference_pin $reference -min $in_min $data_inputs
set_output_delay -clock clk -reference_pin $reference -max $out_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $out_min [all_outputs]

# Both reset inputs are synchronized by two registers before any use, so their paths are false.
# Their OR (power-on) also resets the sequencers and the table check's results directly. Those
# flops are held by the register block's isolation while it is released.
set_input_delay -clock clk -max $in_max $reset_inputs
set_input_delay -clock clk -min $in_min $reset_inputs
set_false_path -from $reset_inputs

set_load 2 [all_outputs]
set_max_fanout 32 [current_design]
