tb_array.sv
