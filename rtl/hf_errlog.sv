// =============================================================================
// hf_errlog.sv : error record log
// =============================================================================

`include "hf_assert.svh"

module hf_errlog
  import hf_pkg::*;
#(
    parameter int unsigned DEPTH = ERRLOG_DEPTH,
    parameter int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        push_i,
    input  hf_err_rpt_t rec_i,
    output logic        drop_o,

    input  logic                          pop_i,
    input  logic                          clear_i,
    output logic                          head_valid_o,
    output hf_err_rpt_t                   head_o,
    output logic        [LEVEL_WIDTH-1:0] level_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic        [      PTR_W-1:0] wr_ptr_q;
  logic        [      PTR_W-1:0] rd_ptr_q;
  logic        [LEVEL_WIDTH-1:0] count_q;
  logic                          full;
  logic                          write;
  logic                          pop;
  logic        [      PTR_W-1:0] write_ptr;
  hf_err_rpt_t                   mem_q     [DEPTH];

  // A clear in the same cycle as a push keeps the new record
  assign full      = (count_q == LEVEL_WIDTH'(DEPTH));
  assign write     = push_i && (clear_i || !full);
  assign pop       = pop_i && (count_q != '0) && !clear_i;
  assign write_ptr = clear_i ? '0 : wr_ptr_q;
  assign drop_o    = push_i && full && !clear_i;

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= PTR_W'(write);
      rd_ptr_q <= '0;
      count_q  <= LEVEL_WIDTH'(write);
    end else begin
      if (write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + LEVEL_WIDTH'(write) - LEVEL_WIDTH'(pop);
    end
  end

  // ===========================================================================
  // Records
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (write) begin
      mem_q[write_ptr] <= rec_i;
    end
  end

  assign head_valid_o = (count_q != '0);
  assign level_o      = count_q;

  always_comb begin
    head_o       = mem_q[rd_ptr_q];
    head_o.valid = head_valid_o;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_depth_pow2, (1 << PTR_W) == DEPTH)

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_count_bound, count_q <= LEVEL_WIDTH'(DEPTH))
  `HF_ASSERT(a_pointer_gap, PTR_W'(count_q) == PTR_W'(wr_ptr_q - rd_ptr_q))
  `HF_ASSERT(a_no_overflow, write |-> clear_i || count_q < LEVEL_WIDTH'(DEPTH))
  `HF_ASSERT(a_no_underflow, pop |-> count_q != '0)
  `HF_ASSERT(a_drop_when_full, drop_o |-> full)
  `HF_ASSERT_KNOWN(a_count_known, count_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
