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
    output logic                         log_push_o,
    output hf_err_rpt_t                  log_o,
    output logic                         single_inc_o,
    output logic                         double_inc_o,
    output logic         [   LOST_W-1:0] lost_count_o
);

  localparam int unsigned ERR_IDX_W = $clog2(NUM_ERR);
  localparam int unsigned SCHED_W = $clog2(NUM_SCHED);
  localparam int unsigned REPAIR_W = (REPAIR_DEPTH > 1) ? $clog2(REPAIR_DEPTH) : 1;

  // A repaired word stays in the repair queue, and the last logged record goes
  // on filtering, this long after the repair write of the word, so that reports
  // of it already on their way are not logged again. It covers one full round
  // of the report arbiter.
  localparam int unsigned REPEAT_HOLD = 64;
  localparam int unsigned HOLD_W = $clog2(REPEAT_HOLD);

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

  // These read only some fields of a report
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_word(hf_err_rpt_t a, hf_err_rpt_t b);
    return (a.array == b.array) && (a.bank == b.bank) && (a.row == b.row);
  endfunction

  // A single-bit error that a later read will report again. Scrub and
  // read-modify-write reads correct the word, so their reports are kept.
  function automatic logic droppable(hf_err_rpt_t report);
    return !report.double && target_of(report.array).repairable &&
        (report.source inside {SRC_LOOKUP, SRC_PLANNER});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Report holders, one per slot
  // ===========================================================================

  hf_err_rpt_t               held_q     [NUM_ERR];
  logic        [NUM_ERR-1:0] held_valid;
  logic        [NUM_ERR-1:0] grant;
  logic        [NUM_ERR-1:0] lost_d;
  hf_err_rpt_t               held_d     [NUM_ERR];

  always_comb begin
    for (int unsigned s = 0; s < NUM_ERR; s++) begin
      held_valid[s] = held_q[s].valid;
    end
  end

  // A new report takes a free holder, or one freed by this cycle's grant. A
  // busy holder keeps its report unless the new one may not be dropped and the
  // held one may.
  always_comb begin
    for (int unsigned s = 0; s < NUM_ERR; s++) begin
      logic busy;
      held_d[s] = held_q[s];
      lost_d[s] = 1'b0;
      busy = held_q[s].valid && !grant[s];
      if (grant[s]) begin
        held_d[s].valid = 1'b0;
      end
      if (err_i[s].valid) begin
        if (!busy) begin
          held_d[s] = err_i[s];
        end else if (same_word(err_i[s], held_q[s]) && (err_i[s].double == held_q[s].double)) begin
          held_d[s] = held_q[s];
        end else if (!droppable(err_i[s]) && droppable(held_q[s])) begin
          held_d[s] = err_i[s];
        end else if (!droppable(err_i[s])) begin
          lost_d[s] = 1'b1;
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

  logic [ERR_IDX_W-1:0] last_q;
  logic [  NUM_ERR-1:0] above_last;
  logic [ERR_IDX_W-1:0] pick;
  logic                 pick_valid;

  always_comb begin
    for (int unsigned s = 0; s < NUM_ERR; s++) begin
      above_last[s] = (ERR_IDX_W'(s) > last_q);
    end
  end

  // Lowest holder above the last grant, else the lowest holder
  always_comb begin
    pick = '0;
    for (int s = NUM_ERR - 1; s >= 0; s--) begin
      if (held_valid[s]) begin
        pick = ERR_IDX_W'(s);
      end
    end
    for (int s = NUM_ERR - 1; s >= 0; s--) begin
      if (held_valid[s] && above_last[s]) begin
        pick = ERR_IDX_W'(s);
      end
    end
    pick_valid = |held_valid;
    for (int unsigned s = 0; s < NUM_ERR; s++) begin
      grant[s] = pick_valid && (pick == ERR_IDX_W'(s));
    end
  end

  // One-hot select, so no index reaches past the last holder
  hf_err_rpt_t picked;

  always_comb begin
    picked = '0;
    for (int unsigned s = 0; s < NUM_ERR; s++) begin
      if (grant[s]) begin
        picked = picked | held_q[s];
      end
    end
  end

  hf_err_rpt_t cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
      cand_q <= '0;
    end else begin
      cand_q.valid <= pick_valid;
      if (pick_valid) begin
        last_q <= pick;
        cand_q <= picked;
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
  } repair_t;

  repair_t                        repair_q     [REPAIR_DEPTH];
  hf_err_rpt_t                    last_log_q;
  logic                           last_filter;

  logic        [REPAIR_DEPTH-1:0] repair_hit;
  logic        [REPAIR_DEPTH-1:0] repair_free;
  logic                           last_hit;
  logic                           duplicate;
  logic                           wants_repair;
  logic                           queue_full;
  logic                           take;
  logic        [    REPAIR_W-1:0] free_slot;
  target_t                        cand_target;

  assign cand_target = target_of(cand_q.array);

  always_comb begin
    for (int unsigned e = 0; e < REPAIR_DEPTH; e++) begin
      repair_hit[e] = (repair_q[e].state != ENTRY_FREE) && !cand_q.double &&
          (repair_q[e].array == cand_q.array) && (repair_q[e].bank == cand_q.bank) &&
          (repair_q[e].row == cand_q.row);
      repair_free[e] = (repair_q[e].state == ENTRY_FREE);
    end
    free_slot = '0;
    for (int e = REPAIR_DEPTH - 1; e >= 0; e--) begin
      if (repair_free[e]) begin
        free_slot = REPAIR_W'(e);
      end
    end
  end

  assign last_hit = last_filter && same_word(
      cand_q, last_log_q
  ) && (cand_q.double == last_log_q.double);
  assign duplicate = (|repair_hit) || last_hit;

  // Scrub reads write the correction back themselves
  assign wants_repair = !cand_q.double && cand_target.repairable && (cand_q.source != SRC_SCRUB) &&
      (cand_q.source != SRC_UPDATE);
  assign queue_full = ~|repair_free;

  // With the repair queue full a repairable single-bit report waits for its next sighting
  assign take = cand_q.valid && !duplicate && !(wants_repair && queue_full);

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
  // Scrub read-modify-write watch
  // ===========================================================================

  // Each array holds one scrub read-modify-write at a time and shows its word
  // until the write-back, or until the read finds the word clean. The scrub
  // report of the read comes while the word shows, so at its end the outcome
  // is known: no error, repaired (single-bit, or double-bit in a free chunk),
  // or a live double-bit error left as it is.
  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [HOLD_W-1:0] timer;
  } fixed_t;

  hf_bank_acc_t                 rmw_q        [NUM_SCHED];
  logic         [NUM_SCHED-1:0] rmw_error_q;
  logic         [NUM_SCHED-1:0] rmw_repair_q;
  logic         [NUM_SCHED-1:0] rmw_end;
  logic         [NUM_SCHED-1:0] scrub_report;
  fixed_t                       fixed_q      [NUM_SCHED];

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_watch
    assign scrub_report[s] = err_i[ERR_SCHED+s].valid && (err_i[ERR_SCHED+s].source == SRC_SCRUB);
    assign rmw_end[s] = rmw_q[s].req && (!scrub_rmw_i[s].req || (scrub_rmw_i[s].bank != rmw_q[s].bank) ||
                                         (scrub_rmw_i[s].row != rmw_q[s].row));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rmw_q[s]        <= '0;
        rmw_error_q[s]  <= 1'b0;
        rmw_repair_q[s] <= 1'b0;
        fixed_q[s]      <= '0;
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

        // Latest repaired word, kept for a record logged just after its repair
        if (rmw_end[s] && rmw_repair_q[s]) begin
          fixed_q[s] <= '{
              valid: 1'b1,
              bank: rmw_q[s].bank,
              row: rmw_q[s].row,
              timer: HOLD_W'(REPEAT_HOLD - 2)
          };
        end else if (fixed_q[s].valid) begin
          fixed_q[s].timer <= fixed_q[s].timer - HOLD_W'(1);
          if (fixed_q[s].timer == '0) begin
            fixed_q[s].valid <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Last logged record
  // ===========================================================================

  // The repair write was granted in the cycle before the watch sees its end,
  // so the hold counts from REPEAT_HOLD - 2 and the record stops filtering in
  // the 64th cycle after the write.
  target_t                 last_target;
  logic    [NUM_SCHED-1:0] last_repaired;
  logic    [NUM_SCHED-1:0] last_clean;
  logic    [NUM_SCHED-1:0] last_kept;
  logic                    cand_repaired_now;
  logic                    cand_repaired_before;
  logic    [   HOLD_W-1:0] cand_hold;
  logic                    last_hold_q;
  logic    [   HOLD_W-1:0] last_timer_q;

  assign last_target = target_of(last_log_q.array);

  always_comb begin
    cand_repaired_now    = 1'b0;
    cand_repaired_before = 1'b0;
    cand_hold            = '0;
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      logic last_word;
      logic cand_word;
      last_word = last_log_q.valid && last_target.repairable && (last_target.sched == SCHED_W'(s)) &&
          (rmw_q[s].bank == last_log_q.bank) && (rmw_q[s].row == last_log_q.row);
      last_repaired[s] = rmw_end[s] && rmw_repair_q[s] && last_word;
      last_clean[s] = rmw_end[s] && !rmw_error_q[s] && last_word;
      last_kept[s] = rmw_end[s] && rmw_error_q[s] && !rmw_repair_q[s] && last_word;

      cand_word = cand_target.repairable && (cand_target.sched == SCHED_W'(s));
      if (cand_word && rmw_end[s] && rmw_repair_q[s] && (rmw_q[s].bank == cand_q.bank) &&
          (rmw_q[s].row == cand_q.row)) begin
        cand_repaired_now = 1'b1;
      end
      if (cand_word && fixed_q[s].valid && (fixed_q[s].bank == cand_q.bank) &&
          (fixed_q[s].row == cand_q.row)) begin
        cand_repaired_before = 1'b1;
        cand_hold            = fixed_q[s].timer;
      end
    end
  end

  assign last_filter = last_log_q.valid && !(last_hold_q && (last_timer_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_log_q   <= '0;
      last_hold_q  <= 1'b0;
      last_timer_q <= '0;
    end else if (take) begin
      last_log_q   <= cand_q;
      last_hold_q  <= cand_repaired_now || cand_repaired_before;
      last_timer_q <= cand_repaired_now ? HOLD_W'(REPEAT_HOLD - 2) : cand_hold;
    end else if (|last_clean) begin
      last_log_q.valid <= 1'b0;
      last_hold_q      <= 1'b0;
    end else if (|last_repaired) begin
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
    logic                valid;
    logic                repair;
    logic [REPAIR_W-1:0] entry;
    logic [BANK_W-1:0]   bank;
    logic [ROW_W-1:0]    row;
  } request_t;

  request_t                    request_q     [NUM_SCHED];
  request_t                    request_d     [NUM_SCHED];
  logic     [   NUM_SCHED-1:0] walk_granted;
  logic     [REPAIR_DEPTH-1:0] entry_loaded;
  logic     [REPAIR_DEPTH-1:0] entry_granted;

  always_comb begin
    entry_loaded  = '0;
    entry_granted = '0;
    walk_granted  = '0;
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      logic                found;
      logic [REPAIR_W-1:0] entry;
      logic                idle;

      request_d[s] = request_q[s];
      idle = !request_q[s].valid || scrub_gnt_i[s];
      if (request_q[s].valid && scrub_gnt_i[s]) begin
        request_d[s].valid = 1'b0;
        if (request_q[s].repair) begin
          entry_granted[request_q[s].entry] = 1'b1;
        end else begin
          walk_granted[s] = 1'b1;
        end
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
            entry: entry,
            bank: repair_q[entry].bank,
            row: repair_q[entry].row
        };
        entry_loaded[entry] = 1'b1;
      end else if (idle && init_done_i && walk_due_q[s] && !walk_granted[s]) begin
        request_d[s] = '{
            valid: 1'b1,
            repair: 1'b0,
            entry: '0,
            bank: walk_bank_q[s],
            row: walk_row_q[s]
        };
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

  // An issued repair ends with the read-modify-write of its word, held on
  // after a write and freed at once when the read found the word clean
  logic [REPAIR_DEPTH-1:0] entry_end;
  logic [REPAIR_DEPTH-1:0] entry_repaired;

  // Select by compare, as the scheduler count need not be a power of two
  always_comb begin
    for (int unsigned e = 0; e < REPAIR_DEPTH; e++) begin
      entry_end[e] = 1'b0;
      entry_repaired[e] = 1'b0;
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        if ((repair_q[e].sched == SCHED_W'(s)) && rmw_end[s] &&
            (rmw_q[s].bank == repair_q[e].bank) && (rmw_q[s].row == repair_q[e].row)) begin
          entry_end[e] = 1'b1;
        end
        if (repair_q[e].sched == SCHED_W'(s)) begin
          entry_repaired[e] = rmw_repair_q[s];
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
              repair_q[e].state <= entry_repaired[e] ? ENTRY_HELD : ENTRY_FREE;
              repair_q[e].timer <= HOLD_W'(REPEAT_HOLD - 2);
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
            if (take && wants_repair && free_slot == REPAIR_W'(e)) begin
              repair_q[e] <= '{
                  state: ENTRY_PENDING,
                  array: cand_q.array,
                  sched: cand_target.sched,
                  bank: cand_q.bank,
                  row: cand_q.row,
                  timer: '0
              };
            end
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Lost reports
  // ===========================================================================

  // Several slots can lose a report in one cycle, so the count leaves as a number
  logic [NUM_ERR-1:0] lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else begin
      lost_q <= lost_d;
    end
  end


  assign lost_count_o = LOST_W'($countones(lost_q));

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_sched_fits, NUM_SCHED <= (1 << SCHED_W))

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_pick_range, pick_valid |-> 32'(pick) < NUM_ERR)
  `HF_ASSERT(a_grant_onehot, $onehot0(grant))
  `HF_ASSERT(a_grant_held, (grant & ~held_valid) == '0)
  `HF_ASSERT(a_log_once, log_push_o |-> !$isunknown(log_o) && log_o.valid)
  `HF_ASSERT(a_inc_log, (single_inc_o || double_inc_o) |-> log_push_o)

  // Repeated reports: the last record stops filtering 64 cycles after the
  // repair of its word, at once after a clean scrub read of it, and never
  // because of a live double-bit error left in place
  `HF_ASSERT(
      a_repeat_hold_ends,
      (|last_repaired) && !take ##1 (!take && !(|last_repaired)) [* REPEAT_HOLD - 2] |=> !last_filter)
  `HF_ASSERT(a_repeat_hold_kept, (|last_repaired) && !take |=> last_filter)
  `HF_ASSERT(a_repeat_clean_ends, (|last_clean) && !take |=> !last_filter)
  `HF_ASSERT(a_repeat_double_kept,
             (|last_kept) && last_filter && !last_hold_q && !take |=> last_filter)
  `HF_ASSERT(a_repeat_one_watch, $onehot0(last_repaired | last_clean | last_kept))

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
