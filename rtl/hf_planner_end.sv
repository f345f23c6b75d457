// =============================================================================
// hf_planner_end.sv : planner command status, completion and error report
// =============================================================================

`include "hf_assert.svh"

module hf_planner_end
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Command in the back
    // verilator lint_off UNUSEDSIGNAL
    input hf_cmd_t              cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic    [ SEQ_W-1:0] seq_i,
    input logic    [LANE_W-1:0] rb_lane_i,

    // Phase events
    input  logic       start_i,
    input  logic       fail_i,
    input  hf_status_e fail_status_i,
    input  logic       readback_i,
    input  hf_rd_rsp_t rsp_i,
    input  logic       commit_i,
    input  logic       abort_i,
    input  logic       end_i,
    input  logic       barrier_i,
    output logic       barrier_waited_o,

    // Sequencer
    output logic                seq_commit_o,
    output logic                seq_abort_o,
    output logic                cmd_end_o,
    output logic    [SEQ_W-1:0] cmd_end_seq_o,
    output hf_cpl_t             cmd_end_cpl_o,

    // Command summary
    input  logic        [NUM_LEVELS-1:0] popped_i,
    input  logic        [NUM_LEVELS-1:0] unlinked_i,
    output hf_cmd_sum_t                  cmd_end_sum_o,

    // Error reports
    input  logic        err_i,
    input  hf_rd_req_t  err_addr_i,
    input  logic        col_err_i,
    input  hf_rd_req_t  col_addr_i,
    input  hf_err_rpt_t engine_err_i,
    output logic        engine_err_ready_o,
    output hf_err_rpt_t err_o
);

  hf_status_e              status_q;
  logic        [     31:0] data_q;
  logic        [     31:0] readback_data;
  logic                    seq_commit_q;
  logic                    seq_abort_q;
  logic                    cmd_end_q;
  logic        [SEQ_W-1:0] end_seq_q;
  hf_cpl_t                 end_cpl_q;
  hf_cmd_sum_t             end_sum_q;
  logic        [      1:0] barrier_wait_q;
  hf_err_rpt_t             err_q;
  hf_word_t                rsp_word;

  // ===========================================================================
  // Status and readback data
  // ===========================================================================

  assign rsp_word = hf_word_t'(rsp_i.data);

  always_comb begin
    if (cmd_i.array < 6'(NUM_LEVELS)) begin
      readback_data = 32'(rsp_word[rb_lane_i]);
    end else if (cmd_i.array < 6'(ARR_NH)) begin
      readback_data = 32'(rsp_i.data[HDR_DATA_W-1:0]);
    end else if (cmd_i.array == 6'(ARR_NH)) begin
      readback_data = 32'(rsp_i.data[NH_DATA_W-1:0]);
    end else if (cmd_i.array == 6'(ARR_GROUP)) begin
      readback_data = 32'(rsp_i.data[GROUPE_DATA_W-1:0]);
    end else begin
      readback_data = 32'(rsp_i.data[BUCKETE_DATA_W-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q       <= ST_OK;
      data_q         <= '0;
      seq_commit_q   <= 1'b0;
      seq_abort_q    <= 1'b0;
      cmd_end_q      <= 1'b0;
      barrier_wait_q <= '0;
    end else begin
      if (start_i) begin
        status_q <= ST_OK;
        data_q   <= '0;
      end
      if (readback_i) begin
        data_q <= readback_data;
      end
      if (fail_i) begin
        status_q <= fail_status_i;
      end
      seq_commit_q <= commit_i;
      seq_abort_q  <= abort_i;
      cmd_end_q    <= end_i;
      if (!barrier_i) begin
        barrier_wait_q <= '0;
      end else if (barrier_wait_q != '1) begin
        barrier_wait_q <= barrier_wait_q + 1'b1;
      end
    end
  end

  assign barrier_waited_o = (barrier_wait_q == '1);

  // ===========================================================================
  // Completion record
  // ===========================================================================

  // The record is kept because the next command may be taken at the end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_seq_q <= '0;
      end_cpl_q <= '0;
      end_sum_q <= '0;
    end else if (end_i) begin
      end_seq_q          <= seq_i;
      end_cpl_q          <= '0;
      end_cpl_q.tag      <= cmd_i.tag;
      end_cpl_q.opcode   <= cmd_i.opcode;
      end_cpl_q.status   <= status_q;
      end_cpl_q.data     <= (status_q == ST_OK) ? data_q : '0;
      end_sum_q.tbl      <= cmd_i.tbl;
      end_sum_q.popped   <= popped_i;
      end_sum_q.unlinked <= unlinked_i;
    end
  end

  assign seq_commit_o  = seq_commit_q;
  assign seq_abort_o   = seq_abort_q;
  assign cmd_end_o     = cmd_end_q;
  assign cmd_end_seq_o = end_seq_q;
  assign cmd_end_cpl_o = end_cpl_q;
  assign cmd_end_sum_o = end_sum_q;

  // ===========================================================================
  // Error report
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q       <= '0;
      err_q.valid <= err_i || col_err_i;
      if (col_err_i) begin
        err_q.source <= SRC_PLANNER;
        err_q.double <= 1'b1;
        err_q.array  <= col_addr_i.array;
        err_q.bank   <= col_addr_i.bank;
        err_q.row    <= col_addr_i.row;
      end else if (err_i) begin
        err_q.source <= SRC_PLANNER;
        err_q.double <= 1'b1;
        err_q.array  <= err_addr_i.array;
        err_q.bank   <= err_addr_i.bank;
        err_q.row    <= err_addr_i.row;
      end
    end
  end

  assign err_o              = err_q.valid ? err_q : engine_err_i;
  assign engine_err_ready_o = !err_q.valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT(a_commit_xor_abort, !(seq_commit_o && seq_abort_o))
  `HF_ASSERT(a_end_one, cmd_end_o |=> !cmd_end_o)
  `HF_ASSERT_KNOWN(a_known_end, cmd_end_o)
  `HF_ASSERT(a_failed_keeps_nothing,
             (end_i && (status_q != ST_OK)) |-> ((popped_i | unlinked_i) == '0))
  `HF_ASSERT(
      a_route_commands_only,
      (end_i && !(cmd_i.opcode inside {8'(OP_ADD), 8'(OP_DELETE), 8'(OP_MODIFY)})) |-> ((popped_i | unlinked_i) == '0))
  `HF_ASSERT(a_summary_level16, (end_sum_q.popped[0] || end_sum_q.unlinked[0]) == 1'b0)

  // Only the data of a readback response is used
  logic unused;
  assign unused = ^{rsp_i.single, rsp_i.double};

endmodule
