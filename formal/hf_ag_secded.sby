# ==============================================================================
# hf_ag_secded.sby : SECDED decode at every lookup word width
# ==============================================================================
[tasks]
entry
header
nh
group
bucket
entry_syndrome
header_syndrome
nh_syndrome
group_syndrome
bucket_syndrome

[options]
# The harness holds no state, so the proof is one frame deep
mode prove
depth 1

[engines]
abc pdr

[script]
entry: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. -G DATA_W=88 --top hf_ag_secded_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ag_secded_formal.sv
entry_syndrome: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_SECDED_SYNDROME -I. -G DATA_W=88 --top hf_ag_secded_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ag_secded_formal.sv
header: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. -G DATA_W=23 --top hf_ag_secded_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ag_secded_formal.sv
header_syndrome: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_SECDED_SYNDROME -I. -G DATA_W=23 --top hf_ag_secded_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ag_secded_formal.sv
nh: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. -G DATA_W=20 --top hf_ag_secded_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ag_secded_formal.sv
nh_syndrome: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_SECDED_SYNDROME -I. -G DATA_W=20 --top hf_ag_secded_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ag_secded_formal.sv
group: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. -G DATA_W=29 --top hf_ag_secded_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ag_secded_formal.sv
group_syndrome: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_SECDED_SYNDROME -I. -G DATA_W=29 --top hf_ag_secded_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ag_secded_formal.sv
bucket: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. -G DATA_W=18 --top hf_ag_secded_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ag_secded_formal.sv
bucket_syndrome: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_SECDED_SYNDROME -I. -G DATA_W=18 --top hf_ag_secded_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ag_secded_formal.sv
prep -top hf_ag_secded_formal

[files]
../rtl/hf_pkg.sv
../rtl/hf_assert.svh
../rtl/hf_secded_enc.sv
../rtl/hf_secded_dec.sv
hf_ag_secded_formal.sv
