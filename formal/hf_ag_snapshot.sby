# ==============================================================================
# hf_ag_snapshot.sby : lookup reads against the write discipline
# ==============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_ag_snapshot_formal hf_pkg.sv hf_ag_snapshot_formal.sv
prep -top hf_ag_snapshot_formal

[files]
../rtl/hf_pkg.sv
../rtl/hf_assert.svh
hf_ag_snapshot_formal.sv
