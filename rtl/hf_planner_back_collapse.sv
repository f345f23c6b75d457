// =============================================================================
// hf_planner_back_collapse.sv : back record, collapse and rebuild phases
// =============================================================================

`include "hf_assert.svh"

module hf_planner_back_collapse
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Phase and command
    input  hf_back_state_e state_i,
    input  logic           delete_i,
    output hf_back_step_t  step_o,

    // Responses and emitter
    input logic       rsp_valid_i,
    input hf_rd_rsp_t rsp_i,
    input logic       emit_ready_i,
    input logic       emit_idle_i,

    // Chunk records
    input logic rec_ready_i,
    input logic rec_bad_i,
    input logic update_pend_i,
    input logic range_collapse_i,
    input logic parent_collapse_i,
    input logic rebuilt_collapse_i,
    input logic rebuild_pend_i,
    input logic rebuild_busy_i,

    // Collapse
    input  logic       [   LEVEL_W-1:0]              parent_level_i,
    input  logic       [NUM_LEVELS-1:0][CHUNK_W-1:0] walk_chunk_i,
    input  hf_wq_op_t                                unlink_op_i,
    input  hf_rd_req_t                               col_addr_i,
    output logic                                     col_header_load_o,
    output hf_header_t                               col_header_o,
    output logic                                     col_err_o,
    input  logic                                     reclaim_busy_i,
    input  logic                                     reclaim_room_i
);

  localparam int unsigned LEVEL_SLOTS = 1 << LEVEL_W;

  // The level index is 3 bits wide, so the chunks are widened to eight levels
  logic [LEVEL_SLOTS-1:0][CHUNK_W-1:0] walk_chunk;
  assign walk_chunk = (LEVEL_SLOTS * CHUNK_W)'(walk_chunk_i);

  // ===========================================================================
  // Phases
  // ===========================================================================

  always_comb begin
    step_o       = '0;
    step_o.state = state_i;

    unique case (state_i)
      // Range chunk record; a delete that empties the chunk collapses it
      BACK_META_WB: begin
        if (rec_ready_i && !update_pend_i) begin
          step_o.range_close = 1'b1;
          if (rec_bad_i && delete_i) begin
            step_o.state = BACK_REBUILD;
          end else begin
            step_o.state = range_collapse_i ? BACK_COL_HDR : BACK_END;
          end
        end
      end

      // Header route of the collapsing chunk, read behind every queued write
      BACK_COL_HDR: begin
        step_o.one_now = 1'b1;
        step_o.one_req = col_addr_i;
        step_o.state   = BACK_COL_WAIT;
      end

      // An uncorrectable header is reported and leaves an inheriting leaf
      BACK_COL_WAIT: begin
        if (rsp_valid_i) begin
          step_o.rsp_pop = 1'b1;
          step_o.state   = BACK_COLLAPSE;
        end
      end

      // Unlink once the allocator has a wait slot for the chunk
      BACK_COLLAPSE: begin
        step_o.emit_op      = 1'b1;
        step_o.emit_op_data = unlink_op_i;
        step_o.emit_queue   = BACK_QUEUE_W'(parent_level_i);
        if (emit_ready_i && reclaim_room_i) begin
          step_o.emit_load = 1'b1;
          step_o.state     = BACK_RECLAIM;
        end
      end

      // The chunk goes to the allocator only after its unlink is queued
      BACK_RECLAIM: begin
        if (emit_idle_i) begin
          step_o.reclaim_fire = 1'b1;
          step_o.state        = BACK_END;
          if (parent_level_i != '0) begin
            step_o.rec_read       = 1'b1;
            step_o.rec_read_level = parent_level_i;
            step_o.rec_read_id    = walk_chunk[parent_level_i];
            step_o.state          = BACK_COL_META;
          end
        end
      end

      // Parent record, and the parent in turn when it is left empty
      BACK_COL_META: begin
        if (rec_ready_i && !reclaim_busy_i) begin
          step_o.parent_close = 1'b1;
          if (rec_bad_i) begin
            step_o.state = BACK_REBUILD;
          end else begin
            step_o.state = parent_collapse_i ? BACK_COL_HDR : BACK_END;
          end
        end
      end

      // A collapse on an uncorrectable record waits for the rebuilt one. The
      // rebuild reads wait for this command's queued writes, so the counts
      // already include the deletion or the unlink.
      BACK_REBUILD: begin
        if (!rebuild_pend_i && !rebuild_busy_i && rec_ready_i) begin
          step_o.rebuilt_close = 1'b1;
          step_o.state         = rebuilt_collapse_i ? BACK_COL_HDR : BACK_END;
        end
      end

      default: ;
    endcase
  end

  // Header of the collapsing chunk
  assign col_header_load_o = (state_i == BACK_COL_WAIT) && rsp_valid_i;
  assign col_header_o = (col_header_load_o && !rsp_i.double) ?
      hf_header_t'(rsp_i.data[HDR_DATA_W-1:0]) : '0;
  assign col_err_o = col_header_load_o && rsp_i.double;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT(a_parent_level_range,
             (state_i == BACK_RECLAIM) |-> (parent_level_i < LEVEL_W'(NUM_LEVELS)))
  `HF_ASSERT(a_close_on_record,
             (step_o.range_close || step_o.parent_close || step_o.rebuilt_close) |-> rec_ready_i)

  // Only the uncorrectable flag of a response decides
  logic unused;
  assign unused = rsp_i.single;

endmodule
