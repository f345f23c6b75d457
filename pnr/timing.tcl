# ==============================================================================
# timing.tcl : slack per corner and the worst failing paths
# ==============================================================================

# The count is of failing endpoints listed per corner and check. Recovery and
# removal paths are among the setup and hold ones.
proc hf_report_timing {out {count 200}} {
  foreach corner $::env(CORNERS) {
    set setup [worst_slack -max -corner $corner]
    set hold  [worst_slack -min -corner $corner]
    puts $out [format "slack %-3s setup_ps %.1f hold_ps %.1f" $corner $setup $hold]
  }

  # Recovery and removal at the register set and clear pins
  set async_pins [all_registers -async_pins]
  foreach corner $::env(CORNERS) {
    set line [format "async %-3s pins %d" $corner [llength $async_pins]]
    foreach {check delay} {recovery max removal min} {
      set worst {}
      if {[llength $async_pins] > 0} {
        set worst [find_timing_paths -path_delay $delay -corner $corner -to $async_pins \
                     -sort_by_slack]
      }
      if {[llength $worst] == 0} {
        append line " ${check}_ps untimed"
      } else {
        append line [format " %s_ps %.1f" $check [get_property [lindex $worst 0] slack]]
      }
    }
    puts $out $line
  }

  # One line a failing endpoint, with the start of its worst path
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      set ends [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
                  -group_path_count $count -endpoint_path_count 1]
      foreach end $ends {
        puts $out [format "path %-3s %-5s %8.1f %s %s" $corner $check \
                     [get_property $end slack] \
                     [get_full_name [get_property $end startpoint]] \
                     [get_full_name [get_property $end endpoint]]]
      }
    }
  }
}

# The report of one stage, in the flow's report folder
proc hf_write_timing {name} {
  set out [open $::env(REPORTS_DIR)/$name w]
  hf_report_timing $out
  close $out
}
