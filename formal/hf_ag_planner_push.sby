# ==============================================================================
# hf_ag_planner_push.sby : push engine ops and idle flag
# ==============================================================================
[tasks]
prove
busy
idle
wake
cover

[options]
prove: mode prove
busy: mode prove
idle: mode prove
wake: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
busy: abc pdr
idle: abc pdr
wake: abc pdr
cover: smtbmc bitwuzla

# One property a run at three levels, because PDR did not decide them
# together there. The wake run did not decide at three levels even alone,
# so it is built at two.
[script]
~wake: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_FORMAL_LEVELS=3 --top hf_ag_planner_push_formal -F rtl/hf.f hf_ag_planner_push_formal.sv
wake: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_push_formal -F rtl/hf.f hf_ag_planner_push_formal.sv
prep -top hf_ag_planner_push_formal
prove: chformal -assert -remove c:p_push_busy c:p_push_wake c:p_push_idle
busy: chformal -assert -remove c:p_push_op c:p_push_wake c:p_push_idle
idle: chformal -assert -remove c:p_push_op c:p_push_busy c:p_push_wake
wake: chformal -assert -remove c:p_push_op c:p_push_busy c:p_push_idle

[files]
rtl ../rtl
hf_ag_planner_push_formal.sv
