+incdir+../tb
../tb/hf_dut_if.sv
tb_gls_reset.sv
