// =============================================================================
// hf_top_sva_gls.sv : empty stand-in for the top-level assertions
// =============================================================================

// The top-level assertions also check invariants on RTL signals inside the
// block, which a flat netlist does not have, so the netlist run binds this
// empty module in their place and relies on the scoreboard.
module hf_top_sva (
    hf_dut_if dif
);
endmodule
