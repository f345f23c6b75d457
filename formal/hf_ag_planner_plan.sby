# ==============================================================================
# hf_ag_planner_plan.sby : planner back lifecycle and pushes
# ==============================================================================
[tasks]
lifecycle
pushes
calls
start
cover

[options]
lifecycle: mode prove
pushes: mode prove
calls: mode prove
start: mode bmc
start: depth 40
cover: mode cover
cover: depth 24

[engines]
lifecycle: abc pdr
pushes: abc pdr
calls: abc pdr
start: abc bmc3
cover: smtbmc bitwuzla

[script]
lifecycle: read_slang -DHF_PLAN_NO_START -DHF_PLAN_NO_PUSHES -DHF_PLAN_NO_CALLS -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_plan_formal -F rtl/hf.f hf_ag_planner_plan_formal.sv
pushes: read_slang -DHF_PLAN_NO_LIFECYCLE -DHF_PLAN_NO_CALLS -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_plan_formal -F rtl/hf.f hf_ag_planner_plan_formal.sv
calls: read_slang -DHF_PLAN_NO_LIFECYCLE -DHF_PLAN_NO_PUSHES -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_plan_formal -F rtl/hf.f hf_ag_planner_plan_formal.sv
start: read_slang -DHF_PLAN_NO_PUSHES -DHF_PLAN_NO_CALLS -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_plan_formal -F rtl/hf.f hf_ag_planner_plan_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_plan_formal -F rtl/hf.f hf_ag_planner_plan_formal.sv
prep -top hf_ag_planner_plan_formal

[files]
rtl ../rtl
hf_ag_planner_plan_formal.sv
