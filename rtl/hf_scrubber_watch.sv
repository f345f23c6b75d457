// =============================================================================
// hf_scrubber_watch.sv : scrub, command and cleaning writes of one array
// =============================================================================

`include "hf_assert.svh"

module hf_scrubber_watch
  import hf_pkg::*;
  import hf_scrubber_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         scrub_free_i,
    input  logic         op_done_i,
    // Only the kind and word of a report, and the word of a queue head or a
    // cleaning write, are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  hf_err_rpt_t  err_i,
    input  hf_wq_op_t    op_i,
    input  hf_bank_acc_t clean_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hf_bank_acc_t scrub_rmw_i,
    input  logic         clean_gnt_i,
    output watch_t       watch_o
);

  // ===========================================================================
  // Scrub read-modify-write
  // ===========================================================================

  // The array holds one scrub read-modify-write at a time and shows its word
  // until the write-back, or until the read finds the word clean. The scrub
  // report of the read comes while the word shows, so at its end the outcome
  // is known: no error, repaired (single-bit, or double-bit in a free chunk),
  // or a live double-bit error left as it is. The end is seen in the cycle
  // after the repair write.
  hf_bank_acc_t rmw_q;
  logic         rmw_error_q;
  logic         rmw_repair_q;
  logic         rmw_end;
  logic         scrub_report;
  logic         ev_repair;
  logic         ev_clean;
  word_event_t  repaired_q;

  assign scrub_report = err_i.valid && (err_i.source == SRC_SCRUB);
  assign rmw_end = rmw_q.req && (!scrub_rmw_i.req || (scrub_rmw_i.bank != rmw_q.bank) ||
                                 (scrub_rmw_i.row != rmw_q.row));

  // A repair, or a clean read that shows a rewrite since the upset
  assign ev_repair = rmw_end && rmw_repair_q;
  assign ev_clean = rmw_end && !rmw_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_q        <= '0;
      rmw_error_q  <= 1'b0;
      rmw_repair_q <= 1'b0;
      repaired_q   <= '0;
    end else begin
      rmw_q <= scrub_rmw_i;

      if (rmw_end) begin
        rmw_error_q  <= 1'b0;
        rmw_repair_q <= 1'b0;
      end
      if (scrub_rmw_i.req && scrub_report) begin
        rmw_error_q  <= 1'b1;
        rmw_repair_q <= !err_i.double || scrub_free_i;
      end

      // A report that arrives one cycle after the end still comes from a
      // read before the repair write
      repaired_q <= '{valid: ev_repair, bank: rmw_q.bank, row: rmw_q.row};
    end
  end

  // ===========================================================================
  // Command and cleaning writes
  // ===========================================================================

  // A command or cleaning write of a word ends its upsets like a repair
  // write, and is seen in the cycle after it. Reports that arrive in that
  // cycle and the next still come from reads before the write. The write half
  // of a command's read-modify-write that found a double-bit error puts the
  // word back failing, so it is left out. Its read reports before the write
  // half, and one read-modify-write is in flight per array.
  word_event_t written_q;
  word_event_t written_late_q;
  word_event_t poisoned_q;
  logic        update_double;
  logic        poisoned;
  logic        op_write;

  assign update_double = err_i.valid && (err_i.source == SRC_UPDATE) && err_i.double;
  assign poisoned = poisoned_q.valid && (op_i.bank == poisoned_q.bank) &&
      (op_i.row == poisoned_q.row);
  assign op_write = op_done_i && !poisoned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q      <= '0;
      written_late_q <= '0;
      poisoned_q     <= '0;
    end else begin
      written_q <= '{
          valid: op_write || clean_gnt_i,
          bank: clean_gnt_i ? clean_i.bank : op_i.bank,
          row: clean_gnt_i ? clean_i.row : op_i.row
      };
      written_late_q <= written_q;

      if (op_done_i) begin
        poisoned_q.valid <= 1'b0;
      end
      if (update_double) begin
        poisoned_q <= '{valid: 1'b1, bank: err_i.bank, row: err_i.row};
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign watch_o = '{
          rmw: rmw_q,
          ended: rmw_end,
          repaired: ev_repair,
          clean: ev_clean,
          rewrite: ev_repair || ev_clean,
          kept: rmw_end && rmw_error_q && !rmw_repair_q,
          repaired_late: repaired_q,
          written: written_q,
          written_late: written_late_q
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_one_write, !(op_done_i && clean_gnt_i))
  `HF_ASSERT(a_poisoned_word, op_done_i && poisoned_q.valid |-> poisoned)
  /* verilator lint_on SYNCASYNCNET */

endmodule
