// =============================================================================
// hf_planner_back_split.sv : back split phases, pool wait to link
// =============================================================================

`include "hf_assert.svh"

module hf_planner_back_split
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Phase
    input  hf_back_state_e state_i,
    output hf_back_step_t  step_o,

    // Leaf header and chunk records
    input logic rsp_valid_i,
    input logic rsp_double_i,
    input logic rec_ready_i,
    input logic emit_ready_i,

    // Split
    input logic                         pool_short_i,
    input logic                         pool_dead_i,
    input logic                         pop_busy_i,
    input logic                         pop_failed_i,
    input logic                         emit_done_i,
    input hf_wq_op_t                    split_op_i,
    input logic      [BACK_QUEUE_W-1:0] split_queue_i,
    input hf_wq_op_t                    link_op_i,
    input logic      [     LEVEL_W-1:0] leaf_level_i
);

  // ===========================================================================
  // Phases
  // ===========================================================================

  always_comb begin
    step_o       = '0;
    step_o.state = state_i;

    unique case (state_i)
      // The inherited route of the leaf becomes the new headers
      BACK_SPLIT_HDR: begin
        if (rsp_valid_i) begin
          step_o.rsp_pop = 1'b1;
          if (rsp_double_i) begin
            step_o.fail        = 1'b1;
            step_o.fail_status = ST_ECC_ERROR;
          end else begin
            step_o.header_load = 1'b1;
            step_o.state       = BACK_POOL;
          end
        end
      end

      // Hold while reclaiming chunks can still cover the split
      BACK_POOL: begin
        if (pool_dead_i) begin
          step_o.fail        = 1'b1;
          step_o.fail_status = ST_NO_SPACE;
        end else if (!pool_short_i) begin
          step_o.pop_start = 1'b1;
          step_o.state     = BACK_POP;
        end
      end

      // The leaf's record is closed with the commit, so it must be in
      BACK_POP: begin
        if (!pop_busy_i && ((leaf_level_i == '0) || rec_ready_i)) begin
          if (pop_failed_i) begin
            step_o.pop_return  = 1'b1;
            step_o.fail        = 1'b1;
            step_o.fail_status = ST_ECC_ERROR;
          end else begin
            step_o.commit      = 1'b1;
            step_o.chunk_write = 1'b1;
            step_o.leaf_close  = (leaf_level_i != '0);
            step_o.emit_start  = 1'b1;
            step_o.state       = BACK_SPLIT_EMIT;
          end
        end
      end

      // Fresh chunks top down, then the link
      BACK_SPLIT_EMIT: begin
        step_o.emit_op = 1'b1;
        if (emit_done_i) begin
          step_o.emit_op_data = link_op_i;
          step_o.emit_queue   = BACK_QUEUE_W'(leaf_level_i);
        end else begin
          step_o.emit_op_data = split_op_i;
          step_o.emit_queue   = split_queue_i;
        end
        if (emit_ready_i) begin
          step_o.emit_load = 1'b1;
          if (emit_done_i) begin
            step_o.state = BACK_END;
          end else begin
            step_o.emit_advance = 1'b1;
          end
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

  `HF_ASSERT(a_commit_popped, step_o.commit |-> (!pop_busy_i && !pop_failed_i))
  `HF_ASSERT(a_leaf_record, step_o.leaf_close |-> rec_ready_i)

endmodule
