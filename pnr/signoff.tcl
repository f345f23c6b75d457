# ==============================================================================
# signoff.tcl : per-corner slack and routing summary after the final report
# ==============================================================================

source [file join [file dirname [info script]] timing.tcl]

set out [open $::env(REPORTS_DIR)/hf_signoff.rpt w]

# Slack at each corner, with the extracted parasitics of the final step
hf_report_timing $out

# Signal nets with two or more pins and no routed wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} { continue }
  if {[expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}] < 2} { continue }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} { puts $out "unrouted_net [$net getName]" }
  }
}
puts $out "signal_nets $signal_nets"
puts $out "unrouted_nets $unrouted"
close $out
