# ==============================================================================
# synth.tcl : synthesis of hf_top to ASAP7 slow-corner cells
# ==============================================================================

# Arguments: configuration (full or reduced), output folder, top module, and
# parameters of the top module as NAME=VALUE
set root     [file normalize [file join [file dirname [info script]] ..]]
set config   [expr {[llength $argv] > 0 ? [lindex $argv 0] : "full"}]
set out      [expr {[llength $argv] > 1 ? [file normalize [lindex $argv 1]] \
                                        : "$root/build/syn/$config"}]
set top      [expr {[llength $argv] > 2 ? [lindex $argv 2] : "hf_top"}]
set params   [lrange $argv 3 end]
set threads  [expr {[info exists ::env(HF_THREADS)] ? $::env(HF_THREADS) : 3}]
set lib_dir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file delete -force $out
file mkdir $out
set_thread_count $threads

# ------------------------------------------------------------------------------
# Libraries: the layout flow's slow-corner RVT set, then the macros
# ------------------------------------------------------------------------------

set libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend libs $lib_dir/asap7sc7p5t_$group
}
set libs [concat $libs [lsort [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]]]
read_liberty $libs

# The cells that the layout flow bars on this platform
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------

set files {}
set list [open $root/rtl/hf.f]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+*" $line]} { continue }
  lappend files $root/rtl/$line
}
close $list
set options {}
if {$config eq "reduced"} {
  lappend options -define HF_CFG_REDUCED
}
foreach param $params {
  lappend options -parameter $param
}
read_rtl -top $top -include $root/rtl {*}$options {*}$files

# Registers hold their own polarity, so that the equivalence check pairs them
set_design_rules -same_polarity

# Buffer trees are built into the netlist, so that it can be timed as written.
# The full-size netlist is timed with the fan-out load estimate, which gives
# each further reader of a net 2 um of wire (0.35 fF), so synthesis charges
# the same. With its lighter default it stopped short of the clock that the
# written netlist then missed. The reduced netlists go to layout, which times
# placed wires.
set figures {pin_trees 4 hand_over 0}
if {$config eq "full"} {
  lappend figures wire_per_sink 0.35
}
set_layout_estimate -figures $figures

# A run for the area of each unit keeps every module border, with logic
# still optimised across them, and its netlist is not timed
if {[info exists ::env(HF_SYN_BY_UNIT)] && $::env(HF_SYN_BY_UNIT)} {
  set_keep_hierarchy -all -across
}

link_design $top

read_sdc $root/syn/hf_top.sdc
synthesize -stages $out/stages

# ------------------------------------------------------------------------------
# Netlist and reports
# ------------------------------------------------------------------------------

write_verilog -noattr $out/$top.v

report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 20 > $out/timing.rpt
report_check_types -max_fanout -max_capacitance -max_slew -violators > $out/drv.rpt
report_cell_usage > $out/area.rpt
