// =============================================================================
// hf_tests_telemetry.svh : Directed tests of the telemetry figures
// =============================================================================

class hf_tests_telemetry extends hf_tests;

  // Edges at which a lookup was sampled, oldest first
  longint unsigned lookup_edges[$];
  bit lookup_monitor_on;

  function new(hf_env env);
    super.new(env);
  endfunction

  // found is 0 for a name that this file does not hold
  task run_telemetry(string name, output bit found);
    found = 1;
    case (name)
      "tel_failed_status": tel_failed_status();
      "tel_covered_aggregate": tel_covered_aggregate();
      "tel_freelist_retire": tel_freelist_retire();
      "tel_counter_carry": tel_counter_carry();
      "tel_snapshot_race": tel_snapshot_race();
      "tel_churn": tel_churn();
      "tel_reset": tel_reset();
      "tel_latency_modify_short": tel_latency_modify(5000);
      "tel_latency_modify": tel_latency_modify(100000);
      default: found = 0;
    endcase
  endtask

  // ===========================================================================
  // Page access
  // ===========================================================================

  function bit [11:0] table_addr(int unsigned table_id, int unsigned offset);
    return 12'(hf_regs::CSR_TEL_TABLE0 + table_id * hf_regs::TEL_TABLE_STRIDE + offset);
  endfunction

  function bit [11:0] chunks_addr(int unsigned table_id, int unsigned level);
    return table_addr(table_id, hf_regs::TEL_CHUNKS_L24 + 4 * (level - 1));
  endfunction

  function bit [11:0] block_addr(int unsigned offset);
    return 12'(hf_regs::CSR_TEL_BLOCK + offset);
  endfunction

  function bit [11:0] level_addr(int unsigned level, int unsigned offset);
    return 12'(hf_regs::CSR_TEL_LEVEL0 + (level - 1) * hf_regs::TEL_LEVEL_STRIDE + offset);
  endfunction

  // Mapped words of the page: four table windows, five block words and one
  // window for each pooled level
  function bit page_mapped(bit [11:0] addr);
    if (addr >= hf_regs::CSR_TEL_TABLE0 && addr < hf_regs::CSR_TEL_BLOCK) return 1;
    if (addr >= hf_regs::CSR_TEL_BLOCK && addr <= block_addr(hf_regs::TEL_BUCKET_WRITES)) return 1;
    return addr >= hf_regs::CSR_TEL_LEVEL0 &&
        addr < hf_regs::CSR_TEL_LEVEL0 + (hf_pkg::NUM_LEVELS - 1) * hf_regs::TEL_LEVEL_STRIDE;
  endfunction

  // SNAPSHOT written with address and data together; edge is the edge at
  // which it takes effect, one prior its response
  task snap(output longint unsigned edge_taken);
    bit [1:0] resp;
    longint unsigned t;
    bfm.csr_write(hf_regs::CSR_SNAPSHOT, 1, resp, 4'hf, 0, t);
    env.check(resp == 0, $sformatf("SNAPSHOT write gave response %0d", resp));
    edge_taken = t - 1;
  endtask

  task page_rd(bit [11:0] addr, output bit [31:0] value);
    bit [1:0] resp;
    longint unsigned t;
    bfm.csr_read(addr, value, resp, t);
    env.check(resp == 0, $sformatf("read of %h gave response %0d", addr, resp));
  endtask

  task counter_clear(output longint unsigned edge_taken);
    bit [1:0] resp;
    longint unsigned t;
    bfm.csr_write(hf_regs::CTRL, hf_regs::CTRL_COUNTER_CLEAR, resp, 4'hf, 0, t);
    env.check(resp == 0, $sformatf("COUNTER_CLEAR write gave response %0d", resp));
    edge_taken = t - 1;
  endtask

  task interval_write(bit [15:0] value, output longint unsigned edge_taken);
    bit [1:0] resp;
    longint unsigned t;
    bfm.csr_write(hf_regs::CSR_CHURN_INTERVAL, value, resp, 4'hf, 0, t);
    env.check(resp == 0, $sformatf("CHURN_INTERVAL write gave response %0d", resp));
    edge_taken = t - 1;
  endtask

  // Sum of every table's chunks plus the pool counts, against the pool size
  function void check_identity(hf_tel_page_t page, string where);
    for (int level = 1; level < hf_pkg::NUM_LEVELS; level++) begin
      longint total = page.levels[level].free + page.levels[level].awaiting +
          page.levels[level].retired;
      for (int t = 0; t < 4; t++) total += page.tables[t].chunks[level];
      env.check(total == model.pool[level], $sformatf(
                "%s: level %0d FREE %0d + AWAITING %0d + RETIRED %0d + CHUNKS is %0d, pool %0d",
                where, level, page.levels[level].free, page.levels[level].awaiting,
                page.levels[level].retired, total, model.pool[level]));
      env.check(page.levels[level].awaiting == 0, $sformatf(
                "%s: level %0d AWAITING %0d after a barrier", where, level,
                page.levels[level].awaiting));
    end
  endfunction

  task barrier_snapshot(output hf_tel_page_t page);
    env.run(env.barrier());
    env.tel_snapshot(page);
    env.check(page.bad_reads == 0, $sformatf(
              "%0d page reads not OKAY, first at %h", page.bad_reads, page.first_bad_addr));
  endtask

  // ===========================================================================
  // Failed commands count once as FAILED of their table
  // ===========================================================================

  // Every figure but FAILED of the command's table, CMD_DONE and CMD_FAILED
  // must be as prior. A barrier follows the command, so CMD_DONE rises by 2.
  function void expect_failure_only(hf_tel_page_t prior, hf_tel_page_t after, int unsigned table_id,
                                    string what);
    for (int t = 0; t < 4; t++) begin
      int unsigned failed_step = t == table_id ? 1 : 0;
      env.check(after.tables[t].failed == prior.tables[t].failed + failed_step, $sformatf(
                "%s: table %0d FAILED %0d, before %0d", what, t, after.tables[t].failed,
                prior.tables[t].failed));
      env.check(after.tables[t].routes == prior.tables[t].routes, $sformatf(
                "%s: table %0d ROUTES %0d, before %0d", what, t, after.tables[t].routes,
                prior.tables[t].routes));
      env.check(after.tables[t].adds == prior.tables[t].adds &&
                after.tables[t].deletes == prior.tables[t].deletes &&
                after.tables[t].modifies == prior.tables[t].modifies, $sformatf(
                "%s: table %0d ADDS/DELETES/MODIFIES changed", what, t));
      env.check(after.tables[t].entry_writes == prior.tables[t].entry_writes &&
                after.tables[t].header_writes == prior.tables[t].header_writes, $sformatf(
                "%s: table %0d write counts changed", what, t));
      env.check(after.tables[t].latency_max == prior.tables[t].latency_max, $sformatf(
                "%s: table %0d LATENCY_MAX %0d, before %0d", what, t,
                after.tables[t].latency_max, prior.tables[t].latency_max));
      for (int level = 1; level < hf_pkg::NUM_LEVELS; level++) begin
        env.check(after.tables[t].chunks[level] == prior.tables[t].chunks[level], $sformatf(
                  "%s: table %0d CHUNKS level %0d %0d, before %0d", what, t, level,
                  after.tables[t].chunks[level], prior.tables[t].chunks[level]));
      end
    end
    for (int level = 1; level < hf_pkg::NUM_LEVELS; level++) begin
      env.check(after.levels[level].free == prior.levels[level].free &&
                after.levels[level].retired == prior.levels[level].retired, $sformatf(
                "%s: level %0d FREE %0d RETIRED %0d, before %0d and %0d", what, level,
                after.levels[level].free, after.levels[level].retired,
                prior.levels[level].free, prior.levels[level].retired));
    end
    env.check(after.cmd_done == prior.cmd_done + 2, $sformatf(
              "%s: CMD_DONE %0d, before %0d, expected two more", what, after.cmd_done,
              prior.cmd_done));
    env.check(after.cmd_failed == prior.cmd_failed + 1, $sformatf(
              "%s: CMD_FAILED %0d, before %0d", what, after.cmd_failed, prior.cmd_failed));
    check_identity(after, what);
  endfunction

  task failing(hf_cmd c, int unsigned status, string what);
    expect_status(c, status, what);
    env.run(c);
    env.check(hf_dpi_cpl_status(c.cpl_lo) == status, $sformatf(
              "%s completed with %s", what, hf_regs::status_name(hf_dpi_cpl_status(c.cpl_lo))));
  endtask

  // Snapshot, one failing command and a barrier, snapshot
  task one_failure(hf_cmd c, int unsigned status, string what);
    hf_tel_page_t prior;
    hf_tel_page_t after;
    env.tel_snapshot(prior);
    void'(env.issue(c));
    failing(c, status, what);
    barrier_snapshot(after);
    expect_failure_only(prior, after, c.table_id, what);
    env.tel_check(what);
  endtask

  task tel_failed_status();
    int unsigned bank;
    int unsigned row;
    bit [21:0] pivot;
    hf_cmd c;
    hf_tel_page_t page;
    bit [63:0] base6 = 64'h2001_0db8_0100_0000;
    bit [63:0] other6 = 64'h2001_0db8_0200_0000 | {40'd0, 8'h11, 16'h2200};

    // Table 0 IPv4 with routes under 10/8, table 2 IPv6 with level 56 full
    ecc_setup(bank, row, pivot);
    env.set_table_cfg(hf_dpi_cfg_ipv6(2));
    lookups_on(4'b0111);
    env.run(env.add(1, v4(30, 1, 0, 0), 16, 2));
    env.run(env.add(3, v4(40, 1, 2, 0), 24, 2));
    hot(1, v4(30, 1, 0, 0), 16);
    hot(3, v4(40, 1, 2, 0), 24);
    for (int i = 0; i < model.pool[5]; i++) begin
      bit [63:0] p = base6 | {40'd0, 8'(i), 8'($urandom), 8'd0};
      void'(env.add(2, p, 56, 1 + (i % 8)));
      if (i % 4 == 0) hot(2, p, 56);
    end
    env.wait_idle();
    barrier_snapshot(page);
    env.tel_check("after loading");
    env.check(page.levels[5].free == 0, $sformatf(
              "level-56 FREE %0d with the pool taken", page.levels[5].free));

    // NO_SPACE
    one_failure(env.route(hf_regs::OP_ADD, 2, other6, 56, 3), hf_regs::S_NO_SPACE,
                "ADD with the level-56 pool empty");

    // BAD_ARG, one per kind
    one_failure(env.route(hf_regs::OP_ADD, 1, v4(30, 2, 0, 0), 33, 1), hf_regs::S_BAD_ARG,
                "IPv4 ADD /33");
    one_failure(env.route(hf_regs::OP_MODIFY, 1, v4(30, 1, 0, 0), 16, model.num_nh),
                hf_regs::S_BAD_ARG, "MODIFY with a next hop past the table");
    c = env.route(hf_regs::OP_DELETE, 3, v4(40, 1, 2, 0), 24, 1);
    c.repl_valid  = 1;
    c.repl_length = 24;
    one_failure(c, hf_regs::S_BAD_ARG, "DELETE with a replacement no shorter than the prefix");

    // EXISTS and NOT_FOUND
    one_failure(env.route(hf_regs::OP_ADD, 0, v4(10, 8, 0, 0), 16, 2), hf_regs::S_EXISTS,
                "second ADD of 10.8/16");
    one_failure(env.route(hf_regs::OP_DELETE, 2, 64'h2001_0db8_7700_0000, 48, 0),
                hf_regs::S_NOT_FOUND, "DELETE of an absent /48");
    one_failure(env.route(hf_regs::OP_MODIFY, 3, v4(40, 9, 0, 0), 16, 4), hf_regs::S_NOT_FOUND,
                "MODIFY of an absent /16");

    // BAD_OPCODE counts in the table of its table field
    for (int t = 0; t < 4; t++) begin
      c = env.make(8'h09 + 8'(t * 37), t);
      one_failure(c, hf_regs::S_BAD_OPCODE, $sformatf("undefined opcode %h in table %0d",
                                                       c.opcode, t));
    end

    // ECC_ERROR through the poisoned level-16 word of 10.0/16 to 10.3/16
    hf_mem_backdoor_pkg::flip2(hf_pkg::ARR_ENT_L16, bank, row, 22 + 0, 22 + 5);
    model.poisoned16[{2'd0, 14'h0a01>>2}]   = 1;
    env.sb.poison_time[{2'd0, 14'h0a01>>2}] = vif.cycle;
    env.cycles(300);
    one_failure(env.route(hf_regs::OP_ADD, 0, v4(10, 1, 3, 0), 24, 6), hf_regs::S_ECC_ERROR,
                "ADD below the uncorrectable word");
    one_failure(env.route(hf_regs::OP_MODIFY, 0, v4(10, 0, 0, 0), 16, 7), hf_regs::S_ECC_ERROR,
                "MODIFY in the uncorrectable word");

    // A command that passes still counts afterwards
    c = env.add(0, v4(10, 8, 3, 0), 24, 6);
    expect_status(c, hf_regs::S_OK, "ADD beside the failures");
    barrier_snapshot(page);
    env.tel_check("after the failures");
    bfm.wr(hf_regs::CTRL, hf_regs::CTRL_ERRLOG_CLEAR);
  endtask

  // ===========================================================================
  // Covered aggregates
  // ===========================================================================

  // Own account of table 0: net routes, OK adds and deletes, and the prefixes
  // added with OK and not deleted since
  int own_routes;
  int unsigned own_adds;
  int unsigned own_deletes;
  bit own_live[bit [70:0]];

  function int unsigned own_chunks24();
    bit seen[bit [15:0]];
    foreach (own_live[key]) if (key[70:64] > 16) seen[key[63:48]] = 1;
    return seen.size();
  endfunction

  task aggregate_step(hf_cmd c, string what);
    hf_tel_page_t page;
    bit [70:0] key = {7'(c.length), c.prefix & prefix_mask(c.length)};
    expect_status(c, hf_regs::S_OK, what);
    env.run(c);
    if (hf_dpi_cpl_status(c.cpl_lo) == hf_regs::S_OK) begin
      if (c.opcode == hf_regs::OP_ADD) begin
        own_routes++;
        own_adds++;
        own_live[key] = 1;
      end else if (c.opcode == hf_regs::OP_DELETE) begin
        own_routes--;
        own_deletes++;
        if (own_live.exists(key)) own_live.delete(key);
      end
    end
    barrier_snapshot(page);
    env.check(page.tables[0].routes == 32'(own_routes), $sformatf(
              "%s: ROUTES %0d, expected %0d", what, $signed(page.tables[0].routes), own_routes));
    env.check(page.tables[0].adds == own_adds && page.tables[0].deletes == own_deletes, $sformatf(
              "%s: ADDS %0d DELETES %0d, expected %0d and %0d", what, page.tables[0].adds,
              page.tables[0].deletes, own_adds, own_deletes));
    env.check(page.tables[0].chunks[1] == own_chunks24(), $sformatf(
              "%s: CHUNKS_L24 %0d, expected %0d", what, page.tables[0].chunks[1], own_chunks24()));
    env.check(page.tables[0].failed == 0, $sformatf("%s: FAILED %0d", what,
                                                     page.tables[0].failed));
    check_identity(page, what);
    env.tel_check(what);
  endtask

  task tel_covered_aggregate();
    bit [63:0] wide = v4(10, 0, 0, 0);
    bit [63:0] low = v4(10, 0, 0, 0);
    bit [63:0] high = v4(10, 0, 1, 0);
    lookups_on();
    src.uniform_pct = 10;
    env.bring_up();
    env.setup_next_hops(16, 0);
    hot(0, wide, 23);
    hot(0, wide, 16);
    own_routes  = 0;
    own_adds    = 0;
    own_deletes = 0;
    own_live.delete();

    // Aggregate first, then the two halves, the aggregate deleted first
    aggregate_step(env.add(0, wide, 23, 1), "ADD /23");
    aggregate_step(env.add(0, low, 24, 2), "ADD low /24 under the /23");
    aggregate_step(env.add(0, high, 24, 3), "ADD high /24, the /23 no longer held");
    aggregate_step(env.delete_route(0, wide, 23), "DELETE of the covered /23");
    aggregate_step(env.delete_route(0, low, 24), "DELETE low /24");
    aggregate_step(env.delete_route(0, high, 24), "DELETE high /24");

    // Halves first, then the aggregate, the halves deleted first
    aggregate_step(env.add(0, low, 24, 4), "ADD low /24");
    aggregate_step(env.add(0, high, 24, 5), "ADD high /24");
    aggregate_step(env.add(0, wide, 23, 6), "ADD of the covered /23");
    aggregate_step(env.delete_route(0, low, 24), "DELETE low /24, the /23 takes its entries");
    aggregate_step(env.delete_route(0, wide, 23), "DELETE of the /23, now held");
    aggregate_step(env.delete_route(0, high, 24), "DELETE high /24 alone");

    // Halves first, then the aggregate, the aggregate deleted first
    aggregate_step(env.add(0, high, 24, 7), "ADD high /24");
    aggregate_step(env.add(0, low, 24, 8), "ADD low /24");
    aggregate_step(env.add(0, wide, 23, 9), "ADD of the covered /23 again");
    aggregate_step(env.delete_route(0, wide, 23), "DELETE of the covered /23 again");
    aggregate_step(env.delete_route(0, high, 24), "DELETE high /24 after the /23");
    aggregate_step(env.delete_route(0, low, 24), "DELETE low /24 last");

    // A covered /23 that was never added: its DELETE is OK, so ROUTES ends at -1
    aggregate_step(env.add(0, low, 24, 10), "ADD low /24");
    aggregate_step(env.add(0, high, 24, 11), "ADD high /24");
    aggregate_step(env.delete_route(0, wide, 23), "DELETE of a /23 never added");
    aggregate_step(env.delete_route(0, low, 24), "DELETE low /24");
    aggregate_step(env.delete_route(0, high, 24), "DELETE high /24, ROUTES below zero");
    env.check(own_routes == -1, $sformatf("own ROUTES count ends at %0d", own_routes));
  endtask

  // ===========================================================================
  // Free-list double-bit error retires its chunk
  // ===========================================================================

  task tel_freelist_retire();
    int unsigned rows;
    int unsigned row;
    int unsigned chunk;
    bit ok;
    hf_cmd c;
    hf_tel_page_t prior;
    hf_tel_page_t after;
    hf_tel_page_t again;
    bit [63:0] parent = v4(10, 84, 0, 0);
    bit [63:0] leaf = v4(10, 84, 37, 0);
    lookups_on();
    src.uniform_pct = 10;
    env.bring_up();
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.setup_next_hops(32, 0);
    learn_free_row(row, ok);
    if (!ok) return;
    rows = hf_mem_backdoor_pkg::rows(hf_pkg::ARR_FREE_L24, 0);

    // Two entries ahead of the last pop, past any entry read early
    row = (row + 2) % rows;
    hf_mem_backdoor_pkg::flip2(hf_pkg::ARR_FREE_L24, 0, row, 0, 1);
    env.note($sformatf("double-bit upset in level-24 free-list row %0d", row));
    split_one(81, chunk);
    env.run(env.add(0, parent, 16, 3));
    hot(0, parent, 16);
    barrier_snapshot(prior);
    env.tel_check("before the pop of the upset entry");

    // The ADD that pops the entry fails and the chunk leaves the pool
    c = env.make(hf_regs::OP_ADD, 0);
    c.prefix = leaf;
    c.length = 24;
    c.nh = 11;
    c.ecc_any_status = 1;
    void'(env.issue(c));
    hot(0, leaf, 24);
    env.run(c);
    env.check(hf_dpi_cpl_status(c.cpl_lo) == hf_regs::S_ECC_ERROR, $sformatf(
              "ADD over the upset free-list entry completed with %s, expected ECC_ERR",
              hf_regs::status_name(hf_dpi_cpl_status(c.cpl_lo))));
    if (hf_dpi_cpl_status(c.cpl_lo) == hf_regs::S_ECC_ERROR) begin
      model.set_route(0, 24, leaf, 0, 0);
      model.tel_retire(1);
    end
    barrier_snapshot(after);
    env.check(after.levels[1].retired == prior.levels[1].retired + 1, $sformatf(
              "level-24 RETIRED %0d, before %0d", after.levels[1].retired,
              prior.levels[1].retired));
    env.check(after.levels[1].free + 1 == prior.levels[1].free, $sformatf(
              "level-24 FREE %0d, before %0d", after.levels[1].free, prior.levels[1].free));
    env.check(after.levels[1].low_water <= after.levels[1].free &&
              after.levels[1].low_water <= prior.levels[1].low_water, $sformatf(
              "level-24 LOW_WATER %0d with FREE %0d, before %0d", after.levels[1].low_water,
              after.levels[1].free, prior.levels[1].low_water));
    env.check(after.tables[0].failed == prior.tables[0].failed + 1, $sformatf(
              "FAILED %0d, before %0d", after.tables[0].failed, prior.tables[0].failed));
    env.check(after.tables[0].routes == prior.tables[0].routes &&
              after.tables[0].chunks[1] == prior.tables[0].chunks[1], $sformatf(
              "ROUTES %0d CHUNKS_L24 %0d, before %0d and %0d", after.tables[0].routes,
              after.tables[0].chunks[1], prior.tables[0].routes, prior.tables[0].chunks[1]));
    check_identity(after, "after the retired entry");
    env.tel_check("after the retired entry");

    // The same ADD takes the next chunk
    c = env.add(0, leaf, 24, 11);
    expect_status(c, hf_regs::S_OK, "ADD after the retired entry");
    barrier_snapshot(again);
    env.check(again.levels[1].retired == after.levels[1].retired, "RETIRED changed by a good pop");
    env.check(again.levels[1].free + 1 == after.levels[1].free &&
              again.tables[0].chunks[1] == after.tables[0].chunks[1] + 1, $sformatf(
              "level-24 FREE %0d CHUNKS %0d after a good pop, before %0d and %0d",
              again.levels[1].free, again.tables[0].chunks[1], after.levels[1].free,
              after.tables[0].chunks[1]));
    check_identity(again, "after the next pop");
    env.tel_check("after the next pop");
    check_path(0, leaf, 1);
    bfm.wr(hf_regs::CTRL, hf_regs::CTRL_ERRLOG_CLEAR);
  endtask

  // ===========================================================================
  // Counters read in the cycle their low part carries
  // ===========================================================================

  task watch_lookups();
    lookup_edges.delete();
    if (lookup_monitor_on) return;
    lookup_monitor_on = 1;
    fork
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n === 1'b1 && vif.lookup_valid === 1'b1) lookup_edges.push_back(vif.cycle);
      end
    join_none
  endtask

  // Lookups sampled at edges first to last
  function longint unsigned lookups_between(longint first, longint last);
    int lo = 0;
    int hi = lookup_edges.size();
    int start;
    if (last < first) return 0;
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (lookup_edges[mid] < first) lo = mid + 1;
      else hi = mid;
    end
    start = lo;
    hi = lookup_edges.size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (lookup_edges[mid] <= last) lo = mid + 1;
      else hi = mid;
    end
    return lo - start;
  endfunction

  // The lookup of edge t counts from edge t + a, and a read accepted at edge E
  // returns the count of edge E - b. Both delays are fixed, so every read of
  // the test must fit one pair (a, b).
  localparam int unsigned DELAY_SPAN = 6;
  bit fits[DELAY_SPAN][DELAY_SPAN];

  task carry_pass(int unsigned parity, int unsigned targets[$], ref int unsigned near[$]);
    longint unsigned cleared;
    bit [31:0] last_value = 0;
    counter_clear(cleared);
    foreach (targets[i]) begin
      for (int step = -6 + int'(parity); step <= 8; step += 2) begin
        bit [31:0] value;
        bit [1:0] resp;
        longint unsigned t;
        longint unsigned accepted;
        while (longint'(lookups_between(cleared, vif.cycle)) + 1 < longint'(targets[i]) + step) begin
          @(posedge vif.clk);
        end
        bfm.csr_read(hf_regs::LOOKUPS, value, resp, t);
        accepted = t - 1;
        env.check(resp == 0 && value >= last_value, $sformatf(
                  "LOOKUPS read %0d at edge %0d after %0d, response %0d", value, accepted,
                  last_value, resp));
        last_value = value;
        for (int a = 0; a < DELAY_SPAN; a++) begin
          for (int b = 0; b < DELAY_SPAN; b++) begin
            if (lookups_between(cleared - a, longint'(accepted) - b) != value) fits[a][b] = 0;
          end
        end
        if (value + 1 == targets[i] || value == targets[i]) near[i]++;
      end
    end
  endtask

  task lookups_carry();
    int unsigned targets[$] = '{256, 512, 4096, 65536, 65536 + 256};
    int unsigned near[$];
    bit any = 0;
    foreach (targets[i]) near.push_back(0);
    foreach (fits[a, b]) fits[a][b] = 1;
    env.drain_enabled = 0;
    src.idle_mode = IDLE_MINIMUM;
    watch_lookups();
    for (int parity = 0; parity < 2; parity++) carry_pass(parity, targets, near);
    foreach (fits[a, b]) begin
      if (fits[a][b]) begin
        env.note($sformatf("LOOKUPS reads fit a count delay of %0d and a read delay of %0d", a, b));
        any = 1;
      end
    end
    env.check(any, "no fixed count and read delay explains every LOOKUPS read");
    foreach (targets[i]) begin
      env.check(near[i] != 0, $sformatf("no LOOKUPS read landed on %0d or one below", targets[i]));
    end
    env.drain_enabled = 1;
  endtask

  // Snapshots of CMD_DONE while NH_WRITEs complete. Each is bounded below by
  // the completions popped prior the SNAPSHOT write started and above by
  // the commands whose last beat was accepted prior its edge, and agrees
  // with NH_WRITES of the same snapshot.
  task done_carry(int unsigned count);
    typedef struct {
      longint unsigned edge_taken;
      int unsigned popped;
      bit [31:0] done;
      bit [31:0] nh;
      bit [31:0] failed;
      bit [31:0] live;
      longint unsigned live_edge;
      int unsigned live_popped;
    } sample_t;
    sample_t samples[$];
    hf_cmd cmds[$];
    longint unsigned cleared;
    bit finished = 0;
    int unsigned near[2] = '{0, 0};
    int unsigned base;
    env.wait_idle();
    counter_clear(cleared);
    base = bfm.completions;
    for (int i = 0; i < count; i++) cmds.push_back(env.nh_write(1 + i % 64, hf_regs::NH_FORWARD,
                                                                 1 + $urandom_range(1000)));
    fork
      begin
        env.wait_idle();
        finished = 1;
      end
      while (!finished) begin
        sample_t s;
        bit [1:0] resp;
        longint unsigned t;
        s.popped = bfm.completions - base;
        snap(s.edge_taken);
        page_rd(block_addr(hf_regs::TEL_CMD_DONE), s.done);
        page_rd(block_addr(hf_regs::TEL_NH_WRITES), s.nh);
        page_rd(block_addr(hf_regs::TEL_CMD_FAILED), s.failed);
        s.live_popped = bfm.completions - base;
        bfm.csr_read(hf_regs::CMD_DONE, s.live, resp, t);
        s.live_edge = t - 1;
        samples.push_back(s);
      end
    join
    foreach (samples[i]) begin
      int unsigned accepted = 0;
      int unsigned accepted_live = 0;
      foreach (cmds[k]) begin
        if (cmds[k].accept_time >= 0 && cmds[k].accept_time < samples[i].edge_taken) accepted++;
        if (cmds[k].accept_time >= 0 && cmds[k].accept_time <= samples[i].live_edge)
          accepted_live++;
      end
      env.check(samples[i].done >= samples[i].popped && samples[i].done <= accepted, $sformatf(
                "snapshot at edge %0d: CMD_DONE %0d, %0d completions popped before it and %0d commands accepted",
                samples[i].edge_taken, samples[i].done, samples[i].popped, accepted));
      env.check(samples[i].nh == samples[i].done && samples[i].failed == 0, $sformatf(
                "snapshot at edge %0d: CMD_DONE %0d NH_WRITES %0d CMD_FAILED %0d",
                samples[i].edge_taken, samples[i].done, samples[i].nh, samples[i].failed));
      env.check(samples[i].live >= samples[i].done && samples[i].live >= samples[i].live_popped &&
                samples[i].live <= accepted_live, $sformatf(
                "live CMD_DONE %0d at edge %0d, snapshot %0d, %0d popped and %0d accepted",
                samples[i].live, samples[i].live_edge, samples[i].done,
                samples[i].live_popped, accepted_live));
      if (i > 0) begin
        env.check(samples[i].done >= samples[i-1].done && samples[i].live >= samples[i-1].live,
                  $sformatf("CMD_DONE fell from %0d to %0d (live %0d to %0d)",
                            samples[i-1].done, samples[i].done, samples[i-1].live,
                            samples[i].live));
      end
      for (int k = 0; k < 2; k++) begin
        int unsigned carry = 256 * (k + 1);
        if (samples[i].done + 4 >= carry && samples[i].done <= carry + 4) near[k]++;
      end
    end
    env.note($sformatf("%0d CMD_DONE snapshots, %0d and %0d within 4 of 256 and 512",
                       samples.size(), near[0], near[1]));
    for (int k = 0; k < 2; k++) begin
      env.check(near[k] != 0, $sformatf("no CMD_DONE snapshot within 4 of %0d", 256 * (k + 1)));
    end
  endtask

  task tel_counter_carry();
    lookups_on();
    env.bring_up();
    env.setup_next_hops(16, 0);
    lookups_carry();
    done_carry(600);
    env.tel_check("after the NH_WRITE run");
  endtask

  // ===========================================================================
  // Snapshot and COUNTER_CLEAR at a completion's edge
  // ===========================================================================

  // The completion's edge is found through irq_o, with CPL_AVAIL the only
  // enabled cause and the drain stopped. Offsets are the write's edge less
  // the edge at which irq_o was first seen high. kind 0 is a calibration
  // run without a write, 1 a snapshot and 2 a clear; rise is irq_o's edge
  // less the command's last beat.
  task race_trial(int unsigned kind, bit is_add, int delay, ref int outcome[int],
                  ref int own_routes_t1, output int rise_after);
    hf_cmd c;
    longint unsigned rise = 0;
    longint unsigned write_edge;
    longint unsigned taken;
    bit [31:0] done;
    bit [31:0] routes;
    bit [31:0] changes;
    bit [31:0] entries;
    bit [31:0] latency;
    bit [31:0] failed;
    bit clear = kind == 2;
    string what = clear ? "clear" : "snapshot";
    int offset;
    bit counted;
    env.wait_idle();
    env.drain_enabled = 0;
    counter_clear(taken);
    c = is_add ? env.add(1, v4(50, 7, 0, 0), 16, 1 + $urandom_range(7)) :
        env.delete_route(1, v4(50, 7, 0, 0), 16);
    if (is_add) own_routes_t1++;
    else own_routes_t1--;
    fork
      begin
        while (vif.irq !== 1'b1) @(posedge vif.clk);
        rise = vif.cycle;
      end
    join_none
    while (c.accept_time < 0) @(posedge vif.clk);
    while (int'(vif.cycle) < int'(c.accept_time) + delay) @(posedge vif.clk);
    if (kind == 2) begin
      counter_clear(write_edge);
    end else if (kind == 1) begin
      snap(write_edge);
    end
    while (rise == 0) @(posedge vif.clk);
    rise_after = int'(rise) - int'(c.accept_time);
    env.drain_enabled = 1;
    if (kind == 0) begin
      env.run(c);
      return;
    end
    env.cycles(8);
    if (clear) snap(taken);
    page_rd(block_addr(hf_regs::TEL_CMD_DONE), done);
    page_rd(table_addr(1, hf_regs::TEL_ROUTES), routes);
    page_rd(table_addr(1, is_add ? hf_regs::TEL_ADDS : hf_regs::TEL_DELETES), changes);
    page_rd(table_addr(1, hf_regs::TEL_ENTRY_WRITES), entries);
    page_rd(table_addr(1, hf_regs::TEL_LATENCY_MAX), latency);
    page_rd(table_addr(1, hf_regs::TEL_FAILED), failed);
    env.run(c);
    offset = int'(write_edge) - int'(rise);

    // One completion since the last clear, whose figures are all in or all out
    counted = done == 1;
    env.check(done <= 1 && failed == 0, $sformatf(
              "%s at offset %0d: CMD_DONE %0d FAILED %0d after one completion", what, offset,
              done, failed));
    env.check(changes == done && (entries != 0) == counted && (latency != 0) == counted,
              $sformatf(
              "%s at offset %0d: CMD_DONE %0d, %s %0d, ENTRY_WRITES %0d, LATENCY_MAX %0d", what,
              offset, done, is_add ? "ADDS" : "DELETES", changes, entries, latency));
    if (clear) begin
      env.check(routes == 32'(own_routes_t1), $sformatf(
                "clear at offset %0d: ROUTES %0d, expected %0d", offset, routes, own_routes_t1));
    end else begin
      int prior = is_add ? own_routes_t1 - 1 : own_routes_t1 + 1;
      env.check(routes == 32'(counted ? own_routes_t1 : prior), $sformatf(
                "snapshot at offset %0d: ROUTES %0d with CMD_DONE %0d", offset, routes, done));
    end

    // A snapshot holds the completion exactly when a clear at the same
    // offset loses it
    if (outcome.exists(offset) && outcome[offset] != int'(clear ? !counted : counted)) begin
      env.check(0, $sformatf("%s at offset %0d disagrees with an earlier write at that offset",
                             what, offset));
    end
    outcome[offset] = clear ? !counted : counted;
  endtask

  task tel_snapshot_race();
    int outcome[int];
    int own_routes_t1 = 0;
    int first_in = 1 << 20;
    int last_out = -(1 << 20);
    int rise[2];
    lookups_on(4'b0011);
    env.bring_up();
    env.setup_next_hops(16, 0);
    hot(1, v4(50, 7, 0, 0), 16);
    env.cycles(2000);

    // Quiet lookups keep the command's time fixed from trial to trial
    src.enabled = 0;
    env.cycles(64);
    race_trial(0, 1, 0, outcome, own_routes_t1, rise[1]);
    race_trial(0, 0, 0, outcome, own_routes_t1, rise[0]);
    env.note($sformatf("irq_o rises %0d cycles after an ADD's last beat, %0d after a DELETE's",
                       rise[1], rise[0]));

    // A write issued at a posedge takes effect two edges later
    for (int step = -8; step <= 8; step++) begin
      for (int kind = 1; kind <= 2; kind++) begin
        for (int is_add = 1; is_add >= 0; is_add--) begin
          int after;
          race_trial(kind, is_add, rise[is_add] - 2 + step, outcome, own_routes_t1, after);
          if (after != rise[is_add]) begin
            env.note($sformatf("irq_o rose %0d cycles after the last beat, calibrated %0d",
                               after, rise[is_add]));
          end
        end
      end
    end
    src.enabled = 1;
    foreach (outcome[offset]) begin
      if (outcome[offset] && offset < first_in) first_in = offset;
      if (!outcome[offset] && offset > last_out) last_out = offset;
    end
    env.note($sformatf("completion seen by writes from offset %0d, missed up to offset %0d",
                       first_in, last_out));
    env.check(last_out < first_in, $sformatf(
              "writes at offsets up to %0d missed the completion, from %0d on they held it",
              last_out, first_in));
    env.check(first_in == last_out + 1, $sformatf(
              "the sweep never wrote at both offsets %0d and %0d around the completion's edge",
              last_out, first_in));
    env.cycles(2000);
    env.tel_check("after the sweep");
  endtask

  // ===========================================================================
  // Churn intervals
  // ===========================================================================

  hf_cmd churn_cmds[$];
  bit [63:0] churn_held[4][$];

  // A batch of route commands in every table, some of which fail
  task churn_batch(int unsigned per_table_max);
    for (int t = 0; t < 4; t++) begin
      int unsigned count = $urandom_range(per_table_max);
      for (int i = 0; i < count; i++) begin
        int unsigned pick = $urandom_range(9);
        hf_cmd c;
        if (churn_held[t].size() == 0 || pick < 4) begin
          bit [63:0] p = v4(20 + t * 20 + $urandom_range(15), $urandom_range(255), 0, 0);
          c = env.add(t, p, 16, 1 + $urandom_range(7));
          if (c.exp_status == hf_regs::S_OK) churn_held[t].push_back(p);
          hot(t, p, 16);
        end else if (pick < 6) begin
          int k = $urandom_range(churn_held[t].size() - 1);
          c = env.delete_route(t, churn_held[t][k], 16);
          churn_held[t].delete(k);
        end else if (pick < 9) begin
          c = env.modify(t, churn_held[t][$urandom_range(churn_held[t].size() - 1)], 16,
                         1 + $urandom_range(7));
        end else begin
          c = env.add(t, churn_held[t][$urandom_range(churn_held[t].size() - 1)], 16, 1);
        end
        churn_cmds.push_back(c);
      end
    end
  endtask

  // OK route changes per table over edges [first, last), from the port times.
  // A change lands between its last beat and its completion's pop; one whose
  // span crosses a limit makes the count uncertain.
  task churn_count(longint unsigned first, longint unsigned last, output int unsigned low[4],
                   output int unsigned high[4]);
    for (int t = 0; t < 4; t++) begin
      low[t]  = 0;
      high[t] = 0;
    end
    foreach (churn_cmds[i]) begin
      hf_cmd c = churn_cmds[i];
      if (!c.done || hf_dpi_cpl_status(c.cpl_lo) != hf_regs::S_OK) continue;
      if (c.accept_time >= longint'(first) && c.cpl_time < longint'(last)) low[c.table_id]++;
      if (c.cpl_time >= longint'(first) && c.accept_time < longint'(last)) high[c.table_id]++;
    end
  endtask

  task churn_read(output bit [31:0] last[4], output bit [31:0] most[4]);
    longint unsigned taken;
    snap(taken);
    for (int t = 0; t < 4; t++) begin
      page_rd(table_addr(t, hf_regs::TEL_CHURN_LAST), last[t]);
      page_rd(table_addr(t, hf_regs::TEL_CHURN_MAX), most[t]);
    end
  endtask

  function bit same(int unsigned low[4], int unsigned high[4]);
    foreach (low[t]) if (low[t] != high[t]) return 0;
    return 1;
  endfunction

  task wait_until(longint unsigned edge_at);
    while (vif.cycle < edge_at) @(posedge vif.clk);
  endtask

  task churn_expect(string what, bit [31:0] exp_last[4], bit [31:0] exp_max[4],
                    int unsigned slack[4]);
    bit [31:0] last[4];
    bit [31:0] most[4];
    churn_read(last, most);
    for (int t = 0; t < 4; t++) begin
      env.check(last[t] <= exp_last[t] + slack[t] && last[t] >= exp_last[t], $sformatf(
                "%s: table %0d CHURN_LAST %0d, expected %0d (up to %0d more)", what, t, last[t],
                exp_last[t], slack[t]));
      env.check(most[t] <= exp_max[t] + slack[t] && most[t] >= exp_max[t], $sformatf(
                "%s: table %0d CHURN_MAX %0d, expected %0d (up to %0d more)", what, t, most[t],
                exp_max[t], slack[t]));
    end
  endtask

  task tel_churn();
    longint unsigned start;
    longint unsigned taken;
    int unsigned length;
    bit [31:0] exp_last[4];
    bit [31:0] exp_max[4];
    int unsigned low[4];
    int unsigned high[4];
    int unsigned slack[4];
    int unsigned exact = 0;
    int unsigned intervals = 0;
    lookups_on(4'b1111);
    env.bring_up();
    env.setup_next_hops(16, 0);
    for (int t = 0; t < 4; t++) begin
      churn_held[t].delete();
      exp_last[t] = 0;
      exp_max[t] = 0;
      slack[t] = 0;
    end
    churn_batch(6);
    env.wait_idle();
    counter_clear(taken);
    churn_expect("after COUNTER_CLEAR", exp_last, exp_max, slack);

    // Intervals of 3 steps, batches well inside each, one interval left empty
    length = 3 * hf_pkg::CHURN_STEP;
    interval_write(3, start);
    for (int k = 0; k < 6; k++) begin
      longint unsigned first = start + k * length;
      wait_until(first + 150);
      if (k != 3) churn_batch(5);
      env.wait_idle();
      wait_until(first + length + 60);
      churn_count(first, first + length, low, high);
      intervals++;
      if (same(low, high)) exact++;
      for (int t = 0; t < 4; t++) begin
        exp_last[t] = low[t];
        slack[t] = high[t] - low[t];
        if (low[t] > exp_max[t]) exp_max[t] = low[t];
      end
      churn_expect($sformatf("end of interval %0d", k), exp_last, exp_max, slack);
      for (int t = 0; t < 4; t++) if (high[t] > exp_max[t]) exp_max[t] = high[t];
    end

    // A new length mid-interval drops the running counts and restarts the timer
    begin
      longint unsigned first = start + 6 * length;
      longint unsigned restart;
      wait_until(first + 150);
      churn_batch(5);
      env.wait_idle();
      for (int t = 0; t < 4; t++) slack[t] = 0;
      churn_expect("mid-interval, before the rewrite", exp_last, exp_max, slack);
      length = 4 * hf_pkg::CHURN_STEP;
      interval_write(4, restart);
      wait_until(first + 3 * hf_pkg::CHURN_STEP + 60);
      churn_expect("past the old interval end", exp_last, exp_max, slack);
      start = restart;
      for (int k = 0; k < 2; k++) begin
        longint unsigned from = start + k * length;
        wait_until(from + 150);
        churn_batch(4);
        env.wait_idle();
        wait_until(from + length + 60);
        churn_count(from, from + length, low, high);
        intervals++;
        if (same(low, high)) exact++;
        for (int t = 0; t < 4; t++) begin
          exp_last[t] = low[t];
          slack[t] = high[t] - low[t];
          if (low[t] > exp_max[t]) exp_max[t] = low[t];
        end
        churn_expect($sformatf("end of interval %0d of the new length", k), exp_last, exp_max,
                     slack);
        for (int t = 0; t < 4; t++) if (high[t] > exp_max[t]) exp_max[t] = high[t];
      end
    end

    // Zero stops the intervals; the figures hold and nothing is counted
    begin
      longint unsigned first = start + 2 * length;
      longint unsigned stopped;
      longint unsigned resumed;
      wait_until(first + 150);
      churn_batch(4);
      env.wait_idle();
      interval_write(0, stopped);
      churn_batch(6);
      env.wait_idle();
      for (int t = 0; t < 4; t++) slack[t] = 0;
      wait_until(stopped + 3 * length);
      churn_expect("with the interval at 0", exp_last, exp_max, slack);
      length = 2 * hf_pkg::CHURN_STEP;
      interval_write(2, resumed);
      wait_until(resumed + 150);
      churn_batch(4);
      env.wait_idle();
      wait_until(resumed + length + 60);
      churn_count(resumed, resumed + length, low, high);
      intervals++;
      if (same(low, high)) exact++;
      for (int t = 0; t < 4; t++) begin
        exp_last[t] = low[t];
        slack[t] = high[t] - low[t];
        if (low[t] > exp_max[t]) exp_max[t] = low[t];
      end
      churn_expect("first interval after 0", exp_last, exp_max, slack);
      start = resumed + length;
    end

    // COUNTER_CLEAR drops the running count and the figures, not the timer
    begin
      longint unsigned first = start;
      wait_until(first + 150);
      churn_batch(4);
      env.wait_idle();
      counter_clear(taken);
      for (int t = 0; t < 4; t++) begin
        exp_last[t] = 0;
        exp_max[t] = 0;
        slack[t] = 0;
      end
      churn_expect("after COUNTER_CLEAR mid-interval", exp_last, exp_max, slack);
      churn_batch(3);
      env.wait_idle();
      wait_until(first + length + 60);
      churn_count(taken + 1, first + length, low, high);
      intervals++;
      if (same(low, high)) exact++;
      for (int t = 0; t < 4; t++) begin
        exp_last[t] = low[t];
        exp_max[t] = low[t];
        slack[t] = high[t] - low[t];
      end
      churn_expect("end of the interval with the clear", exp_last, exp_max, slack);
    end
    interval_write(0, taken);
    env.note($sformatf("%0d of %0d churn intervals had exact counts", exact, intervals));
    env.check(exact * 2 > intervals, $sformatf(
              "only %0d of %0d churn intervals had exact counts", exact, intervals));
    env.tel_check("after the churn run");
  endtask

  // ===========================================================================
  // Reset in mid-traffic and the first access after it
  // ===========================================================================

  // Reset value of a page word, prior or after INIT_DONE
  function bit [31:0] reset_value(bit [11:0] addr, bit init_done);
    if (addr >= hf_regs::CSR_TEL_LEVEL0 && page_mapped(addr) &&
        ((addr - hf_regs::CSR_TEL_LEVEL0) % hf_regs::TEL_LEVEL_STRIDE) == hf_regs::TEL_LOW_WATER)
      return model.pool[1 + (addr - hf_regs::CSR_TEL_LEVEL0) / hf_regs::TEL_LEVEL_STRIDE];
    if (init_done && addr >= hf_regs::CSR_TEL_LEVEL0 && page_mapped(addr) &&
        ((addr - hf_regs::CSR_TEL_LEVEL0) % hf_regs::TEL_LEVEL_STRIDE) == hf_regs::TEL_FREE)
      return model.pool[1 + (addr - hf_regs::CSR_TEL_LEVEL0) / hf_regs::TEL_LEVEL_STRIDE];
    return 0;
  endfunction

  // shadows 0: every word reads 0; 1: reset values prior INIT_DONE; 2: after
  task page_expect(int unsigned shadows, string what);
    for (int addr = 'h100; addr < 'h280; addr += 4) begin
      bit [31:0] value;
      bit [1:0] resp;
      longint unsigned t;
      bit [31:0] expected = shadows == 0 ? 0 : reset_value(12'(addr), shadows == 2);
      bfm.csr_read(12'(addr), value, resp, t);
      if (page_mapped(12'(addr))) begin
        env.check(resp == 0 && value == expected, $sformatf(
                  "%s: page word %h reads %h response %0d, expected %h", what, addr, value, resp,
                  expected));
      end else begin
        env.check(resp == 2'b10 && value == 0, $sformatf(
                  "%s: unmapped page word %h reads %h response %0d", what, addr, value, resp));
      end
    end
  endtask

  // Figures of a loaded block, so that a reset has something to clear
  task reset_load();
    hf_route_gen gen;
    hf_tel_page_t page;
    longint unsigned taken;
    interval_write(1, taken);
    env.setup_next_hops(32, 1);
    gen = new(0, 0, env.reduced);
    routes.delete();
    src.hot.delete();
    add_generated(gen, 120);
    void'(env.add(1, v4(99, 1, 0, 0), 33, 1));
    void'(env.modify(0, v4(77, 1, 0, 0), 16, 1));
    env.wait_idle();
    env.cycles(3 * hf_pkg::CHURN_STEP);
    barrier_snapshot(page);
    env.check(page.tables[0].routes != 0 && page.tables[0].churn_max != 0 &&
              page.tables[1].failed != 0 && page.cmd_done != 0, $sformatf(
              "figures before the reset: ROUTES %0d CHURN_MAX %0d FAILED %0d CMD_DONE %0d",
              page.tables[0].routes, page.tables[0].churn_max, page.tables[1].failed,
              page.cmd_done));
  endtask

  // Reset with transfers waiting; first is 0 for a page read, 1 for SNAPSHOT
  task reset_first(int unsigned first, bit traffic);
    bit [31:0] value;
    bit [1:0] resp;
    longint unsigned t;
    hf_route_gen gen;
    if (traffic) begin
      gen = new(0, 0, env.reduced);
      add_generated(gen, 200);
      env.cycles(200 + $urandom_range(600));
      env.note($sformatf("reset with %0d beats and %0d commands pending", bfm.beat_q.size(),
                         bfm.outstanding.size()));
    end
    env.drain_enabled = 0;
    @(negedge vif.clk);
    vif.rst_n = 0;
    model.reset();
    env.sb.reset();
    bfm.flush();
    bfm.idle_outputs();
    env.cycles(5);
    fork
      begin
        wait (vif.rst_n === 1'b1);
        while (vif.up_edges < 2) @(posedge vif.clk);
        if (first == 0) begin
          bfm.csr_read(level_addr(1, hf_regs::TEL_LOW_WATER), value, resp, t);
          env.check(resp == 0 && value == 0 && vif.up_edges == 4, $sformatf(
                    "first read after reset: LOW_WATER shadow %h response %0d, answered at R+%0d",
                    value, resp, vif.up_edges));
        end else begin
          bfm.csr_write(hf_regs::CSR_SNAPSHOT, 1, resp, 4'hf, 0, t);
          env.check(resp == 0 && vif.up_edges == 5, $sformatf(
                    "first SNAPSHOT after reset: response %0d at R+%0d", resp, vif.up_edges));
        end
      end
      begin
        @(negedge vif.clk);
        vif.rst_n = 1;
      end
    join
    page_expect(first, first == 0 ? "page after reset" : "snapshot in the first cycle");
    bfm.rd(hf_regs::CSR_CHURN_INTERVAL, value);
    env.check(value == 0, $sformatf("CHURN_INTERVAL reads %0d after reset", value));
    env.drain_enabled = 1;
    env.wait_init();
    env.set_table_cfg(0);
    bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL);
    snap(t);
    page_expect(2, "snapshot after INIT_DONE");
    env.tel_check("after reset and INIT_DONE");
  endtask

  task tel_reset();
    lookups_on();
    src.hold_after_reset = 0;
    env.bring_up();
    reset_load();
    reset_first(0, 1);
    reset_load();
    reset_first(1, 1);
    reset_first(0, 0);
    reset_load();
    env.tel_check("loaded again after the resets");
  endtask

  // ===========================================================================
  // Update latency over a modify run
  // ===========================================================================

  // FIFO_LEVEL samples taken during the run. The commands that had left the
  // command FIFO at one sample and had no record in the completion FIFO at a
  // later one were in the planner for the whole time between, so the larger
  // such gap is a latency that must have occurred.
  typedef struct {
    longint unsigned edge_taken;
    int unsigned cmd_level;
    int unsigned done;
  } level_sample_t;

  // Placement of a command into the command FIFO after its last beat, at most
  localparam int unsigned PLACE_SLACK = 8;

  task tel_latency_modify(int unsigned count);
    hf_route_t leaves[$];
    level_sample_t samples[$];
    hf_cmd run_cmds[$];
    longint unsigned taken;
    longint unsigned upper = 0;
    longint unsigned lower = 0;
    int unsigned first_cmd;
    bit finished = 0;
    bit [31:0] latency;
    lookups_on();
    src.key_mode  = KEYS_UNIFORM;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up();
    env.setup_next_hops(256, 0);
    for (int i = 0; i < 400; i++) begin
      hf_route_t r;
      r.table_id = 0;
      r.prefix   = v4(1 + i % 200, 10 + i / 200, $urandom_range(255), 0);
      r.length   = 24;
      if (model.present(0, 24, r.prefix)) continue;
      void'(env.add(0, r.prefix, 24, 1));
      leaves.push_back(r);
      hot(0, r.prefix, 24);
    end
    env.wait_idle();
    counter_clear(taken);
    first_cmd = model.cmds.size();
    fork
      begin
        modify_rate_run(leaves, count, count == 100000 ? "tel_latency_modify" :
                        "tel_latency_modify_short");
        finished = 1;
      end
      while (!finished) begin
        level_sample_t s;
        bit [31:0] value;
        bit [1:0] resp;
        longint unsigned t;
        env.cycles(32 + $urandom_range(32));
        bfm.csr_read(hf_regs::FIFO_LEVEL, value, resp, t);
        s.edge_taken = t - 1;
        s.cmd_level = hf_dpi_fifo_level_cmd(value);
        s.done = bfm.completions + hf_dpi_fifo_level_cpl(value);
        samples.push_back(s);
      end
    join
    for (int i = first_cmd; i < model.cmds.size(); i++) run_cmds.push_back(model.cmds[i]);

    // Largest time from a last beat to the pop of the completion
    foreach (run_cmds[i]) begin
      longint unsigned span = run_cmds[i].cpl_time - run_cmds[i].accept_time;
      if (span > upper) upper = span;
    end

    // Commands placed by each sample, counted in the run's own order
    begin
      int unsigned base_done = bfm.completions - run_cmds.size();
      int unsigned placed = 0;
      int left[$];
      foreach (samples[i]) begin
        while (placed < run_cmds.size() && run_cmds[placed].accept_time >= 0 &&
               run_cmds[placed].accept_time + PLACE_SLACK <= samples[i].edge_taken)
          placed++;
        left.push_back(int'(placed) - int'(samples[i].cmd_level));
      end
      // Earliest sample whose left count passes each later sample's done
      // count; the running maximum of left makes the search one pass
      begin
        int most = -1;
        int first_above = 0;
        int running[$];
        foreach (left[i]) begin
          if (left[i] > most) most = left[i];
          running.push_back(most);
        end
        foreach (samples[j]) begin
          int done_j = int'(samples[j].done) - int'(base_done);
          while (first_above < j && running[first_above] <= done_j) first_above++;
          if (first_above < j && running[first_above] > done_j &&
              samples[j].edge_taken > samples[first_above].edge_taken + 2) begin
            longint unsigned gap = samples[j].edge_taken - samples[first_above].edge_taken - 2;
            if (gap > lower) lower = gap;
          end
        end
      end
    end

    snap(taken);
    page_rd(table_addr(0, hf_regs::TEL_LATENCY_MAX), latency);
    $display("MEASURE tel_latency_max %0d cycles", latency);
    env.note($sformatf("LATENCY_MAX %0d, at least %0d from %0d FIFO_LEVEL samples, at most %0d",
                       latency, lower, samples.size(), upper));
    env.check(lower != 0, "no FIFO_LEVEL sample pair bounds a latency from below");
    env.check(latency >= lower && latency <= upper, $sformatf(
              "LATENCY_MAX %0d outside %0d to %0d", latency, lower, upper));
    env.tel_check("after the modify run");
  endtask

endclass
