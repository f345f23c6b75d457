+define+HF_SCRUB_OPEN
tb_scrubber.sv
