// =============================================================================
// waivers_formal.vlt : lint waivers of the formal configuration
// =============================================================================

`verilator_config

// Two-bit entry indexes and four-chunk pools make some range checks constant
lint_off -rule CMPCONST -file "*/hf_planner_decode.sv"
lint_off -rule UNSIGNED -file "*/hf_planner_split.sv"
lint_off -rule UNSIGNED -file "*/hf_scrubber_walk.sv"

// Readback index fields keep their full-size width
lint_off -rule WIDTHEXPAND -file "*/hf_planner_decode.sv"

// The record-read check indexes two levels by a level number
lint_off -rule WIDTHTRUNC -file "*/hf_planner_meta.sv"
