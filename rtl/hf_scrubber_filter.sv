// =============================================================================
// hf_scrubber_filter.sv : repeat filter, error log and last record
// =============================================================================

`include "hf_assert.svh"

module hf_scrubber_filter
  import hf_pkg::*;
  import hf_scrubber_pkg::*;
#(
    parameter int unsigned REPAIR_DEPTH = 4
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic        [STAMP_W-1:0] stamp_i,
    input  hf_err_rpt_t               cand_i,
    input  logic                      cand_stale_i,
    input  logic        [STAMP_W-1:0] cand_stamp_i,
    input  watch_t                    watch_i      [   NUM_SCHED],
    // The timer of an entry is the repair queue's own
    /* verilator lint_off UNUSEDSIGNAL */
    input  repair_t                   repair_i     [REPAIR_DEPTH],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      queue_o,
    output logic        [SCHED_W-1:0] queue_sched_o,
    output logic                      log_push_o,
    output hf_err_rpt_t               log_o,
    output logic                      single_inc_o,
    output logic                      double_inc_o
);

  // ===========================================================================
  // Watched words
  // ===========================================================================

  // The candidate and the last record, each at the end of a scrub
  // read-modify-write of its array or under a command or cleaning write
  localparam int unsigned WORD_CAND = 0;
  localparam int unsigned WORD_LAST = 1;
  localparam int unsigned WORDS = 2;

  hf_err_rpt_t                 last_log_q;
  target_t                     word_target   [WORDS];
  logic        [NUM_SCHED-1:0] word_rewritten[WORDS];
  logic        [NUM_SCHED-1:0] word_kept     [WORDS];

  // The candidate's repairs and the record's kept errors are read, and the
  // ends of neither
  /* verilator lint_off UNUSEDSIGNAL */
  hf_err_rpt_t                 word_report   [WORDS];
  logic                        word_valid    [WORDS];
  logic        [NUM_SCHED-1:0] word_repaired [WORDS];
  logic        [NUM_SCHED-1:0] word_ended    [WORDS];
  /* verilator lint_on UNUSEDSIGNAL */

  assign word_report[WORD_CAND] = cand_i;
  assign word_report[WORD_LAST] = last_log_q;
  assign word_valid[WORD_CAND]  = word_target[WORD_CAND].repairable;
  assign word_valid[WORD_LAST]  = last_log_q.valid && word_target[WORD_LAST].repairable;

  for (genvar w = 0; w < WORDS; w++) begin : g_word
    assign word_target[w] = target_of(word_report[w].array);

    hf_scrubber_match u_match (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (word_valid[w]),
        .sched_i    (word_target[w].sched),
        .bank_i     (word_report[w].bank),
        .row_i      (word_report[w].row),
        .watch_i    (watch_i),
        .repaired_o (word_repaired[w]),
        .rewritten_o(word_rewritten[w]),
        .ended_o    (word_ended[w]),
        .kept_o     (word_kept[w])
    );
  end

  // ===========================================================================
  // Deduplication and log
  // ===========================================================================

  logic                       last_hold_q;
  logic    [     STAMP_W-1:0] last_stamp_q;
  logic    [     STAMP_W-1:0] took_stamp_q;
  logic    [     STAMP_W-1:0] last_stamp;
  logic    [      HOLD_W-1:0] last_timer_q;

  logic    [REPAIR_DEPTH-1:0] repair_hit;
  logic    [REPAIR_DEPTH-1:0] repair_free;
  logic                       last_hit;
  logic                       fifo_word;
  logic                       duplicate;
  logic                       wants_repair;
  logic                       queue_full;
  logic                       take;
  target_t                    cand_target;
  logic                       cand_stale;
  logic    [     STAMP_W-1:0] cand_stamp;

  assign cand_target = word_target[WORD_CAND];

  assign cand_stale  = cand_stale_i || (|word_rewritten[WORD_CAND]);
  assign cand_stamp  = cand_stale_i ? cand_stamp_i : stamp_i;

  // A held repair filters only reports of reads before the event that
  // started its hold
  always_comb begin
    for (int unsigned e = 0; e < REPAIR_DEPTH; e++) begin
      repair_hit[e] = (repair_i[e].state != ENTRY_FREE) && !cand_i.double &&
          (repair_i[e].array == cand_i.array) && (repair_i[e].bank == cand_i.bank) &&
          (repair_i[e].row == cand_i.row) && ((repair_i[e].state != ENTRY_HELD) ||
          (cand_stale && not_later(cand_stamp, repair_i[e].event_stamp)));
      repair_free[e] = (repair_i[e].state == ENTRY_FREE);
    end
  end

  // In its hold the last record filters only reports of reads before the
  // event that started it. A FIFO reads each record once, so its reports are
  // never repeats.
  assign fifo_word = (cand_i.array == ARR_CMD_FIFO) || (cand_i.array == ARR_CPL_FIFO);
  assign last_hit = last_log_q.valid && !fifo_word && same_kind(
      cand_i, last_log_q
  ) && (!last_hold_q || (cand_stale && not_later(
      cand_stamp, last_stamp
  )));
  assign duplicate = (|repair_hit) || last_hit || ((|word_repaired[WORD_CAND]) && droppable(
      cand_i
  ));

  // Scrub reads write the correction back themselves
  assign wants_repair = !cand_i.double && cand_target.repairable && (cand_i.source != SRC_SCRUB) &&
      (cand_i.source != SRC_UPDATE) && !cand_stale;
  assign queue_full = ~|repair_free;

  // With the repair queue full the record is still logged, and the word is
  // left to a later report or the walk
  assign take = cand_i.valid && !duplicate;
  assign queue_o = take && wants_repair && !queue_full;
  assign queue_sched_o = cand_target.sched;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_push_o   <= 1'b0;
      log_o        <= '0;
      single_inc_o <= 1'b0;
      double_inc_o <= 1'b0;
    end else begin
      log_push_o   <= take;
      single_inc_o <= take && !cand_i.double;
      double_inc_o <= take && cand_i.double;
      if (take) begin
        log_o <= cand_i;
      end
    end
  end

  // ===========================================================================
  // Last logged record
  // ===========================================================================

  // The end is seen in the cycle after the repair write, so the hold counts
  // from REPEAT_HOLD - 2 and the record filters stale reports until the 64th
  // cycle after the write. Later events of the word leave the hold as it is,
  // because reports of reads after its start are new upsets.
  logic [NUM_SCHED-1:0] last_rewritten;
  logic [NUM_SCHED-1:0] last_kept;
  logic                 last_filter;

  assign last_rewritten = word_rewritten[WORD_LAST];
  assign last_kept      = word_kept[WORD_LAST];

  // Filters every matching report
  assign last_filter    = last_log_q.valid && !last_hold_q;

  // The stamp is read only in the hold, and a hold starts either with a take
  // or with an event seen outside a hold, at the stamp of that cycle. So the
  // candidate's stamp is registered in every cycle and selected in the cycle
  // after a take, and outside a hold the register follows the cycle stamp.
  // Neither register then waits for the filter's decision or a watch event,
  // which settle late in the cycle.
  assign last_stamp     = log_push_o ? took_stamp_q : last_stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      took_stamp_q <= '0;
      last_stamp_q <= '0;
    end else begin
      took_stamp_q <= cand_stamp;
      last_stamp_q <= last_hold_q ? last_stamp : stamp_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_log_q   <= '0;
      last_hold_q  <= 1'b0;
      last_timer_q <= '0;
    end else if (take) begin
      last_log_q   <= cand_i;
      last_hold_q  <= cand_stale;
      last_timer_q <= HOLD_W'(REPEAT_HOLD - 2);
    end else if ((|last_rewritten) && !last_hold_q) begin
      last_hold_q  <= 1'b1;
      last_timer_q <= HOLD_W'(REPEAT_HOLD - 2);
    end else if (last_hold_q && (last_timer_q != '0)) begin
      last_timer_q <= last_timer_q - HOLD_W'(1);
    end else if (last_hold_q) begin
      last_log_q.valid <= 1'b0;
      last_hold_q      <= 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_log_once, log_push_o |-> !$isunknown(log_o) && log_o.valid)
  `HF_ASSERT(a_inc_log, (single_inc_o || double_inc_o) |-> log_push_o)

  // Repeated reports: after a repair, rewrite or clean read of its word the
  // last record filters stale reports only, for 64 cycles after the first
  // such event, and a live double-bit error left in place does not end its
  // filter
  `HF_ASSERT(a_repeat_hold_starts, (|last_rewritten) && !take |=> !last_filter)
  `HF_ASSERT(
      a_repeat_hold_ends,
      (|last_rewritten) && !take ##1 (!take && !(|last_rewritten)) [* REPEAT_HOLD - 1] |=> !last_log_q.valid)
  `HF_ASSERT(a_repeat_double_kept, (|last_kept) && last_filter && !take |=> last_filter)
  `HF_ASSERT(a_repeat_one_watch, $onehot0(last_rewritten | last_kept))
  `HF_ASSERT(a_hold_stamp_kept, last_hold_q && !take |=> last_stamp == $past(last_stamp))
  /* verilator lint_on SYNCASYNCNET */

endmodule
