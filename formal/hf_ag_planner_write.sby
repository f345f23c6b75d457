# ==============================================================================
# hf_ag_planner_write.sby : planner write discipline against the pushed state
# ==============================================================================
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 48
cover: mode cover
cover: depth 48

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_write_formal -F rtl/hf.f hf_ag_planner_write_formal.sv
prep -top hf_ag_planner_write_formal

[files]
rtl ../rtl
hf_ag_planner_write_formal.sv
