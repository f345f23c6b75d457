# ==============================================================================
# hf_ag_planner_push.sby : push engine ops and idle flag
# ==============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_FORMAL_LEVELS=3 --top hf_ag_planner_push_formal -F rtl/hf.f hf_ag_planner_push_formal.sv
prep -top hf_ag_planner_push_formal

[files]
rtl ../rtl
hf_ag_planner_push_formal.sv
