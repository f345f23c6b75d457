../../../rtl/hf_event_counter.sv
../../../rtl/hf_telemetry.sv
tb_telemetry.sv
