# ==============================================================================
# hf_inv_pool.sby : chunk ownership and pool count with the real RAMs
# ==============================================================================
[tasks]
prove
bmc
reach

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 48
reach: mode bmc
reach: depth 52

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
reach: abc bmc3

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_inv_pool_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_reclaim_wait.sv hf_chunk_meta.sv hf_chunk_alloc.sv hf_inv_pool_formal.sv
bmc: read_slang -DHF_INV_NO_LEMMAS -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_inv_pool_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_reclaim_wait.sv hf_chunk_meta.sv hf_chunk_alloc.sv hf_inv_pool_formal.sv
reach: read_slang -DHF_INV_NO_LEMMAS -DHF_POOL_DIRECTED -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_inv_pool_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_reclaim_wait.sv hf_chunk_meta.sv hf_chunk_alloc.sv hf_inv_pool_formal.sv
prep -top hf_inv_pool_formal

[files]
../rtl/hf_pkg.sv
../rtl/hf_assert.svh
../rtl/hf_secded_enc.sv
../rtl/hf_secded_dec.sv
../rtl/hf_ram_tiles.sv
../rtl/hf_ram_sp.sv
../rtl/hf_reclaim_wait.sv
../rtl/hf_chunk_meta.sv
../rtl/hf_chunk_alloc.sv
hf_inv_pool_formal.sv
