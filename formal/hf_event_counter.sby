# ==============================================================================
# hf_event_counter.sby : split counter read rule
# ==============================================================================
[tasks]
wrap
saturate

[options]
mode prove

[engines]
abc pdr

[script]
wrap: read_slang -DSYNTHESIS -DFORMAL -I. --top hf_event_counter_formal hf_event_counter.sv hf_event_counter_formal.sv
saturate: read_slang -DSYNTHESIS -DFORMAL -I. --top hf_event_counter_formal -G SATURATE=1 hf_event_counter.sv hf_event_counter_formal.sv
prep -top hf_event_counter_formal

[files]
../rtl/hf_assert.svh
../rtl/hf_event_counter.sv
hf_event_counter_formal.sv
