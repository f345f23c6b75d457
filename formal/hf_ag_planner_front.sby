# ==============================================================================
# hf_ag_planner_front.sby : planner intake against sequencer slots
# ==============================================================================
[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 24

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_front_formal -F rtl/hf.f hf_ag_planner_front_formal.sv
bmc: read_slang -DHF_INV_NO_LEMMAS -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_ag_planner_front_formal -F rtl/hf.f hf_ag_planner_front_formal.sv
prep -top hf_ag_planner_front_formal

[files]
rtl ../rtl
hf_ag_planner_front_formal.sv
