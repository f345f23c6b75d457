// =============================================================================
// hf_scrubber_pkg.sv : scrubber types, constants and array classes
// =============================================================================

package hf_scrubber_pkg;

  import hf_pkg::*;

  localparam int unsigned SCHED_W = $clog2(NUM_SCHED);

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
  // Types
  // ===========================================================================

  typedef struct packed {
    logic               repairable;
    logic [SCHED_W-1:0] sched;
  } target_t;

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } word_event_t;

  // What the watch of one array shows in a cycle
  typedef struct packed {
    hf_bank_acc_t rmw;
    logic         ended;
    logic         repaired;
    logic         clean;
    logic         rewrite;
    logic         kept;
    word_event_t  repaired_late;
    word_event_t  written;
    word_event_t  written_late;
  } watch_t;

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

  // ===========================================================================
  // Array classes
  // ===========================================================================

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
  // reports one array, and the sweep reports the level-16 entry array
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
    end else if (slot == ERR_SWEEP) begin
      target = '{repairable: 1'b1, sched: SCHED_W'(0)};
    end
    return target;
  endfunction

  // ===========================================================================
  // Report compares
  // ===========================================================================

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

  // The report names the word of the event
  function automatic logic at_word(hf_err_rpt_t report, word_event_t word);
    return word.valid && (report.bank == word.bank) && (report.row == word.row);
  endfunction

  // Stamp a is not later than stamp b
  function automatic logic not_later(logic [STAMP_W-1:0] a, logic [STAMP_W-1:0] b);
    logic [STAMP_W-1:0] gap;
    gap = b - a;
    return !gap[STAMP_W-1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
