# ==============================================================================
# grt_report.tcl : slack per corner after global routing
# ==============================================================================

source [file join [file dirname [info script]] timing.tcl]
hf_write_timing hf_grt.rpt
