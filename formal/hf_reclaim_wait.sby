# ==============================================================================
# hf_reclaim_wait.sby : drain wait proof
# ==============================================================================
[tasks]
prove
cover

[options]
vcd_sim on
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 36

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_reclaim_wait_formal hf_pkg.sv hf_reclaim_wait.sv hf_reclaim_wait_formal.sv
prep -top hf_reclaim_wait_formal

[files]
../rtl/hf_pkg.sv
../rtl/hf_assert.svh
../rtl/hf_reclaim_wait.sv
hf_reclaim_wait_formal.sv
