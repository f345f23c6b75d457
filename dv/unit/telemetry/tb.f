tb_telemetry.sv
