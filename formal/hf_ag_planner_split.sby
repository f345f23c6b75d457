# ==============================================================================
# hf_ag_planner_split.sby : split pops, returns and ops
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
read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_FORMAL_LEVELS=3 --top hf_ag_planner_split_formal -F rtl/hf.f hf_ag_planner_split_formal.sv
prep -top hf_ag_planner_split_formal

[files]
rtl ../rtl
hf_ag_planner_split_formal.sv
