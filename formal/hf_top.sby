# ==============================================================================
# hf_top.sby : block proofs at the formal size
# ==============================================================================
[tasks]
bmc
deep

[options]
bmc: mode bmc
bmc: depth 16
deep: mode bmc
deep: depth 20

[engines]
bmc: smtbmc yices
deep: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL --top hf_top_formal -F rtl/hf.f hf_top_formal.sv
prep -top hf_top_formal
# Commands enter at the command FIFO output
cutpoint w:u_dut.cmd_valid w:u_dut.cmd

[files]
rtl ../rtl
hf_top_formal.sv
