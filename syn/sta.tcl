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

# ------------------------------------------------------------------------------
# Reset trees
# ------------------------------------------------------------------------------

# Synthesis leaves every net of the register set and clear pins to layout, so
# a reset branch reaches thousands of pins through one cell. Each such net
# that drives more pins than the fan-out limit of the constraints gets a
# balanced tree of buffers here, as layout's repair builds it, before recovery
# and removal are timed. Pins are grouped in name order, which keeps the
# registers of one unit together. Nets from tie cells carry no timing. The
# netlist must be flat, and a net that is still over the limit afterwards
# fails the check.
set tree_fanout 24
set tree_buffer BUFx4_ASAP7_75t_R
set tree_count  0

proc hf_async_loads {net} {
  set loads {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] eq "input"} {
      lappend loads $pin
    }
  }
  return $loads
}

proc hf_tied {net} {
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] ne "input" &&
        [string match TIE* [get_property [get_cells -of_objects $pin] ref_name]]} {
      return 1
    }
  }
  return 0
}

proc hf_reset_tree {net} {
  if {[hf_tied $net]} { return 0 }
  set loads {}
  foreach pin [hf_async_loads $net] {
    lappend loads [list [get_full_name $pin] $pin]
  }
  set loads [lmap entry [lsort -index 0 $loads] {lindex $entry 1}]
  set added 0
  while {[llength $loads] > $::tree_fanout} {
    set next {}
    for {set first 0} {$first < [llength $loads]} {incr first $::tree_fanout} {
      set name hf_reset_tree_[incr ::tree_count]
      make_net $name
      make_instance ${name}_buf $::tree_buffer
      foreach pin [lrange $loads $first [expr {$first + $::tree_fanout - 1}]] {
        disconnect_pin $net $pin
        connect_pin $name $pin
      }
      connect_pin $net ${name}_buf/A
      connect_pin $name ${name}_buf/Y
      lappend next [get_pins ${name}_buf/A]
      incr added
    }
    set loads $next
  }
  return $added
}

set async_pins [all_registers -async_pins]
set async_nets {}
foreach pin $async_pins {
  set net [get_nets -quiet -of_objects $pin]
  if {$net ne ""} { dict set async_nets [get_full_name $net] $net }
}
set tree_buffers 0
dict for {name net} $async_nets {
  incr tree_buffers [hf_reset_tree $net]
}
set tree_wide 0
dict for {name net} $async_nets {
  if {![hf_tied $net] && [llength [hf_async_loads $net]] > $tree_fanout} {
    incr tree_wide
  }
}

# Release of the asynchronous resets, timed as setup and hold are
set sta_recovery_removal_checks_enabled 1

# Path groups by the unit of the capturing register, first match wins
set unit_groups {
  planner_front   {^u_planner\.u_front\.}
  planner_port    {^u_planner\.u_port\.}
  planner_plan    {^u_planner\.u_plan\.}
  planner_meta    {^u_planner\.u_meta\.}
  planner_split   {^u_planner\.u_split\.}
  push_engine     {^u_planner\.u_push\.}
  planner_other   {^u_planner\.}
  write_queues    {^g_wq\[}
  allocators      {^g_alloc\[}
  sched_entry     {^g_ent\[[0-9]+\]\.u_array\.u_sched\.}
  sched_header    {^g_hdr\[[0-9]+\]\.u_array\.u_sched\.}
  sched_nexthop   {^g_shared\[0\]\.u_array\.u_sched\.}
  sched_group     {^g_shared\[1\]\.u_array\.u_sched\.}
  sched_bucket    {^g_shared\[2\]\.u_array\.u_sched\.}
  arrays          {^(g_ent|g_hdr)\[[0-9]+\]\.u_array\.|^g_shared\[[0-9]+\]\.u_array\.}
  sequencer       {^u_sequencer\.|^u_root_hdr\.}
  cpl_fifo        {^u_csr\.u_cpl_fifo\.}
  errlog          {^u_csr\.u_errlog\.}
  registers       {^u_csr\.}
  telemetry       {^u_telemetry\.}
  cmd_window      {^u_cmd_axi\.}
  scrubber        {^u_scrubber\.}
  lookup          {^(g_level|g_level_pad|u_lookup_fe|u_resolver|u_ecmp)}
  reset_sync      {^u_rst_sync\.}
}
array set group_cells {}
set group_names {}
foreach {name pattern} $unit_groups {
  lappend group_names $name
  set group_cells($name) {}
}
lappend group_names other
set group_cells(other) {}
foreach cell [all_registers -cells] {
  set cell_name [get_full_name $cell]
  set found other
  foreach {name pattern} $unit_groups {
    if {[regexp $pattern $cell_name]} {
      set found $name
      break
    }
  }
  lappend group_cells($found) $cell
}
foreach name $group_names {
  if {[llength $group_cells($name)] > 0} {
    group_path -name $name -to $group_cells($name)
  }
}
group_path -name outputs -to [all_outputs]
lappend group_names outputs
set group_cells(outputs) [all_outputs]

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

# Recovery and removal at every register set and clear pin, with the count of
# failing pins
puts $out "async_endpoints  [llength $async_pins] register set and clear pins"
puts $out "reset_trees      [dict size $async_nets] nets, $tree_buffers buffers added"
puts $out "reset_wide_nets  $tree_wide"
foreach {check delay} {recovery max removal min} {
  set worst {}
  if {[llength $async_pins] > 0} {
    set worst [find_timing_paths -path_delay $delay -to $async_pins -sort_by_slack]
  }
  if {[llength $worst] == 0} {
    puts $out "worst_${check}_ps untimed"
    continue
  }
  set worst_slack [get_property [lindex $worst 0] slack]
  set failing [llength [find_timing_paths -path_delay $delay -to $async_pins \
                          -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]]
  puts $out [format "worst_%s_ps %.1f %d" $check $worst_slack $failing]
}
foreach name $group_names {
  if {[llength $group_cells($name)] == 0} { continue }
  set worst [find_timing_paths -path_delay max -path_group $name -group_path_count 1 -sort_by_slack]
  if {[llength $worst] == 0} {
    puts $out "group_setup_ps   $name untimed"
    continue
  }
  # A path object lives only until the next search, so its slack is read first
  set worst_slack [get_property [lindex $worst 0] slack]
  set failing [llength [find_timing_paths -path_delay max -path_group $name \
                          -group_path_count 100000 -slack_max 0]]
  puts $out "group_setup_ps   $name [format %.1f $worst_slack] $failing"
}
close $out

report_checks -path_delay max -group_path_count 100000 -slack_max 0 \
  -format end -digits 1 > $report.ends
report_checks -path_delay max -group_path_count 300 \
  -fields {fanout cap slew} -digits 1 > $report.paths
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $report.drv
report_checks -path_delay max -to $async_pins -group_path_count 20 \
  -fields {fanout cap slew} -digits 1 > $report.recovery
report_checks -path_delay min -to $async_pins -group_path_count 20 \
  -fields {fanout cap slew} -digits 1 > $report.removal
