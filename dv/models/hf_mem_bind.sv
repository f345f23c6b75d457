// =============================================================================
// hf_mem_bind.sv : backdoor instances in every RAM wrapper
// =============================================================================

bind hf_ram_tiles hf_ram_backdoor #(
    .ARRAY      (ARRAY),
    .BANK       (BANK),
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .USE_FLOPS  (USE_FLOPS),
    .MACRO_DEPTH(MACRO_DEPTH),
    .MACRO_W    (MACRO_W),
    .DEEP       (DEEP),
    .WIDE       (WIDE)
) u_backdoor ();
