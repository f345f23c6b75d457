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

# Data ports only: the reset is not buffered before placement
set data_inputs [get_ports {lookup_*_i cmd_*_i csr_*_i}]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# The reset release is synchronized inside, so its input timing is relaxed
set_false_path -from [get_ports rst_ni]
