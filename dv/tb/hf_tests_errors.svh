// =============================================================================
// hf_tests_errors.svh : Error log tests of queued repairs and sources
// =============================================================================

class hf_tests_errors extends hf_tests;

  function new(hf_env env);
    super.new(env);
  endfunction

  // found is 0 for a name that this file does not hold
  task run_errors(string name, output bit found);
    found = 1;
    case (name)
      "errlog_queued_rewrite": errlog_queued_rewrite();
      "errlog_double_sources": errlog_double_sources();
      "sweep_upsets_together": sweep_upsets_together();
      default: found = 0;
    endcase
  endtask

  function hf_mem_backdoor_pkg::word_t word16(int unsigned bank, int unsigned row);
    return hf_mem_backdoor_pkg::peek(hf_pkg::ARR_ENT_L16, bank, row);
  endfunction

  // ===========================================================================
  // New upset of a rewritten word behind a queued repair
  // ===========================================================================

  // A single-bit upset of the hammered level-16 word at a random point of a
  // modify that rewrites it. When the command's write removes the upset before
  // the scrubber's repair write, the repair is still queued, and a second
  // upset of another bit is flipped in the cycle after the command's write.
  // Both upsets are distinct errors and each must be logged and counted once.
  task errlog_queued_rewrite();
    int unsigned bank;
    int unsigned row;
    bit found;
    hf_cmd c;
    int unsigned behind_repair = 0;
    lookups_on();
    hot_word_setup(bank, row, found);
    if (!found) return;
    for (int round = 0; round < 64 && (round < 16 || behind_repair < 4); round++) begin
      int unsigned delay = $urandom_range(300);
      int unsigned first_bit = $urandom_range(87);
      int unsigned second_bit = (first_bit + 1 + $urandom_range(86)) % 88;
      hf_mem_backdoor_pkg::word_t clean;
      hf_mem_backdoor_pkg::word_t upset;
      hf_mem_backdoor_pkg::word_t rewritten;
      longint unsigned upset_at;
      int unsigned waited = 0;
      bit raced;
      string what;
      clear_errors();
      c = env.modify(0, v4(10, 69, 0, 0), 16, 4 + round % 8);
      env.cycles(delay);

      // First upset, seen by the next lookup unless a write lands first
      clean = word16(bank, row);
      hf_mem_backdoor_pkg::flip(hf_pkg::ARR_ENT_L16, bank, row, first_bit);
      upset = word16(bank, row);
      upset_at = vif.cycle;
      @(posedge vif.clk);
      raced = word16(bank, row) != upset;
      if (!raced) model.error_logged(hf_pkg::ARR_ENT_L16, bank, row, 0);
      while (word16(
          bank, row
      ) == upset && waited < 3000) begin
        @(posedge vif.clk);
        waited++;
      end
      rewritten = word16(bank, row);
      env.check(rewritten != upset, $sformatf(
                "round %0d: word not written within 3000 cycles of its upset", round));

      // The command's write came first when the word differs from its clean value
      if (!raced && rewritten != upset && rewritten != clean) begin
        behind_repair++;
        hf_mem_backdoor_pkg::flip(hf_pkg::ARR_ENT_L16, bank, row, second_bit);
        model.error_logged(hf_pkg::ARR_ENT_L16, bank, row, 0);
        env.note($sformatf(
                 "round %0d: upset at cycle %0d, command write at %0d, second upset at %0d",
                 round,
                 upset_at,
                 vif.cycle - 1,
                 vif.cycle
                 ));
        waited = 0;
        while (word16(
            bank, row
        ) != rewritten && waited < 3000) begin
          @(posedge vif.clk);
          waited++;
        end
        env.check(word16(bank, row) == rewritten, $sformatf(
                  "round %0d: second upset not repaired within 3000 cycles", round));
        what = $sformatf("round %0d, a second upset after the command rewrote the word", round);
      end else begin
        what = $sformatf("round %0d, the repair before the command's write", round);
      end
      env.run(c);
      env.cycles(300);
      expect_errlog(what);
    end
    env.note($sformatf("%0d rounds had a second upset behind a queued repair", behind_repair));
    env.check(behind_repair != 0, "no round had the command's write before the repair");
    check_path(0, v4(10, 70, 20, 0), 1);
  endtask

  // ===========================================================================
  // Double-bit records of a command read and of a read-modify-write
  // ===========================================================================

  // Head record of the log, checked against one word, without popping it
  task head_source(hf_pkg::hf_array_e array, int unsigned bank, int unsigned row, bit double,
                   string what, output int unsigned source);
    bit [31:0] lo;
    bfm.rd(hf_regs::ERRLOG_LO, lo);
    source = hf_dpi_errlog_source(lo);
    env.check(
        (lo & hf_regs::ERRLOG_VALID) != 0 &&
              ((lo & hf_regs::ERRLOG_DOUBLE) != 0) == double &&
              hf_dpi_errlog_array(
        lo) == array && hf_dpi_errlog_bank(lo) == bank && hf_dpi_errlog_row(lo) == row, $sformatf(
        "ERRLOG_LO %h %s, expected a record of array %h bank %0d row %0d",
        lo,
        what,
        array,
        bank,
        row
        ));
  endtask

  function void poison16(int unsigned table_id, bit [15:0] index);
    model.poisoned16[{2'(table_id), 14'(index>>2)}]   = 1;
    env.sb.poison_time[{2'(table_id), 14'(index>>2)}] = vif.cycle;
  endfunction

  // Lookups only hammer level-16 words that the commands do not use, so the
  // first read of an upset word is a command read or a read-modify-write
  task errlog_double_sources();
    bit [63:0] probe = v4(10, 200, 0, 0);
    int unsigned bank;
    int unsigned row;
    int unsigned source;
    int unsigned sources[4] = '{0, 0, 0, 0};
    bit found;
    hf_cmd c;
    lookups_on();
    src.uniform_pct = 0;
    src.idle_mode   = IDLE_MINIMUM;
    env.bring_up();
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.setup_next_hops(16, 0);
    src.hot.delete();
    hot(0, v4(11, 200, 0, 0), 16);

    // A walk through a double-bit word that no lookup reads
    env.run(env.add(0, probe, 16, 1));
    c = env.readback(hf_regs::ARR_ENT[0], probe[63:48], 0);
    expect_readback(c, "entry of 10.200/16");
    find_level16_word(0, probe[63:48], c.cpl_hi[21:0], bank, row, found);
    env.check(found, "level-16 word of 10.200/16 not found through the backdoor");
    if (!found) return;
    clear_errors();
    env.cycles(200);
    hf_mem_backdoor_pkg::flip2(hf_pkg::ARR_ENT_L16, bank, row, 22 * (probe[49:48]) + 2,
                               22 * (probe[49:48]) + 11);
    poison16(0, probe[63:48]);
    model.error_logged(hf_pkg::ARR_ENT_L16, bank, row, 1);
    expect_status(env.add(0, v4(10, 200, 7, 0), 24, 2), hf_regs::S_ECC_ERROR,
                  "add below the double-bit word");
    env.wait_idle();
    env.cycles(300);
    head_source(hf_pkg::ARR_ENT_L16, bank, row, 1, "after a walk through the word", source);
    env.check(source == hf_pkg::SRC_PLANNER, $sformatf(
              "record source %0d after a walk through the word, expected %0d (command read)",
              source,
              hf_pkg::SRC_PLANNER
              ));
    expect_errlog("after a walk through a double-bit word");

    // Modifies of /16 routes in fresh words, each with a double-bit upset in
    // the lane beside the route's at a random point, so that some upsets fall
    // between the command's read and its write. The lane is not written by the
    // modify, so its bits show whether the write came from a read before the
    // upset.
    for (
        int round = 0; round < 48 && (round < 8 || sources[hf_pkg::SRC_UPDATE] == 0); round++
    ) begin
      bit [63:0] prefix = v4(10, 4 * round + 1, 0, 0);
      bit [63:0] beside = v4(10, 4 * round + 2, 0, 0);
      int unsigned old_nh = 1 + round % 8;
      int unsigned delay = $urandom_range(600);
      int unsigned waited = 0;
      hf_mem_backdoor_pkg::word_t original;
      hf_mem_backdoor_pkg::word_t upset_bits;
      bit written_first = 0;
      bit failing;
      string what = $sformatf("round %0d, double-bit upset %0d cycles into a modify", round, delay);
      src.hot.delete();
      hot(0, v4(11, 4 * round + 1, 0, 0), 16);
      env.run(env.add(0, prefix, 16, old_nh));
      c = env.readback(hf_regs::ARR_ENT[0], prefix[63:48], 0);
      expect_readback(c, "entry of the modified /16");
      find_level16_word(0, prefix[63:48], c.cpl_hi[21:0], bank, row, found);
      env.check(found, $sformatf("level-16 word of %h not found through the backdoor", prefix));
      if (!found) return;
      env.wait_idle();
      clear_errors();

      // The modify's write either lands before the upset, or reads it
      original = word16(bank, row);
      c = env.modify(0, prefix, 16, 9 + round % 8);
      c.ecc_any_status = 1;
      while (waited < delay && !written_first) begin
        @(posedge vif.clk);
        waited++;
        written_first = word16(bank, row) != original;
      end
      upset_bits = 0;
      upset_bits[22*beside[49:48]+3] = 1;
      upset_bits[22*beside[49:48]+16] = 1;
      hf_mem_backdoor_pkg::poke(hf_pkg::ARR_ENT_L16, bank, row, word16(bank, row) ^ upset_bits);
      poison16(0, prefix[63:48]);
      env.wait_idle();
      failing = (word16(bank, row) & upset_bits) == (~original & upset_bits);

      // A write from a read before the upset removed it unseen
      if (!written_first && !failing) begin
        model.poisoned16.delete({2'd0, 14'(prefix[63:50])});
        env.sb.poison_time.delete({2'd0, 14'(prefix[63:50])});
      end
      if (!written_first && failing) model.error_logged(hf_pkg::ARR_ENT_L16, bank, row, 1);

      // A modify that met the upset in its walk fails, and the route keeps its next hop
      if (hf_dpi_cpl_status(c.cpl_lo) == hf_regs::S_ECC_ERROR) begin
        env.check(!written_first && failing, {what, ": ECC_ERROR without an upset read"});
        model.set_route(0, 16, prefix, 1, old_nh);
      end
      env.cycles(300);
      if (!written_first && failing) begin
        head_source(hf_pkg::ARR_ENT_L16, bank, row, 1, what, source);
        env.check(
            source == hf_pkg::SRC_PLANNER || source == hf_pkg::SRC_UPDATE, $sformatf(
            "%s: record source %0d, expected a command read or a read-modify-write", what, source));
        sources[source]++;
        env.note($sformatf(
                 "%s: logged by source %0d, status %s",
                 what,
                 source,
                 hf_regs::status_name(
                     hf_dpi_cpl_status(c.cpl_lo)
                 )
                 ));
      end
      expect_errlog(what);

      // Lookups through both lanes return ERROR while the word fails
      hot(0, prefix, 16);
      hot(0, beside, 16);
      env.cycles(600);
    end
    env.note($sformatf(
             "double-bit records: %0d from command reads, %0d from read-modify-writes",
             sources[hf_pkg::SRC_PLANNER],
             sources[hf_pkg::SRC_UPDATE]
             ));
    env.check(sources[hf_pkg::SRC_UPDATE] != 0, "no upset was found by a read-modify-write");
  endtask

  // ===========================================================================
  // Upsets that the level-16 sweep finds together
  // ===========================================================================

  // Single-bit upsets in two rows of every level-16 bank of table 0, with
  // random lookups in table 1 only, so that no lookup reads them. The sweep of
  // a /0 add finds several in one cycle and the rest within one round of the
  // scrubber's arbiter, so most must be read again before they can be
  // reported. Each upset is logged and counted once.
  task sweep_upsets_together();
    int unsigned upsets = 0;
    lookups_on(4'b0010);
    src.hot.delete();
    env.bring_up();
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.setup_next_hops(16, 0);
    clear_errors();
    env.cycles(200);

    for (int unsigned row = 200; row < 202; row++) begin
      for (int unsigned bank = 0; bank < hf_pkg::NUM_BANKS; bank++) begin
        hf_mem_backdoor_pkg::flip(hf_pkg::ARR_ENT_L16, bank, row, 3 + 5 * bank + row % 2);
        model.error_logged(hf_pkg::ARR_ENT_L16, bank, row, 0);
        upsets++;
      end
    end
    expect_status(env.add(0, 0, 0, 1), hf_regs::S_OK, "default route over the upset words");
    env.wait_idle();
    env.cycles(300);
    expect_errlog($sformatf("after a sweep over %0d single-bit upsets", upsets));
  endtask

endclass
