// =============================================================================
// tb_scrubber.sv : scrubber unit test
// =============================================================================

`default_nettype none

module tb_scrubber;

  import hf_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                 init_done;
  logic         [                 15:0] scrub_rate;
  hf_err_rpt_t                          err        [  NUM_ERR];
  hf_err_rpt_t                          model_err  [NUM_SCHED];
  hf_err_rpt_t                          dut_err    [  NUM_ERR];
  hf_bank_acc_t                         scrub      [NUM_SCHED];
  logic         [        NUM_SCHED-1:0] scrub_gnt;
  hf_bank_acc_t                         scrub_rmw  [NUM_SCHED];
  logic         [        NUM_SCHED-1:0] scrub_free;
  logic         [        NUM_SCHED-1:0] op_done;
  hf_wq_op_t                            op         [   NUM_WQ];
  hf_bank_acc_t                         clean      [NUM_SCHED];
  logic         [        NUM_SCHED-1:0] clean_gnt;
  logic                                 log_push;
  hf_err_rpt_t                          log_rec;
  logic                                 single_inc;
  logic                                 double_inc;
  logic         [$clog2(NUM_ERR+1)-1:0] lost_count;

  hf_scrubber u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .init_done_i (init_done),
      .scrub_rate_i(scrub_rate),
      .err_i       (dut_err),
      .scrub_o     (scrub),
      .scrub_gnt_i (scrub_gnt),
      .scrub_rmw_i (scrub_rmw),
      .scrub_free_i(scrub_free),
      .op_done_i   (op_done),
      .op_i        (op),
      .clean_i     (clean),
      .clean_gnt_i (clean_gnt),
      .log_push_o  (log_push),
      .log_o       (log_rec),
      .single_inc_o(single_inc),
      .double_inc_o(double_inc),
      .lost_count_o(lost_count)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int unsigned errors = 0;
  int unsigned checks = 0;

`ifdef HF_SCRUB_OPEN
  localparam int unsigned MIN_CHECKS = 5;
