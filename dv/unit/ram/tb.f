tb_ram.sv
