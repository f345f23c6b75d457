// =============================================================================
// hf_planner_plan.sv : planner back with decode, walk and emitter
// =============================================================================

`include "hf_assert.svh"

module hf_planner_plan
  import hf_pkg::*;
#(
    parameter int unsigned WQ_IDX_W = $clog2(NUM_WQ),
    parameter int unsigned WORDS_W  = ROOT_BITS - LANE_W + 1
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input hf_table_cfg_t [NUM_TABLES-1:0] table_cfg_i,

    // Command from the front
    input  logic                next_valid_i,
    input  hf_cmd_t             next_cmd_i,
    input  logic    [SEQ_W-1:0] next_seq_i,
    input  logic                next_stale_i,
    output logic                take_o,
    output hf_cmd_t             cmd_o,
    output logic    [SEQ_W-1:0] seq_o,
    output logic                restart_o,

    // Decoded fields
    output logic       [  LEVEL_W-1:0] target_o,
    output logic       [   ELEN_W-1:0] level_length_o,
    output logic       [         63:0] prefix_o,
    output hf_header_t                 new_header_o,
    output logic       [ROOT_BITS-1:0] range_base_o,
    output logic       [  WORDS_W-1:0] range_words_o,
    output logic       [    LANES-1:0] range_lanes_o,

    // Read port
    output logic       read_valid_o,
    output hf_rd_req_t read_req_o,
    input  logic       read_ready_i,
    input  logic       rsp_valid_i,
    input  hf_rd_rsp_t rsp_i,
    output logic       rsp_pop_o,
    input  logic       reads_idle_i,

    // Level-16 sweep
    output logic                       sw_start_o,
    output logic       [  TABLE_W-1:0] sw_tbl_o,
    input  logic                       sw_busy_i,
    input  logic                       sw_valid_i,
    input  hf_rd_rsp_t                 sw_rsp_i,
    input  logic       [ROOT_BITS-1:0] sw_index_i,
    output logic                       sw_pop_o,

    // Walk words
    output logic      [   LEVEL_W-1:0]              walk_level_o,
    output logic      [   CHUNK_W-1:0]              chunk_o,
    output hf_entry_t                               walk_entry_o,
    output logic      [ ROOT_BITS-1:0]              walk_index_o,
    output hf_word_t  [NUM_LEVELS-1:0]              walk_word_o,
    output logic      [NUM_LEVELS-1:0][CHUNK_W-1:0] walk_chunk_o,
    output hf_word_t                                eval_word_o,
    output hf_word_t                                eval_old_word_o,
    output logic      [ ROOT_BITS-1:0]              eval_index_o,

    // Write queues and push engine
    output logic        [   NUM_WQ-1:0] wq_push_o,
    output hf_wq_op_t                   wq_op_o,
    input  logic        [   NUM_WQ-1:0] wq_full_i,
    output logic                        seed_push_o,
    output logic        [  CHUNK_W-1:0] seed_chunk_o,
    output logic        [ROOT_BITS-1:0] seed_index_o,
    input  logic        [          5:0] seed_free_i,
    input  logic                        engine_op_valid_i,
    input  hf_wq_op_t                   engine_op_i,
    input  logic        [ WQ_IDX_W-1:0] engine_op_queue_i,
    output logic                        engine_op_ready_o,
    input  logic                        engine_idle_i,
    input  hf_err_rpt_t                 engine_err_i,
    output logic                        engine_err_ready_o,

    // Split
    output logic                     leaf_capture_o,
    output logic                     header_load_o,
    output logic                     pop_start_o,
    output logic                     pop_return_o,
    output logic                     chunk_write_o,
    output logic                     emit_start_o,
    output logic                     emit_advance_o,
    input  logic                     pool_short_i,
    input  logic                     pool_dead_i,
    input  logic                     pop_busy_i,
    input  logic                     pop_failed_i,
    input  logic                     emit_done_i,
    input  hf_wq_op_t                split_op_i,
    input  logic      [WQ_IDX_W-1:0] split_queue_i,
    input  hf_wq_op_t                link_op_i,
    input  logic      [ LEVEL_W-1:0] leaf_level_i,

    // Chunk records and collapse
    output logic                     rec_read_o,
    output logic       [LEVEL_W-1:0] rec_read_level_o,
    output logic       [CHUNK_W-1:0] rec_read_id_o,
    output logic                     rec_want_set_o,
    input  logic                     rec_want_i,
    input  logic                     rec_ready_i,
    input  logic                     rec_bad_i,
    output logic                     range_update_o,
    output logic                     range_close_o,
    output logic                     leaf_close_o,
    output logic                     parent_close_o,
    output logic                     rebuilt_close_o,
    input  logic                     range_collapse_i,
    input  logic                     parent_collapse_i,
    input  logic                     rebuilt_collapse_i,
    output logic                     reclaim_fire_o,
    input  logic       [LEVEL_W-1:0] parent_level_i,
    input  hf_wq_op_t                unlink_op_i,
    input  hf_rd_req_t               col_addr_i,
    output logic                     col_header_load_o,
    output hf_header_t               col_header_o,
    input  logic                     reclaim_busy_i,
    input  logic                     reclaim_room_i,
    input  logic                     reclaiming_i,
    output logic                     rebuild_fire_o,
    input  logic                     rebuild_pend_i,
    input  logic                     rebuild_busy_i,
    input  logic                     meta_write_busy_i,

    // Sequencer
    output logic                seq_commit_o,
    output logic                seq_abort_o,
    output logic                cmd_end_o,
    output logic    [SEQ_W-1:0] cmd_end_seq_o,
    output hf_cpl_t             cmd_end_cpl_o,
    input  logic    [      3:0] inflight_i,
    input  logic                drained_i,

    // Telemetry
    output hf_cmd_sum_t cmd_end_sum_o,
    output logic        idle_o,

    output hf_err_rpt_t err_o
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Command and lifecycle
  hf_cmd_t                   cmd_q;
  logic       [   SEQ_W-1:0] seq_q;
  logic                      take;
  logic                      quiet;
  logic                      back_ready;
  logic                      back_idle;
  logic                      back_decode;
  logic                      back_ending;
  logic                      back_linking;
  logic                      restart_q;
  logic                      is_add;
  logic                      is_delete;
  logic                      is_modify;
  logic                      commit;
  logic                      abort;
  logic                      fail;
  hf_status_e                fail_status;
  logic                      readback;
  logic                      cmd_end;
  logic                      barrier;
  logic                      barrier_waited;
  logic                      word_err;
  logic                      col_err;

  // Decode
  logic                      bad_opcode;
  logic                      bad_arg;
  logic                      root_route;
  logic                      root_level;
  logic                      single_word;
  hf_rd_req_t                walk_req;
  hf_rd_req_t                rb_req;
  logic       [  LANE_W-1:0] rb_lane;
  hf_wq_op_t                 shared_op;
  logic                      repl_own;
  logic       [  ELEN_W-1:0] repl_length;

  // Walk and range
  logic                      walk_reset;
  logic                      walk_step;
  logic                      walk_capture;
  logic                      range_start;
  logic       [ CHUNK_W-1:0] range_chunk;
  logic                      scan_start;
  logic                      write_start;
  logic                      range_active;
  logic                      sweeping;
  logic                      throttle;
  logic                      eval_pop;
  logic                      check;
  logic                      one_now;
  hf_rd_req_t                one_req;
  logic                      one_valid;
  hf_rd_req_t                walk_next;
  logic                      scan;
  logic       [   LANES-1:0] eval_write_lanes;
  logic                      eval_held;
  logic                      eval_shorter;
  hf_rd_req_t                eval_addr;
  logic                      eval_last;
  logic                      check_done;
  logic                      held;
  logic                      shorter;
  logic                      change;
  logic                      ecc;

  // Emitter
  logic                      emit_load;
  logic                      emit_load_op;
  hf_wq_op_t                 emit_load_op_data;
  logic       [WQ_IDX_W-1:0] emit_load_queue;
  logic                      emit_load_range;
  logic                      emit_free;
  logic                      emit_idle;
  logic                      emit_pend;
  logic                      eval_capture;
  logic       [   LANES-1:0] emit_write_lanes;
  logic       [   LANES-1:0] emit_header_lanes;
  hf_rd_req_t                emit_addr;

  // ===========================================================================
  // Command in the back
  // ===========================================================================

  // The back takes the oldest command once every older one has queued all
  // of its writes
  assign quiet = emit_free && !emit_pend && !seed_push_o && reads_idle_i && !one_valid && engine_idle_i &&
      !rebuild_pend_i && !meta_write_busy_i;
  assign take = back_ready && next_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q     <= '0;
      seq_q     <= '0;
      restart_q <= 1'b0;
    end else begin
      restart_q <= take && next_stale_i;
      if (take) begin
        cmd_q <= next_cmd_i;
        seq_q <= next_seq_i;
      end
    end
  end

  assign take_o    = take;
  assign idle_o    = back_idle;
  assign cmd_o     = cmd_q;
  assign seq_o     = seq_q;
  assign restart_o = restart_q;
  assign sw_tbl_o  = cmd_q.tbl;

  assign is_add    = (cmd_q.opcode == 8'(OP_ADD));
  assign is_delete = (cmd_q.opcode == 8'(OP_DELETE));
  assign is_modify = (cmd_q.opcode == 8'(OP_MODIFY));

  hf_planner_decode u_decode (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .table_cfg_i   (table_cfg_i),
      .cmd_i         (cmd_q),
      .seq_i         (seq_q),
      .load_i        (back_decode),
      .bad_opcode_o  (bad_opcode),
      .bad_arg_o     (bad_arg),
      .root_route_o  (root_route),
      .root_level_o  (root_level),
      .single_word_o (single_word),
      .walk_req_o    (walk_req),
      .rb_req_o      (rb_req),
      .rb_lane_o     (rb_lane),
      .shared_op_o   (shared_op),
      .target_o      (target_o),
      .level_length_o(level_length_o),
      .prefix_o      (prefix_o),
      .new_header_o  (new_header_o),
      .repl_own_o    (repl_own),
      .repl_length_o (repl_length),
      .range_base_o  (range_base_o),
      .range_words_o (range_words_o),
      .range_lanes_o (range_lanes_o)
  );

  // ===========================================================================
  // Walk and range passes
  // ===========================================================================

  hf_planner_walk u_walk (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tbl_i             (cmd_q.tbl),
      .prefix_i          (prefix_o),
      .target_i          (target_o),
      .range_base_i      (range_base_o),
      .range_words_i     (range_words_o),
      .range_lanes_i     (range_lanes_o),
      .level_length_i    (level_length_o),
      .nh_i              (cmd_q.nh),
      .repl_own_i        (repl_own),
      .repl_length_i     (repl_length),
      .add_i             (is_add),
      .delete_i          (is_delete),
      .modify_i          (is_modify),
      .clear_i           (take),
      .walk_reset_i      (walk_reset),
      .walk_step_i       (walk_step),
      .walk_capture_i    (walk_capture),
      .range_start_i     (range_start),
      .range_chunk_i     (range_chunk),
      .scan_start_i      (scan_start),
      .write_start_i     (write_start),
      .range_active_i    (range_active),
      .throttle_i        (throttle),
      .eval_pop_i        (eval_pop),
      .eval_capture_i    (eval_capture),
      .check_i           (check),
      .seed_free_i       (seed_free_i),
      .one_now_i         (one_now),
      .one_req_i         (one_req),
      .read_valid_o      (read_valid_o),
      .read_req_o        (read_req_o),
      .read_ready_i      (read_ready_i),
      .rsp_i             (sweeping ? sw_rsp_i : rsp_i),
      .sweep_i           (sweeping),
      .sweep_index_i     (sw_index_i),
      .one_valid_o       (one_valid),
      .walk_level_o      (walk_level_o),
      .chunk_o           (chunk_o),
      .walk_entry_o      (walk_entry_o),
      .walk_next_o       (walk_next),
      .walk_index_o      (walk_index_o),
      .walk_word_o       (walk_word_o),
      .walk_chunk_o      (walk_chunk_o),
      .scan_o            (scan),
      .eval_write_lanes_o(eval_write_lanes),
      .eval_held_o       (eval_held),
      .eval_shorter_o    (eval_shorter),
      .eval_addr_o       (eval_addr),
      .eval_last_o       (eval_last),
      .word_o            (eval_word_o),
      .old_word_o        (eval_old_word_o),
      .write_lanes_o     (emit_write_lanes),
      .header_lanes_o    (emit_header_lanes),
      .addr_o            (emit_addr),
      .index_o           (eval_index_o),
      .check_done_o      (check_done),
      .held_o            (held),
      .shorter_o         (shorter),
      .change_o          (change),
      .ecc_o             (ecc)
  );

  // ===========================================================================
  // Operation emitter
  // ===========================================================================

  hf_planner_emit #(
      .WQ_IDX_W(WQ_IDX_W)
  ) u_emit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .seq_i            (seq_q),
      .header_i         (new_header_o),
      .load_i           (emit_load),
      .load_op_i        (emit_load_op),
      .load_op_data_i   (emit_load_op_data),
      .load_queue_i     (emit_load_queue),
      .load_range_i     (emit_load_range),
      .free_o           (emit_free),
      .idle_o           (emit_idle),
      .target_i         (target_o),
      .word_i           (eval_word_o),
      .write_lanes_i    (emit_write_lanes),
      .header_lanes_i   (emit_header_lanes),
      .addr_i           (emit_addr),
      .index_i          (eval_index_o),
      .seed_push_o      (seed_push_o),
      .seed_chunk_o     (seed_chunk_o),
      .seed_index_o     (seed_index_o),
      .seed_free_i      (seed_free_i),
      .engine_op_valid_i(engine_op_valid_i),
      .engine_op_i      (engine_op_i),
      .engine_op_queue_i(engine_op_queue_i),
      .engine_op_ready_o(engine_op_ready_o),
      .wq_push_o        (wq_push_o),
      .wq_op_o          (wq_op_o),
      .wq_full_i        (wq_full_i)
  );

  // ===========================================================================
  // Phases
  // ===========================================================================

  // Chunks of the command for its summary
  logic [NUM_LEVELS-1:0] popped;
  logic [NUM_LEVELS-1:0] unlinked;

  hf_planner_back #(
      .WQ_IDX_W(WQ_IDX_W)
  ) u_back (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .take_i             (take),
      .ready_o            (back_ready),
      .idle_o             (back_idle),
      .decode_o           (back_decode),
      .ending_o           (back_ending),
      .linking_o          (back_linking),
      .quiet_i            (quiet),
      .cmd_i              (cmd_q),
      .seq_i              (seq_q),
      .bad_opcode_i       (bad_opcode),
      .bad_arg_i          (bad_arg),
      .root_route_i       (root_route),
      .root_level_i       (root_level),
      .single_word_i      (single_word),
      .walk_req_i         (walk_req),
      .rb_req_i           (rb_req),
      .shared_op_i        (shared_op),
      .target_i           (target_o),
      .range_words_i      (range_words_o),
      .new_header_i       (new_header_o),
      .rsp_valid_i        (rsp_valid_i),
      .rsp_i              (rsp_i),
      .rsp_pop_o          (rsp_pop_o),
      .one_now_o          (one_now),
      .one_req_o          (one_req),
      .walk_reset_o       (walk_reset),
      .walk_step_o        (walk_step),
      .walk_capture_o     (walk_capture),
      .range_start_o      (range_start),
      .range_chunk_o      (range_chunk),
      .scan_start_o       (scan_start),
      .write_start_o      (write_start),
      .range_active_o     (range_active),
      .sweeping_o         (sweeping),
      .throttle_o         (throttle),
      .eval_pop_o         (eval_pop),
      .check_o            (check),
      .walk_level_i       (walk_level_o),
      .chunk_i            (chunk_o),
      .walk_entry_i       (walk_entry_o),
      .walk_next_i        (walk_next),
      .walk_chunk_i       (walk_chunk_o),
      .eval_write_lanes_i (eval_write_lanes),
      .eval_held_i        (eval_held),
      .eval_shorter_i     (eval_shorter),
      .eval_last_i        (eval_last),
      .check_done_i       (check_done),
      .held_i             (held),
      .shorter_i          (shorter),
      .change_i           (change),
      .ecc_i              (ecc),
      .emit_load_o        (emit_load),
      .emit_load_op_o     (emit_load_op),
      .emit_load_op_data_o(emit_load_op_data),
      .emit_load_queue_o  (emit_load_queue),
      .emit_load_range_o  (emit_load_range),
      .emit_pend_o        (emit_pend),
      .eval_capture_o     (eval_capture),
      .emit_free_i        (emit_free),
      .emit_idle_i        (emit_idle),
      .sw_start_o         (sw_start_o),
      .sw_busy_i          (sw_busy_i),
      .sw_valid_i         (sw_valid_i),
      .sw_double_i        (sw_rsp_i.double),
      .sw_pop_o           (sw_pop_o),
      .leaf_capture_o     (leaf_capture_o),
      .header_load_o      (header_load_o),
      .pop_start_o        (pop_start_o),
      .pop_return_o       (pop_return_o),
      .chunk_write_o      (chunk_write_o),
      .emit_start_o       (emit_start_o),
      .emit_advance_o     (emit_advance_o),
      .pool_short_i       (pool_short_i),
      .pool_dead_i        (pool_dead_i),
      .pop_busy_i         (pop_busy_i),
      .pop_failed_i       (pop_failed_i),
      .emit_done_i        (emit_done_i),
      .split_op_i         (split_op_i),
      .split_queue_i      (split_queue_i),
      .link_op_i          (link_op_i),
      .leaf_level_i       (leaf_level_i),
      .rec_read_o         (rec_read_o),
      .rec_read_level_o   (rec_read_level_o),
      .rec_read_id_o      (rec_read_id_o),
      .rec_want_set_o     (rec_want_set_o),
      .rec_want_i         (rec_want_i),
      .rec_ready_i        (rec_ready_i),
      .rec_bad_i          (rec_bad_i),
      .range_update_o     (range_update_o),
      .range_close_o      (range_close_o),
      .leaf_close_o       (leaf_close_o),
      .parent_close_o     (parent_close_o),
      .rebuilt_close_o    (rebuilt_close_o),
      .range_collapse_i   (range_collapse_i),
      .parent_collapse_i  (parent_collapse_i),
      .rebuilt_collapse_i (rebuilt_collapse_i),
      .reclaim_fire_o     (reclaim_fire_o),
      .parent_level_i     (parent_level_i),
      .unlink_op_i        (unlink_op_i),
      .col_addr_i         (col_addr_i),
      .col_header_load_o  (col_header_load_o),
      .col_header_o       (col_header_o),
      .reclaim_busy_i     (reclaim_busy_i),
      .reclaim_room_i     (reclaim_room_i),
      .reclaiming_i       (reclaiming_i),
      .rebuild_fire_o     (rebuild_fire_o),
      .rebuild_pend_i     (rebuild_pend_i),
      .rebuild_busy_i     (rebuild_busy_i),
      .commit_o           (commit),
      .abort_o            (abort),
      .fail_o             (fail),
      .fail_status_o      (fail_status),
      .readback_o         (readback),
      .end_o              (cmd_end),
      .barrier_o          (barrier),
      .barrier_waited_i   (barrier_waited),
      .inflight_i         (inflight_i),
      .drained_i          (drained_i),
      .word_err_o         (word_err),
      .col_err_o          (col_err),
      .popped_o           (popped),
      .unlinked_o         (unlinked)
  );

  // ===========================================================================
  // Status, completion and error report
  // ===========================================================================

  hf_planner_end u_end (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_i             (cmd_q),
      .seq_i             (seq_q),
      .rb_lane_i         (rb_lane),
      .start_i           (take),
      .fail_i            (fail),
      .fail_status_i     (fail_status),
      .readback_i        (readback),
      .rsp_i             (rsp_i),
      .commit_i          (commit),
      .abort_i           (abort),
      .end_i             (cmd_end),
      .barrier_i         (barrier),
      .barrier_waited_o  (barrier_waited),
      .seq_commit_o      (seq_commit_o),
      .seq_abort_o       (seq_abort_o),
      .cmd_end_o         (cmd_end_o),
      .cmd_end_seq_o     (cmd_end_seq_o),
      .cmd_end_cpl_o     (cmd_end_cpl_o),
      .popped_i          (popped),
      .unlinked_i        (unlinked),
      .cmd_end_sum_o     (cmd_end_sum_o),
      .err_i             (word_err),
      .err_addr_i        (eval_addr),
      .col_err_i         (col_err),
      .col_addr_i        (col_addr_i),
      .engine_err_i      (engine_err_i),
      .engine_err_ready_o(engine_err_ready_o),
      .err_o             (err_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT(a_take_when_ready, take |-> back_ready)
  `HF_ASSERT(a_fresh_before_link,
             back_linking |-> (wq_op_o.cls == WQ_FRESH || wq_push_o == '0 || emit_done_i))
  `HF_ASSERT(a_idle_quiet, back_idle |-> (emit_idle && engine_idle_i && reads_idle_i))

  // The scan flag is used by the walk alone
  logic unused;
  assign unused = ^{scan, back_ending};

endmodule
