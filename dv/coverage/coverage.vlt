// =============================================================================
// coverage.vlt : instrument the RTL only
// =============================================================================

`verilator_config

// Only the RTL is measured, so the testbenches and memory models carry no
// counters that would enlarge the build.
coverage_off -file "*/dv/*"
