// =============================================================================
// hf_planner_back_range.sv : back range, default route and sweep phases
// =============================================================================

`include "hf_assert.svh"

module hf_planner_back_range
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Phase and command
    input  hf_back_state_e               state_i,
    input  logic                         add_i,
    input  logic           [  SEQ_W-1:0] seq_i,
    input  logic           [TABLE_W-1:0] tbl_i,
    input  hf_header_t                   new_header_i,
    output hf_back_step_t                step_o,

    // Range words
    input logic                   rsp_valid_i,
    input hf_rd_rsp_t             rsp_i,
    input logic                   emit_ready_i,
    input logic                   rec_want_i,
    input logic                   rec_ready_i,
    input logic       [LANES-1:0] eval_write_lanes_i,
    input logic                   eval_held_i,
    input logic                   eval_shorter_i,
    input logic                   eval_last_i,
    input logic                   check_done_i,
    input logic                   held_i,
    input logic                   shorter_i,
    input logic                   change_i,
    input logic                   ecc_i,

    // Level-16 sweep
    input  logic drained_i,
    output logic sweep_next_o,
    output logic sw_start_o,
    input  logic sw_busy_i,
    input  logic sw_valid_i,
    input  logic sw_double_i,
    output logic sw_pop_o
);

  hf_header_t     rsp_header;
  hf_back_state_e meta_after;

  assign rsp_header = hf_header_t'(rsp_i.data[HDR_DATA_W-1:0]);
  assign meta_after = rec_want_i ? BACK_META_WB : BACK_END;

  // ===========================================================================
  // Phases
  // ===========================================================================

  always_comb begin
    step_o       = '0;
    step_o.state = state_i;

    unique case (state_i)
      // Single-word range: decide and emit from the same read. A word read
      // ahead can come before the chunk record it updates
      BACK_RANGE_ONE: begin
        if (rsp_valid_i && emit_ready_i && (!rec_want_i || rec_ready_i)) begin
          step_o.rsp_pop  = 1'b1;
          step_o.eval_pop = 1'b1;
          if (rsp_i.double) begin
            step_o.fail        = 1'b1;
            step_o.fail_status = ST_ECC_ERROR;
          end else if (add_i && eval_held_i) begin
            step_o.fail        = 1'b1;
            step_o.fail_status = ST_EXISTS;
          end else if (!add_i && !eval_held_i && eval_shorter_i) begin
            step_o.fail        = 1'b1;
            step_o.fail_status = ST_NOT_FOUND;
          end else begin
            step_o.commit       = 1'b1;
            step_o.emit_load    = 1'b1;
            step_o.range_update = (eval_write_lanes_i != '0);
            step_o.state        = meta_after;
          end
        end
      end

      // Check pass over a multi-word range
      BACK_CHECK: begin
        if (rsp_valid_i) begin
          step_o.rsp_pop  = 1'b1;
          step_o.eval_pop = 1'b1;
          step_o.check    = 1'b1;
        end else if (check_done_i) begin
          if (ecc_i) begin
            step_o.fail        = 1'b1;
            step_o.fail_status = ST_ECC_ERROR;
          end else if (add_i && held_i) begin
            step_o.fail        = 1'b1;
            step_o.fail_status = ST_EXISTS;
          end else if (!add_i && !held_i && shorter_i) begin
            step_o.fail        = 1'b1;
            step_o.fail_status = ST_NOT_FOUND;
          end else begin
            step_o.commit = 1'b1;
            if (change_i) begin
              step_o.write_start = 1'b1;
              step_o.state       = BACK_WRITE;
            end else begin
              step_o.state = BACK_END;
            end
          end
        end
      end

      // Write pass, also the default-route scan; runs after commit
      BACK_WRITE: begin
        if (rsp_valid_i && emit_ready_i) begin
          step_o.rsp_pop  = 1'b1;
          step_o.eval_pop = 1'b1;
          if (rsp_i.double) begin
            step_o.word_err = 1'b1;
          end else begin
            step_o.emit_load    = 1'b1;
            step_o.range_update = (eval_write_lanes_i != '0);
          end
          if (eval_last_i) begin
            step_o.state = meta_after;
          end
        end
      end

      // Default route: the root header alone decides the status
      BACK_ROOT: begin
        step_o.emit_op = 1'b1;
        step_o.emit_op_data = make_op(
          seq_i,
          WQ_LIVE,
          '{array: ARR_HDR_ROOT, bank: '0, row: ROW_W'(tbl_i)},
          '1,
          WORD_DATA_W'(new_header_i)
        );
        if (rsp_valid_i && emit_ready_i) begin
          step_o.rsp_pop = 1'b1;
          if (add_i && rsp_header.valid) begin
            step_o.fail        = 1'b1;
            step_o.fail_status = ST_EXISTS;
          end else if (!add_i && !rsp_header.valid) begin
            step_o.fail        = 1'b1;
            step_o.fail_status = ST_NOT_FOUND;
          end else begin
            step_o.commit     = 1'b1;
            step_o.emit_load  = 1'b1;
            step_o.scan_start = 1'b1;
            step_o.state      = BACK_DRAIN;
          end
        end
      end

      // The sweep reads without hazard checks, so every queued write must
      // have been performed first
      BACK_DRAIN: begin
        if (drained_i) begin
          step_o.state = BACK_SWEEP;
        end
      end

      // Words with inheriting pivots from the sweep, in any order
      BACK_SWEEP: begin
        if (sw_pop_o) begin
          if (sw_double_i) begin
            step_o.word_err = 1'b1;
          end else begin
            step_o.emit_load = 1'b1;
          end
        end else if (!sw_busy_i && !sw_valid_i) begin
          step_o.state = meta_after;
        end
      end

      default: ;
    endcase
  end

  // Sweep start and pop, and the sweep phase of the next cycle
  assign sw_start_o   = (state_i == BACK_DRAIN) && drained_i;
  assign sw_pop_o     = (state_i == BACK_SWEEP) && sw_valid_i && emit_ready_i;
  assign sweep_next_o = sw_start_o || ((state_i == BACK_SWEEP) && (sw_busy_i || sw_valid_i));

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT(a_update_with_load, step_o.range_update |-> step_o.emit_load)
  `HF_ASSERT(a_update_on_record, (step_o.range_update && rec_want_i) |-> rec_ready_i)
  `HF_ASSERT(a_sweep_pop_valid, sw_pop_o |-> sw_valid_i)
  `HF_ASSERT(a_sweep_next, sweep_next_o == (step_o.state == BACK_SWEEP))

  // Of the root header only its valid flag decides
  logic unused;
  assign unused = ^{rsp_i.single, rsp_header};

endmodule
