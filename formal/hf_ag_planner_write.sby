# ==============================================================================
# hf_ag_planner_write.sby : planner write discipline against the pushed state
# ==============================================================================
[tasks]
bmc
steady
story
cover

[options]
bmc: mode bmc
bmc: depth 21
steady: mode bmc
steady: depth 20
story: mode bmc
story: depth 50
cover: mode cover
cover: depth 22

[engines]
bmc: abc bmc3
steady: abc bmc3
story: abc bmc3
cover: smtbmc bitwuzla

[script]
bmc: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_write_formal -F rtl/hf.f hf_ag_planner_write_formal.sv
steady: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_PLANNER_STEADY --top hf_ag_planner_write_formal -F rtl/hf.f hf_ag_planner_write_formal.sv
story: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_PLANNER_STEADY --top hf_ag_planner_write_formal -F rtl/hf.f hf_ag_planner_write_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_PLANNER_STEADY --top hf_ag_planner_write_formal -F rtl/hf.f hf_ag_planner_write_formal.sv
prep -top hf_ag_planner_write_formal

[files]
rtl ../rtl
hf_ag_planner_write_formal.sv
hf_ag_planner_env.svh
