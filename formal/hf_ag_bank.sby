# ==============================================================================
# hf_ag_bank.sby : lookup bank priority of the scheduler
# ==============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_ag_bank_formal hf_pkg.sv hf_bank_sched.sv hf_ag_bank_formal.sv
prep -top hf_ag_bank_formal

[files]
../rtl/hf_pkg.sv
../rtl/hf_assert.svh
../rtl/hf_bank_sched.sv
hf_ag_bank_formal.sv
