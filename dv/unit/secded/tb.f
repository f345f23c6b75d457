tb_secded.sv
