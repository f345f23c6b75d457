# ==============================================================================
# hf_sequencer.sby : sequencer proofs with three write queues
# ==============================================================================
[tasks]
prove
progress
rule7
ages_level
ages_nh
ages_group
cover

[options]
vcd_sim on
prove: mode prove
prove: depth 3
progress: mode bmc
progress: depth 68
rule7: mode prove
rule7: depth 3
ages_level: mode prove
ages_level: depth 3
ages_nh: mode prove
ages_nh: depth 3
ages_group: mode prove
ages_group: depth 3
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
progress: abc bmc3
rule7: smtbmc bitwuzla
ages_level: smtbmc bitwuzla
ages_nh: smtbmc bitwuzla
ages_group: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_sequencer_formal hf_pkg.sv hf_write_queue.sv hf_sequencer.sv hf_root_hdr.sv hf_sequencer_formal.sv
progress: read_slang -DSYNTHESIS -DFORMAL -DHF_FORMAL_ASSUME_SAFE -DHF_FORMAL_PROGRESS -DHF_CFG_FORMAL -I. --top hf_sequencer_formal hf_pkg.sv hf_write_queue.sv hf_sequencer.sv hf_root_hdr.sv hf_sequencer_formal.sv
rule7: read_slang -DSYNTHESIS -DFORMAL -DHF_FORMAL_ASSUME_SAFE -DHF_FORMAL_RULE7 -DHF_CFG_FORMAL -I. --top hf_sequencer_formal hf_pkg.sv hf_write_queue.sv hf_sequencer.sv hf_root_hdr.sv hf_sequencer_formal.sv
ages_level: read_slang -DSYNTHESIS -DFORMAL -DHF_FORMAL_ASSUME_SAFE -DHF_FORMAL_AGE_RANK=0 -DHF_CFG_FORMAL -I. --top hf_sequencer_formal hf_pkg.sv hf_write_queue.sv hf_sequencer.sv hf_root_hdr.sv hf_sequencer_formal.sv
ages_nh: read_slang -DSYNTHESIS -DFORMAL -DHF_FORMAL_ASSUME_SAFE -DHF_FORMAL_AGE_RANK=1 -DHF_CFG_FORMAL -I. --top hf_sequencer_formal hf_pkg.sv hf_write_queue.sv hf_sequencer.sv hf_root_hdr.sv hf_sequencer_formal.sv
ages_group: read_slang -DSYNTHESIS -DFORMAL -DHF_FORMAL_ASSUME_SAFE -DHF_FORMAL_AGE_RANK=2 -DHF_CFG_FORMAL -I. --top hf_sequencer_formal hf_pkg.sv hf_write_queue.sv hf_sequencer.sv hf_root_hdr.sv hf_sequencer_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_sequencer_formal hf_pkg.sv hf_write_queue.sv hf_sequencer.sv hf_root_hdr.sv hf_sequencer_formal.sv
prep -top hf_sequencer_formal

[files]
../rtl/hf_pkg.sv
../rtl/hf_assert.svh
../rtl/hf_write_queue.sv
../rtl/hf_sequencer.sv
../rtl/hf_root_hdr.sv
hf_sequencer_formal.sv
