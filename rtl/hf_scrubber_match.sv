// =============================================================================
// hf_scrubber_match.sv : events of the array watches at one word
// =============================================================================

`include "hf_assert.svh"

module hf_scrubber_match
  import hf_pkg::*;
  import hf_scrubber_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic   [  SCHED_W-1:0] sched_i,
    input  logic   [   BANK_W-1:0] bank_i,
    input  logic   [    ROW_W-1:0] row_i,
    // Each watch shows its own array, so some fields go unread here
    /* verilator lint_off UNUSEDSIGNAL */
    input  watch_t                 watch_i    [NUM_SCHED],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   [NUM_SCHED-1:0] repaired_o,
    output logic   [NUM_SCHED-1:0] rewritten_o,
    output logic   [NUM_SCHED-1:0] ended_o,
    output logic   [NUM_SCHED-1:0] kept_o
);

  // Select by compare, as the scheduler count need not be a power of two
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_sched
    logic own;
    logic at_rmw;
    logic written;

    assign own = valid_i && (sched_i == SCHED_W'(s));
    assign at_rmw = own && (watch_i[s].rmw.bank == bank_i) && (watch_i[s].rmw.row == row_i);
    assign written = own && watch_i[s].written.valid && (watch_i[s].written.bank == bank_i) &&
        (watch_i[s].written.row == row_i);

    assign repaired_o[s] = at_rmw && watch_i[s].repaired;
    assign rewritten_o[s] = (at_rmw && watch_i[s].rewrite) || written;
    assign ended_o[s] = at_rmw && watch_i[s].ended;
    assign kept_o[s] = at_rmw && watch_i[s].kept;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_sched_range, valid_i |-> 32'(sched_i) < NUM_SCHED)
  /* verilator lint_on SYNCASYNCNET */

endmodule
