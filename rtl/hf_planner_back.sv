// =============================================================================
// hf_planner_back.sv : planner back phases, load and record read registers
// =============================================================================

`include "hf_assert.svh"

module hf_planner_back
  import hf_pkg::*;
#(
    parameter int unsigned WQ_IDX_W = $clog2(NUM_WQ)
) (
    input logic clk_i,
    input logic rst_ni,

    // Command
    input  logic                take_i,
    output logic                ready_o,
    output logic                idle_o,
    output logic                decode_o,
    output logic                ending_o,
    output logic                linking_o,
    input  logic                quiet_i,
    // verilator lint_off UNUSEDSIGNAL
    input  hf_cmd_t             cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    [SEQ_W-1:0] seq_i,

    // Decode
    input logic                            bad_opcode_i,
    input logic                            bad_arg_i,
    input logic                            root_route_i,
    input logic                            root_level_i,
    input logic                            single_word_i,
    input hf_rd_req_t                      walk_req_i,
    input hf_rd_req_t                      rb_req_i,
    input hf_wq_op_t                       shared_op_i,
    input logic       [       LEVEL_W-1:0] target_i,
    input logic       [ROOT_BITS-LANE_W:0] range_words_i,
    input hf_header_t                      new_header_i,

    // Responses
    input  logic       rsp_valid_i,
    input  hf_rd_rsp_t rsp_i,
    output logic       rsp_pop_o,

    // Walk and range passes
    output logic                                     one_now_o,
    output hf_rd_req_t                               one_req_o,
    output logic                                     walk_reset_o,
    output logic                                     walk_step_o,
    output logic                                     walk_capture_o,
    output logic                                     range_start_o,
    output logic       [   CHUNK_W-1:0]              range_chunk_o,
    output logic                                     scan_start_o,
    output logic                                     write_start_o,
    output logic                                     range_active_o,
    output logic                                     sweeping_o,
    output logic                                     throttle_o,
    output logic                                     eval_pop_o,
    output logic                                     check_o,
    input  logic       [   LEVEL_W-1:0]              walk_level_i,
    input  logic       [   CHUNK_W-1:0]              chunk_i,
    // verilator lint_off UNUSEDSIGNAL
    input  hf_entry_t                                walk_entry_i,
    input  hf_rd_req_t                               walk_next_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [NUM_LEVELS-1:0][CHUNK_W-1:0] walk_chunk_i,
    input  logic       [     LANES-1:0]              eval_write_lanes_i,
    input  logic                                     eval_held_i,
    input  logic                                     eval_shorter_i,
    input  logic                                     eval_last_i,
    input  logic                                     check_done_i,
    input  logic                                     held_i,
    input  logic                                     shorter_i,
    input  logic                                     change_i,
    input  logic                                     ecc_i,

    // Emitter
    output logic                     emit_load_o,
    output logic                     emit_load_op_o,
    output hf_wq_op_t                emit_load_op_data_o,
    output logic      [WQ_IDX_W-1:0] emit_load_queue_o,
    output logic                     emit_load_range_o,
    output logic                     emit_pend_o,
    output logic                     eval_capture_o,
    input  logic                     emit_free_i,
    input  logic                     emit_idle_i,

    // Level-16 sweep
    output logic sw_start_o,
    input  logic sw_busy_i,
    input  logic sw_valid_i,
    input  logic sw_double_i,
    output logic sw_pop_o,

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

    // Lifecycle
    output logic             commit_o,
    output logic             abort_o,
    output logic             fail_o,
    output hf_status_e       fail_status_o,
    output logic             readback_o,
    output logic             end_o,
    output logic             barrier_o,
    input  logic             barrier_waited_i,
    input  logic       [3:0] inflight_i,
    input  logic             drained_i,

    // Uncorrectable words
    output logic word_err_o,
    output logic col_err_o,

    // Chunks the command keeps and hands to reclamation
    output logic [NUM_LEVELS-1:0] popped_o,
    output logic [NUM_LEVELS-1:0] unlinked_o
);


  // ===========================================================================
  // Declarations
  // ===========================================================================

  hf_back_state_e                state_q;
  hf_back_state_e                state_d;
  logic                          sweeping_q;
  logic                          sweep_next;
  hf_back_step_t                 step;
  hf_back_step_t                 command_step;
  hf_back_step_t                 range_step;
  hf_back_step_t                 split_step;
  hf_back_step_t                 collapse_step;
  logic                          end_ready;
  logic                          rebuild_phase;
  logic                          is_add;
  logic                          is_delete;
  logic                          range_emit;
  logic                          emit_ready;
  logic                          emit_idle;
  logic                          emit_load_q;
  logic                          emit_op_q;
  hf_wq_op_t                     emit_op_data_q;
  logic           [WQ_IDX_W-1:0] emit_queue_q;
  logic                          emit_range_q;
  logic                          range_update_q;
  logic                          rec_read_q;
  logic           [ LEVEL_W-1:0] rec_read_level_q;
  logic           [ CHUNK_W-1:0] rec_read_id_q;
  logic                          rec_ready;

  assign is_add         = (cmd_i.opcode == 8'(OP_ADD));
  assign is_delete      = (cmd_i.opcode == 8'(OP_DELETE));
  assign range_active_o = (state_q inside {BACK_RANGE_ONE, BACK_CHECK, BACK_WRITE});
  assign sweeping_o     = sweeping_q;
  assign range_emit     = range_active_o || sweeping_o;
  assign throttle_o     = (state_q inside {BACK_RANGE_ONE, BACK_WRITE});
  assign walk_capture_o = (state_q == BACK_WALK) && rsp_valid_i;

  // The next command is taken in the cycle the current one ends
  assign end_ready      = (state_q == BACK_END) && quiet_i;
  assign ready_o        = (state_q == BACK_IDLE) || end_ready;
  assign idle_o         = (state_q == BACK_IDLE);
  assign decode_o       = (state_q == BACK_DECODE);
  assign ending_o       = (state_q == BACK_END);
  assign linking_o      = (state_q == BACK_SPLIT_EMIT);
  assign rebuild_phase  = (state_q inside {BACK_REBUILD, BACK_END});

  // The record unit drops its ready flag only after it has seen the
  // registered read, so the flag is masked while the read is in the register
  assign rec_ready      = rec_ready_i && !rec_read_q;

  // ===========================================================================
  // Phase parts
  // ===========================================================================

  hf_planner_back_command u_command (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .state_i         (state_q),
      .take_i          (take_i),
      .end_ready_i     (end_ready),
      .opcode_i        (cmd_i.opcode),
      .tbl_i           (cmd_i.tbl),
      .add_i           (is_add),
      .delete_i        (is_delete),
      .step_o          (command_step),
      .bad_opcode_i    (bad_opcode_i),
      .bad_arg_i       (bad_arg_i),
      .root_route_i    (root_route_i),
      .root_level_i    (root_level_i),
      .single_word_i   (single_word_i),
      .walk_req_i      (walk_req_i),
      .rb_req_i        (rb_req_i),
      .shared_op_i     (shared_op_i),
      .target_i        (target_i),
      .range_words_i   (range_words_i),
      .rsp_valid_i     (rsp_valid_i),
      .rsp_double_i    (rsp_i.double),
      .walk_level_i    (walk_level_i),
      .chunk_i         (chunk_i),
      .walk_entry_i    (walk_entry_i),
      .walk_next_i     (walk_next_i),
      .barrier_waited_i(barrier_waited_i),
      .inflight_i      (inflight_i),
      .drained_i       (drained_i),
      .reclaiming_i    (reclaiming_i)
  );

  hf_planner_back_range u_range (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .state_i           (state_q),
      .add_i             (is_add),
      .seq_i             (seq_i),
      .tbl_i             (cmd_i.tbl),
      .new_header_i      (new_header_i),
      .step_o            (range_step),
      .rsp_valid_i       (rsp_valid_i),
      .rsp_i             (rsp_i),
      .emit_ready_i      (emit_ready),
      .rec_want_i        (rec_want_i),
      .rec_ready_i       (rec_ready),
      .eval_write_lanes_i(eval_write_lanes_i),
      .eval_held_i       (eval_held_i),
      .eval_shorter_i    (eval_shorter_i),
      .eval_last_i       (eval_last_i),
      .check_done_i      (check_done_i),
      .held_i            (held_i),
      .shorter_i         (shorter_i),
      .change_i          (change_i),
      .ecc_i             (ecc_i),
      .drained_i         (drained_i),
      .sweep_next_o      (sweep_next),
      .sw_start_o        (sw_start_o),
      .sw_busy_i         (sw_busy_i),
      .sw_valid_i        (sw_valid_i),
      .sw_double_i       (sw_double_i),
      .sw_pop_o          (sw_pop_o)
  );

  hf_planner_back_split u_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .state_i      (state_q),
      .step_o       (split_step),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_double_i (rsp_i.double),
      .rec_ready_i  (rec_ready),
      .emit_ready_i (emit_ready),
      .pool_short_i (pool_short_i),
      .pool_dead_i  (pool_dead_i),
      .pop_busy_i   (pop_busy_i),
      .pop_failed_i (pop_failed_i),
      .emit_done_i  (emit_done_i),
      .split_op_i   (split_op_i),
      .split_queue_i(BACK_QUEUE_W'(split_queue_i)),
      .link_op_i    (link_op_i),
      .leaf_level_i (leaf_level_i)
  );

  hf_planner_back_collapse u_collapse (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .state_i           (state_q),
      .delete_i          (is_delete),
      .step_o            (collapse_step),
      .rsp_valid_i       (rsp_valid_i),
      .rsp_i             (rsp_i),
      .emit_ready_i      (emit_ready),
      .emit_idle_i       (emit_idle),
      .rec_ready_i       (rec_ready),
      .rec_bad_i         (rec_bad_i),
      .update_pend_i     (range_update_q),
      .range_collapse_i  (range_collapse_i),
      .parent_collapse_i (parent_collapse_i),
      .rebuilt_collapse_i(rebuilt_collapse_i),
      .rebuild_pend_i    (rebuild_pend_i),
      .rebuild_busy_i    (rebuild_busy_i),
      .parent_level_i    (parent_level_i),
      .walk_chunk_i      (walk_chunk_i),
      .unlink_op_i       (unlink_op_i),
      .col_addr_i        (col_addr_i),
      .col_header_load_o (col_header_load_o),
      .col_header_o      (col_header_o),
      .col_err_o         (col_err_o),
      .reclaim_busy_i    (reclaim_busy_i),
      .reclaim_room_i    (reclaim_room_i)
  );

  // ===========================================================================
  // Phase sequencing
  // ===========================================================================

  // The part that owns the phase decides. An unused code returns to idle.
  always_comb begin
    unique case (state_q)
      BACK_IDLE, BACK_DECODE, BACK_WALK, BACK_READBACK, BACK_BARRIER, BACK_END: begin
        step = command_step;
      end
      BACK_RANGE_ONE, BACK_CHECK, BACK_WRITE, BACK_ROOT, BACK_DRAIN, BACK_SWEEP: begin
        step = range_step;
      end
      BACK_SPLIT_HDR, BACK_POOL, BACK_POP, BACK_SPLIT_EMIT: begin
        step = split_step;
      end
      BACK_META_WB, BACK_COL_HDR, BACK_COL_WAIT, BACK_COLLAPSE, BACK_RECLAIM, BACK_COL_META,
          BACK_REBUILD: begin
        step = collapse_step;
      end
      default: step = '0;
    endcase
  end

  // A failed command pushed nothing, or the queues drop it. A range starts
  // at the target level.
  always_comb begin
    state_d = step.state;
    if (step.fail) begin
      state_d = BACK_END;
    end
    if (step.range_start) begin
      state_d = step.range_single ? BACK_RANGE_ONE : BACK_CHECK;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  // The sweep flag selects the walk's word source, so it has a register of
  // its own instead of a decode of the phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= BACK_IDLE;
      sweeping_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      sweeping_q <= sweep_next;
    end
  end

  // Emitter loads and range record updates leave from registers. A load
  // waits here while the emitter is still busy. The walk registers its
  // evaluated word in every cycle that this slot can take a load, so the
  // word stays in place for a load that waits.
  //
  // The op fields are taken in every cycle the slot is free, because each
  // phase sets them whether or not it loads. The load decision, which waits
  // on the response and the evaluated word, then drives the flag alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_load_q    <= 1'b0;
      emit_op_q      <= 1'b0;
      emit_op_data_q <= '0;
      emit_queue_q   <= '0;
      emit_range_q   <= 1'b0;
      range_update_q <= 1'b0;
    end else begin
      range_update_q <= step.range_update;
      if (emit_ready) begin
        emit_load_q    <= step.emit_load;
        emit_op_q      <= step.emit_op;
        emit_op_data_q <= step.emit_op_data;
        emit_queue_q   <= WQ_IDX_W'(step.emit_queue);
        emit_range_q   <= range_emit;
      end
    end
  end

  // Record reads leave from a register, so that no walk or sweep word path
  // reaches the allocators' metadata ports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_read_q       <= 1'b0;
      rec_read_level_q <= '0;
      rec_read_id_q    <= '0;
    end else begin
      rec_read_q <= step.rec_read;
      if (step.rec_read) begin
        rec_read_level_q <= step.rec_read_level;
        rec_read_id_q    <= step.rec_read_id;
      end
    end
  end

  // ===========================================================================
  // Command summary
  // ===========================================================================

  logic [NUM_LEVELS-1:0] split_levels;
  logic [NUM_LEVELS-1:0] reclaim_level;
  logic [NUM_LEVELS-1:0] popped_q;
  logic [NUM_LEVELS-1:0] unlinked_q;

  // A split pops one chunk at each level below the leaf down to the target,
  // as the split engine's pool check counts them, and keeps all of them from
  // its commit on
  always_comb begin
    split_levels = '0;
    for (int level = 1; level < NUM_LEVELS; level++) begin
      split_levels[level] = (LEVEL_W'(level) > leaf_level_i) && (LEVEL_W'(level) <= target_i);
    end
  end

  // The chunk handed to reclamation lies one level below the unlinked entry
  always_comb begin
    reclaim_level = '0;
    for (int level = 1; level < NUM_LEVELS; level++) begin
      reclaim_level[level] = (parent_level_i == LEVEL_W'(level - 1));
    end
  end

  // Every failure comes before the commit and every collapse after it, so a
  // failed command ends with both masks clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q   <= '0;
      unlinked_q <= '0;
    end else if (take_i) begin
      popped_q   <= '0;
      unlinked_q <= '0;
    end else begin
      if (step.chunk_write) begin
        popped_q <= split_levels;
      end
      if (step.reclaim_fire) begin
        unlinked_q <= unlinked_q | reclaim_level;
      end
    end
  end

  assign popped_o            = popped_q;
  assign unlinked_o          = unlinked_q;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign rsp_pop_o           = step.rsp_pop;
  assign one_now_o           = step.one_now;
  assign one_req_o           = step.one_req;
  assign walk_reset_o        = (state_q == BACK_DECODE);
  assign walk_step_o         = step.walk_step;
  assign range_start_o       = step.range_start;
  assign range_chunk_o       = step.range_chunk;
  assign scan_start_o        = step.scan_start;
  assign write_start_o       = step.write_start;
  assign eval_pop_o          = step.eval_pop;
  assign check_o             = step.check;

  assign emit_ready          = !emit_load_q || emit_free_i;
  assign eval_capture_o      = emit_ready;
  assign emit_idle           = !emit_load_q && emit_idle_i;
  assign emit_load_o         = emit_load_q && emit_free_i;
  assign emit_load_op_o      = emit_op_q;
  assign emit_load_op_data_o = emit_op_data_q;
  assign emit_load_queue_o   = emit_queue_q;
  assign emit_load_range_o   = emit_range_q;
  assign emit_pend_o         = emit_load_q;

  assign leaf_capture_o      = step.leaf_capture;
  assign header_load_o       = step.header_load;
  assign pop_start_o         = step.pop_start;
  assign pop_return_o        = step.pop_return;
  assign chunk_write_o       = step.chunk_write;
  assign emit_start_o        = step.emit_start;
  assign emit_advance_o      = step.emit_advance;

  assign rec_read_o          = rec_read_q;
  assign rec_read_level_o    = rec_read_level_q;
  assign rec_read_id_o       = rec_read_id_q;
  assign rec_want_set_o      = step.rec_want_set;
  assign range_update_o      = range_update_q;
  assign range_close_o       = step.range_close;
  assign leaf_close_o        = step.leaf_close;
  assign parent_close_o      = step.parent_close;
  assign rebuilt_close_o     = step.rebuilt_close;
  assign reclaim_fire_o      = step.reclaim_fire;

  assign commit_o            = step.commit;
  assign abort_o             = step.fail;
  assign fail_o              = step.fail;
  assign fail_status_o       = step.fail_status;
  assign readback_o          = step.readback;
  assign end_o               = step.finish;
  assign barrier_o           = (state_q == BACK_BARRIER);
  assign word_err_o          = step.word_err;
  assign rebuild_fire_o      = rebuild_phase && rebuild_pend_i && emit_idle;


  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT_STATIC(a_queue_width, WQ_IDX_W == BACK_QUEUE_W)
  `HF_ASSERT(a_commit_once, step.commit |=> (state_q != BACK_IDLE))
  `HF_ASSERT(a_rsp_pop_valid, rsp_pop_o |-> rsp_valid_i)
  `HF_ASSERT(a_emit_load_ready, step.emit_load |-> emit_ready)
  `HF_ASSERT(a_emit_op_outside_range, (step.emit_load && !range_emit) |-> step.emit_op)
  `HF_ASSERT(a_sweep_flag, sweeping_q == (state_q == BACK_SWEEP))
  `HF_ASSERT(a_record_read_apart, step.rec_read |=> !step.rec_read)
  `HF_ASSERT(a_fail_with_status, step.fail |-> (step.fail_status != ST_OK))
  `HF_ASSERT(a_summary_apart, take_i |-> !(step.chunk_write || step.reclaim_fire))
  `HF_ASSERT(a_pop_once, step.chunk_write |-> (popped_q == '0))
  `HF_ASSERT(a_unlink_once, step.reclaim_fire |-> ((unlinked_q & reclaim_level) == '0))
  `HF_ASSERT(a_unlink_below_root, step.reclaim_fire |-> $onehot(reclaim_level))

  // A waiting load keeps its fields
  logic [$bits(hf_wq_op_t)+WQ_IDX_W+1:0] emit_fields;
  assign emit_fields = {emit_op_q, emit_op_data_q, emit_queue_q, emit_range_q};
  `HF_ASSERT(a_emit_fields_held, (emit_load_q && !emit_free_i) |=> $stable(emit_fields))

endmodule