`else
  localparam int unsigned MIN_CHECKS = 21;
`endif

  task automatic check(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      errors++;
      $error("%s: got %0d want %0d", what, got, want);
    end
  endtask

  // ===========================================================================
  // Monitors and array responders
  // ===========================================================================

  typedef enum int {
    WORD_CLEAN,
    WORD_SINGLE,
    WORD_DOUBLE_LIVE,
    WORD_DOUBLE_FREE
  } word_state_e;

  word_state_e  word_state           [int];
  int unsigned  rmw_seen             [NUM_SCHED];
  int           rmw_step             [NUM_SCHED];
  int           repair_write_at = -1;
  int unsigned  repair_writes = 0;

  hf_err_rpt_t  logged               [        $];
  int unsigned  singles = 0;
  int unsigned  doubles = 0;
  int unsigned  overflows = 0;
  hf_bank_acc_t granted              [NUM_SCHED] [$];
  bit           auto_grant = 1'b1;
  bit           grant_hold           [NUM_SCHED];
  bit           rmw_exclusive = 1'b0;
  int unsigned  grant_delay = 0;
  int unsigned  waited               [NUM_SCHED];

  int           cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (log_push) logged.push_back(log_rec);
      singles += single_inc;
      doubles += double_inc;
      overflows += lost_count;
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (scrub_gnt[s]) granted[s].push_back(scrub[s]);
      end
    end
  end

  always @(negedge clk) begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      scrub_gnt[s] <= 1'b0;
      // As in the scheduler, no scrub read while one is between read and write
      if (scrub[s].req && auto_grant && !grant_hold[s] && !scrub_gnt[s] &&
          !(rmw_exclusive && scrub_rmw[s].req)) begin
        if (waited[s] >= grant_delay) begin
          scrub_gnt[s] <= 1'b1;
          waited[s] = 0;
        end else begin
          waited[s]++;
        end
      end
    end
  end

  function automatic hf_err_rpt_t report(hf_err_src_e source, bit is_double, hf_array_e array,
                                         int unsigned bank, int unsigned row);
    return
    '{
        valid: 1'b1,
        source: source,
        double: is_double,
        array: array,
        bank: BANK_W'(bank),
        row: ROW_W'(row),
        syndrome: SYND_W'(is_double ? 8'h06 : 8'h07)
    }
    ;
  endfunction

  function automatic bit same(hf_err_rpt_t a, hf_err_rpt_t b);
    return a.source == b.source && a.double == b.double && a.array == b.array &&
        a.bank == b.bank && a.row == b.row && a.syndrome == b.syndrome;
  endfunction

  task automatic clear_reports();
    for (int s = 0; s < NUM_ERR; s++) err[s] = '0;
  endtask

  task automatic reset_counts();
    logged.delete();
    singles   = 0;
    doubles   = 0;
    overflows = 0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      granted[s].delete();
      rmw_seen[s] = 0;
    end
  endtask

  // Array model for scrub read-modify-writes: the word shows from the cycle
  // after the grant, the read result comes two cycles later with a scrub
  // report if the word holds an error, and a repaired word is written one
  // cycle after that. A clean word or a live double-bit word ends the
  // read-modify-write without a write.
  function automatic int word_key(int unsigned sched, int unsigned bank, int unsigned row);
    return (sched << 24) | (bank << 20) | row;
  endfunction

  function automatic word_state_e state_of(int unsigned sched, int unsigned bank, int unsigned row);
    int key = word_key(sched, bank, row);
    return word_state.exists(key) ? word_state[key] : WORD_CLEAN;
  endfunction

  function automatic hf_array_e array_of(int unsigned s);
    if (s < NUM_LEVELS) return entry_array(s);
    if (s < SCHED_NH) return hf_array_e'(6'(int'(ARR_HDR_ROOT) + s - NUM_LEVELS + 1));
    if (s == SCHED_NH) return ARR_NH;
    if (s == SCHED_GROUP) return ARR_GROUP;
    return ARR_BUCKET;
  endfunction

  always @(negedge clk) begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      model_err[s] = '0;
      if (!rst_n) begin
        rmw_step[s]   = -1;
        scrub_rmw[s]  = '0;
        scrub_free[s] = 1'b0;
      end else if (rmw_step[s] < 0 && granted[s].size() > rmw_seen[s]) begin
        rmw_seen[s]  = granted[s].size();
        rmw_step[s]  = 0;
        scrub_rmw[s] = '{req: 1'b1, bank: granted[s][$].bank, row: granted[s][$].row};
      end else if (rmw_step[s] >= 0) begin
        word_state_e state;
        state = state_of(s, scrub_rmw[s].bank, scrub_rmw[s].row);
        rmw_step[s]++;
        scrub_free[s] = (state == WORD_DOUBLE_FREE);
        if (rmw_step[s] == 2 && state != WORD_CLEAN) begin
          model_err[s] = report(SRC_SCRUB, state != WORD_SINGLE, array_of(s), scrub_rmw[s].bank,
                                scrub_rmw[s].row);
        end
        if ((rmw_step[s] == 3 && state inside {WORD_CLEAN, WORD_DOUBLE_LIVE}) || rmw_step[s] == 4)
        begin
          if (rmw_step[s] == 4) begin
            word_state.delete(word_key(s, scrub_rmw[s].bank, scrub_rmw[s].row));
            repair_write_at = cycle - 1;
            repair_writes++;
          end
          scrub_rmw[s]  = '0;
          scrub_free[s] = 1'b0;
          rmw_step[s]   = -1;
        end
      end
    end
  end

  // Scheduler reports of scrub reads come from the array model
  always_comb begin
    for (int s = 0; s < NUM_ERR; s++) dut_err[s] = err[s];
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (model_err[s].valid) dut_err[ERR_SCHED+s] = model_err[s];
    end
  end

  // Rows per bank of each scheduler index, from the array shapes
  function automatic int unsigned rows_of(int unsigned s);
    if (s < NUM_LEVELS) return entry_rows(s);
    if (s < SCHED_NH) return header_rows(s - NUM_LEVELS + 1);
    if (s == SCHED_NH) return NH_ROWS;
    if (s == SCHED_GROUP) return GROUP_ROWS;
    return BUCKET_ROWS;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  // One hammered single-bit word is logged, counted and repaired once
  task automatic test_hammer();
    hf_err_rpt_t word;
    int unsigned repairs;
    reset_counts();
    grant_delay = 60;
    word = report(SRC_LOOKUP, 1'b0, ARR_ENT_L32, 3, 17);
    word_state[word_key(2, 3, 17)] = WORD_SINGLE;
    repair_write_at = -1;
    for (int t = 0; t < 300; t++) begin
      @(negedge clk);
      clear_reports();
      // Lookups keep seeing the error until the write-back after the scrub read
      if (repair_write_at < 0) err[ERR_LK_ENT+2] = word;

      // Another word logged in between must not let the hammered one in again
      if (t == 20) err[ERR_LK_NH] = report(SRC_LOOKUP, 1'b1, ARR_NH, 1, 2);
    end
    @(negedge clk);
    clear_reports();
    repeat (NUM_ERR + 40) @(negedge clk);
    check("hammer log count", logged.size(), 2);
    if (logged.size() > 0) check("hammer log record", same(logged[0], word), 1);
    check("hammer single count", singles, 1);
    check("hammer double count", doubles, 1);
    repairs = granted[2].size();
    check("hammer repair count", repairs, 1);
    if (repairs > 0) begin
      check("hammer repair bank", granted[2][0].bank, 3);
      check("hammer repair row", granted[2][0].row, 17);
    end
    grant_delay = 0;
  endtask

  // Double-bit reports from many slots in one cycle are all logged
  task automatic test_burst();
    hf_err_rpt_t sent  [$];
    int unsigned found;
    reset_counts();
    @(negedge clk);
    for (int l = 0; l < NUM_LEVELS; l++) begin
      err[ERR_LK_ENT+l] = report(SRC_LOOKUP, 1'b1, entry_array(l), l, 100 + l);
      sent.push_back(err[ERR_LK_ENT+l]);
    end
    err[ERR_CMD_FIFO] = report(SRC_UPDATE, 1'b0, ARR_CMD_FIFO, 0, 5);
    sent.push_back(err[ERR_CMD_FIFO]);
    @(negedge clk);
    clear_reports();
    repeat (NUM_ERR + 10) @(negedge clk);
    check("burst log count", logged.size(), sent.size());
    found = 0;
    foreach (sent[i]) begin
      foreach (logged[j]) begin
        if (same(sent[i], logged[j])) begin
          found++;
          break;
        end
      end
    end
    check("burst records found", found, sent.size());
    check("burst double count", doubles, NUM_LEVELS);
    check("burst single count", singles, 1);
    for (int s = 0; s < NUM_SCHED; s++) check("burst no repair", granted[s].size(), 0);
  endtask

  // The planner's reader reports a metadata word, because its reports of
  // lookup-visible words repeat those of the update ports and are dropped
  function automatic hf_array_e overflow_array(int unsigned slot);
    return (slot == ERR_PLANNER) ? ARR_META_L24 : ARR_NH;
  endfunction

  // Every holder busy, then a second distinct double on every slot
  task automatic test_overflow();
    reset_counts();
    @(negedge clk);
    for (int s = 0; s < NUM_ERR; s++)
      err[s] = report(SRC_PLANNER, 1'b1, overflow_array(s), s % 8, s);
    @(negedge clk);
    for (int s = 0; s < NUM_ERR; s++)
      err[s] = report(SRC_PLANNER, 1'b1, overflow_array(s), s % 8, 200 + s);
    @(negedge clk);
    clear_reports();
    repeat (3 * NUM_ERR) @(negedge clk);
    check("overflow logged", logged.size(), NUM_ERR + 1);
    check("overflow lost count", overflows, NUM_ERR - 1);
    check("overflow double count", doubles, NUM_ERR + 1);
  endtask

  // The walk visits every bank of a row before the next row, at the set rate
  task automatic test_walk();
    int unsigned period;
    int unsigned cycles;
    reset_counts();
    period = 3;
    cycles = 900;
    scrub_rate = 16'(period);
    repeat (cycles) @(negedge clk);
    scrub_rate = '0;
    repeat (10) @(negedge clk);
    for (int s = 0; s < NUM_SCHED; s++) begin
      int unsigned rows = rows_of(s);
      if (granted[s].size() < cycles / period - 4 || granted[s].size() > cycles / period + 1) begin
        check($sformatf("walk count of array %0d", s), granted[s].size(), cycles / period);
      end
      foreach (granted[s][i]) begin
        int unsigned bank = i % NUM_BANKS;
        int unsigned row = (i / NUM_BANKS) % rows;
        if (granted[s][i].bank != bank || granted[s][i].row != row) begin
          check($sformatf("walk array %0d step %0d bank", s, i), granted[s][i].bank, bank);
          check($sformatf("walk array %0d step %0d row", s, i), granted[s][i].row, row);
          break;
        end
      end
      checks++;
    end
    check("walk logs nothing", logged.size(), 0);
  endtask

  // Random reports: every log record was sent, and counts match the log
  task automatic test_random();
    hf_err_rpt_t sent[$];
    int unsigned unknown;
    reset_counts();
    grant_delay = 2;
    for (int t = 0; t < 3000; t++) begin
      @(negedge clk);
      clear_reports();
      for (int k = 0; k < 3; k++) begin
        int unsigned s = $urandom_range(NUM_ERR - 1);
        int unsigned kind = $urandom_range(3);
        hf_array_e   array;
        array = (s < ERR_SCHED) ? ARR_ENT_L24 : ARR_BUCKET;
        if (kind == 3) array = ARR_META_L40;
        err[s] = report(
            hf_err_src_e'($urandom_range(
                3
            )),
            $urandom_range(
                3
            ) == 0,
            array,
            $urandom_range(
                7
            ),
            $urandom_range(
                15)
        );
        sent.push_back(err[s]);
      end
    end
    @(negedge clk);
    clear_reports();
    repeat (3 * NUM_ERR + 200) @(negedge clk);
    unknown = 0;
    foreach (logged[j]) begin
      bit hit = 1'b0;
      foreach (sent[i]) begin
        if (same(sent[i], logged[j])) begin
          hit = 1'b1;
          break;
        end
      end
      if (!hit) unknown++;
    end
    check("random records all sent", unknown, 0);
    check("random counts", singles + doubles, logged.size());
    for (int j = 1; j < logged.size(); j++) begin
      if (logged[j].array == logged[j-1].array && logged[j].bank == logged[j-1].bank &&
          logged[j].row == logged[j-1].row && logged[j].double == logged[j-1].double) begin
        check("random back-to-back duplicate", j, 0);
      end
    end
    if (logged.size() < 50) check("random enough logs", logged.size(), 50);
    if (overflows == 0) check("random overload seen", overflows, 1);
    grant_delay = 0;
  endtask

  // ===========================================================================
  // Repeated reports
  // ===========================================================================

  localparam int unsigned REPEAT_SCHED = 2;
  localparam int unsigned OTHER_SCHED = 3;
  localparam hf_array_e REPEAT_ARRAY = ARR_ENT_L32;
  localparam int unsigned REPEAT_HOLD = 64;

  // Cycles with the array model running and an optional lookup report
  task automatic repeat_cycles(int unsigned cycles, hf_err_rpt_t lookup = '0);
    repeat (cycles) begin
      @(negedge clk);
      clear_reports();
      if (lookup.valid) err[ERR_LK_ENT+REPEAT_SCHED] = lookup;
    end
  endtask

  // Lookups of one word of REPEAT_ARRAY, each reported three cycles after
  // its read. A read sees the upset from the upset's cycle until the repair
  // write, and no lookup reads the bank in the cycle of the write.
  int unsigned hammer_bank;
  int unsigned hammer_row;
  bit          hammer_double;
  bit          hammer_on = 1'b0;
  int          upset_at = -1;

  // Cycle of the last command or cleaning write of the hammered word
  int          write_at = -1;

  function automatic bit read_sees_upset(int read_cycle);
    if (upset_at < 0 || read_cycle < upset_at) return 1'b0;
    if (write_at >= upset_at && read_cycle >= write_at) return 1'b0;
    return !(repair_write_at >= upset_at && read_cycle >= repair_write_at);
  endfunction

  function automatic hf_err_rpt_t hammer_report();
    return report(SRC_LOOKUP, hammer_double, REPEAT_ARRAY, hammer_bank, hammer_row);
  endfunction

  task automatic start_upset(int unsigned bank, int unsigned row, bit is_double,
                             word_state_e state = WORD_SINGLE);
    hammer_bank                                   = bank;
    hammer_row                                    = row;
    hammer_double                                 = is_double;
    upset_at                                      = cycle;
    word_state[word_key(REPEAT_SCHED, bank, row)] = state;
  endtask

  // Fillers keep every other reader's holder busy with one report each, so a
  // report of the lookup or scrub reader waits most of an arbiter round
  bit          fill_on = 1'b0;

  // A write asked for by the test is driven in the next hammer cycle, as the
  // scheduler's done or cleaning grant with the word on the queue head or
  // cleaning request. It removes the upset unless it puts a failing word back.
  bit          write_wanted = 1'b0;
  int unsigned write_sched;
  bit          write_clean;
  bit          write_keeps;
  int unsigned write_bank;
  int unsigned write_row;

  task automatic drive_write();
    op_done   = '0;
    clean_gnt = '0;
    if (write_wanted) begin
      // Entry arrays only, whose queue has the array's own index
      if (write_clean) begin
        clean_gnt[write_sched] = 1'b1;
        clean[write_sched] = '{req: 1'b1, bank: BANK_W'(write_bank), row: ROW_W'(write_row)};
      end else begin
        op_done[write_sched]  = 1'b1;
        op[write_sched].array = array_of(write_sched);
        op[write_sched].bank  = BANK_W'(write_bank);
        op[write_sched].row   = ROW_W'(write_row);
        op[write_sched].data  = WORD_DATA_W'($urandom);
      end
      if (!write_keeps) begin
        word_state.delete(word_key(write_sched, write_bank, write_row));
        if (write_sched == REPEAT_SCHED && write_bank == hammer_bank && write_row == hammer_row)
          write_at = cycle;
      end
      write_wanted = 1'b0;
    end
  endtask

  task automatic hammer_cycles(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      clear_reports();
      drive_write();
      if (hammer_on && read_sees_upset(cycle - 3)) err[ERR_LK_ENT+REPEAT_SCHED] = hammer_report();
      if (fill_on) begin
        for (int s = 0; s < NUM_ERR; s++) begin
          if (s != ERR_LK_ENT + REPEAT_SCHED && s != ERR_SCHED + REPEAT_SCHED)
            err[s] = report(SRC_UPDATE, 1'b1, ARR_CMD_FIFO, s % NUM_BANKS, 1000 + s);
        end
      end
    end
  endtask

  // Records of one word of REPEAT_ARRAY, and the cycle of each
  int logged_at[$];

  always @(posedge clk) if (rst_n && log_push) logged_at.push_back(cycle);

  function automatic int unsigned count_word(int unsigned bank, int unsigned row, int kind = -1);
    int unsigned found = 0;
    foreach (logged[i]) begin
      if (logged[i].array == REPEAT_ARRAY && logged[i].bank == bank && logged[i].row == row &&
          (kind < 0 || logged[i].double == kind))
        found++;
    end
    return found;
  endfunction

  // Walk until the array of REPEAT_SCHED has had one more scrub read
  task automatic walk_once();
    int unsigned reads = granted[REPEAT_SCHED].size();
    int unsigned waited_cycles = 0;
    scrub_rate = 16'd40;
    while (granted[REPEAT_SCHED].size() == reads && waited_cycles < 200) begin
      repeat_cycles(1);
      waited_cycles++;
    end
    check("repeat: walk read granted", granted[REPEAT_SCHED].size(), reads + 1);
    scrub_rate = '0;
    repeat_cycles(20);
  endtask

  // Hammer until the array of REPEAT_SCHED has had one more scrub read, at
  // most 100 cycles
  task automatic scrub_once();
    int unsigned reads = granted[REPEAT_SCHED].size();
    int unsigned waited_cycles = 0;
    scrub_rate = 16'd1;
    while (granted[REPEAT_SCHED].size() == reads && waited_cycles < 100) begin
      hammer_cycles(1);
      waited_cycles++;
    end
    scrub_rate = '0;
  endtask

  // Cycles until the next repair write, at most 200
  task automatic wait_repair_write(string what);
    int unsigned waited_cycles = 0;
    int          prior = repair_write_at;
    while (repair_write_at == prior && waited_cycles < 200) begin
      hammer_cycles(1);
      waited_cycles++;
    end
    check({what, ": repair written"}, repair_write_at != prior, 1);
  endtask

  task automatic test_repeat();
    hf_err_rpt_t clean_word;
    hf_err_rpt_t live_word;
    hf_err_rpt_t free_word;

    // Reset for a known walk position: bank 0, then 1, then 2 of row 0
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    reset_counts();
    grant_delay = 0;
    repair_writes = 0;
    rmw_exclusive = 1'b1;

    // A hammered single-bit word: lookups report it until their reads pass
    // the repair write, and reports of reads before the write are not logged
    hammer_on = 1'b1;
    start_upset(5, 9, 1'b0);
    wait_repair_write("repeat: hammered word");
    hammer_cycles(REPEAT_HOLD + 30);
    check("repeat: hammered word logged once", count_word(5, 9), 1);
    check("repeat: hammered word repaired once", repair_writes, 1);

    // A new upset of the word after the hold is logged and counted again
    start_upset(5, 9, 1'b0);
    wait_repair_write("repeat: new upset");
    hammer_cycles(REPEAT_HOLD + 30);
    check("repeat: new upset after repair logged", count_word(5, 9), 2);
    check("repeat: new upset after repair counted", singles, 2);
    check("repeat: new upset repaired", repair_writes, 2);
    check("repeat: hammer loses nothing", overflows, 0);
    hammer_on = 1'b0;
    reset_counts();

    // A double-bit record stops filtering when a scrub read finds its word
    // clean, because the word has been rewritten since
    clean_word = report(SRC_LOOKUP, 1'b1, REPEAT_ARRAY, 0, 0);
    repeat_cycles(3, clean_word);
    repeat_cycles(10);
    check("repeat: double-bit record logged", logged.size(), 1);
    repeat_cycles(3, clean_word);
    repeat_cycles(10);
    check("repeat: double-bit record filters", logged.size(), 1);
    walk_once();
    repeat_cycles(3, clean_word);
    repeat_cycles(10);
    check("repeat: new error after a clean scrub read logged", logged.size(), 2);

    // A live double-bit error found by the walk is logged once, and the
    // read that leaves it in place does not end the filter
    live_word = report(SRC_LOOKUP, 1'b1, REPEAT_ARRAY, 1, 0);
    word_state[word_key(REPEAT_SCHED, 1, 0)] = WORD_DOUBLE_LIVE;
    walk_once();
    check("repeat: live double-bit word logged", logged.size(), 3);
    repeat_cycles(REPEAT_HOLD + 10, live_word);
    check("repeat: live double-bit word logged once", logged.size(), 3);

    // A double-bit error in a free chunk is rewritten, which is its repair
    free_word = report(SRC_LOOKUP, 1'b1, REPEAT_ARRAY, 2, 0);
    word_state[word_key(REPEAT_SCHED, 2, 0)] = WORD_DOUBLE_FREE;
    repair_write_at = -1;
    walk_once();
    check("repeat: free-chunk double logged", logged.size(), 4);
    check("repeat: free-chunk double rewritten", repair_write_at >= 0, 1);
    while (cycle < repair_write_at + REPEAT_HOLD + 2) repeat_cycles(1);
    repeat_cycles(3, free_word);
    repeat_cycles(10);
    check("repeat: new error after the rewrite logged", logged.size(), 5);
    check("repeat: double count", doubles, 5);
    check("repeat: single count", singles, 0);
    repeat_cycles(20);
  endtask

  // Reset for a known walk position, with the array model idle
  task automatic restart();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    word_state.delete();
    reset_counts();
    logged_at.delete();
    grant_delay   = 0;
    repair_writes = 0;
    rmw_exclusive = 1'b1;
    auto_grant    = 1'b1;
    upset_at      = -1;
    write_at      = -1;
    foreach (grant_hold[s]) grant_hold[s] = 1'b0;
  endtask

  // A second upset of a word inside the 64 cycles after its repair write is
  // a new upset: logged and counted once, and repaired
  task automatic test_hold_window();
    int first_write;
    restart();
    hammer_on = 1'b1;
    start_upset(4, 6, 1'b0);
    wait_repair_write("window: first upset");
    first_write = repair_write_at;
    while (cycle < first_write + 10) hammer_cycles(1);
    start_upset(4, 6, 1'b0);
    wait_repair_write("window: second upset");
    check("window: second upset repaired inside the hold",
          repair_write_at - first_write < REPEAT_HOLD, 1);
    hammer_cycles(2 * REPEAT_HOLD);
    check("window: single records", count_word(4, 6, 0), 2);
    check("window: single count", singles, 2);
    check("window: repairs", repair_writes, 2);

    // A live double-bit upset inside the hold is logged once and goes on
    // being filtered after the hold has run out
    first_write = repair_write_at;
    while (cycle < first_write + 20) hammer_cycles(1);
    start_upset(4, 6, 1'b1, WORD_DOUBLE_LIVE);
    hammer_cycles(3 * REPEAT_HOLD);
    check("window: double record once", count_word(4, 6, 1), 1);
    check("window: double count", doubles, 1);
    check("window: nothing lost", overflows, 0);
    hammer_on = 1'b0;
    word_state.delete();
    upset_at = -1;
    hammer_cycles(10);
  endtask

  // The walk repairs a word while lookup reports of it wait in their holder.
  // Those reports come from reads before the write and are dropped, and the
  // scrubber's own report of the repair read is the one record.
  task automatic test_stale_held();
    int unsigned reads;
    restart();
    fill_on   = 1'b1;
    hammer_on = 1'b0;
    start_upset(0, 0, 1'b0);
    reads = granted[REPEAT_SCHED].size();
    scrub_once();
    hammer_on = 1'b1;
    hammer_cycles(3 * NUM_ERR);
    hammer_on = 1'b0;
    fill_on   = 1'b0;
    hammer_cycles(2 * NUM_ERR);
    check("stale: walk read granted", granted[REPEAT_SCHED].size() > reads, 1);
    check("stale: walk read of the word",
          granted[REPEAT_SCHED][reads].bank == 0 && granted[REPEAT_SCHED][reads].row == 0, 1);
    check("stale: repaired", repair_writes, 1);
    check("stale: one record", count_word(0, 0), 1);
    foreach (logged[i]) begin
      if (logged[i].array == REPEAT_ARRAY)
        check("stale: record source", logged[i].source, SRC_SCRUB);
    end
    upset_at = -1;
  endtask

  // Reports whose word a command rewrites before they are logged: with the
  // repair queue full and with a busy holder
  task automatic test_rewrite_wait();
    int          read_at;
    int unsigned found;
    restart();

    // Four queued repairs that are not granted fill the queue
    auto_grant = 1'b0;
    for (int w = 0; w < 4; w++) begin
      @(negedge clk);
      clear_reports();
      err[ERR_LK_ENT+REPEAT_SCHED] = report(SRC_LOOKUP, 1'b0, REPEAT_ARRAY, w, 40);
    end
    hammer_cycles(20);
    check("rewrite: queued repairs logged", logged.size(), 4);

    // One report, then the word is rewritten and no read reports it again
    @(negedge clk);
    clear_reports();
    err[ERR_LK_ENT+REPEAT_SCHED] = report(SRC_LOOKUP, 1'b0, REPEAT_ARRAY, 6, 41);
    read_at = cycle - 3;
    hammer_cycles(70);
    check("rewrite: full queue report logged", count_word(6, 41), 1);
    check("rewrite: full queue report counted", singles, 5);
    foreach (logged[i]) begin
      if (logged[i].row == 41)
        check("rewrite: full queue record within the bound", logged_at[i] - read_at <= 64, 1);
    end
    auto_grant = 1'b1;
    hammer_cycles(100);
    check("rewrite: queued repairs issued", granted[REPEAT_SCHED].size(), 4);
    foreach (granted[REPEAT_SCHED][i])
      check("rewrite: no repair for the full queue report", granted[REPEAT_SCHED][i].row, 40);

    // Three reports of different words from one reader in three cycles while
    // every other holder is busy: each is logged or counted as lost, and the
    // holder is free for at most two of them
    reset_counts();
    logged_at.delete();
    fill_on = 1'b1;
    hammer_cycles(2);
    for (int w = 0; w < 3; w++) begin
      @(negedge clk);
      clear_reports();
      for (int s = 0; s < NUM_ERR; s++) begin
        if (s != ERR_LK_ENT + REPEAT_SCHED && s != ERR_SCHED + REPEAT_SCHED)
          err[s] = report(SRC_UPDATE, 1'b1, ARR_CMD_FIFO, s % NUM_BANKS, 1000 + s);
      end
      err[ERR_LK_ENT+REPEAT_SCHED] = report(SRC_LOOKUP, 1'b0, REPEAT_ARRAY, 7, 50 + w);
      if (w == 0) read_at = cycle - 3;
    end
    hammer_cycles(3 * NUM_ERR);
    fill_on = 1'b0;
    hammer_cycles(NUM_ERR);
    found = count_word(7, 50) + count_word(7, 51) + count_word(7, 52);
    check("rewrite: busy holder reports logged or counted", found + overflows, 3);
    check("rewrite: busy holder loss counted", overflows >= 1, 1);
    foreach (logged[i]) begin
      if (logged[i].array == REPEAT_ARRAY)
        check("rewrite: busy holder record within the bound", logged_at[i] - read_at <= 64 + 2, 1);
    end
  endtask

  // ===========================================================================
  // Rewrites of words with a record or a queued repair
  // ===========================================================================

  task automatic request_write(int unsigned bank, int unsigned row, bit cleaning = 1'b0,
                               bit keeps = 1'b0, int unsigned sched = REPEAT_SCHED);
    write_wanted = 1'b1;
    write_sched  = sched;
    write_clean  = cleaning;
    write_keeps  = keeps;
    write_bank   = bank;
    write_row    = row;
  endtask

  // A command rewrites a hammered word while its logged upset waits for its
  // repair, first with the repair loaded into the scrub request and then with
  // it queued behind another word's. The rewrite ends the upset, reports of
  // reads before it are repeats, and a new upset of the rewritten word is
  // logged, counted and repaired once.
  task automatic test_queued_rewrite();
    restart();
    auto_grant = 1'b0;
    hammer_on  = 1'b1;

    // Loaded repair
    start_upset(5, 9, 1'b0);
    hammer_cycles(30);
    check("queued rewrite: first upset logged", count_word(5, 9), 1);
    request_write(5, 9);
    hammer_cycles(30);
    check("queued rewrite: reads before the rewrite not logged", count_word(5, 9), 1);
    start_upset(5, 9, 1'b0);
    hammer_cycles(30);
    check("queued rewrite: new upset under a loaded repair logged", count_word(5, 9), 2);
    check("queued rewrite: new upset under a loaded repair counted", singles, 2);
    auto_grant = 1'b1;
    wait_repair_write("queued rewrite: loaded repair");
    hammer_cycles(2 * REPEAT_HOLD);
    check("queued rewrite: loaded repair logs nothing more", count_word(5, 9), 2);
    check("queued rewrite: word repaired", state_of(REPEAT_SCHED, 5, 9), WORD_CLEAN);

    // Repair queued behind the loaded repair of another word
    reset_counts();
    logged_at.delete();
    auto_grant = 1'b0;
    @(negedge clk);
    clear_reports();
    err[ERR_LK_ENT+REPEAT_SCHED] = report(SRC_LOOKUP, 1'b0, REPEAT_ARRAY, 7, 11);
    word_state[word_key(REPEAT_SCHED, 7, 11)] = WORD_SINGLE;
    hammer_cycles(10);
    start_upset(6, 10, 1'b0);
    hammer_cycles(30);
    check("queued rewrite: pending repair's upset logged", count_word(6, 10), 1);
    request_write(6, 10);
    hammer_cycles(30);
    start_upset(6, 10, 1'b0);
    hammer_cycles(30);
    check("queued rewrite: new upset under a pending repair logged", count_word(6, 10), 2);
    check("queued rewrite: singles under a pending repair", singles, 3);
    auto_grant = 1'b1;
    hammer_cycles(3 * REPEAT_HOLD);
    check("queued rewrite: pending case logs nothing more", count_word(6, 10), 2);
    check("queued rewrite: other word logged once", count_word(7, 11), 1);
    check("queued rewrite: rewritten word repaired", state_of(REPEAT_SCHED, 6, 10), WORD_CLEAN);
    check("queued rewrite: other word repaired", state_of(REPEAT_SCHED, 7, 11), WORD_CLEAN);
    check("queued rewrite: nothing lost", overflows, 0);
    hammer_on = 1'b0;
    upset_at  = -1;
    hammer_cycles(10);
  endtask

  // A live double-bit error stays the last record until a rewrite. The
  // write-back of a command's read-modify-write that found it is no rewrite,
  // and a cleaning write is one, so a new double-bit error after it is logged.
  task automatic test_double_rewrite();
    restart();
    hammer_on = 1'b1;
    start_upset(3, 12, 1'b1, WORD_DOUBLE_LIVE);
    hammer_cycles(30);
    check("double rewrite: live error logged", count_word(3, 12, 1), 1);

    // A command's read-modify-write reports the error and writes it back failing
    @(negedge clk);
    clear_reports();
    drive_write();
    err[ERR_SCHED+REPEAT_SCHED] = report(SRC_UPDATE, 1'b1, REPEAT_ARRAY, 3, 12);
    hammer_cycles(2);
    request_write(3, 12, 1'b0, 1'b1);
    hammer_cycles(2 * REPEAT_HOLD);
    check("double rewrite: failing write-back keeps the record", count_word(3, 12, 1), 1);

    // A cleaning write replaces the word, and a new double-bit error is logged
    request_write(3, 12, 1'b1);
    hammer_cycles(20);
    check("double rewrite: reads before the rewrite not logged", count_word(3, 12, 1), 1);
    start_upset(3, 12, 1'b1, WORD_DOUBLE_LIVE);
    hammer_cycles(30);
    check("double rewrite: new error after a rewrite logged", count_word(3, 12, 1), 2);
    check("double rewrite: double count", doubles, 2);
    check("double rewrite: nothing lost", overflows, 0);
    hammer_on = 1'b0;
    upset_at  = -1;
    word_state.delete();
    hammer_cycles(10);
  endtask

  // ===========================================================================
  // Reports between two end events of a word
  // ===========================================================================

  // A record's hold filters only reports of reads before the event that
  // started it. A report of a read after that event is a new upset, even when
  // a later event of the word comes while the report waits in its holder.
  task automatic test_event_order();
    int unsigned reads;
    int unsigned waited_cycles;
    int          second_read;

    // A lookup report of a read after the repair write waits, with every
    // other holder busy, until a command rewrites the word
    restart();
    hammer_on = 1'b1;
    start_upset(2, 20, 1'b0);
    wait_repair_write("event order: first upset");
    hammer_on = 1'b0;
    fill_on   = 1'b1;
    hammer_cycles(4);
    @(negedge clk);
    clear_reports();
    err[ERR_LK_ENT+REPEAT_SCHED] = report(SRC_LOOKUP, 1'b0, REPEAT_ARRAY, 2, 20);
    word_state[word_key(REPEAT_SCHED, 2, 20)] = WORD_SINGLE;
    for (int s = 0; s < NUM_ERR; s++) begin
      if (s != ERR_LK_ENT + REPEAT_SCHED && s != ERR_SCHED + REPEAT_SCHED)
        err[s] = report(SRC_UPDATE, 1'b1, ARR_CMD_FIFO, s % NUM_BANKS, 1000 + s);
    end
    request_write(2, 20);
    hammer_cycles(3 * NUM_ERR);
    fill_on = 1'b0;
    hammer_cycles(REPEAT_HOLD);
    check("event order: upset between repair and rewrite logged", count_word(2, 20), 2);
    check("event order: upset between repair and rewrite counted", singles, 2);

    // The walk finds a new upset of a word just repaired, and its report waits
    // past the walk's own write-back
    restart();
    hammer_on = 1'b1;
    start_upset(0, 0, 1'b0);
    wait_repair_write("event order: repaired word");
    hammer_on = 1'b0;
    word_state[word_key(REPEAT_SCHED, 0, 0)] = WORD_SINGLE;
    fill_on = 1'b1;
    reads = granted[REPEAT_SCHED].size();
    scrub_once();
    hammer_cycles(3 * NUM_ERR);
    fill_on = 1'b0;
    hammer_cycles(REPEAT_HOLD);
    check("event order: walk read of the word",
          granted[REPEAT_SCHED].size() > reads &&
          granted[REPEAT_SCHED][reads].bank == 0 && granted[REPEAT_SCHED][reads].row == 0,
          1);
    check("event order: walk's new upset repaired", state_of(REPEAT_SCHED, 0, 0), WORD_CLEAN);
    check("event order: walk's new upset logged", count_word(0, 0), 2);
    check("event order: walk's new upset counted", singles, 2);

    // A double-bit record ends at a clean scrub read, and a lookup read in the
    // next cycle, reported two cycles later, finds a new error
    restart();
    @(negedge clk);
    clear_reports();
    err[ERR_LK_ENT+REPEAT_SCHED] = report(SRC_LOOKUP, 1'b1, REPEAT_ARRAY, 0, 0);
    hammer_cycles(10);
    check("event order: double-bit record logged", count_word(0, 0, 1), 1);
    reads = granted[REPEAT_SCHED].size();
    waited_cycles = 0;
    scrub_rate = 16'd1;
    while (granted[REPEAT_SCHED].size() == reads && waited_cycles < 100) begin
      @(negedge clk);
      clear_reports();
      waited_cycles++;
    end
    scrub_rate  = '0;
    second_read = cycle;
    repeat (2) begin
      @(negedge clk);
      clear_reports();
    end
    err[ERR_LK_ENT+REPEAT_SCHED] = report(SRC_LOOKUP, 1'b1, REPEAT_ARRAY, 0, 0);
    hammer_cycles(20);
    check("event order: clean walk read of the word",
          granted[REPEAT_SCHED].size() > reads && granted[REPEAT_SCHED][reads].row == 0 &&
          granted[REPEAT_SCHED][reads].bank == 0 && second_read > 0,
          1);
    check("event order: error read just after a clean scrub read logged", count_word(0, 0, 1), 2);
    check("event order: nothing lost", overflows, 0);
  endtask

  // A repair loaded into its array's scrub request loses its entry to a
  // rewrite, and the entry, free after its hold, is taken by a repair of
  // another array that waits for its bank. The first request's grant must not
  // issue the entry, which a_issued_not_written checks at the other word's
  // rewrite.
  task automatic test_entry_reuse();
    restart();
    foreach (grant_hold[s]) grant_hold[s] = 1'b1;
    @(negedge clk);
    clear_reports();
    drive_write();
    err[ERR_LK_ENT+REPEAT_SCHED] = report(SRC_LOOKUP, 1'b0, REPEAT_ARRAY, 1, 5);
    word_state[word_key(REPEAT_SCHED, 1, 5)] = WORD_SINGLE;
    hammer_cycles(10);
    request_write(1, 5);
    hammer_cycles(REPEAT_HOLD + 10);
    @(negedge clk);
    clear_reports();
    drive_write();
    err[ERR_LK_ENT+OTHER_SCHED] = report(SRC_LOOKUP, 1'b0, array_of(OTHER_SCHED), 2, 6);
    word_state[word_key(OTHER_SCHED, 2, 6)] = WORD_SINGLE;
    hammer_cycles(10);
    grant_hold[REPEAT_SCHED] = 1'b0;
    hammer_cycles(20);
    check("entry reuse: held request granted", granted[REPEAT_SCHED].size(), 1);
    request_write(2, 6, 1'b0, 1'b0, OTHER_SCHED);
    hammer_cycles(10);
    foreach (grant_hold[s]) grant_hold[s] = 1'b0;
    hammer_cycles(3 * REPEAT_HOLD);
    check("entry reuse: records", logged.size(), 2);
    check("entry reuse: single count", singles, 2);
    check("entry reuse: other word's request still granted", granted[OTHER_SCHED].size(), 1);
  endtask

  // ===========================================================================
  // Words that the write watch does not see
  // ===========================================================================

  // A FIFO reads each record once, so two reports of one FIFO slot are two
  // upsets, even with no other record in between
  task automatic test_fifo_repeat();
    int unsigned found;
    restart();
    for (int k = 0; k < 2; k++) begin
      @(negedge clk);
      clear_reports();
      drive_write();
      err[ERR_CPL_FIFO] = report(SRC_UPDATE, 1'b0, ARR_CPL_FIFO, 1, 3);
      hammer_cycles(100);
    end
    found = 0;
    foreach (logged[i]) if (logged[i].array == ARR_CPL_FIFO && logged[i].row == 3) found++;
    check("fifo: two upsets of one slot logged", found, 2);
    check("fifo: two upsets of one slot counted", singles, 2);
  endtask

  // The planner reports a double-bit word that a command read again, some
  // cycles after the update port's report of the same read. That later report
  // is dropped, also when the word has been rewritten or another record has
  // been logged in between. Its reports of metadata words are logged.
  task automatic drive_report(int unsigned slot, hf_err_rpt_t word);
    @(negedge clk);
    clear_reports();
    drive_write();
    err[slot] = word;
  endtask

  task automatic test_planner_late();
    int unsigned found;
    restart();

    // Rewrite between the read and the planner's report
    drive_report(ERR_SCHED + REPEAT_SCHED, report(SRC_PLANNER, 1'b1, REPEAT_ARRAY, 4, 44));
    request_write(4, 44);
    hammer_cycles(6);
    drive_report(ERR_PLANNER, report(SRC_PLANNER, 1'b1, REPEAT_ARRAY, 4, 44));
    hammer_cycles(20);
    check("planner late: rewritten word logged once", count_word(4, 44, 1), 1);

    // Another record between the read and the planner's report
    drive_report(ERR_SCHED + REPEAT_SCHED, report(SRC_PLANNER, 1'b1, REPEAT_ARRAY, 5, 45));
    hammer_cycles(6);
    drive_report(ERR_LK_ENT + OTHER_SCHED, report(SRC_LOOKUP, 1'b1, array_of(OTHER_SCHED), 6, 46));
    hammer_cycles(6);
    drive_report(ERR_PLANNER, report(SRC_PLANNER, 1'b1, REPEAT_ARRAY, 5, 45));
    hammer_cycles(20);
    check("planner late: word logged once across another record", count_word(5, 45, 1), 1);

    // Metadata word
    drive_report(ERR_PLANNER, report(SRC_PLANNER, 1'b1, ARR_META_L24, 0, 7));
    hammer_cycles(20);
    found = 0;
    foreach (logged[i]) if (logged[i].array == ARR_META_L24 && logged[i].row == 7) found++;
    check("planner late: metadata word logged", found, 1);
    check("planner late: double count", doubles, 4);
    check("planner late: nothing lost", overflows, 0);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    init_done  = 1'b0;
    scrub_rate = '0;
    scrub_gnt  = '0;
    scrub_free = '0;
    foreach (scrub_rmw[s]) scrub_rmw[s] = '0;
    foreach (op[q]) op[q] = '0;
    foreach (clean[s]) clean[s] = '0;
    op_done   = '0;
    clean_gnt = '0;
    foreach (waited[s]) waited[s] = 0;
    foreach (grant_hold[s]) grant_hold[s] = 1'b0;
    clear_reports();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    init_done = 1'b1;

    // The planner's late reports alone
`ifdef HF_SCRUB_OPEN
    test_planner_late();
`else
    test_hammer();
    test_burst();
    test_overflow();
    test_walk();
    test_random();
    test_repeat();
    test_hold_window();
    test_stale_held();
    test_rewrite_wait();
    test_queued_rewrite();
    test_double_rewrite();
    test_event_order();
    test_entry_reuse();
    test_fifo_repeat();
    test_planner_late();
`endif

    if (errors == 0 && checks >= MIN_CHECKS) begin
      $display("tb_scrubber: %0d checks", checks);
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1, "tb_scrubber: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
`default_nettype wire
