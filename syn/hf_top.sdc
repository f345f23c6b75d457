# ==============================================================================
# hf_top.sdc : one 600 MHz clock, port delays
# ==============================================================================

# Times in picoseconds
set period        1667
set input_max     500
set input_min     50
set output_max    500
set output_min    50

create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Every port but the clock has a late and an early delay
set inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $input_max  $inputs
set_input_delay  -clock clk -min $input_min  $inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Buffer trees for wide nets
set_max_fanout 24 [current_design]

# The reset input only clears and releases the two-stage synchronizer, whose
# first register may go metastable by design, so no path from it is timed.
set_false_path -from [get_ports rst_ni]
