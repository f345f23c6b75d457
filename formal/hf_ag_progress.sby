# ==============================================================================
# hf_ag_progress.sby : update progress of a scheduler and its queue
# ==============================================================================
[tasks]
prove
head
cover

[options]
prove: mode prove
head: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
head: abc pdr
cover: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_ag_progress_formal hf_pkg.sv hf_write_queue.sv hf_bank_sched.sv hf_ag_progress_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_ag_progress_formal hf_pkg.sv hf_write_queue.sv hf_bank_sched.sv hf_ag_progress_formal.sv
head: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_PROGRESS_HEAD -I. --top hf_ag_progress_formal hf_pkg.sv hf_write_queue.sv hf_bank_sched.sv hf_ag_progress_formal.sv
prep -top hf_ag_progress_formal

[files]
../rtl/hf_pkg.sv
../rtl/hf_assert.svh
../rtl/hf_write_queue.sv
../rtl/hf_bank_sched.sv
hf_ag_progress_formal.sv
