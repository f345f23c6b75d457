# ==============================================================================
# hf_top.sdc : one 600 MHz clock, port delays, drive and load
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

# Every port but the clock has a late and an early delay. In a unit laid out
# alone this includes rst_ni, which is then a branch of the synchronized reset
# from a register of the block, so its recovery and removal are timed.
set inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_io -max $input_max  $inputs
set_input_delay  -clock clk_io -min $input_min  $inputs
set_output_delay -clock clk_io -max $output_max [all_outputs]
set_output_delay -clock clk_io -min $output_min [all_outputs]

# Port drive and load. An input is driven as by a neighbour's output buffer.
# An output carries a neighbour's input pin (about 0.5 fF) at the end of
# 20 um of routing (3.5 fF at the platform's 0.173 fF/um).
set drive_cell  BUFx2_ASAP7_75t_R
set output_load 4.0

set_driving_cell -lib_cell $drive_cell -pin Y $inputs
set_load $output_load [all_outputs]

# Buffer trees for wide nets
set_max_fanout 24 [current_design]

# In the block, rst_ni reaches only the reset synchronizer. Its first register
# may go metastable on the release by design, and every second-stage copy
# loads the first register's low output at the edge after the release, so a
# copy's own release can only keep its value. Removal into these registers is
# therefore not timed. Recovery is replaced by a limit that brings the release
# to every one of them within half a period of the port, so that no copy is
# still held when the first register's 1 arrives. A unit has no synchronizer
# and no exception. The block is known by its lookup and register ports, and
# it stops here when the synchronizer's registers are not found under either
# naming, because the exception would then be missing.
set reset_spread [expr {$period / 2}]

if {[llength [get_ports -quiet lookup_valid_i]] > 0 && [llength [get_ports -quiet csr_awvalid_i]] > 0} {
  set sync_registers [get_cells -quiet {u_rst_sync.* u_rst_sync/*}]
  if {[llength $sync_registers] < 2} {
    error "hf_top.sdc: no reset synchronizer registers found"
  }
  set_max_delay [expr {$input_max + $io_latency_max + $reset_spread}] \
    -from [get_ports rst_ni] -to $sync_registers
  set_false_path -hold -from [get_ports rst_ni] -to $sync_registers
}
