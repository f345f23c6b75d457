// =============================================================================
// hf_planner_back.sv : planner phases, commit, abort and end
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
    output logic col_err_o
);

  localparam int unsigned WORDS_W = ROOT_BITS - LANE_W + 1;
  localparam int unsigned LEVEL_SLOTS = 1 << LEVEL_W;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  typedef enum logic [4:0] {
    S_IDLE,
    S_DECODE,
    S_WALK,
    S_RANGE_ONE,
    S_CHECK,
    S_WRITE,
    S_ROOT,
    S_DRAIN,
    S_SWEEP,
    S_SPLIT_HDR,
    S_POOL,
    S_POP,
    S_SPLIT_EMIT,
    S_READBACK,
    S_BARRIER,
    S_META_WB,
    S_COL_HDR,
    S_COL_WAIT,
    S_COLLAPSE,
    S_RECLAIM,
    S_COL_META,
    S_REBUILD,
    S_END
  } state_e;

  state_e                                    state_q;
  state_e                                    state_d;
  logic                                      end_ready;
  logic                                      end_fire;
  logic                                      commit_d;
  logic                                      abort_d;
  logic                                      err_d;
  logic                                      readback_d;
  logic                                      is_add;
  logic                                      is_delete;
  logic                                      fail_req;
  hf_status_e                                fail_status;
  logic                                      range_single;
  logic                                      range_emit;
  hf_header_t                                rsp_header;
  logic                                      emit_load;
  logic                                      emit_op;
  hf_wq_op_t                                 emit_op_data;
  logic       [   WQ_IDX_W-1:0]              emit_queue;
  logic                                      emit_ready;
  logic                                      emit_idle;
  logic                                      range_update;
  logic                                      emit_load_q;
  logic                                      emit_op_q;
  hf_wq_op_t                                 emit_op_data_q;
  logic       [   WQ_IDX_W-1:0]              emit_queue_q;
  logic                                      emit_range_q;
  logic                                      range_update_q;
  logic                                      rec_read;
  logic       [    LEVEL_W-1:0]              rec_read_level;
  logic       [    CHUNK_W-1:0]              rec_read_id;
  logic                                      rec_read_q;
  logic       [    LEVEL_W-1:0]              rec_read_level_q;
  logic       [    CHUNK_W-1:0]              rec_read_id_q;
  logic                                      rec_ready;

  // The level index is 3 bits wide, so the chunks are widened to eight levels
  logic       [LEVEL_SLOTS-1:0][CHUNK_W-1:0] walk_chunk;
  assign walk_chunk     = (LEVEL_SLOTS * CHUNK_W)'(walk_chunk_i);

  assign is_add         = (cmd_i.opcode == 8'(OP_ADD));
  assign is_delete      = (cmd_i.opcode == 8'(OP_DELETE));
  assign rsp_header     = hf_header_t'(rsp_i.data[HDR_DATA_W-1:0]);
  assign range_active_o = (state_q inside {S_RANGE_ONE, S_CHECK, S_WRITE});
  assign sweeping_o     = (state_q == S_SWEEP);
  assign range_emit     = range_active_o || sweeping_o;
  assign throttle_o     = (state_q inside {S_RANGE_ONE, S_WRITE});
  assign walk_capture_o = (state_q == S_WALK) && rsp_valid_i;

  // The next command is taken in the cycle the current one ends
  assign end_ready      = (state_q == S_END) && quiet_i;
  assign ready_o        = (state_q == S_IDLE) || end_ready;
  assign idle_o         = (state_q == S_IDLE);
  assign decode_o       = (state_q == S_DECODE);
  assign ending_o       = (state_q == S_END);
  assign linking_o      = (state_q == S_SPLIT_EMIT);

  // ===========================================================================
  // Phase sequencing
  // ===========================================================================

  state_e meta_after;
  assign meta_after = rec_want_i ? S_META_WB : S_END;

  // The record unit drops its ready flag only after it has seen the
  // registered read, so the flag is masked while the read is in the register
  assign rec_ready  = rec_ready_i && !rec_read_q;

  always_comb begin
    state_d         = state_q;
    commit_d        = 1'b0;
    abort_d         = 1'b0;
    err_d           = 1'b0;
    rsp_pop_o       = 1'b0;
    end_fire        = 1'b0;
    readback_d      = 1'b0;
    fail_req        = 1'b0;
    fail_status     = ST_OK;
    one_now_o       = 1'b0;
    one_req_o       = '0;
    walk_step_o     = 1'b0;
    range_start_o   = 1'b0;
    range_chunk_o   = '0;
    range_single    = 1'b0;
    scan_start_o    = 1'b0;
    write_start_o   = 1'b0;
    eval_pop_o      = 1'b0;
    check_o         = 1'b0;
    emit_load       = 1'b0;
    emit_op         = 1'b0;
    emit_op_data    = '0;
    emit_queue      = '0;
    leaf_capture_o  = 1'b0;
    header_load_o   = 1'b0;
    pop_start_o     = 1'b0;
    pop_return_o    = 1'b0;
    chunk_write_o   = 1'b0;
    emit_start_o    = 1'b0;
    emit_advance_o  = 1'b0;
    rec_read        = 1'b0;
    rec_read_level  = '0;
    rec_read_id     = '0;
    rec_want_set_o  = 1'b0;
    range_update    = 1'b0;
    range_close_o   = 1'b0;
    leaf_close_o    = 1'b0;
    parent_close_o  = 1'b0;
    rebuilt_close_o = 1'b0;
    reclaim_fire_o  = 1'b0;

    unique case (state_q)
      S_IDLE: begin
        if (take_i) begin
          state_d = S_DECODE;
        end
      end

      S_DECODE: begin
        if (bad_opcode_i) begin
          fail_req    = 1'b1;
          fail_status = ST_BAD_OPCODE;
        end else if (bad_arg_i) begin
          fail_req    = 1'b1;
          fail_status = ST_BAD_ARG;
        end else if (cmd_i.opcode inside {8'(OP_NH_WRITE), 8'(OP_GROUP_WRITE),
                                          8'(OP_BUCKET_WRITE)}) begin
          commit_d     = 1'b1;
          emit_load    = 1'b1;
          emit_op      = 1'b1;
          emit_op_data = shared_op_i;
          emit_queue   = WQ_IDX_W'(WQ_SHARED);
          state_d      = S_END;
        end else if (cmd_i.opcode == 8'(OP_READBACK)) begin
          one_now_o = 1'b1;
          one_req_o = rb_req_i;
          state_d   = S_READBACK;
        end else if (cmd_i.opcode == 8'(OP_BARRIER)) begin
          state_d = S_BARRIER;
        end else if (root_route_i) begin
          one_now_o       = 1'b1;
          one_req_o       = '0;
          one_req_o.array = ARR_HDR_ROOT;
          one_req_o.row   = ROW_W'(cmd_i.tbl);
          state_d         = S_ROOT;
        end else if (root_level_i) begin
          range_start_o = 1'b1;
          range_chunk_o = '0;
          range_single  = single_word_i;
        end else begin
          one_now_o = 1'b1;
          one_req_o = walk_req_i;
          state_d   = S_WALK;
        end
      end

      // Follow pivots down to the target level
      S_WALK: begin
        if (rsp_valid_i) begin
          rsp_pop_o = 1'b1;
          if (rsp_i.double) begin
            fail_req    = 1'b1;
            fail_status = ST_ECC_ERROR;
          end else if (walk_entry_i.child) begin
            if (walk_level_i + 1'b1 == target_i) begin
              range_start_o = 1'b1;
              range_chunk_o = walk_entry_i.payload;
              range_single  = (range_words_i == WORDS_W'(1));
              if (is_add || is_delete) begin
                rec_read       = 1'b1;
                rec_read_level = target_i;
                rec_read_id    = walk_entry_i.payload;
                rec_want_set_o = 1'b1;
              end
            end else begin
              walk_step_o = 1'b1;
              one_now_o   = 1'b1;
              one_req_o   = walk_next_i;
            end
          end else if (is_add) begin
            leaf_capture_o = 1'b1;
            if (walk_level_i != '0) begin
              rec_read       = 1'b1;
              rec_read_level = walk_level_i;
              rec_read_id    = chunk_i;
            end
            if (walk_entry_i.inherited) begin
              one_now_o = 1'b1;
              if (walk_level_i == '0) begin
                one_req_o       = '0;
                one_req_o.array = ARR_HDR_ROOT;
                one_req_o.row   = ROW_W'(cmd_i.tbl);
              end else begin
                one_req_o = header_addr(walk_level_i, chunk_i);
              end
              state_d = S_SPLIT_HDR;
            end else begin
              state_d = S_POOL;
            end
          end else begin
            fail_req    = 1'b1;
            fail_status = ST_NOT_FOUND;
          end
        end
      end

      // Single-word range: decide and emit from the same read. A word read
      // ahead can come before the chunk record it updates
      S_RANGE_ONE: begin
        if (rsp_valid_i && emit_ready && (!rec_want_i || rec_ready)) begin
          rsp_pop_o  = 1'b1;
          eval_pop_o = 1'b1;
          if (rsp_i.double) begin
            fail_req    = 1'b1;
            fail_status = ST_ECC_ERROR;
          end else if (is_add && eval_held_i) begin
            fail_req    = 1'b1;
            fail_status = ST_EXISTS;
          end else if (!is_add && !eval_held_i && eval_shorter_i) begin
            fail_req    = 1'b1;
            fail_status = ST_NOT_FOUND;
          end else begin
            commit_d     = 1'b1;
            emit_load    = 1'b1;
            range_update = (eval_write_lanes_i != '0);
            state_d      = meta_after;
          end
        end
      end

      // Check pass over a multi-word range
      S_CHECK: begin
        if (rsp_valid_i) begin
          rsp_pop_o  = 1'b1;
          eval_pop_o = 1'b1;
          check_o    = 1'b1;
        end else if (check_done_i) begin
          if (ecc_i) begin
            fail_req    = 1'b1;
            fail_status = ST_ECC_ERROR;
          end else if (is_add && held_i) begin
            fail_req    = 1'b1;
            fail_status = ST_EXISTS;
          end else if (!is_add && !held_i && shorter_i) begin
            fail_req    = 1'b1;
            fail_status = ST_NOT_FOUND;
          end else begin
            commit_d = 1'b1;
            if (change_i) begin
              write_start_o = 1'b1;
              state_d       = S_WRITE;
            end else begin
              state_d = S_END;
            end
          end
        end
      end

      // Write pass, also the default-route scan; runs after commit
      S_WRITE: begin
        if (rsp_valid_i && emit_ready) begin
          rsp_pop_o  = 1'b1;
          eval_pop_o = 1'b1;
          if (rsp_i.double) begin
            err_d = 1'b1;
          end else begin
            emit_load    = 1'b1;
            range_update = (eval_write_lanes_i != '0);
          end
          if (eval_last_i) begin
            state_d = meta_after;
          end
        end
      end

      // Default route: the root header alone decides the status
      S_ROOT: begin
        if (rsp_valid_i && emit_ready) begin
          rsp_pop_o = 1'b1;
          if (is_add && rsp_header.valid) begin
            fail_req    = 1'b1;
            fail_status = ST_EXISTS;
          end else if (!is_add && !rsp_header.valid) begin
            fail_req    = 1'b1;
            fail_status = ST_NOT_FOUND;
          end else begin
            commit_d = 1'b1;
            emit_load = 1'b1;
            emit_op = 1'b1;
            emit_op_data = make_op(
              seq_i,
              WQ_LIVE,
              '{array: ARR_HDR_ROOT, bank: '0, row: ROW_W'(cmd_i.tbl)},
              '1,
              WORD_DATA_W'(new_header_i)
            );
            emit_queue = '0;
            scan_start_o = 1'b1;
            state_d = S_DRAIN;
          end
        end
      end

      // The sweep reads without hazard checks, so every queued write must
      // have been performed first
      S_DRAIN: begin
        if (drained_i) begin
          state_d = S_SWEEP;
        end
      end

      // Words with inheriting pivots from the sweep, in any order
      S_SWEEP: begin
        if (sw_pop_o) begin
          if (sw_double_i) begin
            err_d = 1'b1;
          end else begin
            emit_load = 1'b1;
          end
        end else if (!sw_busy_i && !sw_valid_i) begin
          state_d = meta_after;
        end
      end

      // Split: the inherited route of the leaf becomes the new headers
      S_SPLIT_HDR: begin
        if (rsp_valid_i) begin
          rsp_pop_o = 1'b1;
          if (rsp_i.double) begin
            fail_req    = 1'b1;
            fail_status = ST_ECC_ERROR;
          end else begin
            header_load_o = 1'b1;
            state_d       = S_POOL;
          end
        end
      end

      // Hold while reclaiming chunks can still cover the split
      S_POOL: begin
        if (pool_dead_i) begin
          fail_req    = 1'b1;
          fail_status = ST_NO_SPACE;
        end else if (!pool_short_i) begin
          pop_start_o = 1'b1;
          state_d = S_POP;
        end
      end

      // The leaf's record is closed with the commit, so it must be in
      S_POP: begin
        if (!pop_busy_i && ((leaf_level_i == '0) || rec_ready)) begin
          if (pop_failed_i) begin
            pop_return_o  = 1'b1;
            fail_req    = 1'b1;
            fail_status = ST_ECC_ERROR;
          end else begin
            commit_d      = 1'b1;
            chunk_write_o = 1'b1;
            leaf_close_o  = (leaf_level_i != '0);
            emit_start_o  = 1'b1;
            state_d       = S_SPLIT_EMIT;
          end
        end
      end

      // Fresh chunks top down, then the link
      S_SPLIT_EMIT: begin
        if (emit_ready) begin
          emit_load = 1'b1;
          emit_op   = 1'b1;
          if (emit_done_i) begin
            emit_op_data = link_op_i;
            emit_queue   = WQ_IDX_W'(leaf_level_i);
            state_d      = S_END;
          end else begin
            emit_op_data   = split_op_i;
            emit_queue     = split_queue_i;
            emit_advance_o = 1'b1;
          end
        end
      end

      S_READBACK: begin
        if (rsp_valid_i) begin
          rsp_pop_o = 1'b1;
          if (rsp_i.double) begin
            fail_req    = 1'b1;
            fail_status = ST_ECC_ERROR;
          end else begin
            commit_d   = 1'b1;
            readback_d = 1'b1;
            state_d    = S_END;
          end
        end
      end

      // Every earlier command completed, lookups drained, no reclaim pending
      S_BARRIER: begin
        if (barrier_waited_i && (inflight_i == '0) && drained_i && !reclaiming_i) begin
          commit_d = 1'b1;
          state_d  = S_END;
        end
      end

      // Range chunk record; a delete that empties the chunk collapses it
      S_META_WB: begin
        if (rec_ready && !range_update_q) begin
          range_close_o = 1'b1;
          if (rec_bad_i && is_delete) begin
            state_d = S_REBUILD;
          end else begin
            state_d = range_collapse_i ? S_COL_HDR : S_END;
          end
        end
      end

      // Header route of the collapsing chunk, read behind every queued write
      S_COL_HDR: begin
        one_now_o = 1'b1;
        one_req_o = col_addr_i;
        state_d   = S_COL_WAIT;
      end

      // An uncorrectable header is reported and leaves an inheriting leaf
      S_COL_WAIT: begin
        if (rsp_valid_i) begin
          rsp_pop_o = 1'b1;
          state_d   = S_COLLAPSE;
        end
      end

      // Unlink once the allocator has a wait slot for the chunk
      S_COLLAPSE: begin
        if (emit_ready && reclaim_room_i) begin
          emit_load    = 1'b1;
          emit_op      = 1'b1;
          emit_op_data = unlink_op_i;
          emit_queue   = WQ_IDX_W'(parent_level_i);
          state_d      = S_RECLAIM;
        end
      end

      // The chunk goes to the allocator only after its unlink is queued
      S_RECLAIM: begin
        if (emit_idle) begin
          reclaim_fire_o = 1'b1;
          state_d        = S_END;
          if (parent_level_i != '0) begin
            rec_read       = 1'b1;
            rec_read_level = parent_level_i;
            rec_read_id    = walk_chunk[parent_level_i];
            state_d        = S_COL_META;
          end
        end
      end

      // Parent record, and the parent in turn when it is left empty
      S_COL_META: begin
        if (rec_ready && !reclaim_busy_i) begin
          parent_close_o = 1'b1;
          if (rec_bad_i) begin
            state_d = S_REBUILD;
          end else begin
            state_d = parent_collapse_i ? S_COL_HDR : S_END;
          end
        end
      end

      // A collapse on an uncorrectable record waits for the rebuilt one. The
      // rebuild reads wait for this command's queued writes, so the counts
      // already include the deletion or the unlink.
      S_REBUILD: begin
        if (!rebuild_pend_i && !rebuild_busy_i && rec_ready) begin
          rebuilt_close_o = 1'b1;
          state_d         = rebuilt_collapse_i ? S_COL_HDR : S_END;
        end
      end

      // Wait for the last push and the last response of the command
      S_END: begin
        if (rsp_valid_i) begin
          rsp_pop_o = 1'b1;
        end
        if (end_ready) begin
          end_fire = 1'b1;
          state_d  = S_IDLE;
          if (take_i) begin
            state_d = S_DECODE;
          end
        end
      end

      default: state_d = S_IDLE;
    endcase

    // Fail the command: nothing of it was pushed, or the queues drop it
    if (fail_req) begin
      abort_d = 1'b1;
      state_d = S_END;
    end

    // Start the range at the target level
    if (range_start_o) begin
      state_d = range_single ? S_RANGE_ONE : S_CHECK;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Emitter loads and range record updates leave from registers. A load
  // waits here while the emitter is still busy. The walk registers its
  // evaluated word in every cycle that this slot can take a load, so the
  // word stays in place for a load that waits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_load_q    <= 1'b0;
      emit_op_q      <= 1'b0;
      emit_op_data_q <= '0;
      emit_queue_q   <= '0;
      emit_range_q   <= 1'b0;
      range_update_q <= 1'b0;
    end else begin
      range_update_q <= range_update;
      if (emit_ready) begin
        emit_load_q <= emit_load;
      end
      if (emit_load) begin
        emit_op_q      <= emit_op;
        emit_op_data_q <= emit_op_data;
        emit_queue_q   <= emit_queue;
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
      rec_read_q <= rec_read;
      if (rec_read) begin
        rec_read_level_q <= rec_read_level;
        rec_read_id_q    <= rec_read_id;
      end
    end
  end

  assign rec_read_o          = rec_read_q;
  assign rec_read_level_o    = rec_read_level_q;
  assign rec_read_id_o       = rec_read_id_q;

  assign emit_ready          = !emit_load_q || emit_free_i;
  assign eval_capture_o      = emit_ready;
  assign emit_idle           = !emit_load_q && emit_idle_i;
  assign emit_load_o         = emit_load_q && emit_free_i;
  assign emit_load_op_o      = emit_op_q;
  assign emit_load_op_data_o = emit_op_data_q;
  assign emit_load_queue_o   = emit_queue_q;
  assign emit_load_range_o   = emit_range_q;
  assign emit_pend_o         = emit_load_q;
  assign range_update_o      = range_update_q;

  assign commit_o            = commit_d;
  assign abort_o             = abort_d;
  assign fail_o              = fail_req;
  assign fail_status_o       = fail_status;
  assign readback_o          = readback_d;
  assign end_o               = end_fire;
  assign barrier_o           = (state_q == S_BARRIER);
  assign word_err_o          = err_d;

  // Sweep words and the header of a collapsing chunk
  assign sw_start_o          = (state_q == S_DRAIN) && drained_i;
  assign sw_pop_o            = (state_q == S_SWEEP) && sw_valid_i && emit_ready;
  assign col_header_load_o   = (state_q == S_COL_WAIT) && rsp_valid_i;
  assign col_header_o        = (col_header_load_o && !rsp_i.double) ? rsp_header : '0;
  assign col_err_o           = col_header_load_o && rsp_i.double;

  // Rebuilds and the walk reset
  assign rebuild_fire_o      = (state_q inside {S_REBUILD, S_END}) && rebuild_pend_i && emit_idle;
  assign walk_reset_o        = (state_q == S_DECODE);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT(a_parent_level_range,
             (state_q == S_RECLAIM) |-> (parent_level_i < LEVEL_W'(NUM_LEVELS)))
  `HF_ASSERT(a_commit_once, commit_d |=> (state_q != S_IDLE))
  `HF_ASSERT(a_rsp_pop_valid, rsp_pop_o |-> rsp_valid_i)
  `HF_ASSERT(a_emit_load_ready, emit_load |-> emit_ready)
  `HF_ASSERT(a_update_with_load, range_update |-> emit_load)
  `HF_ASSERT(a_update_on_record, (range_update && rec_want_i) |-> rec_ready)
  `HF_ASSERT(a_record_read_apart, rec_read |=> !rec_read)

  // Only the uncorrectable flag of a response decides
  logic unused;
  assign unused = rsp_i.single;

endmodule
