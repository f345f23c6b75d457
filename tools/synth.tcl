# ==============================================================================
# synth.tcl : full-size synthesis of hf_top to ASAP7 cells
# ==============================================================================

set root     [file normalize [file join [file dirname [info script]] ..]]
set out      [expr {[info exists ::env(HF_SYN_OUT)] ? $::env(HF_SYN_OUT) : "$root/build/syn"}]
set platform $::env(FLOW_HOME)/platforms/asap7
file mkdir $out

# Slow-corner cells, then the macros
set libs [concat \
  [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] \
  [glob $platform/lib/NLDM/fakeram7_*.lib] \
  [glob $platform/lib/NLDM/fakeregfile_*.lib]]
read_liberty $libs

# Design
set files {}
set list [open $root/rtl/hf.f]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+*" $line]} { continue }
  lappend files $root/rtl/$line
}
close $list
read_rtl -top hf_top -include $root/rtl {*}$files
link_design hf_top

read_sdc $root/syn/hf_top.sdc
synthesize

# Reports
set report [open $out/timing.rpt w]
puts $report [report_checks -path_count 20 -path_delay min_max]
close $report
set report [open $out/area.rpt w]
puts $report [report_cell_usage]
close $report
write_verilog $out/hf_top.v
