# ==============================================================================
# hf_chunk_alloc.sby : allocator count proof and bounded checks
# ==============================================================================
[tasks]
count
scrub
bmc
cover

[options]
vcd_sim on
count: mode prove
count: depth 3
scrub: mode prove
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 27

[engines]
count: smtbmc bitwuzla
scrub: abc pdr
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
count: read_slang -DSYNTHESIS -DFORMAL -DHF_FORMAL_CUT_RAM -DHF_CFG_FORMAL -I. --top hf_chunk_alloc_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_reclaim_wait.sv hf_chunk_meta.sv hf_chunk_alloc.sv hf_chunk_alloc_formal.sv
scrub: read_slang -DSYNTHESIS -DFORMAL -DHF_FORMAL_CUT_RAM -DHF_ALLOC_SCRUB -DHF_CFG_FORMAL -I. --top hf_chunk_alloc_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_reclaim_wait.sv hf_chunk_meta.sv hf_chunk_alloc.sv hf_chunk_alloc_formal.sv
bmc: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_chunk_alloc_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_reclaim_wait.sv hf_chunk_meta.sv hf_chunk_alloc.sv hf_chunk_alloc_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_chunk_alloc_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_reclaim_wait.sv hf_chunk_meta.sv hf_chunk_alloc.sv hf_chunk_alloc_formal.sv
prep -top hf_chunk_alloc_formal
# The list and record RAMs read back any value, so the count proof holds for any contents
count: cutpoint w:u_alloc.u_list_ram.rdata_o w:u_alloc.u_meta.u_meta_ram.rdata_o
scrub: cutpoint w:u_alloc.u_list_ram.rdata_o w:u_alloc.u_meta.u_meta_ram.rdata_o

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
hf_chunk_alloc_formal.sv
