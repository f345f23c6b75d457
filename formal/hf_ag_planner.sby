# ==============================================================================
# hf_ag_planner.sby : planner command contract
# ==============================================================================
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 14

[engines]
bmc: abc bmc3

[script]
read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_formal -F rtl/hf.f hf_ag_planner_formal.sv
prep -top hf_ag_planner_formal

[files]
rtl ../rtl
hf_ag_planner_formal.sv
hf_ag_planner_env.svh
