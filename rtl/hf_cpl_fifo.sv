// =============================================================================
// hf_cpl_fifo.sv : completion FIFO with SECDED and head prefetch
// =============================================================================

`include "hf_assert.svh"

module hf_cpl_fifo
  import hf_pkg::*;
#(
    parameter int unsigned DEPTH = CPL_FIFO_DEPTH,
    parameter int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    push_i,
    input hf_cpl_t push_cpl_i,

    input  logic    pop_i,
    output logic    head_valid_o,
    output hf_cpl_t head_o,

    output logic        [LEVEL_WIDTH-1:0] level_o,
    output hf_err_rpt_t                   err_o
);

  // An uncorrectable completion leaves as ECC_ERROR with no data
  function automatic logic [CPL_W-1:0] poison(bit mask);
    hf_cpl_t cpl;
    cpl        = '0;
    cpl.status = mask ? hf_status_e'(4'hf) : ST_ECC_ERROR;
    cpl.data   = mask ? '1 : '0;
    return cpl;
  endfunction

  logic [CPL_W-1:0] head;

  // Pops are at least two cycles apart, so two head slots keep the head
  // valid whenever the FIFO is not empty. CPL_LO never reads an empty head
  // next to a nonzero level.
  hf_ecc_fifo #(
      .ARRAY       (ARR_CPL_FIFO),
      .WIDTH       (CPL_W),
      .DEPTH       (DEPTH),
      .LEVEL_WIDTH (LEVEL_WIDTH),
      .SLOTS       (2),
      .TWO_PORT    (1'b1),
      .BYPASS      (1'b1),
      .POISON_MASK (poison(1'b1)),
      .POISON_VALUE(poison(1'b0))
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i),
      .push_data_i (push_cpl_i),
      .pop_i       (pop_i),
      .head_valid_o(head_valid_o),
      .head_o      (head),
      .level_o     (level_o),
      .err_o       (err_o)
  );

  assign head_o = hf_cpl_t'(head);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_no_underflow, pop_i |-> head_valid_o)
  `HF_ASSERT(a_pop_spacing, pop_i |=> !pop_i)
  `HF_ASSERT(a_head_ready, level_o != '0 |-> head_valid_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
