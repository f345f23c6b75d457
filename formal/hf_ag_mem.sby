# ==============================================================================
# hf_ag_mem.sby : banked RAM read data against a watched word
# ==============================================================================
[tasks]
lookup_reg
lookup_comb
cover

[options]
lookup_reg: mode prove
lookup_comb: mode prove
cover: mode cover
cover: depth 8

[engines]
lookup_reg: abc pdr
lookup_comb: abc pdr
cover: smtbmc bitwuzla

[script]
lookup_reg: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_ag_mem_formal hf_pkg.sv hf_ram_tiles.sv hf_ram_sp.sv hf_banked_ram.sv hf_ag_mem_formal.sv
lookup_comb: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_ag_mem_formal -G LK_OUT_REG=0 -G SWEEP=0 hf_pkg.sv hf_ram_tiles.sv hf_ram_sp.sv hf_banked_ram.sv hf_ag_mem_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_ag_mem_formal hf_pkg.sv hf_ram_tiles.sv hf_ram_sp.sv hf_banked_ram.sv hf_ag_mem_formal.sv
prep -top hf_ag_mem_formal

[files]
../rtl/hf_pkg.sv
../rtl/hf_assert.svh
../rtl/hf_ram_tiles.sv
../rtl/hf_ram_sp.sv
../rtl/hf_banked_ram.sv
hf_ag_mem_formal.sv
