# ==============================================================================
# hf_ag_planner_plan.sby : planner back lifecycle and pushes
# ==============================================================================
[tasks]
prove
lifecycle
pushes
calls
cover

[options]
prove: mode prove
lifecycle: mode prove
pushes: mode prove
calls: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
lifecycle: abc pdr
pushes: abc pdr
calls: abc pdr
cover: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_plan_formal -F rtl/hf.f hf_ag_planner_plan_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_plan_formal -F rtl/hf.f hf_ag_planner_plan_formal.sv
lifecycle: read_slang -DHF_PLAN_NO_PUSHES -DHF_PLAN_NO_CALLS -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_plan_formal -F rtl/hf.f hf_ag_planner_plan_formal.sv
pushes: read_slang -DHF_PLAN_NO_LIFECYCLE -DHF_PLAN_NO_CALLS -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_plan_formal -F rtl/hf.f hf_ag_planner_plan_formal.sv
calls: read_slang -DHF_PLAN_NO_LIFECYCLE -DHF_PLAN_NO_PUSHES -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_plan_formal -F rtl/hf.f hf_ag_planner_plan_formal.sv
prep -top hf_ag_planner_plan_formal

[files]
rtl ../rtl
hf_ag_planner_plan_formal.sv
