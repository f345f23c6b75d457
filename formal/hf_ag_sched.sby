# ==============================================================================
# hf_ag_sched.sby : bank scheduler grants and head progress
# ==============================================================================
[tasks]
prove
idle
starve
reads
hammer
cover

[options]
prove: mode prove
idle: mode prove
starve: mode prove
reads: mode prove
hammer: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
idle: abc pdr
starve: abc pdr
reads: abc pdr
hammer: abc pdr
cover: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_ag_sched_formal hf_pkg.sv hf_bank_sched.sv hf_ag_sched_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_ag_sched_formal hf_pkg.sv hf_bank_sched.sv hf_ag_sched_formal.sv
idle: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_SCHED_IDLE -I. --top hf_ag_sched_formal hf_pkg.sv hf_bank_sched.sv hf_ag_sched_formal.sv
# The idle proof with scrubs left free while the head waits
starve: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_SCHED_IDLE -DHF_SCHED_STARVE -I. --top hf_ag_sched_formal hf_pkg.sv hf_bank_sched.sv hf_ag_sched_formal.sv
# The idle proof with planner reads and scrubs left free while the head waits
reads: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_SCHED_IDLE -DHF_SCHED_STARVE -DHF_SCHED_READS -I. --top hf_ag_sched_formal hf_pkg.sv hf_bank_sched.sv hf_ag_sched_formal.sv
# Idle slots of one hammered bank, with reads of every bank streaming
hammer: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_SCHED_IDLE -DHF_SCHED_HAMMER -I. --top hf_ag_sched_formal hf_pkg.sv hf_bank_sched.sv hf_ag_sched_formal.sv
prep -top hf_ag_sched_formal

[files]
../rtl/hf_pkg.sv
../rtl/hf_assert.svh
../rtl/hf_bank_sched.sv
hf_ag_sched_formal.sv
