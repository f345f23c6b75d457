// =============================================================================
// hf_cmd_fifo.sv : command FIFO on single-port RAM
// =============================================================================

`include "hf_assert.svh"

module hf_cmd_fifo
  import hf_pkg::*;
#(
    parameter int unsigned DEPTH = CMD_FIFO_DEPTH,
    parameter int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   push_i,
    input  logic [      CMD_W-1:0] push_cmd_i,
    output logic                   full_o,
    output logic [LEVEL_WIDTH-1:0] level_o,

    output logic    cmd_valid_o,
    output hf_cmd_t cmd_o,
    input  logic    cmd_ready_i,

    output hf_err_rpt_t err_o
);

  localparam logic [7:0] BAD_OPCODE_BYTE = 8'hff;

  // An uncorrectable command goes on with an undefined opcode so that the
  // planner completes it as BAD_OPCODE and keeps the tags in step
  function automatic logic [CMD_W-1:0] poison(bit mask);
    hf_cmd_t cmd;
    cmd        = '0;
    cmd.opcode = mask ? '1 : BAD_OPCODE_BYTE;
    return cmd;
  endfunction

  logic [CMD_W-1:0] head;

  // Three head slots keep one pop per cycle going across the two-cycle read
  hf_ecc_fifo #(
      .ARRAY       (ARR_CMD_FIFO),
      .WIDTH       (CMD_W),
      .DEPTH       (DEPTH),
      .LEVEL_WIDTH (LEVEL_WIDTH),
      .SLOTS       (3),
      .TWO_PORT    (1'b0),
      .BYPASS      (1'b0),
      .POISON_MASK (poison(1'b1)),
      .POISON_VALUE(poison(1'b0))
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i),
      .push_data_i (push_cmd_i),
      .pop_i       (cmd_ready_i),
      .head_valid_o(cmd_valid_o),
      .head_o      (head),
      .level_o     (level_o),
      .err_o       (err_o)
  );

  assign cmd_o  = hf_cmd_t'(head);
  assign full_o = (level_o == LEVEL_WIDTH'(DEPTH));

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_no_overflow, push_i |-> !full_o)
  `HF_ASSERT(a_head_stable, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o))
  `HF_ASSERT_KNOWN(a_valid_known, cmd_valid_o)
  `HF_ASSERT_KNOWN(a_head_known, cmd_valid_o ? cmd_o : '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
