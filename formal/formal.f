+incdir+.
-F ../rtl/hf.f
hf_write_queue_formal.sv
hf_write_queue_formal_tb.sv
hf_sequencer_formal.sv
hf_sequencer_formal_tb.sv
hf_reclaim_wait_formal.sv
hf_reclaim_wait_formal_tb.sv
hf_chunk_alloc_formal.sv
hf_chunk_alloc_formal_tb.sv
hf_top_formal.sv
hf_top_formal_tb.sv
hf_ag_walk_formal.sv
hf_ag_walk_formal_tb.sv
hf_ag_snapshot_formal.sv
hf_ag_snapshot_formal_tb.sv
hf_ag_secded_formal.sv
hf_ag_secded_formal_tb.sv
hf_ag_bank_formal.sv
hf_ag_bank_formal_tb.sv
hf_inv_pool_formal.sv
hf_inv_pool_formal_tb.sv
hf_inv_latency_formal.sv
hf_inv_latency_formal_tb.sv
hf_inv_fifo_formal.sv
hf_inv_fifo_formal_tb.sv
hf_ag_planner_front_formal.sv
hf_ag_planner_front_formal_tb.sv
hf_ag_planner_formal.sv
hf_ag_planner_formal_tb.sv
hf_ag_planner_write_formal.sv
hf_ag_planner_write_formal_tb.sv
hf_ag_planner_split_formal.sv
hf_ag_planner_split_formal_tb.sv
hf_ag_planner_push_formal.sv
hf_ag_planner_push_formal_tb.sv
hf_ag_sched_formal.sv
hf_ag_sched_formal_tb.sv
hf_ag_progress_formal.sv
hf_ag_progress_formal_tb.sv
hf_ag_mem_formal.sv
hf_ag_mem_formal_tb.sv
hf_cpl_fifo_formal.sv
hf_cpl_fifo_formal_tb.sv
hf_event_counter_formal.sv
hf_event_counter_formal_tb.sv
