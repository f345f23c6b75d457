+incdir+../rtl
../rtl/hf_pkg.sv
../rtl/hf_secded_enc.sv
../rtl/hf_secded_dec.sv
../rtl/hf_ram_tiles.sv
../rtl/hf_ram_sp.sv
../rtl/hf_write_queue.sv
../rtl/hf_sequencer.sv
../rtl/hf_root_hdr.sv
../rtl/hf_reclaim_wait.sv
../rtl/hf_chunk_meta.sv
../rtl/hf_chunk_alloc.sv
hf_write_queue_formal.sv
hf_write_queue_formal_tb.sv
hf_sequencer_formal.sv
hf_sequencer_formal_tb.sv
hf_reclaim_wait_formal.sv
hf_reclaim_wait_formal_tb.sv
hf_chunk_alloc_formal.sv
hf_chunk_alloc_formal_tb.sv
