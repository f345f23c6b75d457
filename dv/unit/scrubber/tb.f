tb_scrubber.sv
