# ==============================================================================
# signoff.tcl : per-corner slack and routing summary after the final report
# ==============================================================================

set summary $::env(REPORTS_DIR)/hf_signoff.rpt
set out [open $summary w]

# Slack at each corner, with the extracted parasitics of the final step
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  puts $out [format "slack %-3s setup_ps %.1f hold_ps %.1f" $corner $setup $hold]
}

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
