# ==============================================================================
# cts_report.tcl : slack per corner after the clock tree
# ==============================================================================

source [file join [file dirname [info script]] timing.tcl]

set out [open $::env(REPORTS_DIR)/hf_cts.rpt w]
hf_report_timing $out
close $out
