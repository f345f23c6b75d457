+incdir+../tb
../tb/hf_dut_if.sv
hf_top_sva_gls.sv
../tb/hf_tb_pkg.sv
../tb/tb_top.sv
