# ==============================================================================
# hf_top.sdc : one 600 MHz clock, port delays
# ==============================================================================

# Times in picoseconds
set period          1667
set input_max       500
set input_min       50
set output_max      500
set output_min      50
set io_latency_min  60
set io_latency_max  140
set setup_margin    50
set hold_margin     10

create_clock -name clk -period $period [get_ports clk_i]

# Port delays count from a virtual copy of the clock. Its source latency
# stands for the clock tree in front of the neighbouring registers (about
# 70 ps at the fast corner and 140 ps at the slow one in the layout).
create_clock -name clk_io -period $period
set_clock_latency -source -min $io_latency_min [get_clocks clk_io]
set_clock_latency -source -max $io_latency_max [get_clocks clk_io]

# Hold takes a smaller margin than setup, because both edges of a hold check
# come from one clock edge through one tree.
set_clock_uncertainty -setup $setup_margin [get_clocks {clk clk_io}]
set_clock_uncertainty -hold  $hold_margin  [get_clocks {clk clk_io}]

# Every port but the clock has a late and an early delay
set inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_io -max $input_max  $inputs
set_input_delay  -clock clk_io -min $input_min  $inputs
set_output_delay -clock clk_io -max $output_max [all_outputs]
set_output_delay -clock clk_io -min $output_min [all_outputs]

# Buffer trees for wide nets
set_max_fanout 24 [current_design]

# The reset input only clears and releases the two-stage synchronizer, whose
# first register may go metastable by design, so no path from it is timed.
set_false_path -from [get_ports rst_ni]
