// =============================================================================
// hf_planner_back_command.sv : back decode, walk, readback and end phases
// =============================================================================

`include "hf_assert.svh"

module hf_planner_back_command
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Phase and command
    input  hf_back_state_e               state_i,
    input  logic                         take_i,
    input  logic                         end_ready_i,
    input  logic           [        7:0] opcode_i,
    input  logic           [TABLE_W-1:0] tbl_i,
    input  logic                         add_i,
    input  logic                         delete_i,
    output hf_back_step_t                step_o,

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

    // Walk words
    input logic                     rsp_valid_i,
    input logic                     rsp_double_i,
    input logic       [LEVEL_W-1:0] walk_level_i,
    input logic       [CHUNK_W-1:0] chunk_i,
    // verilator lint_off UNUSEDSIGNAL
    input hf_entry_t                walk_entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input hf_rd_req_t               walk_next_i,

    // Barrier
    input logic       barrier_waited_i,
    input logic [3:0] inflight_i,
    input logic       drained_i,
    input logic       reclaiming_i
);

  localparam int unsigned WORDS_W = ROOT_BITS - LANE_W + 1;

  // ===========================================================================
  // Phases
  // ===========================================================================

  always_comb begin
    step_o       = '0;
    step_o.state = state_i;

    unique case (state_i)
      BACK_IDLE: begin
        if (take_i) begin
          step_o.state = BACK_DECODE;
        end
      end

      // The shared-array op is offered for every command and loaded only
      // for a shared-array write
      BACK_DECODE: begin
        step_o.emit_op      = 1'b1;
        step_o.emit_op_data = shared_op_i;
        step_o.emit_queue   = BACK_QUEUE_W'(WQ_SHARED);
        if (bad_opcode_i) begin
          step_o.fail        = 1'b1;
          step_o.fail_status = ST_BAD_OPCODE;
        end else if (bad_arg_i) begin
          step_o.fail        = 1'b1;
          step_o.fail_status = ST_BAD_ARG;
        end else if (opcode_i inside {8'(OP_NH_WRITE), 8'(OP_GROUP_WRITE), 8'(OP_BUCKET_WRITE)}) begin
          step_o.commit    = 1'b1;
          step_o.emit_load = 1'b1;
          step_o.state     = BACK_END;
        end else if (opcode_i == 8'(OP_READBACK)) begin
          step_o.one_now = 1'b1;
          step_o.one_req = rb_req_i;
          step_o.state   = BACK_READBACK;
        end else if (opcode_i == 8'(OP_BARRIER)) begin
          step_o.state = BACK_BARRIER;
        end else if (root_route_i) begin
          step_o.one_now       = 1'b1;
          step_o.one_req.array = ARR_HDR_ROOT;
          step_o.one_req.row   = ROW_W'(tbl_i);
          step_o.state         = BACK_ROOT;
        end else if (root_level_i) begin
          step_o.range_start  = 1'b1;
          step_o.range_single = single_word_i;
        end else begin
          step_o.one_now = 1'b1;
          step_o.one_req = walk_req_i;
          step_o.state   = BACK_WALK;
        end
      end

      // Follow pivots down to the target level
      BACK_WALK: begin
        if (rsp_valid_i) begin
          step_o.rsp_pop = 1'b1;
          if (rsp_double_i) begin
            step_o.fail        = 1'b1;
            step_o.fail_status = ST_ECC_ERROR;
          end else if (walk_entry_i.child) begin
            if (walk_level_i + 1'b1 == target_i) begin
              step_o.range_start  = 1'b1;
              step_o.range_chunk  = walk_entry_i.payload;
              step_o.range_single = (range_words_i == WORDS_W'(1));
              if (add_i || delete_i) begin
                step_o.rec_read       = 1'b1;
                step_o.rec_read_level = target_i;
                step_o.rec_read_id    = walk_entry_i.payload;
                step_o.rec_want_set   = 1'b1;
              end
            end else begin
              step_o.walk_step = 1'b1;
              step_o.one_now   = 1'b1;
              step_o.one_req   = walk_next_i;
            end
          end else if (add_i) begin
            step_o.leaf_capture = 1'b1;
            if (walk_level_i != '0) begin
              step_o.rec_read       = 1'b1;
              step_o.rec_read_level = walk_level_i;
              step_o.rec_read_id    = chunk_i;
            end
            if (walk_entry_i.inherited) begin
              step_o.one_now = 1'b1;
              if (walk_level_i == '0) begin
                step_o.one_req.array = ARR_HDR_ROOT;
                step_o.one_req.row   = ROW_W'(tbl_i);
              end else begin
                step_o.one_req = header_addr(walk_level_i, chunk_i);
              end
              step_o.state = BACK_SPLIT_HDR;
            end else begin
              step_o.state = BACK_POOL;
            end
          end else begin
            step_o.fail        = 1'b1;
            step_o.fail_status = ST_NOT_FOUND;
          end
        end
      end

      BACK_READBACK: begin
        if (rsp_valid_i) begin
          step_o.rsp_pop = 1'b1;
          if (rsp_double_i) begin
            step_o.fail        = 1'b1;
            step_o.fail_status = ST_ECC_ERROR;
          end else begin
            step_o.commit   = 1'b1;
            step_o.readback = 1'b1;
            step_o.state    = BACK_END;
          end
        end
      end

      // Every earlier command completed, lookups drained, no reclaim pending
      BACK_BARRIER: begin
        if (barrier_waited_i && (inflight_i == '0) && drained_i && !reclaiming_i) begin
          step_o.commit = 1'b1;
          step_o.state  = BACK_END;
        end
      end

      // Wait for the last push and the last response of the command
      BACK_END: begin
        if (rsp_valid_i) begin
          step_o.rsp_pop = 1'b1;
        end
        if (end_ready_i) begin
          step_o.finish = 1'b1;
          step_o.state  = take_i ? BACK_DECODE : BACK_IDLE;
        end
      end

      default: ;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT(a_read_or_range, !(step_o.one_now && step_o.range_start))
  `HF_ASSERT(a_finish_ready, step_o.finish |-> end_ready_i)
  `HF_ASSERT(a_take_phase, (take_i && step_o.state != state_i) |-> (step_o.state == BACK_DECODE))

endmodule
