// =============================================================================
// hf_tests_update.svh : Update-path stress behind chained and reclaimed chunks
// =============================================================================

class hf_tests_update extends hf_tests_hammer;

  // Error records and counters read after one round
  typedef struct {
    bit [31:0]   records[$];
    int unsigned single;
    int unsigned double;
    int unsigned lost;
  } hf_error_round_t;

  // Command FIFO depth and the cycles between polls of its level
  localparam int unsigned CMD_FIFO_DEPTH = 512;
  localparam int unsigned POLL_PERIOD = 48;

  // Window watch of the FIFO fill test
  bit          watch_on;
  int unsigned full_polls;
  int unsigned stalled_beats;
  int unsigned level_peak;

  function new(hf_env env);
    super.new(env);
  endfunction

  task run_update(string name, output bit found);
    found = 1;
    case (name)
      "chain_split_walks": chain_split_walks();
      "collapse_refill_tight": collapse_refill_tight();
      "fifo_fill_hammer": fifo_fill_hammer();
      "sweep_upset_rewrite": sweep_upset_rewrite();
      default: found = 0;
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Entries and headers along the key's path against the model
  task walk_check(int unsigned table_id, bit [63:0] key);
    hf_cmd entry;
    hf_cmd header;
    int unsigned chunk;
    entry = env.readback(hf_regs::ARR_ENT[0], key[63:48], table_id);
    expect_readback(entry, $sformatf("level-16 entry of %h", key));
    if (!entry.cpl_hi[21]) return;
    chunk = entry.cpl_hi[14:0];
    for (int level = 1; level < hf_pkg::NUM_LEVELS; level++) begin
      if (!model.chunk_live(table_id, level, key)) break;
      env.check(chunk < model.pool[level], $sformatf(
                "chunk %0d at level %0d on the path of %h lies outside the pool", chunk, level,
                key));
      header = readback_header(table_id, level, chunk, key);
      entry  = readback_entry(table_id, level, chunk, key);
      expect_readback(entry, $sformatf("level %0d entry on the path of %h", level, key));
      expect_readback(header, $sformatf("level %0d header on the path of %h", level, key));
      if (!entry.cpl_hi[21]) break;
      chunk = entry.cpl_hi[14:0];
    end
  endtask

  // Lookups hammer one random bank of every level, or run uniform with idle gaps
  task hammer_mode(bit on);
    if (on) begin
      for (int level = 0; level < 7; level++) src.hammer_bank[level] = 3'($urandom);
      src.key_mode  = KEYS_HAMMER;
      src.idle_mode = IDLE_MINIMUM;
    end else begin
      src.key_mode  = KEYS_MIXED;
      src.idle_mode = IDLE_RANDOM;
    end
  endtask

  function bit [63:0] v6(bit [15:0] second, bit [7:0] third, bit [7:0] fourth, bit [7:0] fifth,
                         bit [7:0] sixth);
    return {16'h2001, second, third, fourth, fifth, sixth};
  endfunction

  // ===========================================================================
  // Dependent walks through chunks that the previous command created
  // ===========================================================================

  // IPv6 group: a /64 that builds a chain of new chunks, a sibling /64 in the
  // new level-64 chunk, a /60 range in that chunk, a modify of the first /64,
  // a /56 and a /48 over the chain that rewrite the child headers, and a /64
  // under the new /48 entry, all in one burst
  task v6_chain_group(bit [63:0] base, ref bit [63:0] keys[$]);
    bit [63:0] deep = base | {48'd0, 8'($urandom), 8'($urandom)};
    bit [63:0] sibling = deep ^ 64'h1;
    bit [63:0] other48 = base ^ {40'd0, 8'h80, 16'd0};
    void'(env.add(1, deep, 64, env.any_nh()));
    void'(env.add(1, sibling, 64, env.any_nh()));
    void'(env.add(1, deep, 60, env.any_nh()));
    void'(env.modify(1, deep, 64, env.any_nh()));
    void'(env.add(1, deep, 56, env.any_nh()));
    void'(env.add(1, deep, 48, env.any_nh()));
    void'(env.add(1, other48 | 64'h77, 64, env.any_nh()));
    void'(env.add(1, deep, 44, env.any_nh()));
    keys.push_back(deep);
    keys.push_back(sibling);
    keys.push_back(other48 | 64'h77);
    track(1, deep, 48);
    track(1, other48, 48);
  endtask

  // IPv4 group under a /16 leaf: a /32 that splits two levels, a /28 and a
  // second /32 in the new level-32 chunk, a /24 and a /16 modify that rewrite
  // the new headers, and a readback of the level-16 pivot
  task v4_split_group(bit [63:0] leaf16, ref bit [63:0] keys[$]);
    bit [63:0] host = leaf16 | {16'd0, 8'($urandom), 8'($urandom), 32'd0};
    void'(env.add(0, host, 32, env.any_nh()));
    void'(env.add(0, host, 28, env.any_nh()));
    void'(env.add(0, host ^ {24'd0, 8'h21, 32'd0}, 32, env.any_nh()));
    void'(env.add(0, host, 24, env.any_nh()));
    void'(env.modify(0, leaf16, 16, env.any_nh()));
    void'(env.modify(0, host, 32, env.any_nh()));
    void'(env.readback(hf_regs::ARR_ENT[0], leaf16[63:48], 0));
    keys.push_back(host);
    keys.push_back(host ^ {24'd0, 8'h21, 32'd0});
    track(0, host, 24);
  endtask

  // Every route under the group's keys deleted in one burst, deepest first,
  // so chunk chains collapse behind each other
  task collapse_groups(bit [1:0] table_id, bit [63:0] keys[$], int unsigned top_length);
    int unsigned lengths[$];
    for (int length = 64; length > int'(top_length); length--) lengths.push_back(length);
    foreach (lengths[i]) begin
      foreach (keys[k]) begin
        if (model.present(table_id, lengths[i], keys[k]))
          void'(env.delete_route(table_id, keys[k], lengths[i]));
      end
    end
  endtask

  task chain_split_walks();
    bit [63:0] leaves16[$];
    int unsigned rounds = 24;
    void'($value$plusargs("ROUNDS=%d", rounds));
    lookups_on(4'b0011);
    src.uniform_pct = 20;
    stream_bursts();
    env.bring_up(4'b0010);
    env.setup_next_hops(96, 4);

    // Covers whose pushes reach the new chunks
    void'(env.add(1, {16'h2001, 48'd0}, 16, env.any_nh()));
    void'(env.add(1, {16'h2001, 16'h0db8, 32'd0}, 32, env.any_nh()));
    void'(env.add(0, 0, 0, env.any_nh()));
    for (int i = 0; i < 8; i++) begin
      bit [63:0] leaf = v4(10, 16 * i + $urandom_range(15), 0, 0);
      leaves16.push_back(leaf);
      void'(env.add(0, leaf, 16, env.any_nh()));
      track(0, leaf, 16);
    end
    env.wait_idle();

    for (int round = 0; round < rounds; round++) begin
      bit [63:0] keys4[$];
      bit [63:0] keys6[$];
      bit [63:0] base = v6(16'h0db8, 8'(round), 8'($urandom & 8'h7f), 0, 0);
      hammer_mode(round % 2 == 1);

      // Groups that build chains and walk them at once
      v6_chain_group(base, keys6);
      v4_split_group(leaves16[round % leaves16.size()], keys4);
      if ($urandom_range(1)) begin
        v6_chain_group(base ^ {32'd0, 8'h40, 24'd0}, keys6);
        void'(env.modify(1, {16'h2001, 16'h0db8, 32'd0}, 32, env.any_nh()));
      end
      env.wait_idle();
      foreach (keys6[k]) walk_check(1, keys6[k]);
      foreach (keys4[k]) walk_check(0, keys4[k]);

      // Collapse of the chains, then at once a chain built again in the
      // chunks just freed
      collapse_groups(1, keys6, 32);
      collapse_groups(0, keys4, 16);
      if (round % 3 != 2) begin
        keys6.delete();
        v6_chain_group(base ^ {40'd0, 8'h01, 16'd0}, keys6);
        env.wait_idle();
        foreach (keys6[k]) walk_check(1, keys6[k]);
        collapse_groups(1, keys6, 32);
      end
      env.wait_idle();
      if (round % 4 == 3) check_pools_spec();
      env.note($sformatf("round %0d done, %0d commands completed", round, bfm.completions));
    end
    hammer_mode(0);
    note_restarts("after the chained groups");
    check_pools_spec();
  endtask

  // ===========================================================================
  // Reclaimed chunks reused at once with the deep pools nearly full
  // ===========================================================================

  // Route of slot i: a /64 under its own /48 takes one level-56 and one
  // level-64 chunk, a /56 only the level-56 chunk
  function bit [63:0] slot_prefix(int unsigned slot);
    return {16'h2001, 16'h0db8, 8'h42, 8'(slot), 8'h5a, 8'h3c};
  endfunction

  task collapse_refill_tight();
    int unsigned slots = 240;
    int unsigned live_length[int unsigned];
    int unsigned free_slots[$];
    int unsigned rounds = 40;
    int unsigned no_space = 0;
    int unsigned reused = 0;
    void'($value$plusargs("ROUNDS=%d", rounds));
    lookups_on(4'b0010);
    src.uniform_pct = 10;
    stream_bursts();
    env.bring_up(4'b0010);
    env.setup_next_hops(64, 4);
    void'(env.add(1, {16'h2001, 16'h0db8, 8'h42, 24'd0}, 40, env.any_nh()));
    for (int s = 0; s < slots; s++) free_slots.push_back(s);
    free_slots.shuffle();

    // Fill until one chunk is left at level 56 or 64
    while (model.pool_free(5) > 1 && model.pool_free(6) > 1) begin
      int unsigned s = free_slots.pop_front();
      int unsigned length = $urandom_range(3) == 0 ? 56 : 64;
      void'(env.add(1, slot_prefix(s), length, env.any_nh()));
      live_length[s] = length;
      hot(1, slot_prefix(s), 48);
    end
    env.wait_idle();
    check_pools_spec();
    env.note($sformatf("pools filled, level 56 free %0d, level 64 free %0d", model.pool_free(5),
                       model.pool_free(6)));

    for (int round = 0; round < rounds; round++) begin
      int unsigned victims[$];
      int unsigned count = 1 + $urandom_range(5);
      hammer_mode(round % 3 == 2);

      foreach (live_length[s]) victims.push_back(s);
      victims.shuffle();

      // Every fourth burst starts with two adds, so the pool runs dry
      if (round % 4 == 1) begin
        for (int extra = 0; extra < 2; extra++) begin
          int unsigned new_slot = free_slots.pop_front();
          hf_cmd added = env.add(1, slot_prefix(new_slot), 64, env.any_nh());
          if (added.exp_status == hf_regs::S_OK) begin
            live_length[new_slot] = 64;
            hot(1, slot_prefix(new_slot), 48);
          end else begin
            expect_status(added, hf_regs::S_NO_SPACE, "add with the level-56 pool empty");
            free_slots.push_back(new_slot);
            no_space++;
          end
        end
      end

      // Deletes and adds in one burst, each add placed right behind a delete
      // or, now and then, ahead of it, where the model expects NO_SPACE
      for (int i = 0; i < count && i < victims.size(); i++) begin
        int unsigned old_slot = victims[i];
        int unsigned new_slot = free_slots.pop_front();
        int unsigned length = $urandom_range(3) == 0 ? 56 : 64;
        hf_cmd added;
        bit add_first = $urandom_range(7) == 0;
        if (add_first) added = env.add(1, slot_prefix(new_slot), length, env.any_nh());
        void'(env.delete_route(1, slot_prefix(old_slot), live_length[old_slot]));
        if (!add_first) added = env.add(1, slot_prefix(new_slot), length, env.any_nh());
        if ($urandom_range(1)) void'(env.modify(1, slot_prefix(new_slot), length, env.any_nh()));
        live_length.delete(old_slot);
        free_slots.push_back(old_slot);
        if (added.exp_status == hf_regs::S_OK) begin
          live_length[new_slot] = length;
          hot(1, slot_prefix(new_slot), 48);
          reused++;
        end else begin
          expect_status(added, hf_regs::S_NO_SPACE, "add ahead of the delete that frees a chunk");
          free_slots.push_back(new_slot);
          no_space++;
        end
      end
      if (round % 4 == 0) void'(env.readback(hf_regs::ARR_ENT[0], 16'h2001, 1));
      env.wait_idle();
      if (round % 5 == 4) begin
        int unsigned checked = 0;
        foreach (live_length[s]) begin
          if (checked++ < 4) walk_check(1, slot_prefix(s));
        end
        check_pools_spec();
      end
    end
    hammer_mode(0);
    env.note($sformatf("%0d adds took reclaimed chunks, %0d gave NO_SPACE", reused, no_space));
    env.check(reused > rounds, $sformatf("only %0d adds took reclaimed chunks", reused));
    env.check(no_space != 0, "no add found the level-56 pool empty");
    foreach (live_length[s]) walk_check(1, slot_prefix(s));
    check_pools_spec();
  endtask

  // ===========================================================================
  // Command FIFO filled behind a hammered range change
  // ===========================================================================

  task watch_window();
    fork
      while (watch_on) begin
        @(posedge vif.clk);
        if (vif.rst_n === 1'b1 && vif.cmd_wvalid === 1'b1 && vif.cmd_wready === 1'b0 &&
            vif.up_edges > 3)
          stalled_beats++;
      end
    join_none
  endtask

  task poll_fifo(int unsigned polls);
    bit [31:0] status;
    bit [31:0] level;
    repeat (polls) begin
      int unsigned depth;
      env.cycles(POLL_PERIOD);
      bfm.rd(hf_regs::STATUS, status);
      bfm.rd(hf_regs::FIFO_LEVEL, level);
      depth = hf_dpi_fifo_level_cmd(level);
      if (depth > level_peak) level_peak = depth;
      env.check(depth <= CMD_FIFO_DEPTH, $sformatf("command FIFO level %0d", depth));
      if (status & hf_regs::ST_CMD_FIFO_FULL) begin
        full_polls++;
        env.check(depth == CMD_FIFO_DEPTH, $sformatf("CMD_FIFO_FULL at FIFO level %0d", depth));
      end
    end
  endtask

  // Dense commands on one /16 whose level-16 word is in the hammered bank
  function void dense_command(bit [63:0] dense16, int unsigned spare);
    int unsigned pick = $urandom_range(99);
    int unsigned length = 17 + $urandom_range(15);
    bit [63:0] prefix = dense16 | {16'd0, 16'($urandom) & 16'hf0f0, 32'd0};
    if (pick < 70) void'(random_op(0, prefix, length));
    else if (pick < 80) void'(env.modify(0, dense16, 16, env.any_nh()));
    else if (pick < 88) void'(env.readback(hf_regs::ARR_ENT[0], dense16[63:48], 0));
    else if (pick < 95) void'(env.nh_write(spare, hf_regs::NH_FORWARD, $urandom_range(18'h3ffff)));
    else if (pick < 98) void'(env.barrier());
    else void'(env.add(0, dense16, 16, env.any_nh()));
  endfunction

  task fifo_fill_hammer();
    bit [2:0] bank16 = 3'($urandom);
    bit [63:0] dense16 = prefix16(10, $urandom_range(7), bank16, $urandom_range(3));
    bit [63:0] range6 = v4(4 * (16 + $urandom_range(20)), 0, 0, 0);
    int unsigned batches = 2;
    int unsigned behind = CMD_FIFO_DEPTH + 88;
    void'($value$plusargs("ROUNDS=%d", batches));
    lookups_on();
    src.uniform_pct = 10;
    env.bring_up();
    env.setup_next_hops(64, 2);
    void'(env.add(0, dense16, 16, env.any_nh()));
    for (int i = 0; i < 4; i++) void'(env.add(0, range6 | {8'd0, 8'(i), 48'd0}, 16, env.any_nh()));
    env.wait_idle();
    hot(0, dense16, 16);
    hot(0, range6, 6);

    // Bursts from one beat to 256, and write responses taken late now and then
    bfm.min_burst_beats = 1;
    bfm.max_burst_beats = 256;
    bfm.max_gap = 0;
    bfm.bready_pct = 60;
    watch_on = 1;
    watch_window();

    // The barriers among the dense commands do not hold the window, because
    // a telemetry check at each would keep the command FIFO from filling.
    // Each batch ends with a held barrier and its check instead.
    bfm.hold_at_barrier = 0;

    for (int batch = 0; batch < batches; batch++) begin
      hf_cmd head;
      int unsigned full_before = full_polls;
      int unsigned stalls = stalled_beats;

      // A /6 change at the head holds the planner on hammered range reads
      if (!model.present(0, 6, range6)) head = env.add(0, range6, 6, env.any_nh());
      else if ($urandom_range(1)) head = env.modify(0, range6, 6, env.any_nh());
      else head = env.delete_route(0, range6, 6);

      // The hammer is lifted once the FIFO has been full for a while, so the
      // rest of the batch drains at the unhammered rate
      hammer_mode(1);
      src.hammer_bank[0] = bank16;
      for (int i = 0; i < behind; i++) dense_command(dense16, 4000 + i % 64);
      for (int poll = 0; poll < 400 && full_polls == full_before; poll++) poll_fifo(1);
      poll_fifo(60);
      hammer_mode(0);
      env.wait_idle();
      bfm.hold_at_barrier = !hf_pkg::IS_FORMAL;
      env.run(env.barrier());
      bfm.hold_at_barrier = 0;
      env.check(full_polls > full_before, $sformatf(
                "batch %0d: CMD_FIFO_FULL never read with %0d commands behind a /6 change",
                batch, behind));
      env.check(stalled_beats > stalls, $sformatf(
                "batch %0d: cmd_wready_o never low with the command FIFO full", batch));
      env.note($sformatf("batch %0d: FIFO_LEVEL peaked at %0d, %0d polls full", batch, level_peak,
                         full_polls - full_before));
      walk_check(0, dense16 | {16'd0, 16'($urandom), 32'd0});
      level_peak = 0;
    end
    watch_on = 0;
    bfm.hold_at_barrier = !hf_pkg::IS_FORMAL;
    bfm.bready_pct = 100;
    default_bursts();
    hammer_mode(0);
    note_restarts("after the dense batches");
    check_pools_spec();
  endtask

  // ===========================================================================
  // Upsets in level-16 words swept by a /0 or /8 change and written behind it
  // ===========================================================================

  task error_round(output hf_error_round_t seen);
    bit [31:0] value;
    seen.records.delete();
    drain_records(seen.records);
    bfm.rd(hf_regs::ERR_SINGLE, value);
    seen.single = value;
    bfm.rd(hf_regs::ERR_DOUBLE, value);
    seen.double = value;
    bfm.rd(hf_regs::ERR_OVFL, value);
    seen.lost = value;
  endtask

  function bit [31:0] word16_id(int unsigned table_id, bit [15:0] index);
    int unsigned bank;
    int unsigned row;
    model.place16(table_id, index, bank, row);
    return {13'd0, 3'(bank), 16'(row)};
  endfunction

  task sweep_upset_rewrite();
    bit [31:0] double_words[$];
    bit [15:0] double_index[$];
    int unsigned rounds = 8;
    void'($value$plusargs("ROUNDS=%d", rounds));
    lookups_on();
    src.uniform_pct = 20;
    env.bring_up();
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.setup_next_hops(64, 0);
    void'(env.add(0, 0, 0, env.any_nh()));
    env.wait_idle();

    for (int round = 0; round < rounds; round++) begin
      bit [7:0] first = 8'(40 + 3 * round);
      bit [15:0] upset_index[$];
      bit [31:0] single_words[$];
      bit [31:0] allowed[$];
      bit double_round = round % 2 == 1;
      bit wide = round % 4 >= 2;
      hf_error_round_t seen;
      hf_cmd change;
      hammer_mode(0);

      // Routes in three level-16 words of the /8, one of them split below.
      // Only the first word is read by hot keys, so the sweep or a walk
      // finds the upsets of the other two.
      for (int w = 0; w < 3; w++) begin
        bit [15:0] index = {first, 3'(w), 3'($urandom), 2'd0};
        upset_index.push_back(index);
        void'(env.add(0, {index, 48'd0}, 16, env.any_nh()));
        void'(env.add(0, {index | 16'd2, 48'd0}, 16, env.any_nh()));
        if (w == 0) hot(0, {index, 48'd0}, 15);
      end
      void'(env.add(0, {upset_index[0], 8'h11, 40'd0}, 24, env.any_nh()));
      if (round % 4 != 0) void'(env.add(0, {first, 56'd0}, 8, env.any_nh()));
      env.wait_idle();
      env.cycles(100);
      clear_errors();

      // Single-bit upsets in the first two words, and in a double round a
      // double-bit upset in the third
      for (int w = 0; w < 3; w++) begin
        int unsigned bank;
        int unsigned row;
        model.place16(0, upset_index[w], bank, row);
        if (w == 2 && double_round) begin
          hf_mem_backdoor_pkg::flip2(hf_pkg::ARR_ENT_L16, bank, row, 5 + round, 40 + round);
          model.poisoned16[{2'd0, upset_index[w][15:2]}] = 1;
          env.sb.poison_time[{2'd0, upset_index[w][15:2]}] = vif.cycle;
          double_words.push_back(word16_id(0, upset_index[w]));
          double_index.push_back(upset_index[w]);
        end else if (w != 2) begin
          hf_mem_backdoor_pkg::flip(hf_pkg::ARR_ENT_L16, bank, row, 3 + 7 * w + round);
          single_words.push_back(word16_id(0, upset_index[w]));
        end
      end

      // The sweep, and at once commands that write the upset words
      if (wide) begin
        if (!model.present(0, 0, 0)) change = env.add(0, 0, 0, env.any_nh());
        else if (round % 3 == 1) change = env.delete_route(0, 0, 0);
        else change = env.modify(0, 0, 0, env.any_nh());
        if (!model.present(0, 0, 0)) void'(env.add(0, 0, 0, env.any_nh()));
      end else begin
        change = model.present(0, 8, {first, 56'd0}) ?
            env.modify(0, {first, 56'd0}, 8, env.any_nh()) : env.add(0, {first, 56'd0}, 8,
            env.any_nh());
      end
      foreach (upset_index[w]) begin
        bit [63:0] word_base = {upset_index[w], 48'd0};
        void'(env.modify(0, word_base, 16, env.any_nh()));
        void'(env.add(0, word_base | {16'd1, 48'd0}, 16, env.any_nh()));
        void'(env.add(0, word_base | {16'd0, 8'h33, 40'd0}, 24, env.any_nh()));
        void'(env.delete_route(0, word_base | {16'd2, 48'd0}, 16));
        void'(env.readback(hf_regs::ARR_ENT[0], upset_index[w] | 16'd3, 0));
      end
      if (double_round)
        expect_status(change, wide ? hf_regs::S_OK : hf_regs::S_ECC_ERROR,
                      "change over a double-bit upset");
      env.wait_idle();
      env.cycles(200);

      // Every upset of the round logged or lost, nothing else logged, and
      // each single-bit upset counted at most once
      error_round(seen);
      env.note($sformatf("round %0d: %s change %s, %0d records, ERR_SINGLE %0d ERR_DOUBLE %0d ERR_OVFL %0d",
                         round, wide ? "/0" : "/8", hf_regs::status_name(change.exp_status),
                         seen.records.size(), seen.single, seen.double, seen.lost));
      allowed = single_words;
      foreach (double_words[i]) allowed.push_back(double_words[i]);
      foreach (seen.records[i]) begin
        bit [31:0] id = {13'd0, 3'(hf_dpi_errlog_bank(seen.records[i])),
                         16'(hf_dpi_errlog_row(seen.records[i]))};
        env.check(hf_dpi_errlog_array(seen.records[i]) == hf_pkg::ARR_ENT_L16 &&
                  id inside {allowed}, $sformatf(
                  "round %0d: record %h names no upset word", round, seen.records[i]));
      end
      foreach (single_words[i]) begin
        bit logged = 0;
        foreach (seen.records[r]) begin
          if ({13'd0, 3'(hf_dpi_errlog_bank(seen.records[r])),
               16'(hf_dpi_errlog_row(seen.records[r]))} == single_words[i] &&
              (seen.records[r] & hf_regs::ERRLOG_DOUBLE) == 0)
            logged = 1;
        end
        env.check(logged || seen.lost != 0, $sformatf(
                  "round %0d: single-bit upset in word %h neither logged nor lost", round,
                  single_words[i]));
      end
      env.check(seen.single <= single_words.size() &&
                seen.single + seen.lost >= single_words.size(), $sformatf(
                "round %0d: ERR_SINGLE %0d and ERR_OVFL %0d for %0d single-bit upsets", round,
                seen.single, seen.lost, single_words.size()));
      if (double_round)
        env.check(seen.double + seen.lost >= 1, $sformatf(
                  "round %0d: double-bit upset neither counted nor lost", round));
      foreach (upset_index[w]) begin
        if (!model.poisoned16.exists({2'd0, upset_index[w][15:2]}))
          walk_check(0, {upset_index[w], 8'h33, 40'd0});
      end
    end

    // A last sweep over the table finds only the double-bit words
    begin
      hf_error_round_t seen;
      env.wait_idle();
      clear_errors();
      void'(env.modify(0, 0, 0, env.any_nh()));
      foreach (double_index[i]) void'(env.readback(hf_regs::ARR_ENT[0], double_index[i], 0));
      env.wait_idle();
      env.cycles(200);
      error_round(seen);
      env.check(seen.single == 0, $sformatf(
                "ERR_SINGLE %0d after the last sweep, every single-bit upset was rewritten",
                seen.single));
      foreach (seen.records[i]) begin
        bit [31:0] id = {13'd0, 3'(hf_dpi_errlog_bank(seen.records[i])),
                         16'(hf_dpi_errlog_row(seen.records[i]))};
        env.check(id inside {double_words} && (seen.records[i] & hf_regs::ERRLOG_DOUBLE) != 0,
                  $sformatf("record %h after the last sweep names no double-bit word",
                            seen.records[i]));
      end
      env.check(double_words.size() == 0 || seen.records.size() != 0 || seen.lost != 0,
                "no double-bit word logged by the last sweep and its readbacks");
    end

    // Telemetry at a closing barrier
    env.run(env.barrier());
  endtask

endclass
