tb_cmd_axi.sv
