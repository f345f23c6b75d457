tb_lookup.sv
