tb_planner.sv
