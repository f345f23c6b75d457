# ==============================================================================
# hf_ag_walk.sby : lookup walk over free array contents
# ==============================================================================
[tasks]
prove
bucket
cover

[options]
prove: mode prove
prove: depth 4
bucket: mode prove
bucket: depth 4
cover: mode cover
cover: depth 36

[engines]
prove: smtbmc yices
cover: smtbmc yices
bucket: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_ag_walk_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_lookup_fe.sv hf_level_stage.sv hf_resolver.sv hf_ecmp.sv hf_ag_walk_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_ag_walk_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_lookup_fe.sv hf_level_stage.sv hf_resolver.sv hf_ecmp.sv hf_ag_walk_formal.sv
bucket: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_WALK_BUCKET -I. --top hf_ag_walk_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_lookup_fe.sv hf_level_stage.sv hf_resolver.sv hf_ecmp.sv hf_ag_walk_formal.sv
prep -top hf_ag_walk_formal
# Decoder outputs are taken from the SECDED proof
cutpoint w:*_dec.data_o w:*_dec.single_o w:*_dec.double_o

[files]
../rtl/hf_pkg.sv
../rtl/hf_assert.svh
../rtl/hf_secded_enc.sv
../rtl/hf_secded_dec.sv
../rtl/hf_lookup_fe.sv
../rtl/hf_level_stage.sv
../rtl/hf_resolver.sv
../rtl/hf_ecmp.sv
hf_ag_walk_formal.sv
