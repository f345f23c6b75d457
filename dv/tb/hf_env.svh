// =============================================================================
// hf_env.svh : Testbench environment and command helpers
// =============================================================================

typedef struct {
  bit [1:0]    table_id;
  bit [63:0]   prefix;
  int unsigned length;
} hf_route_t;

class hf_env;

  virtual hf_dut_if vif;
  hf_ref_model model;
  hf_scoreboard sb;
  hf_cpu_bfm bfm;
  hf_lookup_src src;
  hf_coverage cov;

  bit [15:0] next_tag;
  int unsigned errors;
  int unsigned checks;
  bit reduced;
  bit drain_enabled = 1;
  bit trace;
  string test_name;

  // Telemetry checks done, and the model's figures at the last snapshot
  int unsigned tel_checks;
  hf_tel_model tel_expect;

  // Next hops programmed by setup_next_hops, by kind
  int unsigned nh_forward[$];
  int unsigned nh_special[$];
  int unsigned nh_ecmp[$];

  function new(virtual hf_dut_if vif);
    this.vif = vif;
    hf_regs::load();
    model = new();
    sb = new(vif, model);
    bfm = new(vif, model);
    src = new(vif, model);
    cov = new();
    sb.cov = cov;
    bfm.cov = cov;
    reduced = hf_pkg::IS_REDUCED;
    trace = $test$plusargs("TRACE_CMDS");

    // The formal configuration has no register port behaviour of its own,
    // so its tests get no telemetry check at their barriers
    bfm.hold_at_barrier = !hf_pkg::IS_FORMAL;
  endfunction

  function void check(bit condition, string text);
    checks++;
    if (!condition) begin
      errors++;
      $error("check: %s", text);
    end
  endfunction

  function void note(string text);
    $display("[%0d] %s", vif.cycle, text);
  endfunction

  task start();
    vif.lookup_valid <= 0;
    bfm.idle_outputs();
    vif.cmd_bready <= 0;
    vif.cmd_rready <= 0;
    vif.csr_bready <= 0;
    vif.csr_rready <= 0;
    fork
      src.run();
      sb.run();
      bfm.window_run();
      bfm.b_run();
      drain_loop();
      barrier_check_loop();
    join_none
  endtask

  task drain_loop();
    forever begin
      int unsigned waited = 0;
      while (!(drain_enabled && vif.irq === 1'b1) && waited < bfm.poll_interval) begin
        @(posedge vif.clk);
        waited++;
      end
      if (!drain_enabled || vif.rst_n !== 1'b1 || vif.up_edges < 3) begin
        @(posedge vif.clk);
        continue;
      end
      bfm.drain_once();
    end
  endtask

  task cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  // ===========================================================================
  // Reset and initialization
  // ===========================================================================

  // Asserts rst_ni between edges, so every in-flight transfer is cut
  task reset_dut(int unsigned length = 8);
    @(negedge vif.clk);
    if (vif.rst_n === 1'b1) cov.reset(!sb.init_seen, bfm.outstanding.size() != 0);
    vif.rst_n = 0;
    model.reset();
    sb.reset();
    bfm.flush();
    bfm.idle_outputs();
    repeat (length) @(posedge vif.clk);
    @(negedge vif.clk);
    vif.rst_n = 1;
  endtask

  task wait_init(int unsigned limit = 0);
    bit [31:0] status;
    int unsigned waited = 0;
    if (limit == 0) limit = reduced ? 20000 : 140000;
    do begin
      cycles(32);
      waited += 32;
      bfm.rd(hf_regs::STATUS, status);
    end while ((status & hf_regs::ST_INIT_DONE) == 0 && waited < limit);
    if ((status & hf_regs::ST_INIT_DONE) == 0) begin
      bit [31:0] causes;
      bfm.rd(hf_regs::INT_STATUS, causes);
      check(0, $sformatf("INIT_DONE not set after %0d cycles, INT_STATUS %h", waited, causes));
    end
    sb.set_init_done(vif.cycle);
    model.raise(hf_regs::INT_INIT_DONE);
    note($sformatf("initialization done, STATUS %h", status));
  endtask

  task set_table_cfg(bit [31:0] cfg);
    bit [1:0] resp;
    longint unsigned t;
    longint unsigned early = vif.cycle;
    bfm.csr_write(hf_regs::TABLE_CFG, cfg, resp, 4'hf, -1, t);
    check(resp == 0, "TABLE_CFG write response");
    model.table_cfg = cfg;
    sb.cfg_write(early, t + 1, cfg);
  endtask

  // Reset, initialization and table families; ipv6_mask has one bit per table
  task bring_up(bit [3:0] ipv6_mask = 4'b0000, bit [3:0] punt_mask = 4'b0000);
    bit [31:0] cfg = 0;
    reset_dut(10);
    cycles(4);
    wait_init();
    for (int t = 0; t < 4; t++) begin
      if (ipv6_mask[t]) cfg |= hf_dpi_cfg_ipv6(t);
      if (punt_mask[t]) cfg |= hf_dpi_cfg_miss_punt(t);
    end
    set_table_cfg(cfg);
    bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL);
  endtask

  // ===========================================================================
  // Commands
  // ===========================================================================

  function hf_cmd make(int unsigned opcode, int unsigned table_id = 0);
    hf_cmd c = new();
    c.opcode = opcode;
    c.table_id = table_id;
    c.tag = next_tag;
    next_tag++;
    return c;
  endfunction

  function hf_cmd issue(hf_cmd c);
    model.apply(c);
    if (trace) $display("cmd %s -> %s", c.describe(), hf_regs::status_name(c.exp_status));
    bfm.push(c);
    return c;
  endfunction

  function hf_cmd route(int unsigned opcode, int unsigned table_id, bit [63:0] prefix,
                        int unsigned length, int unsigned nh);
    hf_cmd c = make(opcode, table_id);
    c.prefix = prefix;
    c.length = length;
    c.nh = nh;
    return c;
  endfunction

  function hf_cmd add(int unsigned table_id, bit [63:0] prefix, int unsigned length,
                      int unsigned nh);
    return issue(route(hf_regs::OP_ADD, table_id, prefix, length, nh));
  endfunction

  function hf_cmd modify(int unsigned table_id, bit [63:0] prefix, int unsigned length,
                         int unsigned nh);
    return issue(route(hf_regs::OP_MODIFY, table_id, prefix, length, nh));
  endfunction

  // The replacement is the longest remaining covering prefix in the model
  function hf_cmd delete_route(int unsigned table_id, bit [63:0] prefix, int unsigned length);
    hf_cmd c = route(hf_regs::OP_DELETE, table_id, prefix, length, 0);
    int unsigned cover_length;
    bit [14:0] cover_nh;
    c.repl_valid = model.covering(table_id, length, prefix, cover_length, cover_nh);
    c.repl_length = cover_length;
    c.nh = cover_nh;
    return issue(c);
  endfunction

  function hf_cmd nh_write(int unsigned index, int unsigned kind, int unsigned value);
    hf_cmd c = make(hf_regs::OP_NH_WRITE);
    c.index = index;
    c.data  = (kind << 18) | (value & 32'h3ffff);
    return issue(c);
  endfunction

  function hf_cmd group_write(int unsigned group, int unsigned count, int unsigned base);
    hf_cmd c = make(hf_regs::OP_GROUP_WRITE);
    c.index = group;
    c.data  = (count << 18) | (base & 32'h3ffff);
    return issue(c);
  endfunction

  function hf_cmd bucket_write(int unsigned bucket, int unsigned adj);
    hf_cmd c = make(hf_regs::OP_BUCKET_WRITE);
    c.index = bucket;
    c.data  = adj & 32'h3ffff;
    return issue(c);
  endfunction

  function hf_cmd readback(int unsigned array, int unsigned index, int unsigned table_id = 0);
    hf_cmd c = make(hf_regs::OP_READBACK, table_id);
    c.array = array;
    c.index = index;
    return issue(c);
  endfunction

  function hf_cmd barrier();
    return issue(make(hf_regs::OP_BARRIER));
  endfunction

  // ===========================================================================
  // Progress bounds
  // ===========================================================================

  // Cycles one command may take on its own. Every command gets the
  // specification's /0 budget, the longest it states. A change shorter than the
  // root stride also rewrites the level-16 words it covers, so it gets a
  // further 8 cycles for each of those words.
  //
  // That budget holds for uniformly random lookups only. Under hammering every
  // access to a hammered bank waits for the lookup's idle slot, so a /0 change
  // also gets one slot for each level-16 row of its table in one bank (the
  // sweep), and a shorter change three slots for each of its words in one
  // bank (two reads and a write).
  localparam longint unsigned HAMMER_SLOT = 128;

  function longint unsigned command_budget(hf_cmd c);
    longint unsigned budget = 20000;
    longint unsigned words = 0;
    bit hammered = src.enabled && (src.key_mode == KEYS_HAMMER);
    if (c != null && c.route_cmd && c.length > 0 && c.length < hf_pkg::ROOT_BITS) begin
      words = (longint'(1) << (hf_pkg::ROOT_BITS - c.length)) / hf_pkg::LANES;
      budget += 8 * words;
      if (hammered) budget += HAMMER_SLOT * 3 * (words / hf_pkg::NUM_BANKS + 1);
    end
    if (c != null && c.route_cmd && c.length == 0 && hammered) begin
      words = hf_pkg::entry_words(0) / hf_pkg::NUM_TABLES;
      budget += HAMMER_SLOT * (words / hf_pkg::NUM_BANKS + 1);
    end
    return budget;
  endfunction

  // A wait fails only after this many cycles without a completion. Completions
  // come in command order, so the bound is a multiple of the longest budget of
  // the commands queued or outstanding.
  function longint unsigned stall_limit();
    longint unsigned longest = command_budget(null);
    foreach (bfm.outstanding[i]) begin
      longint unsigned budget = command_budget(bfm.outstanding[i]);
      if (budget > longest) longest = budget;
    end
    foreach (bfm.beat_q[i]) begin
      if (bfm.beat_q[i].cmd != null) begin
        longint unsigned budget = command_budget(bfm.beat_q[i].cmd);
        if (budget > longest) longest = budget;
      end
    end
    return 4 * longest;
  endfunction

  // One cycle of a wait: cycles since the last completion or reset, and
  // whether the wait must give up. The limit is worked out again only when the
  // count reaches it, because the queues can hold thousands of beats.
  task progress_step(ref longint unsigned stalled, ref longint unsigned limit,
                     ref int unsigned seen, ref int unsigned resets, output bit give_up);
    @(posedge vif.clk);
    give_up = 0;
    if (bfm.completions != seen || vif.reset_count != resets) begin
      seen    = bfm.completions;
      resets  = vif.reset_count;
      stalled = 0;
      return;
    end
    stalled++;
    if (stalled < limit) return;
    limit   = stall_limit();
    give_up = stalled >= limit;
  endtask

  // Waits until the command completes, or until the testbench is idle when c
  // is null, for as long as completions keep arriving
  task wait_for(hf_cmd c, output longint unsigned stalled);
    longint unsigned limit = stall_limit();
    int unsigned seen = bfm.completions;
    int unsigned resets = vif.reset_count;
    bit give_up = 0;
    stalled = 0;
    while ((c != null ? !c.done : !bfm.idle()) && !give_up) begin
      progress_step(stalled, limit, seen, resets, give_up);
    end
  endtask

  task wait_done(hf_cmd c);
    longint unsigned stalled;
    wait_for(c, stalled);
    check(c.done, $sformatf(
          "command %s not completed, no completion in the last %0d cycles", c.describe(), stalled));
  endtask

  task run(hf_cmd c);
    wait_done(c);
  endtask

  // A command queued behind a few hundred others can wait far longer than any
  // one budget, because a short prefix in a 16-bit root rewrites thousands of
  // words, so the waits count only cycles without a completion.
  task wait_behind(hf_cmd c);
    wait_done(c);
  endtask

  task wait_idle();
    longint unsigned stalled;
    wait_for(null, stalled);
    check(bfm.idle(), $sformatf(
          "%0d beats and %0d commands still pending, no completion in the last %0d cycles",
          bfm.beat_q.size(),
          bfm.outstanding.size(),
          stalled
          ));
    if (!bfm.idle()) begin
      foreach (bfm.outstanding[i]) begin
        if (i < 4) note($sformatf("pending %s", bfm.outstanding[i].describe()));
      end
      bfm.flush();
    end
  endtask

  // ===========================================================================
  // Next hops and tables
  // ===========================================================================

  // Next hops 1..count: mostly FORWARD, some DROP and PUNT, and ECMP groups
  // with buckets laid out from bucket 0 up.
  task setup_next_hops(int unsigned count, int unsigned groups = 4);
    int unsigned bucket_base = 0;
    nh_forward.delete();
    nh_special.delete();
    nh_ecmp.delete();
    for (int g = 0; g < groups; g++) begin
      int unsigned members = 16 << $urandom_range(2);
      for (int b = 0; b < members; b++) begin
        void'(bucket_write(bucket_base + b, $urandom_range(18'h3ffff)));
      end
      void'(group_write(g + 1, members, bucket_base));
      bucket_base += members;
    end
    for (int i = 1; i <= count; i++) begin
      int unsigned pick = $urandom_range(99);
      if (groups != 0 && pick < 8) begin
        void'(nh_write(i, hf_regs::NH_ECMP, 1 + $urandom_range(groups - 1)));
        nh_ecmp.push_back(i);
      end else if (pick < 12) begin
        void'(nh_write(i, pick < 10 ? hf_regs::NH_DROP : hf_regs::NH_PUNT, 0));
        nh_special.push_back(i);
      end else begin
        void'(nh_write(i, hf_regs::NH_FORWARD, 1 + $urandom_range(18'h3fffe)));
        nh_forward.push_back(i);
      end
    end
    wait_idle();
  endtask

  function int unsigned any_nh();
    int unsigned pick = $urandom_range(99);
    if (pick < 8 && nh_ecmp.size() != 0) return nh_ecmp[$urandom_range(nh_ecmp.size()-1)];
    if (pick < 12 && nh_special.size() != 0) return nh_special[$urandom_range(nh_special.size()-1)];
    return nh_forward[$urandom_range(nh_forward.size()-1)];
  endfunction

  // Pool counts after a barrier, against the model
  task check_pools();
    hf_cmd b = barrier();
    wait_behind(b);
    for (int level = 1; level < hf_pkg::NUM_LEVELS; level++) begin
      bit [31:0] value;
      bfm.rd(hf_regs::POOL_FREE[level], value);
      check(
          value[15:0] == model.pool_free(level), $sformatf(
          "POOL_FREE level %0d reads %0d, expected %0d", level, value[15:0], model.pool_free(level)
          ));
    end
  endtask

  // ===========================================================================
  // Telemetry
  // ===========================================================================

  function bit [11:0] tel_table_addr(int unsigned table_id, int unsigned offset);
    return hf_regs::CSR_TEL_TABLE0 + table_id * hf_regs::TEL_TABLE_STRIDE + offset;
  endfunction

  function bit [11:0] tel_level_addr(int unsigned level, int unsigned offset);
    return hf_regs::CSR_TEL_LEVEL0 + (level - 1) * hf_regs::TEL_LEVEL_STRIDE + offset;
  endfunction

  int unsigned tel_bad_reads;
  bit [11:0] tel_first_bad;

  task automatic tel_read(bit [11:0] addr, output bit [31:0] value);
    bit [1:0] resp;
    longint unsigned t;
    bfm.csr_read(addr, value, resp, t);
    if (resp != 0) begin
      if (tel_bad_reads == 0) tel_first_bad = addr;
      tel_bad_reads++;
    end
  endtask

  // Snapshot, then every register of the page. The model's figures are
  // copied into tel_expect as the snapshot write returns, because the drain
  // loop can take completions while the page is read.
  task automatic tel_snapshot(output hf_tel_page_t page);
    bit [1:0] resp;
    longint unsigned t;
    int unsigned resets = vif.reset_count;
    bit [31:0] value;
    tel_bad_reads = 0;
    tel_first_bad = 0;
    bfm.csr_write(hf_regs::CSR_SNAPSHOT, 1, resp, 4'hf, -1, t);
    tel_expect = new model.tel;
    page.snapshot_resp = resp;
    page.snapshot_cycle = t;

    // Table windows
    for (int table_id = 0; table_id < 4; table_id++) begin
      hf_tel_table_t w;
      w = page.tables[table_id];
      tel_read(tel_table_addr(table_id, hf_regs::TEL_ROUTES), w.routes);
      tel_read(tel_table_addr(table_id, hf_regs::TEL_ADDS), w.adds);
      tel_read(tel_table_addr(table_id, hf_regs::TEL_DELETES), w.deletes);
      tel_read(tel_table_addr(table_id, hf_regs::TEL_MODIFIES), w.modifies);
      tel_read(tel_table_addr(table_id, hf_regs::TEL_FAILED), w.failed);
      tel_read(tel_table_addr(table_id, hf_regs::TEL_ENTRY_WRITES), w.entry_writes);
      tel_read(tel_table_addr(table_id, hf_regs::TEL_HEADER_WRITES), w.header_writes);
      tel_read(tel_table_addr(table_id, hf_regs::TEL_LATENCY_MAX), w.latency_max);
      tel_read(tel_table_addr(table_id, hf_regs::TEL_CHURN_LAST), w.churn_last);
      tel_read(tel_table_addr(table_id, hf_regs::TEL_CHURN_MAX), w.churn_max);
      for (int level = 1; level <= 6; level++) begin
        tel_read(tel_table_addr(table_id, hf_regs::TEL_CHUNKS_L24 + 4 * (level - 1)),
                 w.chunks[level]);
      end
      page.tables[table_id] = w;
    end

    // Block-wide window
    tel_read(hf_regs::CSR_TEL_BLOCK + hf_regs::TEL_CMD_DONE, value);
    page.cmd_done = value;
    tel_read(hf_regs::CSR_TEL_BLOCK + hf_regs::TEL_CMD_FAILED, value);
    page.cmd_failed = value;
    tel_read(hf_regs::CSR_TEL_BLOCK + hf_regs::TEL_NH_WRITES, value);
    page.nh_writes = value;
    tel_read(hf_regs::CSR_TEL_BLOCK + hf_regs::TEL_GROUP_WRITES, value);
    page.group_writes = value;
    tel_read(hf_regs::CSR_TEL_BLOCK + hf_regs::TEL_BUCKET_WRITES, value);
    page.bucket_writes = value;

    // Level windows of the configuration
    for (int level = 1; level < hf_pkg::NUM_LEVELS; level++) begin
      hf_tel_level_t w;
      w = page.levels[level];
      tel_read(tel_level_addr(level, hf_regs::TEL_FREE), w.free);
      tel_read(tel_level_addr(level, hf_regs::TEL_AWAITING), w.awaiting);
      tel_read(tel_level_addr(level, hf_regs::TEL_RETIRED), w.retired);
      tel_read(tel_level_addr(level, hf_regs::TEL_LOW_WATER), w.low_water);
      page.levels[level] = w;
    end
    page.bad_reads = tel_bad_reads;
    page.first_bad_addr = tel_first_bad;
    page.reset_seen = vif.reset_count != resets;

    // Cover points of a page read whole
    if (page.bad_reads == 0 && !page.reset_seen) begin
      bit retired = 0;
      for (int level = 1; level < hf_pkg::NUM_LEVELS; level++)
        retired |= page.levels[level].retired != 0;
      for (int table_id = 0; table_id < 4; table_id++)
        cov.telemetry(int'(page.tables[table_id].routes), page.tables[table_id].failed != 0,
                      page.tables[table_id].latency_max != 0,
                      page.tables[table_id].churn_last != 0, retired);
    end
  endtask

  function void tel_error(string where, string figure, string place, longint expected,
                          longint got, string relation = "expected");
    errors++;
    $error("telemetry at %s: %s%s %s %0d, read %0d", where, figure, place, relation, expected,
           got);
  endfunction

  // Event counts of the page against the model's, for one split of the
  // completions around the last clear; with report set every difference is
  // an error
  function int unsigned tel_count_diffs(hf_tel_page_t page, hf_tel_counts_t c, string where,
                                        bit report);
    int unsigned diffs = 0;
    for (int table_id = 0; table_id < 4; table_id++) begin
      string place = $sformatf(" of table %0d", table_id);
      bit [31:0] got[4];
      bit [31:0] want[4];
      string names[4] = '{"ADDS", "DELETES", "MODIFIES", "FAILED"};
      got  = '{page.tables[table_id].adds, page.tables[table_id].deletes,
               page.tables[table_id].modifies, page.tables[table_id].failed};
      want = '{c.adds[table_id], c.deletes[table_id], c.modifies[table_id], c.failed[table_id]};
      foreach (got[i]) begin
        if (got[i] == want[i]) continue;
        diffs++;
        if (report) tel_error(where, names[i], place, want[i], got[i]);
      end
    end
    begin
      bit [31:0] got[5];
      bit [31:0] want[5];
      string names[5] = '{"CMD_DONE", "CMD_FAILED", "NH_WRITES", "GROUP_WRITES", "BUCKET_WRITES"};
      got  = '{page.cmd_done, page.cmd_failed, page.nh_writes, page.group_writes,
               page.bucket_writes};
      want = '{c.cmd_done, c.cmd_failed, c.nh_writes, c.group_writes, c.bucket_writes};
      foreach (got[i]) begin
        if (got[i] == want[i]) continue;
        diffs++;
        if (report) tel_error(where, names[i], "", want[i], got[i]);
      end
    end
    return diffs;
  endfunction

  // Snapshot against the model. It holds only while every command sent has
  // been drained and no later command has left the command FIFO.
  task automatic tel_check(string where);
    hf_tel_page_t page;
    hf_tel_model expect_now;
    int unsigned split = 0;
    int unsigned errors_before = errors;
    if (bfm.outstanding.size() != 0) begin
      errors++;
      $error("telemetry at %s: cannot be checked with %0d commands outstanding", where,
             bfm.outstanding.size());
      return;
    end
    tel_snapshot(page);
    expect_now = tel_expect;
    tel_checks++;
    if (page.reset_seen) begin
      note($sformatf("telemetry at %s: reset during the page read, not compared", where));
      return;
    end

    // Live counters and pools of the register map against the same figures
    tel_live_check(where);

    if (page.snapshot_resp != 0 || page.bad_reads != 0) begin
      errors++;
      $error("telemetry at %s: SNAPSHOT response %0d, %0d page reads not OKAY (first at %h)",
             where, page.snapshot_resp, page.bad_reads, page.first_bad_addr);
      return;
    end

    // Event counts, at the split of the straddling completions that fits
    split = 0;
    for (int k = 0; k <= expect_now.straddle.size(); k++) begin
      if (tel_count_diffs(page, expect_now.counts_after(k), where, 0) == 0) begin
        split = k;
        break;
      end
    end
    void'(tel_count_diffs(page, expect_now.counts_after(split), where, 1));

    // Routes, chunks, write and latency bounds of each table
    for (int table_id = 0; table_id < 4; table_id++) begin
      hf_tel_table_t w = page.tables[table_id];
      string place = $sformatf(" of table %0d", table_id);
      if (w.routes != expect_now.routes[table_id])
        tel_error(where, "ROUTES", place, int'(expect_now.routes[table_id]), int'(w.routes));
      for (int level = 1; level < hf_pkg::NUM_LEVELS; level++) begin
        if (w.chunks[level][15:0] != expect_now.chunks[table_id][level])
          tel_error(where, $sformatf("CHUNKS_L%0d", 16 + 8 * level), place,
                    expect_now.chunks[table_id][level], w.chunks[level][15:0]);
      end
      if (w.entry_writes < expect_now.entry_min[table_id])
        tel_error(where, "ENTRY_WRITES", place, expect_now.entry_min[table_id], w.entry_writes,
                  "at least");
      if (w.header_writes < expect_now.header_min[table_id])
        tel_error(where, "HEADER_WRITES", place, expect_now.header_min[table_id],
                  w.header_writes, "at least");
      if (longint'(w.entry_writes) + longint'(w.header_writes) < expect_now.words_min[table_id])
        tel_error(where, "ENTRY_WRITES + HEADER_WRITES", place, expect_now.words_min[table_id],
                  longint'(w.entry_writes) + longint'(w.header_writes), "at least");
      if (w.latency_max > expect_now.latency_bound[table_id])
        tel_error(where, "LATENCY_MAX", place, expect_now.latency_bound[table_id],
                  w.latency_max, "at most");
      if (expect_now.route_ok[table_id] && w.latency_max == 0)
        tel_error(where, "LATENCY_MAX", place, 1, w.latency_max, "at least");
    end

    // Pool identity at each level, with the level's POOL_FREE read live
    for (int level = 1; level < hf_pkg::NUM_LEVELS; level++) begin
      hf_tel_level_t w = page.levels[level];
      string place = $sformatf(" of level %0d", 16 + 8 * level);
      longint total = longint'(w.free[15:0]) + w.awaiting[15:0] + w.retired[15:0];
      bit [31:0] live_free;
      for (int table_id = 0; table_id < 4; table_id++) total += page.tables[table_id].chunks[level][15:0];
      bfm.rd(hf_regs::POOL_FREE[level], live_free);
      if (total != model.pool[level])
        tel_error(where, "FREE + AWAITING + RETIRED + CHUNKS", place, model.pool[level], total);
      if (w.awaiting[15:0] != 0) tel_error(where, "AWAITING", place, 0, w.awaiting[15:0]);
      if (w.retired[15:0] != expect_now.retired[level])
        tel_error(where, "RETIRED", place, expect_now.retired[level], w.retired[15:0]);
      if (w.free[15:0] != live_free[15:0])
        tel_error(where, "FREE against POOL_FREE", place, live_free[15:0], w.free[15:0]);
      if (w.low_water[15:0] > w.free[15:0])
        tel_error(where, "LOW_WATER", place, w.free[15:0], w.low_water[15:0], "at most");
    end
    if (errors != errors_before) begin
      note($sformatf("telemetry at %s: commands just before:", where));
      for (int i = model.cmds.size() - 1; i >= 0 && i >= int'(model.cmds.size()) - 6; i--) begin
        hf_cmd c = model.cmds[i];
        note($sformatf("  %s -> %s", c.describe(), c.done ?
                       hf_regs::status_name(hf_dpi_cpl_status(c.cpl_lo)) : "pending"));
      end
    end
  endtask

  // CMD_DONE and CMD_FAILED at 0x040 count what the page's block-wide pair
  // counts, and POOL_FREE is the pool less the chunks held and retired. The
  // test can write COUNTER_CLEAR between these reads, so each read is
  // compared with the model as it returns.
  task automatic tel_live_check(string where);
    bit [31:0] value;
    for (int i = 0; i < 2; i++) begin
      bit fits = 0;
      bit [31:0] want;
      bfm.rd(i == 0 ? hf_regs::CMD_DONE : hf_regs::CMD_FAILED, value);
      for (int k = 0; k <= model.tel.straddle.size() && !fits; k++) begin
        hf_tel_counts_t c = model.tel.counts_after(k);
        fits = value == (i == 0 ? c.cmd_done : c.cmd_failed);
      end
      want = i == 0 ? model.tel.counts.cmd_done : model.tel.counts.cmd_failed;
      if (!fits) tel_error(where, i == 0 ? "register CMD_DONE" : "register CMD_FAILED", "", want,
                           value);
    end
    for (int level = 1; level < hf_pkg::NUM_LEVELS; level++) begin
      longint held = model.tel.retired[level];
      bfm.rd(hf_regs::POOL_FREE[level], value);
      for (int table_id = 0; table_id < 4; table_id++) held += model.tel.chunks[table_id][level];
      if (value[15:0] + held != model.pool[level])
        tel_error(where, "register POOL_FREE", $sformatf(" of level %0d", 16 + 8 * level),
                  model.pool[level] - held, value[15:0]);
    end
  endtask

  // Every barrier that the window held behind is followed by a check. The
  // window sends nothing more until the check ends, so the pool identity
  // holds with every AWAITING at 0.
  task barrier_check_loop();
    forever begin
      hf_cmd b;
      @(posedge vif.clk);
      b = bfm.held_barrier;
      if (b == null || !b.done) continue;
      tel_check($sformatf("barrier %s", b.describe()));
      if (bfm.held_barrier == b) bfm.held_barrier = null;
    end
  endtask

  // ===========================================================================
  // End of test
  // ===========================================================================

  task finish();
    int unsigned total;
    wait_idle();
    src.enabled = 0;
    cycles(48);
    check(sb.pending.size() == 0, $sformatf("%0d lookups without a result", sb.pending.size()));
    total = errors + sb.errors + bfm.errors;
    $display(
        "summary: %0d lookups checked (%0d longer than /0, %0d at /0 or missing, %0d with several versions)",
        sb.checked, sb.hits, sb.misses, sb.multi_version);
    $display("summary: actions FWD %0d DROP %0d PUNT %0d ERR %0d", sb.action_count[0],
             sb.action_count[1], sb.action_count[2], sb.action_count[3]);
    $display("summary: %0d commands completed (%0d not OK), %0d test checks", bfm.completions,
             bfm.failed_completions, checks);
    $display("summary: %0d telemetry checks", tel_checks);
    if (sb.checked != 0) begin
      $display("MEASURE lookup_latency_min %0d cycles", sb.min_latency);
      $display("MEASURE lookup_latency_max %0d cycles", sb.max_latency);
    end
    if (sb.checked == 0) begin
      $display("no lookup was checked");
      total++;
    end
    if (total == 0) $display("TEST PASSED %s", test_name);
    else $fatal(1, "TEST FAILED %s: %0d failures", test_name, total);
    $finish;
  endtask

endclass
