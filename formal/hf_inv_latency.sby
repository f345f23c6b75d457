# ==============================================================================
# hf_inv_latency.sby : lookup latency of the block
# ==============================================================================
[tasks]
ontime
stray

[options]
mode prove

[engines]
abc pdr

[script]
ontime: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_inv_latency_formal -F rtl/hf.f hf_inv_latency_formal.sv
stray: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_INV_STRAY --top hf_inv_latency_formal -F rtl/hf.f hf_inv_latency_formal.sv
prep -top hf_inv_latency_formal

[files]
rtl ../rtl
hf_inv_latency_formal.sv
