# ==============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# ==============================================================================

# Arguments from the environment
set root    [file normalize [file join [file dirname [info script]] ..]]
set netlist $::env(HF_STA_NETLIST)
set report  $::env(HF_STA_REPORT)
set top     [expr {[info exists ::env(HF_STA_TOP)] ? $::env(HF_STA_TOP) : "hf_top"}]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Slow-corner RVT cells, the macros, the net load estimate
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz
               SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach lib [lsort [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]] {
  read_liberty $lib
}
read_liberty $root/syn/hf_wire_load.lib

read_verilog $netlist
link_design $top
read_sdc $root/syn/hf_top.sdc

# No placement yet, so every net gets the fan-out estimate
set_wire_load_mode top
set_wire_load_model -name hf_estimate -library hf_wire_load

# The reset tree is built in layout, so its recovery and removal checks are
# left to the timing after routing.
set sta_recovery_removal_checks_enabled 0

# Reports
set setup [worst_slack -max]
set hold  [worst_slack -min]
set out [open $report w]
puts $out "design           $top"
puts $out "netlist          [file tail $netlist]"
puts $out "corner           slow (RVT SS)"
puts $out "endpoints        [llength [all_registers -data_pins]] register data pins"
puts $out "worst_setup_ps   [format %.1f $setup]"
puts $out "total_setup_ps   [format %.1f [total_negative_slack -max]]"
puts $out "worst_hold_ps    [format %.1f $hold]"
close $out

report_checks -path_delay max -group_path_count 100000 -slack_max 0 \
  -format end -digits 1 > $report.ends
report_checks -path_delay max -group_path_count 300 \
  -fields {fanout cap slew} -digits 1 > $report.paths
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $report.drv
