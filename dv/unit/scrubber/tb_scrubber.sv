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
  hf_bank_acc_t                         scrub      [NUM_SCHED];
  logic         [        NUM_SCHED-1:0] scrub_gnt;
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
      .err_i       (err),
      .scrub_o     (scrub),
      .scrub_gnt_i (scrub_gnt),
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

  hf_err_rpt_t  logged            [        $];
  int unsigned  singles = 0;
  int unsigned  doubles = 0;
  int unsigned  overflows = 0;
  hf_bank_acc_t granted           [NUM_SCHED] [$];
  bit           auto_grant = 1'b1;
  int unsigned  grant_delay = 0;
  int unsigned  waited            [NUM_SCHED];

  // The array answers a scrub read of a word with an error 3 cycles later
  hf_err_rpt_t  echo_word;
  int           echo_at = -1;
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
      if (scrub[s].req && auto_grant && !scrub_gnt[s]) begin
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
    for (int s = 0; s < NUM_SCHED; s++) granted[s].delete();
  endtask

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
    for (int t = 0; t < 300; t++) begin
      @(negedge clk);
      clear_reports();
      // Lookups keep seeing the error until the write-back after the scrub read
      if (granted[2].size() == 0 || cycle <= echo_at) err[ERR_LK_ENT+2] = word;

      // Another word logged in between must not let the hammered one in again
      if (t == 20) err[ERR_LK_NH] = report(SRC_LOOKUP, 1'b1, ARR_NH, 1, 2);
      if (granted[2].size() == 1 && echo_at < 0) echo_at = cycle + 3;
      if (cycle == echo_at) begin
        err[ERR_SCHED+2] = report(SRC_SCRUB, 1'b0, ARR_ENT_L32, 3, 17);
      end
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
    echo_at = -1;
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

  // Every holder busy, then a second distinct double on every slot
  task automatic test_overflow();
    reset_counts();
    @(negedge clk);
    for (int s = 0; s < NUM_ERR; s++) err[s] = report(SRC_PLANNER, 1'b1, ARR_NH, s % 8, s);
    @(negedge clk);
    for (int s = 0; s < NUM_ERR; s++) err[s] = report(SRC_PLANNER, 1'b1, ARR_NH, s % 8, 200 + s);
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
  // Sequence
  // ===========================================================================

  initial begin
    init_done  = 1'b0;
    scrub_rate = '0;
    scrub_gnt  = '0;
    foreach (waited[s]) waited[s] = 0;
    clear_reports();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    init_done = 1'b1;

    test_hammer();
    test_burst();
    test_overflow();
    test_walk();
    test_random();

    if (errors == 0 && checks > 20) begin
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
