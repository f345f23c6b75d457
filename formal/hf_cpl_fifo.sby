# ==============================================================================
# hf_cpl_fifo.sby : completion FIFO head and order
# ==============================================================================
[tasks]
head
head8
head64
order
order8
order8bmc
cover

[options]
head: mode prove
head8: mode prove
head64: mode prove
order: mode prove
order8: mode prove
order8: depth 3
order8bmc: mode bmc
order8bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
head: abc pdr
head8: abc pdr
head64: abc pdr
order: abc pdr
order8: smtbmc bitwuzla
order8bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
head: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_cpl_fifo_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_fifo_head.sv hf_cpl_fifo.sv hf_cpl_fifo_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_cpl_fifo_formal -G DEPTH=8 hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_fifo_head.sv hf_cpl_fifo.sv hf_cpl_fifo_formal.sv
head8: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_cpl_fifo_formal -G DEPTH=8 hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_fifo_head.sv hf_cpl_fifo.sv hf_cpl_fifo_formal.sv
head64: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_cpl_fifo_formal -G DEPTH=64 hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_fifo_head.sv hf_cpl_fifo.sv hf_cpl_fifo_formal.sv
order: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_CPL_ORDER -I. --top hf_cpl_fifo_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_fifo_head.sv hf_cpl_fifo.sv hf_cpl_fifo_formal.sv
order8bmc: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_CPL_ORDER -I. --top hf_cpl_fifo_formal -G DEPTH=8 -G DATA_BITS=1 hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_fifo_head.sv hf_cpl_fifo.sv hf_cpl_fifo_formal.sv
order8: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -DHF_CPL_ORDER -DHF_CPL_LEMMAS -I. --top hf_cpl_fifo_formal -G DEPTH=8 hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_fifo_head.sv hf_cpl_fifo.sv hf_cpl_fifo_formal.sv
prep -top hf_cpl_fifo_formal

[files]
../rtl/hf_pkg.sv
../rtl/hf_assert.svh
../rtl/hf_secded_enc.sv
../rtl/hf_secded_dec.sv
../rtl/hf_ram_tiles.sv
../rtl/hf_ram_sp.sv
../rtl/hf_fifo_head.sv
../rtl/hf_cpl_fifo.sv
hf_cpl_fifo_formal.sv
