// =============================================================================
// hf_scrubber.sv : error report gathering, repair queue and scrub walk
// =============================================================================

`include "hf_assert.svh"

module hf_scrubber
  import hf_pkg::*;
#(
    parameter int unsigned REPAIR_DEPTH = 4
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         init_done_i,
    input  logic         [         15:0] scrub_rate_i,
    input  hf_err_rpt_t                  err_i       [  NUM_ERR],
    output hf_bank_acc_t                 scrub_o     [NUM_SCHED],
    input  logic         [NUM_SCHED-1:0] scrub_gnt_i,
    input  hf_bank_acc_t                 scrub_rmw_i [NUM_SCHED],
    input  logic         [NUM_SCHED-1:0] scrub_free_i,
    input  logic         [NUM_SCHED-1:0] op_done_i,
    // Only the word of a queue head is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  hf_wq_op_t                    op_i        [   NUM_WQ],
    input  hf_bank_acc_t                 clean_i     [NUM_SCHED],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NUM_SCHED-1:0] clean_gnt_i,
    output logic                         log_push_o,
    output hf_err_rpt_t                  log_o,
    output logic                         single_inc_o,
    output logic                         double_inc_o,
    output logic         [   LOST_W-1:0] lost_count_o
);

  localparam int unsigned SCHED_W = $clog2(NUM_SCHED);
  localparam int unsigned REPAIR_W = (REPAIR_DEPTH > 1) ? $clog2(REPAIR_DEPTH) : 1;

  // A repaired word stays in the repair queue, and the last logged record goes
  // on filtering, this long after the repair write of the word, so that reports
  // of it already on their way are not logged again. It covers one full round
  // of the report arbiter.
  localparam int unsigned REPEAT_HOLD = 64;
  localparam int unsigned HOLD_W = $clog2(REPEAT_HOLD);

  // Events are ordered by the cycle they are seen in, modulo 256. A held
  // report waits at most one arbiter round and a hold lasts REPEAT_HOLD
  // cycles, so two compared stamps are always less than 128 cycles apart.
  localparam int unsigned STAMP_W = 8;

  // ===========================================================================
  // Array classes
  // ===========================================================================

  typedef struct packed {
    logic               repairable;
    logic [SCHED_W-1:0] sched;
  } target_t;

  // Scheduler index of a lookup-visible array
  function automatic target_t target_of(hf_array_e array);
    target_t target;
    logic [5:0] code;
    code   = array;
    target = '0;
    if (code < 6'(NUM_LEVELS)) begin
      target = '{repairable: 1'b1, sched: SCHED_W'(code)};
    end else if (code > 6'(ARR_HDR_ROOT) && code < 6'(ARR_HDR_ROOT) + 6'(NUM_LEVELS)) begin
      target = '{
          repairable: 1'b1,
          sched: SCHED_W'(code - 6'(ARR_HDR_ROOT) + 6'(NUM_LEVELS) - 6'd1)
      };
    end else if (array == ARR_NH) begin
      target = '{repairable: 1'b1, sched: SCHED_W'(SCHED_NH)};
    end else if (array == ARR_GROUP) begin
      target = '{repairable: 1'b1, sched: SCHED_W'(SCHED_GROUP)};
    end else if (array == ARR_BUCKET) begin
      target = '{repairable: 1'b1, sched: SCHED_W'(SCHED_BUCKET)};
    end
    return target;
  endfunction

  function automatic int unsigned sched_rows(int unsigned sched);
    if (sched < NUM_LEVELS) begin
      return entry_rows(sched);
    end else if (sched < SCHED_NH) begin
      return header_rows(sched - NUM_LEVELS + 1);
    end else if (sched == SCHED_NH) begin
      return NH_ROWS;
    end else if (sched == SCHED_GROUP) begin
      return GROUP_ROWS;
    end
    return BUCKET_ROWS;
  endfunction

  // Write queue that feeds a scheduler
  function automatic int unsigned sched_queue(int unsigned sched);
    if (sched < NUM_LEVELS) begin
      return sched;
    end else if (sched < SCHED_NH) begin
      return sched - NUM_LEVELS + 1;
    end
    return WQ_SHARED;
  endfunction

  // An array of fewer words than banks leaves its upper banks unused
  function automatic int unsigned sched_banks(int unsigned sched);
    int unsigned words;
    if (sched < NUM_LEVELS) begin
      words = entry_words(sched);
    end else if (sched < SCHED_NH) begin
      words = pool_chunks(sched - NUM_LEVELS + 1);
    end else begin
      words = NUM_BANKS;
    end
    return (words < NUM_BANKS) ? words : NUM_BANKS;
  endfunction

  // Fixed target of a reader's slot: each lookup stage and each update port
  // reports one array
  function automatic target_t slot_target(int unsigned slot);
    target_t target;
    target = '0;
    if (slot < ERR_LK_HDR) begin
      target = '{repairable: 1'b1, sched: SCHED_W'(slot - ERR_LK_ENT)};
    end else if (slot < ERR_LK_NH) begin
      target = '{repairable: 1'b1, sched: SCHED_W'(slot - ERR_LK_HDR + NUM_LEVELS)};
    end else if (slot == ERR_LK_NH) begin
      target = '{repairable: 1'b1, sched: SCHED_W'(SCHED_NH)};
    end else if (slot == ERR_LK_GROUP) begin
      target = '{repairable: 1'b1, sched: SCHED_W'(SCHED_GROUP)};
    end else if (slot == ERR_LK_BUCKET) begin
      target = '{repairable: 1'b1, sched: SCHED_W'(SCHED_BUCKET)};
    end else if (slot >= ERR_SCHED && slot < ERR_SCHED + NUM_SCHED) begin
      target = '{repairable: 1'b1, sched: SCHED_W'(slot - ERR_SCHED)};
    end
    return target;
  endfunction

  // These read only some fields of a report
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_word(hf_err_rpt_t a, hf_err_rpt_t b);
    return (a.array == b.array) && (a.bank == b.bank) && (a.row == b.row);
  endfunction

  function automatic logic same_kind(hf_err_rpt_t a, hf_err_rpt_t b);
    return same_word(a, b) && (a.double == b.double);
  endfunction

  // Lookup and command reads leave the word as it is, so their error is
  // found again by the next read. Scrub and read-modify-write reads correct
  // the word, so their reports are kept in preference.
  function automatic logic droppable(hf_err_rpt_t report);
    return report.source inside {SRC_LOOKUP, SRC_PLANNER};
  endfunction

  // Stamp a is not later than stamp b
  function automatic logic not_later(logic [STAMP_W-1:0] a, logic [STAMP_W-1:0] b);
    logic [STAMP_W-1:0] gap;
    gap = b - a;
    return !gap[STAMP_W-1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Scrub read-modify-write watch
  // ===========================================================================

  logic [STAMP_W-1:0] stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + STAMP_W'(1);
    end
  end

  // Each array holds one scrub read-modify-write at a time and shows its word
  // until the write-back, or until the read finds the word clean. The scrub
  // report of the read comes while the word shows, so at its end the outcome
  // is known: no error, repaired (single-bit, or double-bit in a free chunk),
  // or a live double-bit error left as it is. The end is seen in the cycle
  // after the repair write.
  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } word_event_t;

  hf_bank_acc_t                 rmw_q        [NUM_SCHED];
  logic         [NUM_SCHED-1:0] rmw_error_q;
  logic         [NUM_SCHED-1:0] rmw_repair_q;
  logic         [NUM_SCHED-1:0] rmw_end;
  logic         [NUM_SCHED-1:0] scrub_report;
  logic         [NUM_SCHED-1:0] ev_repair;
  logic         [NUM_SCHED-1:0] ev_clean;
  logic         [NUM_SCHED-1:0] ev_rewrite;
  word_event_t                  repaired_q   [NUM_SCHED];

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_watch
    assign scrub_report[s] = err_i[ERR_SCHED+s].valid && (err_i[ERR_SCHED+s].source == SRC_SCRUB);
    assign rmw_end[s] = rmw_q[s].req && (!scrub_rmw_i[s].req || (scrub_rmw_i[s].bank != rmw_q[s].bank) ||
                                         (scrub_rmw_i[s].row != rmw_q[s].row));

    // A repair, or a clean read that shows a rewrite since the upset
    assign ev_repair[s] = rmw_end[s] && rmw_repair_q[s];
    assign ev_clean[s] = rmw_end[s] && !rmw_error_q[s];
    assign ev_rewrite[s] = ev_repair[s] || ev_clean[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rmw_q[s]        <= '0;
        rmw_error_q[s]  <= 1'b0;
        rmw_repair_q[s] <= 1'b0;
        repaired_q[s]   <= '0;
      end else begin
        rmw_q[s] <= scrub_rmw_i[s];

        if (rmw_end[s]) begin
          rmw_error_q[s]  <= 1'b0;
          rmw_repair_q[s] <= 1'b0;
        end
        if (scrub_rmw_i[s].req && scrub_report[s]) begin
          rmw_error_q[s]  <= 1'b1;
          rmw_repair_q[s] <= !err_i[ERR_SCHED+s].double || scrub_free_i[s];
        end

        // A report that arrives one cycle after the end still comes from a
        // read before the repair write
        repaired_q[s] <= '{valid: ev_repair[s], bank: rmw_q[s].bank, row: rmw_q[s].row};
      end
    end
  end

  // ===========================================================================
  // Command and cleaning write watch
  // ===========================================================================

  // A command or cleaning write of a word ends its upsets like a repair
  // write, and is seen in the cycle after it. Reports that arrive in that
  // cycle and the next still come from reads before the write. The write half
  // of a command's read-modify-write that found a double-bit error puts the
  // word back failing, so it is left out. Its read reports before the write
  // half, and one read-modify-write is in flight per array.
  word_event_t written_q     [NUM_SCHED];
  word_event_t written_late_q[NUM_SCHED];
  word_event_t poisoned_q    [NUM_SCHED];

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_write
    localparam int unsigned QUEUE = sched_queue(s);
    logic update_double;
    logic poisoned;
    logic op_write;

    assign update_double = err_i[ERR_SCHED+s].valid && (err_i[ERR_SCHED+s].source == SRC_UPDATE) &&
        err_i[ERR_SCHED+s].double;
    assign poisoned = poisoned_q[s].valid && (op_i[QUEUE].bank == poisoned_q[s].bank) &&
        (op_i[QUEUE].row == poisoned_q[s].row);
    assign op_write = op_done_i[s] && !poisoned;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q[s]      <= '0;
        written_late_q[s] <= '0;
        poisoned_q[s]     <= '0;
      end else begin
        written_q[s] <= '{
            valid: op_write || clean_gnt_i[s],
            bank: clean_gnt_i[s] ? clean_i[s].bank : op_i[QUEUE].bank,
            row: clean_gnt_i[s] ? clean_i[s].row : op_i[QUEUE].row
        };
        written_late_q[s] <= written_q[s];

        if (op_done_i[s]) begin
          poisoned_q[s].valid <= 1'b0;
        end
        if (update_double) begin
          poisoned_q[s] <= '{
              valid: 1'b1,
              bank: err_i[ERR_SCHED+s].bank,
              row: err_i[ERR_SCHED+s].row
          };
        end
      end
    end
  end

  // ===========================================================================
  // Report holders, one per reader
  // ===========================================================================

  // A holder marks its report stale when the word is repaired, rewritten or
  // found clean while the report waits, as the read came before that. A stale
  // lookup or command-read report of a repaired word is dropped at once.
  // Arrivals up to one cycle after the end of a repair or a write still come
  // from earlier reads. A clean read ends three cycles after its read, so a
  // report that arrived in the cycle before comes from a later read and is
  // not marked. A stale report keeps the stamp of the first event after it.
  typedef struct packed {
    hf_err_rpt_t        report;
    logic               stale;
    logic               recent;
    logic [STAMP_W-1:0] event_stamp;
  } held_t;

  held_t               held_q       [NUM_ERR];
  held_t               held_d       [NUM_ERR];
  logic  [NUM_ERR-1:0] held_valid;
  logic  [NUM_ERR-1:0] held_stale;
  logic  [NUM_ERR-1:0] held_drop;
  logic  [NUM_ERR-1:0] arrive_drop;
  logic  [NUM_ERR-1:0] arrive_stale;
  logic  [STAMP_W-1:0] arrive_stamp [NUM_ERR];
  logic  [STAMP_W-1:0] held_stamp   [NUM_ERR];
  logic  [NUM_ERR-1:0] grant;
  logic  [NUM_ERR-1:0] lost_d;

  for (genvar s = 0; s < NUM_ERR; s++) begin : g_stale
    localparam target_t SLOT = slot_target(s);

    if (SLOT.repairable) begin : g_repairable
      logic held_word;
      logic held_written;
      logic arrive_late_write;
      logic arrive_now;
      logic arrive_late;

      assign held_word = (held_q[s].report.bank == rmw_q[SLOT.sched].bank) &&
          (held_q[s].report.row == rmw_q[SLOT.sched].row);
      assign held_written = written_q[SLOT.sched].valid &&
          (held_q[s].report.bank == written_q[SLOT.sched].bank) &&
          (held_q[s].report.row == written_q[SLOT.sched].row);
      assign held_stale[s] = held_q[s].stale || held_written || (held_word && (ev_repair[SLOT.sched] ||
          (ev_clean[SLOT.sched] && !held_q[s].recent)));
      assign held_drop[s] = held_word && ev_repair[SLOT.sched] && droppable(held_q[s].report);

      assign arrive_now = ev_repair[SLOT.sched] && (err_i[s].bank == rmw_q[SLOT.sched].bank) &&
          (err_i[s].row == rmw_q[SLOT.sched].row);
      assign arrive_late = repaired_q[SLOT.sched].valid &&
          (err_i[s].bank == repaired_q[SLOT.sched].bank) &&
          (err_i[s].row == repaired_q[SLOT.sched].row);
      assign arrive_drop[s] = err_i[s].valid && droppable(err_i[s]) && (arrive_now || arrive_late);
      assign arrive_stale[s] = (written_q[SLOT.sched].valid &&
                                (err_i[s].bank == written_q[SLOT.sched].bank) &&
                                (err_i[s].row == written_q[SLOT.sched].row)) ||
          arrive_late_write;
      assign arrive_late_write = written_late_q[SLOT.sched].valid &&
          (err_i[s].bank == written_late_q[SLOT.sched].bank) &&
          (err_i[s].row == written_late_q[SLOT.sched].row);
      assign arrive_stamp[s] = arrive_late_write ? stamp_q - STAMP_W'(1) : stamp_q;
    end else begin : g_any
      assign held_stale[s]   = held_q[s].stale;
      assign held_drop[s]    = 1'b0;
      assign arrive_drop[s]  = 1'b0;
      assign arrive_stale[s] = 1'b0;
      assign arrive_stamp[s] = stamp_q;
    end

    assign held_valid[s] = held_q[s].report.valid;
    assign held_stamp[s] = held_q[s].stale ? held_q[s].event_stamp : stamp_q;
  end

  // A new report takes a free holder, or one freed by this cycle's grant. A
  // busy holder keeps its report unless the new one may not be dropped and the
  // held one may. The report that loses is counted. A matching report from a
  // read after the held word's rewrite or repair takes the holder from the
  // stale one without a count, so that a new upset is not taken for a repeat.
  always_comb begin
    for (int unsigned s = 0; s < NUM_ERR; s++) begin
      logic busy;
      held_d[s]             = held_q[s];
      held_d[s].stale       = held_stale[s];
      held_d[s].recent      = 1'b0;
      held_d[s].event_stamp = held_stamp[s];
      lost_d[s]             = 1'b0;
      busy                  = held_valid[s] && !grant[s] && !held_drop[s];
      if (grant[s] || held_drop[s]) begin
        held_d[s].report.valid = 1'b0;
      end
      // A report of the word and kind already held is a repeat of it
      if (err_i[s].valid && !arrive_drop[s]) begin
        if (!busy) begin
          held_d[s] = '{
              report: err_i[s],
              stale: arrive_stale[s],
              recent: 1'b1,
              event_stamp: arrive_stamp[s]
          };
        end else if (!same_kind(err_i[s], held_q[s].report)) begin
          lost_d[s] = 1'b1;
          if (!droppable(err_i[s]) && droppable(held_q[s].report)) begin
            held_d[s] = '{
                report: err_i[s],
                stale: arrive_stale[s],
                recent: 1'b1,
                event_stamp: arrive_stamp[s]
            };
          end
        end else if (held_stale[s] && !arrive_stale[s]) begin
          held_d[s] = '{report: err_i[s], stale: 1'b0, recent: 1'b1, event_stamp: stamp_q};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_ERR; s++) begin
        held_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_ERR; s++) begin
        held_q[s] <= held_d[s];
      end
    end
  end

  // ===========================================================================
  // Round-robin arbiter
  // ===========================================================================

  // Holders above the last grant
  logic [NUM_ERR-1:0] above_q;
  logic [NUM_ERR-1:0] above_d;
  logic [NUM_ERR-1:0] upper;
  logic [NUM_ERR-1:0] upper_below;
  logic [NUM_ERR-1:0] valid_below;
  logic               pick_valid;
  logic               pick_upper;

  assign upper = held_valid & above_q;

  // Lowest holder above the last grant, else the lowest holder
  function automatic logic [NUM_ERR-1:0] any_below(logic [NUM_ERR-1:0] bits);
    logic [NUM_ERR-1:0] span;
    span = bits << 1;
    for (int unsigned step = 1; step < NUM_ERR; step = step * 2) begin
      span = span | (span << step);
    end
    return span;
  endfunction

  assign upper_below = any_below(upper);
  assign valid_below = any_below(held_valid);

  assign pick_valid = |held_valid;
  assign pick_upper = |upper;
  assign grant = pick_upper ? (upper & ~upper_below) : (held_valid & ~valid_below);

  // A holder lies above the grant when the granted set has a holder below it
  assign above_d = pick_upper ? upper_below : valid_below;

  // One-hot select, so no index reaches past the last holder. A report
  // dropped in the cycle of its grant goes no further.
  hf_err_rpt_t               picked;
  logic                      picked_stale;
  logic                      picked_drop;
  logic        [STAMP_W-1:0] picked_stamp;

  always_comb begin
    picked       = '0;
    picked_stale = 1'b0;
    picked_drop  = 1'b0;
    picked_stamp = '0;
    for (int unsigned s = 0; s < NUM_ERR; s++) begin
      if (grant[s]) begin
        picked       = picked | held_q[s].report;
        picked_stamp = picked_stamp | held_stamp[s];
      end
    end
    picked_stale = |(grant & held_stale);
    picked_drop  = |(grant & held_drop);
  end

  hf_err_rpt_t               cand_q;
  logic                      cand_stale_q;
  logic        [STAMP_W-1:0] cand_stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q      <= ~NUM_ERR'(1);
      cand_q       <= '0;
      cand_stale_q <= 1'b0;
      cand_stamp_q <= '0;
    end else begin
      if (pick_valid) begin
        above_q      <= above_d;
        cand_q       <= picked;
        cand_q.valid <= !picked_drop;
        cand_stale_q <= picked_stale;
        cand_stamp_q <= picked_stamp;
      end else begin
        cand_q.valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Deduplication and log
  // ===========================================================================

  typedef enum logic [2:0] {
    ENTRY_FREE    = 3'd0,
    ENTRY_PENDING = 3'd1,
    ENTRY_LOADED  = 3'd2,
    ENTRY_ISSUED  = 3'd3,
    ENTRY_HELD    = 3'd4
  } entry_state_e;

  typedef struct packed {
    entry_state_e       state;
    hf_array_e          array;
    logic [SCHED_W-1:0] sched;
    logic [BANK_W-1:0]  bank;
    logic [ROW_W-1:0]   row;
    logic [HOLD_W-1:0]  timer;
    logic [STAMP_W-1:0] event_stamp;
  } repair_t;

  repair_t                        repair_q            [REPAIR_DEPTH];
  hf_err_rpt_t                    last_log_q;
  logic                           last_hold_q;
  logic        [     STAMP_W-1:0] last_stamp_q;
  logic        [      HOLD_W-1:0] last_timer_q;

  logic        [REPAIR_DEPTH-1:0] repair_hit;
  logic        [REPAIR_DEPTH-1:0] repair_free;
  logic                           last_hit;
  logic                           fifo_word;
  logic                           duplicate;
  logic                           wants_repair;
  logic                           queue_full;
  logic                           take;
  logic                           queue;
  logic        [    REPAIR_W-1:0] free_slot;
  target_t                        cand_target;
  logic                           cand_word_repaired;
  logic                           cand_word_rewritten;
  logic                           cand_stale;
  logic        [     STAMP_W-1:0] cand_stamp;

  assign cand_target = target_of(cand_q.array);

  // The candidate's word at the end of a scrub read-modify-write of its
  // array, or under a command or cleaning write
  always_comb begin
    cand_word_repaired  = 1'b0;
    cand_word_rewritten = 1'b0;
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      if (cand_target.repairable && (cand_target.sched == SCHED_W'(s))) begin
        if ((rmw_q[s].bank == cand_q.bank) && (rmw_q[s].row == cand_q.row)) begin
          cand_word_repaired  = ev_repair[s];
          cand_word_rewritten = ev_rewrite[s];
        end
        if (written_q[s].valid && (written_q[s].bank == cand_q.bank) &&
            (written_q[s].row == cand_q.row)) begin
          cand_word_rewritten = 1'b1;
        end
      end
    end
  end

  assign cand_stale = cand_stale_q || cand_word_rewritten;
  assign cand_stamp = cand_stale_q ? cand_stamp_q : stamp_q;

  // A held repair filters only reports of reads before the event that
  // started its hold
  always_comb begin
    for (int unsigned e = 0; e < REPAIR_DEPTH; e++) begin
      repair_hit[e] = (repair_q[e].state != ENTRY_FREE) && !cand_q.double &&
          (repair_q[e].array == cand_q.array) && (repair_q[e].bank == cand_q.bank) &&
          (repair_q[e].row == cand_q.row) && ((repair_q[e].state != ENTRY_HELD) ||
          (cand_stale && not_later(cand_stamp, repair_q[e].event_stamp)));
      repair_free[e] = (repair_q[e].state == ENTRY_FREE);
    end
    free_slot = '0;
    for (int e = REPAIR_DEPTH - 1; e >= 0; e--) begin
      if (repair_free[e]) begin
        free_slot = REPAIR_W'(e);
      end
    end
  end

  // In its hold the last record filters only reports of reads before the
  // event that started it. A FIFO reads each record once, so its reports are
  // never repeats.
  assign fifo_word = (cand_q.array == ARR_CMD_FIFO) || (cand_q.array == ARR_CPL_FIFO);
  assign last_hit = last_log_q.valid && !fifo_word && same_kind(
      cand_q, last_log_q
  ) && (!last_hold_q || (cand_stale && not_later(
      cand_stamp, last_stamp_q
  )));
  assign duplicate = (|repair_hit) || last_hit || (cand_word_repaired && droppable(cand_q));

  // Scrub reads write the correction back themselves
  assign wants_repair = !cand_q.double && cand_target.repairable && (cand_q.source != SRC_SCRUB) &&
      (cand_q.source != SRC_UPDATE) && !cand_stale;
  assign queue_full = ~|repair_free;

  // With the repair queue full the record is still logged, and the word is
  // left to a later report or the walk
  assign take = cand_q.valid && !duplicate;
  assign queue = take && wants_repair && !queue_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_push_o   <= 1'b0;
      log_o        <= '0;
      single_inc_o <= 1'b0;
      double_inc_o <= 1'b0;
    end else begin
      log_push_o   <= take;
      single_inc_o <= take && !cand_q.double;
      double_inc_o <= take && cand_q.double;
      if (take) begin
        log_o <= cand_q;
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
  target_t                 last_target;
  logic    [NUM_SCHED-1:0] last_rewritten;
  logic    [NUM_SCHED-1:0] last_kept;
  logic                    last_filter;

  assign last_target = target_of(last_log_q.array);

  always_comb begin
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      logic last_word;
      last_word = last_log_q.valid && last_target.repairable && (last_target.sched == SCHED_W'(s)) &&
          (rmw_q[s].bank == last_log_q.bank) && (rmw_q[s].row == last_log_q.row);
      last_rewritten[s] = (ev_rewrite[s] && last_word) || (last_log_q.valid &&
          last_target.repairable && (last_target.sched == SCHED_W'(s)) && written_q[s].valid &&
          (written_q[s].bank == last_log_q.bank) && (written_q[s].row == last_log_q.row));
      last_kept[s] = rmw_end[s] && rmw_error_q[s] && !rmw_repair_q[s] && last_word;
    end
  end

  // Filters every matching report
  assign last_filter = last_log_q.valid && !last_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_log_q   <= '0;
      last_hold_q  <= 1'b0;
      last_timer_q <= '0;
      last_stamp_q <= '0;
    end else if (take) begin
      last_log_q   <= cand_q;
      last_hold_q  <= cand_stale;
      last_timer_q <= HOLD_W'(REPEAT_HOLD - 2);
      last_stamp_q <= cand_stamp;
    end else if ((|last_rewritten) && !last_hold_q) begin
      last_hold_q  <= 1'b1;
      last_timer_q <= HOLD_W'(REPEAT_HOLD - 2);
      last_stamp_q <= stamp_q;
    end else if (last_hold_q && (last_timer_q != '0)) begin
      last_timer_q <= last_timer_q - HOLD_W'(1);
    end else if (last_hold_q) begin
      last_log_q.valid <= 1'b0;
      last_hold_q      <= 1'b0;
    end
  end

  // ===========================================================================
  // Walk
  // ===========================================================================

  logic [15:0] tick_count_q;
  logic        tick;

  assign tick = init_done_i && (scrub_rate_i != '0) && (tick_count_q >= scrub_rate_i - 16'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
    end else if (tick || !init_done_i || (scrub_rate_i == '0)) begin
      tick_count_q <= '0;
    end else begin
      tick_count_q <= tick_count_q + 16'd1;
    end
  end

  logic [NUM_SCHED-1:0] walk_due_q;
  logic [   BANK_W-1:0] walk_bank_q[NUM_SCHED];
  logic [    ROW_W-1:0] walk_row_q [NUM_SCHED];

  // ===========================================================================
  // Scrub requests, one held request per array
  // ===========================================================================

  typedef struct packed {
    logic              valid;
    logic              repair;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } request_t;

  request_t                    request_q     [NUM_SCHED];
  request_t                    request_d     [NUM_SCHED];
  logic     [   NUM_SCHED-1:0] walk_granted;
  logic     [REPAIR_DEPTH-1:0] entry_loaded;
  logic     [REPAIR_DEPTH-1:0] entry_granted;

  // Only the request of its own array can load an entry, and that request
  // is held until granted, so a loaded entry always belongs to the pending
  // request of its array. The grant then issues it from registered state
  // alone. An entry that a rewrite has moved to the hold leaves its request
  // to run as a plain scrub read.
  always_comb begin
    for (int unsigned e = 0; e < REPAIR_DEPTH; e++) begin
      entry_granted[e] = 1'b0;
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        if (repair_q[e].sched == SCHED_W'(s)) begin
          entry_granted[e] = scrub_gnt_i[s];
        end
      end
      entry_granted[e] = entry_granted[e] && (repair_q[e].state == ENTRY_LOADED);
    end
  end

  always_comb begin
    entry_loaded = '0;
    walk_granted = '0;
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      logic                found;
      logic [REPAIR_W-1:0] entry;
      logic                idle;

      request_d[s] = request_q[s];
      idle = !request_q[s].valid || scrub_gnt_i[s];
      if (request_q[s].valid && scrub_gnt_i[s]) begin
        request_d[s].valid = 1'b0;
        walk_granted[s]    = !request_q[s].repair;
      end

      // Oldest-index pending repair of this array first, then the walk
      found = 1'b0;
      entry = '0;
      for (int e = REPAIR_DEPTH - 1; e >= 0; e--) begin
        if (repair_q[e].state == ENTRY_PENDING && repair_q[e].sched == SCHED_W'(s)) begin
          found = 1'b1;
          entry = REPAIR_W'(e);
        end
      end
      if (idle && init_done_i && found) begin
        request_d[s] = '{
            valid: 1'b1,
            repair: 1'b1,
            bank: repair_q[entry].bank,
            row: repair_q[entry].row
        };
        entry_loaded[entry] = 1'b1;
      end else if (idle && init_done_i && walk_due_q[s] && !walk_granted[s]) begin
        request_d[s] = '{valid: 1'b1, repair: 1'b0, bank: walk_bank_q[s], row: walk_row_q[s]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        request_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        request_q[s] <= request_d[s];
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      scrub_o[s] = '{req: request_q[s].valid, bank: request_q[s].bank, row: request_q[s].row};
    end
  end

  // Walk position per array: bank first, then row
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_walk
    localparam int unsigned ROWS = sched_rows(s);
    localparam int unsigned BANKS = sched_banks(s);
    logic walk_loaded;
    logic walk_last_bank;

    assign walk_last_bank = (walk_bank_q[s] == BANK_W'(BANKS - 1));

    assign walk_loaded = request_d[s].valid && !request_d[s].repair &&
        !(request_q[s].valid && !request_q[s].repair);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walk_due_q[s]  <= 1'b0;
        walk_bank_q[s] <= '0;
        walk_row_q[s]  <= '0;
      end else begin
        walk_due_q[s] <= (ROWS != 0) && (tick || (walk_due_q[s] && !walk_loaded));
        if (walk_granted[s]) begin
          walk_bank_q[s] <= walk_last_bank ? '0 : walk_bank_q[s] + BANK_W'(1);
          if (walk_last_bank) begin
            walk_row_q[s] <= (32'(walk_row_q[s]) >= ROWS - 1) ? '0 : walk_row_q[s] + ROW_W'(1);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Repair queue
  // ===========================================================================

  // A repair, a clean read of its word by its own read-modify-write or by the
  // walk, or a command or cleaning write moves an entry to the hold, where it
  // filters only stale reports. A repair loaded into its scrub request still
  // runs. An issued repair whose read finds a live double-bit error ends.
  logic [REPAIR_DEPTH-1:0] entry_rewritten;
  logic [REPAIR_DEPTH-1:0] entry_end;

  // Select by compare, as the scheduler count need not be a power of two
  always_comb begin
    for (int unsigned e = 0; e < REPAIR_DEPTH; e++) begin
      entry_rewritten[e] = 1'b0;
      entry_end[e] = 1'b0;
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        if ((repair_q[e].sched == SCHED_W'(s)) && (rmw_q[s].bank == repair_q[e].bank) &&
            (rmw_q[s].row == repair_q[e].row)) begin
          entry_rewritten[e] = ev_rewrite[s];
          entry_end[e] = rmw_end[s];
        end
        if ((repair_q[e].sched == SCHED_W'(s)) && written_q[s].valid &&
            (written_q[s].bank == repair_q[e].bank) && (written_q[s].row == repair_q[e].row)) begin
          entry_rewritten[e] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < REPAIR_DEPTH; e++) begin
        repair_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < REPAIR_DEPTH; e++) begin
        if (repair_q[e].state inside {ENTRY_PENDING, ENTRY_LOADED, ENTRY_ISSUED} &&
            entry_rewritten[e]) begin
          repair_q[e].state       <= ENTRY_HELD;
          repair_q[e].timer       <= HOLD_W'(REPEAT_HOLD - 2);
          repair_q[e].event_stamp <= stamp_q;
        end else begin
          case (repair_q[e].state)
            ENTRY_PENDING: begin
              if (entry_loaded[e]) begin
                repair_q[e].state <= ENTRY_LOADED;
              end
            end
            ENTRY_LOADED: begin
              if (entry_granted[e]) begin
                repair_q[e].state <= ENTRY_ISSUED;
              end
            end
            ENTRY_ISSUED: begin
              if (entry_end[e]) begin
                repair_q[e].state <= ENTRY_FREE;
              end
            end
            ENTRY_HELD: begin
              if (repair_q[e].timer == '0) begin
                repair_q[e].state <= ENTRY_FREE;
              end else begin
                repair_q[e].timer <= repair_q[e].timer - HOLD_W'(1);
              end
            end
            default: begin
              if (queue && free_slot == REPAIR_W'(e)) begin
                repair_q[e] <= '{
                    state: ENTRY_PENDING,
                    array: cand_q.array,
                    sched: cand_target.sched,
                    bank: cand_q.bank,
                    row: cand_q.row,
                    timer: '0,
                    event_stamp: '0
                };
              end
            end
          endcase
        end
      end
    end
  end

  // ===========================================================================
  // Lost reports
  // ===========================================================================

  // Several holders can lose a report in one cycle, so the count leaves as a
  // number, from its own register
  logic [NUM_ERR-1:0] lost_q;
  logic [ LOST_W-1:0] lost_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q       <= '0;
      lost_count_q <= '0;
    end else begin
      lost_q       <= lost_d;
      lost_count_q <= LOST_W'($countones(lost_q));
    end
  end

  assign lost_count_o = lost_count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_sched_fits, NUM_SCHED <= (1 << SCHED_W))

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_grant_onehot, $onehot0(grant))
  `HF_ASSERT(a_grant_any, pick_valid |-> grant != '0)
  `HF_ASSERT(a_grant_held, (grant & ~held_valid) == '0)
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

  // Writes seen by the watch
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_write_sva
    `HF_ASSERT(a_one_write, !(op_done_i[s] && clean_gnt_i[s]))
    `HF_ASSERT(a_poisoned_word, op_done_i[s] && poisoned_q[s].valid |-> g_write[s].poisoned)
  end

  // One open repair per word, beside any held ones, and no command write of
  // an issued one's word, which the scheduler holds
  for (genvar e = 0; e < REPAIR_DEPTH; e++) begin : g_entry_sva
    `HF_ASSERT(a_issued_not_written,
               !(repair_q[e].state == ENTRY_ISSUED && entry_rewritten[e] && !entry_end[e]))
    for (genvar f = e + 1; f < REPAIR_DEPTH; f++) begin : g_pair
      `HF_ASSERT(a_repair_unique,
                 !(repair_q[e].state inside {ENTRY_PENDING, ENTRY_LOADED, ENTRY_ISSUED} &&
                   repair_q[f].state inside {ENTRY_PENDING, ENTRY_LOADED, ENTRY_ISSUED} &&
                   repair_q[e].array == repair_q[f].array && repair_q[e].bank == repair_q[f].bank &&
                   repair_q[e].row == repair_q[f].row))
      `HF_ASSERT(a_loaded_unique,
                 !(repair_q[e].state == ENTRY_LOADED && repair_q[f].state == ENTRY_LOADED &&
                   repair_q[e].sched == repair_q[f].sched))
    end

    // The grant issues a loaded entry without looking at the request
    for (genvar s = 0; s < NUM_SCHED; s++) begin : g_owner
      `HF_ASSERT(a_loaded_owner,
                 repair_q[e].state == ENTRY_LOADED && repair_q[e].sched == SCHED_W'(s) |->
                     request_q[s].valid && request_q[s].repair &&
                     request_q[s].bank == repair_q[e].bank && request_q[s].row == repair_q[e].row)
    end
  end

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_sva
    `HF_ASSERT(a_gnt_has_req, scrub_gnt_i[s] |-> scrub_o[s].req)
    // Checked on the next-state value rather than with $stable, which the
    // two-state simulator evaluates wrongly inside a generate loop. The
    // output is a copy of the request register.
    `HF_ASSERT(a_req_held, request_q[s].valid && !scrub_gnt_i[s] |-> request_d[s] == request_q[s])
    `HF_ASSERT(a_row_range, scrub_o[s].req |-> 32'(scrub_o[s].row) < sched_rows(s))
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
