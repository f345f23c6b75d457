tb_alloc.sv
