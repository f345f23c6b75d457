# ==============================================================================
# hf_write_queue.sby : write queue proof against a reference queue
# ==============================================================================
[tasks]
prove
cover

[options]
vcd_sim on
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_write_queue_formal hf_pkg.sv hf_write_queue.sv hf_write_queue_formal.sv
prep -top hf_write_queue_formal

[files]
../rtl/hf_pkg.sv
../rtl/hf_assert.svh
../rtl/hf_write_queue.sv
hf_write_queue_formal.sv
