# ==============================================================================
# cts_report.tcl : slack per corner after the clock tree
# ==============================================================================

source [file join [file dirname [info script]] timing.tcl]
hf_write_timing hf_cts.rpt
