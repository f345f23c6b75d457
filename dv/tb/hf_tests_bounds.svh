// =============================================================================
// hf_tests_bounds.svh : Hammered heads, sweep reports and repairs in flight
// =============================================================================

class hf_tests_bounds extends hf_tests;

  // Timing budget of a /24 insert with hammered banks
  localparam longint unsigned INSERT24_HAMMERED_LIMIT = 1200;

  // Worst lookup pattern of the port: one idle slot in every 128 cycles
  localparam longint unsigned IDLE_PERIOD = 128;

  // Simulation time of a clock edge, for the stamps of the access monitor
  longint unsigned time_base;
  longint unsigned cycle_base;
  longint unsigned period;

  function new(hf_env env);
    super.new(env);
  endfunction

  task run_bounds(string name, output bit found);
    found = 1;
    case (name)
      "hammer_insert24_behind_range": hammer_insert24_behind_range();
      "sweep_report_bound": sweep_report_bound();
      "sweep_scrub_in_flight": sweep_scrub_in_flight();
      default: found = 0;
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task calibrate_clock();
    @(posedge vif.clk);
    time_base  = $time;
    cycle_base = vif.cycle;
    @(posedge vif.clk);
    period = $time - time_base;
  endtask

  function longint unsigned cycle_of(longint unsigned at);
    return cycle_base + (at - time_base) / period;
  endfunction

  task wait_until(longint unsigned cycle);
    while (vif.cycle < cycle) @(posedge vif.clk);
  endtask

  // Cycle of the first access of a row at or after a cycle, or 0
  function longint unsigned first_access(hf_mem_backdoor_pkg::access_t seen[$],
                                         longint unsigned from, int row, bit write);
    foreach (seen[i]) begin
      if (cycle_of(seen[i].at) >= from && (row < 0 || seen[i].row == row) && seen[i].write == write)
        return cycle_of(seen[i].at);
    end
    return 0;
  endfunction

  function hf_mem_backdoor_pkg::word_t word16(int unsigned bank, int unsigned row);
    return hf_mem_backdoor_pkg::peek(hf_pkg::ARR_ENT_L16, bank, row);
  endfunction

  task wait_word(int unsigned bank, int unsigned row, hf_mem_backdoor_pkg::word_t good,
                 int unsigned limit, string what);
    int unsigned waited = 0;
    while (word16(
        bank, row
    ) != good && waited < limit) begin
      @(posedge vif.clk);
      waited++;
    end
    env.check(word16(bank, row) == good, $sformatf(
              "%s: level-16 bank %0d row %0d not corrected %0d cycles on", what, bank, row, waited
              ));
  endtask

  // ===========================================================================
  // Hammered /24 insert behind the range reads of a /1
  // ===========================================================================

  // Every lookup reads the level-16 word of 10.68/14, in bank 1. The insert
  // splits under 10.70/16 in that word, and the /1 behind it in the same burst
  // reads 1,024 rows of the bank in each pass. Planner reads rank above queued
  // operations, so the insert's read-modify-write can lose every idle slot of
  // the bank to them.
  task hammer_insert24_behind_range();
    bit [63:0] insert = v4(10, 70, 5, 0);
    bit [63:0] range = v4(128, 0, 0, 0);
    int unsigned bank;
    int unsigned row;
    int unsigned range_bank;
    int unsigned range_first;
    int unsigned range_last;
    hf_cmd target;
    hf_cmd change;
    hf_mem_backdoor_pkg::access_t seen[$];
    longint unsigned done_at = 0;
    longint unsigned written_at = 0;
    longint unsigned first_read = 0;
    longint unsigned last_read = 0;
    int unsigned reads_before = 0;
    longint unsigned taken;
    longint unsigned cap = 600_000;
    lookups_on();
    src.uniform_pct = 0;
    src.idle_mode   = IDLE_MINIMUM;
    env.bring_up();
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.setup_next_hops(32, 0);
    src.hot.delete();
    hot(0, v4(10, 68, 0, 0), 14);
    env.run(env.add(0, v4(10, 69, 0, 0), 16, 1));
    env.run(env.add(0, v4(10, 70, 0, 0), 16, 2));
    env.wait_idle();
    env.check(!model.chunk_live(0, 1, insert), "10.70.5/24 has a level-24 chunk already");

    // Rows of the /1 in the hammered bank, and the insert's word
    model.place16(0, insert[63:48], bank, row);
    model.place16(0, range[63:48], range_bank, range_first);
    model.place16(0, 16'hffff, range_bank, range_last);
    env.note($sformatf(
             "insert word in level-16 bank %0d row %0d, /1 range rows %0d to %0d of every bank",
             bank,
             row,
             range_first,
             range_last
             ));
    calibrate_clock();
    hf_mem_backdoor_pkg::watch(hf_pkg::ARR_ENT_L16, bank, 1);

    // Both commands in one burst, right after an idle slot
    env.drain_enabled = 0;
    env.check(vif.irq !== 1'b1, "interrupt raised before the timed insert");
    bfm.min_burst_beats = 8;
    bfm.max_burst_beats = 8;
    begin
      longint unsigned seen_idle = src.last_idle;
      while (src.last_idle == seen_idle) @(posedge vif.clk);
    end
    target = env.add(0, insert, 24, 3);
    expect_status(target, hf_regs::S_OK, "timed /24 insert");
    change = env.add(0, range, 1, 4);
    expect_status(change, hf_regs::S_OK, "/1 add");
    while (target.accept_time < 0) @(posedge vif.clk);
    while (vif.irq !== 1'b1 && vif.cycle < target.accept_time + cap) @(posedge vif.clk);
    if (vif.irq === 1'b1) done_at = vif.cycle;
    env.check(done_at != 0, $sformatf("no completion within %0d cycles of the insert", cap));
    taken = done_at != 0 ? done_at - target.accept_time : cap;

    // Trace of the hammered bank up to the insert's write
    hf_mem_backdoor_pkg::take_accesses(hf_pkg::ARR_ENT_L16, bank, seen);
    hf_mem_backdoor_pkg::watch(hf_pkg::ARR_ENT_L16, bank, 0);
    written_at = first_access(seen, target.accept_time, row, 1);
    foreach (seen[i]) begin
      longint unsigned at = cycle_of(seen[i].at);
      if (at < target.accept_time || seen[i].write) continue;
      if (written_at != 0 && at >= written_at) break;
      if (seen[i].row < range_first || seen[i].row > range_last) continue;
      if (first_read == 0) first_read = at;
      last_read = at;
      reads_before++;
    end
    env.note(
        $sformatf(
        "insert accepted at cycle %0d, /1 accepted at %0d", target.accept_time, change.accept_time
        ));
    env.note($sformatf(
             "%0d reads of /1 rows in bank %0d from cycle %0d to %0d, before the insert's write",
             reads_before,
             bank,
             first_read,
             last_read
             ));
    env.note(
        $sformatf(
        "insert's level-16 write at cycle %0d, completion interrupt at %0d", written_at, done_at));
    if (first_read == 0 || (written_at != 0 && first_read > written_at))
      env.note("the /1 offered no read of the bank before the insert's write");
    $display("MEASURE insert24_behind_range %0d cycles", taken);
    env.check(
        taken <= INSERT24_HAMMERED_LIMIT, $sformatf(
        "hammered /24 insert behind a /1 took %0d cycles, limit %0d", taken, INSERT24_HAMMERED_LIMIT
        ));

    // The rest of the /1 under uniform keys
    src.key_mode = KEYS_UNIFORM;
    env.drain_enabled = 1;
    bfm.min_burst_beats = 4;
    bfm.max_burst_beats = 32;
    env.run(target);
    env.run(change);
    env.wait_idle();
    check_path(0, insert, 1);
    check_path(0, v4(200, 1, 0, 0), 0);
  endtask

  // ===========================================================================
  // Report of a swept word with an upset, with the header rewrites held back
  // ===========================================================================

  // Level-24 chunks under 448 inheriting level-16 pivots, and lookups through
  // the chunks of one header bank only, so that every rewrite of a header in
  // that bank waits for an idle slot and the level-24 queue fills. The sweep's
  // words then wait for the planner, and the report of an upset word swept in
  // that time must still reach the log within the bound after its read.
  task sweep_report_bound();
    int unsigned parents = 448;
    int unsigned count[8] = '{default: 0};
    int unsigned chunk[$];
    bit [15:0] index[$];
    bit used_word[bit [13:0]];
    int unsigned header_bank = 0;
    longint unsigned worst = 0;
    string late[$];
    hf_cmd c[$];
    lookups_on();
    src.uniform_pct = 0;
    src.idle_mode   = IDLE_MINIMUM;
    env.bring_up();
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.setup_next_hops(32, 0);
    env.run(env.add(0, 0, 0, 1));

    // One /24 under each parent, so each parent is an inheriting pivot
    for (int i = 0; i < parents; i++) begin
      bit [15:0] parent = 16'h0b00 + 16'(i * 97);
      index.push_back(parent);
      used_word[parent[15:2]] = 1;
      void'(env.add(0, {parent, 8'(2 + i % 200), 40'd0}, 24, 2 + i % 30));
      if (bfm.beat_q.size() > 2000) env.cycles(400);
    end
    env.wait_idle();
    foreach (index[i]) c.push_back(env.readback(hf_regs::ARR_ENT[0], index[i], 0));
    env.wait_idle();
    foreach (c[i]) begin
      env.check(c[i].cpl_hi[21], $sformatf("level-16 entry %h is no pivot", index[i]));
      chunk.push_back(c[i].cpl_hi[14:0]);
      count[c[i].cpl_hi[2:0]]++;
    end
    foreach (count[b]) if (count[b] > count[header_bank]) header_bank = b;

    // Every lookup passes through a chunk whose header sits in that bank
    src.hot.delete();
    foreach (chunk[i]) if (chunk[i] % 8 == header_bank) hot(0, {index[i], 48'd0}, 16);
    env.note($sformatf(
             "%0d of %0d chunks have their header in bank %0d, which lookups hammer",
             count[header_bank],
             parents,
             header_bank
             ));
    calibrate_clock();

    for (int round = 0; round < 4; round++) begin
      bit [15:0] upset_index = index[parents*(2*round+1)/8] + 16'd48;
      int unsigned bank;
      int unsigned row;
      hf_mem_backdoor_pkg::word_t original;
      hf_mem_backdoor_pkg::access_t seen[$];
      longint unsigned read_at;
      longint unsigned logged_at = 0;
      longint unsigned delay;
      hf_cmd change;
      string what = $sformatf("round %0d", round);
      env.check(!used_word.exists(upset_index[15:2]), {what, ": upset word holds a pivot"});
      model.place16(0, upset_index, bank, row);
      clear_errors();
      original = word16(bank, row);
      hf_mem_backdoor_pkg::flip(hf_pkg::ARR_ENT_L16, bank, row, (round * 23 + 5) % 88);
      model.error_logged(hf_pkg::ARR_ENT_L16, bank, row, 0);
      hf_mem_backdoor_pkg::watch(hf_pkg::ARR_ENT_L16, bank, 1);

      // The log's first record raises the only enabled cause
      env.drain_enabled = 0;
      bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_ERRLOG);
      env.check(vif.irq !== 1'b1, {what, ": error interrupt raised before the sweep"});
      change = env.modify(0, 0, 0, 5 + round);
      while (change.accept_time < 0) @(posedge vif.clk);
      while (vif.irq !== 1'b1 && vif.cycle < change.accept_time + 200_000) @(posedge vif.clk);
      if (vif.irq === 1'b1) logged_at = vif.cycle;
      bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL);
      env.drain_enabled = 1;
      env.run(change);
      hf_mem_backdoor_pkg::take_accesses(hf_pkg::ARR_ENT_L16, bank, seen);
      hf_mem_backdoor_pkg::watch(hf_pkg::ARR_ENT_L16, bank, 0);

      // The sweep is the only reader of the word
      read_at = first_access(seen, change.accept_time, row, 0);
      env.check(read_at != 0, {what, ": no read of the upset word during the /0 change"});
      env.check(logged_at != 0, {what, ": the upset was never logged"});
      delay = (logged_at > read_at && read_at != 0) ? logged_at - read_at : 0;
      env.note($sformatf(
               "%s: bank %0d row %0d read at cycle %0d, error interrupt at %0d, %0d cycles, /0 done at %0d",
               what,
               bank,
               row,
               read_at,
               logged_at,
               delay,
               change.cpl_time
               ));
      if (delay > worst) worst = delay;
      if (read_at != 0 && logged_at > model.report_deadline(read_at)) begin
        late.push_back($sformatf(
                       "%s: report logged %0d cycles after the sweep's read, bound %0d",
                       what,
                       delay,
                       model.REPORT_BOUND
                       ));
      end
      wait_word(bank, row, original, 20000, what);
      env.cycles(300);
      expect_errlog({what, ", after the /0 change"});
    end
    src.hot.delete();
    src.key_mode = KEYS_UNIFORM;
    env.check_pools();

    // Late reports are failed only here, because Verilator stops at the first
    // failed check and every round should give its figure
    env.note($sformatf("%0d of 4 reports later than the bound", late.size()));
    $display("MEASURE sweep_report_delay %0d cycles", worst);
    foreach (late[i]) env.check(0, late[i]);
  endtask

  // ===========================================================================
  // Scrub repair in flight when a level-16 sweep starts
  // ===========================================================================

  // Word 0 of table 0 is the first the sweep reads in bank 0, and no lookup
  // reads bank 0 or bank 5 but a probe after each upset. The probe's report
  // queues a repair whose read and write are seen by the access monitor, and
  // the sweep's start is its first read of bank 5. Each round moves the probe
  // against the /0 change, from the delays of the rounds before, until the
  // sweep starts between the repair's read and its write.
  task sweep_scrub_in_flight();
    bit [63:0] probe = v4(0, 1, 0, 0);
    int unsigned bank;
    int unsigned row;
    int unsigned free_bank = 5;
    hf_mem_backdoor_pkg::word_t original;
    longint sweep_lead = 40;
    longint repair_lead = 16;
    longint push_latency = 6;
    int unsigned hit_round = 0;
    bit hit = 0;
    lookups_on();
    src.uniform_pct = 0;
    src.idle_mode   = IDLE_MINIMUM;
    env.bring_up();
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.setup_next_hops(16, 0);
    env.run(env.add(0, 0, 0, 1));
    env.run(env.add(0, probe, 16, 2));
    env.run(env.add(0, v4(10, 73, 0, 0), 16, 3));
    src.hot.delete();
    hot(0, v4(10, 72, 0, 0), 14);
    hot(0, v4(10, 76, 0, 0), 14);
    hot(0, v4(10, 80, 0, 0), 14);
    env.wait_idle();
    model.place16(0, probe[63:48], bank, row);
    original = word16(bank, row);
    src.probe_table = 0;
    src.probe_key = {probe, 64'd0};
    calibrate_clock();

    for (int round = 0; round < 24 && !hit; round++) begin
      longint gap = sweep_lead - repair_lead - 1 - round % 3;
      longint push_at;
      longint probe_at;
      longint shift;
      hf_cmd change;
      hf_mem_backdoor_pkg::access_t seen[$];
      hf_mem_backdoor_pkg::access_t swept[$];
      longint unsigned probed_at;
      longint unsigned read_at;
      longint unsigned written_at;
      longint unsigned sweep_at;
      bit probe_seen = 0;
      string what = $sformatf("round %0d", round);
      clear_errors();

      // Push and probe edges, clear of the hammer pattern's idle slot
      push_at  = 0;
      probe_at = push_latency + gap;
      shift    = longint'(vif.cycle) + 8 - (probe_at < 0 ? probe_at : 0);
      push_at += shift;
      probe_at += shift;
      while ((probe_at - longint'(src.last_idle)) % IDLE_PERIOD inside {[IDLE_PERIOD - 4 :
                                                                         IDLE_PERIOD - 1], 0, 1}) begin
        push_at++;
        probe_at++;
      end
      hf_mem_backdoor_pkg::watch(hf_pkg::ARR_ENT_L16, bank, 1);
      hf_mem_backdoor_pkg::watch(hf_pkg::ARR_ENT_L16, free_bank, 1);
      fork
        begin
          wait_until(push_at);
          change = env.modify(0, 0, 0, 4 + round % 8);
        end
        begin
          wait_until(probe_at - 2);
          hf_mem_backdoor_pkg::flip(hf_pkg::ARR_ENT_L16, bank, row, 22 + round % 22);
          model.error_logged(hf_pkg::ARR_ENT_L16, bank, row, 0);
          src.probe_at = probe_at;
          wait_until(probe_at);
          probe_seen = vif.lookup_valid === 1'b1 && vif.lookup_key[127:64] == probe;
        end
      join
      env.run(change);
      wait_word(bank, row, original, 20000, what);
      hf_mem_backdoor_pkg::take_accesses(hf_pkg::ARR_ENT_L16, bank, seen);
      hf_mem_backdoor_pkg::take_accesses(hf_pkg::ARR_ENT_L16, free_bank, swept);
      hf_mem_backdoor_pkg::watch(hf_pkg::ARR_ENT_L16, bank, 0);
      hf_mem_backdoor_pkg::watch(hf_pkg::ARR_ENT_L16, free_bank, 0);
      env.check(probe_seen, {what, ": probe lookup not presented"});

      // Probe read, then the repair's read and write, against the sweep's start
      probed_at = first_access(seen, probe_at, row, 0);
      read_at = probed_at != 0 ? first_access(seen, probed_at + 1, row, 0) : 0;
      written_at = read_at != 0 ? first_access(seen, read_at + 1, row, 1) : 0;
      sweep_at = first_access(swept, change.accept_time, -1, 0);
      push_latency = change.accept_time - push_at;
      env.check(sweep_at != 0, {what, ": no sweep read of the free bank"});
      env.check(written_at != 0, {what, ": no write of the upset word"});
      env.note($sformatf(
               "%s: /0 accepted at %0d, sweep from %0d; probe at %0d read at %0d, repair read at %0d, write at %0d",
               what,
               change.accept_time,
               sweep_at,
               probe_at,
               probed_at,
               read_at,
               written_at
               ));
      if (sweep_at != 0) sweep_lead = sweep_at - change.accept_time;
      if (read_at != 0 && read_at < sweep_at) repair_lead = read_at - probe_at;
      hit = read_at != 0 && read_at < sweep_at && sweep_at < written_at;

      // In the window the sweep leaves the repair's bank alone until its write
      if (hit) begin
        hit_round = round;
        foreach (seen[i]) begin
          longint unsigned at = cycle_of(seen[i].at);
          if (at > read_at && at < written_at)
            env.check(0, $sformatf(
                      "%s: bank %0d row %0d accessed at cycle %0d, inside the repair",
                      what,
                      bank,
                      seen[i].row,
                      at
                      ));
        end
      end
      env.cycles(300);
      expect_errlog({what, ", after the /0 change"});
    end
    if (hit) env.note($sformatf("window hit in round %0d", hit_round));
    env.check(hit, "no round started the sweep between the repair's read and write");
    env.check(word16(bank, row) == original, "upset word not corrected at the end");
    check_path(0, probe, 0);
  endtask

endclass
