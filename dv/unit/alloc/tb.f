+incdir+../../../rtl
../../../rtl/hf_pkg.sv
../../../rtl/hf_secded_enc.sv
../../../rtl/hf_secded_dec.sv
../../../rtl/hf_ram_sp.sv
../../../rtl/hf_ram_1r1w.sv
../../../rtl/hf_reclaim_wait.sv
../../../rtl/hf_chunk_alloc.sv
-F ../../models/models.f
tb_alloc.sv
