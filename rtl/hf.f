+incdir+.
hf_pkg.sv
hf_rst_sync.sv
hf_secded_enc.sv
hf_secded_dec.sv
hf_ram_tiles.sv
hf_ram_sp.sv
hf_ram_1r1w.sv
hf_banked_ram.sv
hf_bank_sched.sv
hf_array.sv
hf_write_queue.sv
hf_sequencer.sv
hf_root_hdr.sv
hf_reclaim_wait.sv
hf_chunk_meta.sv
hf_chunk_alloc.sv
hf_planner_read.sv
hf_planner_eval.sv
hf_planner_port.sv
hf_planner_front.sv
hf_planner_end.sv
hf_planner_back_command.sv
hf_planner_back_range.sv
hf_planner_back_split.sv
hf_planner_back_collapse.sv
hf_planner_back.sv
hf_planner_plan.sv
hf_planner.sv
hf_ecc_fifo.sv
hf_cmd_fifo.sv
hf_cmd_axi.sv
hf_cpl_fifo.sv
hf_errlog.sv
hf_event_counter.sv
hf_csr.sv
hf_telemetry.sv
hf_lookup_fe.sv
hf_level_stage.sv
hf_resolver.sv
hf_ecmp.sv
hf_scrubber_pkg.sv
hf_scrubber_watch.sv
hf_scrubber_match.sv
hf_scrubber_report.sv
hf_scrubber_filter.sv
hf_scrubber_repair.sv
hf_scrubber_walk.sv
hf_scrubber.sv
hf_top.sv
hf_push_fifo.sv
hf_push_frontier.sv
hf_push_level.sv
hf_push.sv
hf_planner_decode.sv
hf_planner_walk.sv
hf_planner_emit.sv
hf_planner_split.sv
hf_planner_meta.sv
hf_fifo_head.sv
