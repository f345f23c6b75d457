# ==============================================================================
# timing.tcl : slack per corner and the worst failing paths
# ==============================================================================

# The count is of failing endpoints listed per corner and check
proc hf_report_timing {out {count 200}} {
  foreach corner $::env(CORNERS) {
    set setup [worst_slack -max -corner $corner]
    set hold  [worst_slack -min -corner $corner]
    puts $out [format "slack %-3s setup_ps %.1f hold_ps %.1f" $corner $setup $hold]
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
