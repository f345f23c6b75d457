# ==============================================================================
# hf_inv_fifo.sby : command and completion FIFO order
# ==============================================================================
[tasks]
cmd
cpl

[options]
mode prove

[engines]
abc pdr

[script]
cmd: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_inv_fifo_formal hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_ram_1r1w.sv hf_fifo_head.sv hf_ecc_fifo.sv hf_inv_fifo_formal.sv
cpl: read_slang -DSYNTHESIS -DFORMAL -DHF_CFG_FORMAL -I. --top hf_inv_fifo_formal -G CPL=1 hf_pkg.sv hf_secded_enc.sv hf_secded_dec.sv hf_ram_tiles.sv hf_ram_sp.sv hf_ram_1r1w.sv hf_fifo_head.sv hf_ecc_fifo.sv hf_inv_fifo_formal.sv
prep -top hf_inv_fifo_formal

[files]
../rtl/hf_pkg.sv
../rtl/hf_assert.svh
../rtl/hf_secded_enc.sv
../rtl/hf_secded_dec.sv
../rtl/hf_ram_tiles.sv
../rtl/hf_ram_sp.sv
../rtl/hf_ram_1r1w.sv
../rtl/hf_fifo_head.sv
../rtl/hf_ecc_fifo.sv
hf_inv_fifo_formal.sv
