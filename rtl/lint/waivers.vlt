// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// The assertion macros sample the asynchronous reset in disable iff, which
// lint counts as a synchronous use of a reset net
lint_off -rule SYNCASYNCNET

// Fields named double are legal SystemVerilog; the warning is about the
// generated C++ only
lint_off -rule SYMRSVDWORD -file "*/hf_pkg.sv"

// Package constants serve every configuration, and each build uses some
lint_off -rule UNUSEDPARAM -file "*/hf_pkg.sv"

// Array-identifier functions take a level as an int and use its low bits
lint_off -rule UNUSEDSIGNAL -file "*/hf_pkg.sv" -match "*level*"
