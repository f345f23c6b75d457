+incdir+.
hf_dut_if.sv
hf_top_sva.sv
hf_tb_pkg.sv
tb_top.sv
