// =============================================================================
// hf_tests_overlap.svh : Overlapped-command, restart and rate tests
// =============================================================================

class hf_tests_overlap extends hf_tests;

  // Keys moved under one prefix at the negative edge, the rest left uniform
  bit          steer_on;
  bit          steer_started;
  bit   [ 1:0] steer_table;
  bit   [63:0] steer_prefix;
  int unsigned steer_length;
  int unsigned steer_pct;

  // Chunk pools of the specification, by level from 24 to 64
  int unsigned spec_pool_full[7] = '{0, 8192, 4096, 2048, 4096, 512, 512};

  // Next hops kept out of any_nh, rewritten behind modifies
  int unsigned spare_nh[$];

  // Table and tier lengths of random_overlap
  bit          tier_ipv6;
  int unsigned tier_table;
  int unsigned tier_length[3];
  int unsigned tier_wide_length;
  int unsigned tier_leaf_paths;
  int unsigned tier_mid_level;
  int unsigned tier_leaf_level;
  int unsigned tier_top_chunk;

  // Route whose modify keeps the planner back busy with a header push
  bit   [63:0] delay16 = v4(21, 1, 0, 0);

  // Commands the planner keeps in flight, the back and its walk slots
  int unsigned plan_depth = 8;

  function new(hf_env env);
    super.new(env);
  endfunction

  // found is 0 for a name that this file does not hold
  task run_overlap(string name, output bit found);
    found = 1;
    void'($value$plusargs("PLAN_DEPTH=%d", plan_depth));
    case (name)
      "meas_modify_rate32_short": meas_modify_rate_deep(0, 32, 2000, "modify_rate32_short");
      "meas_modify_rate32": meas_modify_rate_deep(0, 32, 100000, "modify_rate32");
      "meas_modify_rate48_short": meas_modify_rate_deep(1, 48, 1500, "modify_rate48_short");
      "meas_modify_rate48": meas_modify_rate_deep(1, 48, 100000, "modify_rate48");
      "meas_modify_rate64_short": meas_modify_rate_deep(1, 64, 1500, "modify_rate64_short");
      "meas_modify_rate64": meas_modify_rate_deep(1, 64, 100000, "modify_rate64");
      "meas_change8": meas_change8();
      "meas_change_short": meas_change_short();
      "random_overlap": random_overlap(0, plan_depth);
      "random_overlap6": random_overlap(1, plan_depth);
      "restart_walk16": restart_case(0);
      "restart_walk24": restart_case(1);
      "restart_range": restart_case(2);
      "restart_split_link": restart_case(3);
      "restart_collapse_unlink": restart_case(4);
      "copy_behind_read_stream": copy_behind_read_stream();
      "read_inside_window_stream": read_inside_window_stream();
      "no_space_inflight": no_space_inflight();
      "free_chunk_double_last": free_chunk_double_last();
      "restart_slot_reuse": restart_slot_reuse();
      "collapse_after_cover_modify": cover_modify_then(0);
      "split_after_cover_modify": cover_modify_then(1);
      "push_fanout_deep": push_fanout_deep();
      "root_readback_behind_change": root_readback_behind_change();
      "add_delete_rmw_window": add_delete_rmw_window();
      "read_inside_window_restart": read_inside_window_restart();
      "same_cycle_restart": same_cycle_restart();
      "readback_behind_push": readback_behind_push();
      "split_behind_push": split_behind_push();
      "split_then_modify_hammer": split_then_modify_hammer();
      "slot_wrap_hammer": slot_wrap_hammer();
      "restart_fanout": restart_fanout();
      "meas_modify_rate_v6_sorted":
      meas_modify_rate_deep(1, 48, 4000, "modify_rate_v6_sorted", 1, 1);
      "meas_modify_rate_v6_64_short":
      meas_modify_rate_deep(1, 64, 4000, "modify_rate_v6_64_short", 1, 0);
      default: found = 0;
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task steer_keys(int unsigned table_id, bit [63:0] prefix, int unsigned length,
                  int unsigned percent);
    steer_table  = table_id;
    steer_prefix = prefix & prefix_mask(length);
    steer_length = length;
    steer_pct    = percent;
    steer_on     = 1;
    if (steer_started) return;
    steer_started = 1;
    fork
      forever begin
        @(negedge vif.clk);
        if (steer_on && vif.lookup_valid === 1'b1 && $urandom_range(99) < steer_pct) begin
          vif.lookup_table = steer_table;
          vif.lookup_key[127:64] = steer_prefix |
              (vif.lookup_key[127:64] & ~prefix_mask(steer_length));
        end
      end
    join_none
  endtask

  // Command built and predicted, not yet sent; a delete takes the model's replacement
  function hf_cmd prepare(int unsigned opcode, int unsigned table_id, bit [63:0] prefix,
                          int unsigned length, int unsigned nh);
    hf_cmd c = env.make(opcode, table_id);
    c.prefix = prefix;
    c.length = length;
    c.nh = nh;
    if (opcode == hf_regs::OP_DELETE) begin
      int unsigned replacement_length;
      bit [14:0] replacement_nh;
      c.repl_valid = model.covering(table_id, length, prefix, replacement_length, replacement_nh);
      c.repl_length = replacement_length;
      c.nh = replacement_nh;
    end
    model.apply(c);
    return c;
  endfunction

  // Entry readback at a level below 16 in a chunk whose ID is known
  function hf_cmd readback_entry(int unsigned table_id, int unsigned level, int unsigned chunk,
                                 bit [63:0] key);
    hf_cmd c;
    bit [31:0] value;
    bit [31:0] mask;
    c = env.readback(hf_regs::ARR_ENT[level], (chunk << 8) | key[48-8*level+:8], table_id);
    model.predict_entry(table_id, level, key, value, mask);
    c.exp_data  = value;
    c.data_mask = mask;
    return c;
  endfunction

  // Header readback of a chunk whose ID is known, every bit predicted
  function hf_cmd readback_header(int unsigned table_id, int unsigned level, int unsigned chunk,
                                  bit [63:0] key);
    hf_cmd c = env.readback(hf_regs::ARR_HDR[level], chunk, table_id);
    c.exp_data  = model.predict_header(table_id, level, key);
    c.data_mask = '1;
    return c;
  endfunction

  // Add, or modify or delete when present
  function hf_cmd random_op(int unsigned table_id, bit [63:0] prefix, int unsigned length);
    if (model.present(table_id, length, prefix)) begin
      if ($urandom_range(2) == 0) return env.delete_route(table_id, prefix, length);
      return env.modify(table_id, prefix, length, env.any_nh());
    end
    return env.add(table_id, prefix, length, env.any_nh());
  endfunction

  // POOL_FREE against the specification's pool less the chunks the model's routes hold
  task check_pools_spec();
    hf_cmd b = env.barrier();
    env.wait_done(b);
    for (int level = 1; level <= 6; level++) begin
      bit [31:0] value;
      int unsigned size = env.reduced ? spec_pool_full[level] / 16 : spec_pool_full[level];
      bfm.rd(hf_regs::POOL_FREE[level], value);
      env.check(value[15:0] + model.live[level] == size, $sformatf(
                "level %0d: POOL_FREE %0d plus %0d live chunks is not the pool of %0d", level,
                value[15:0], model.live[level], size));
    end
  endtask

  // Raw ERRLOG_LO of every record, the log left empty
  task drain_records(ref bit [31:0] records[$]);
    bit [31:0] lo;
    bit [31:0] hi;
    for (int guard = 0; guard < 64; guard++) begin
      bfm.rd(hf_regs::ERRLOG_LO, lo);
      if ((lo & hf_regs::ERRLOG_VALID) == 0) break;
      bfm.rd(hf_regs::ERRLOG_HI, hi);
      records.push_back(lo);
    end
  endtask

  task restarts(output bit [31:0] value);
    bfm.rd(hf_regs::PLAN_RESTARTS, value);
  endtask

  // Restart count for information only, so an unmapped register fails no check here
  task note_restarts(string what);
    bit [31:0] value;
    bit [1:0] resp;
    longint unsigned t;
    bfm.csr_read(hf_regs::PLAN_RESTARTS, value, resp, t);
    if (resp == 0) env.note($sformatf("%s, PLAN_RESTARTS %0d", what, value));
    else env.note($sformatf("%s, PLAN_RESTARTS answered with response %0d", what, resp));
  endtask

  task stream_bursts();
    bfm.min_burst_beats = 16;
    bfm.max_burst_beats = 64;
    bfm.max_gap = 0;
  endtask

  task default_bursts();
    bfm.min_burst_beats = 4;
    bfm.max_burst_beats = 32;
    bfm.max_gap = 3;
  endtask

  // ===========================================================================
  // Single-entry modify rate at /32, /48 and /64
  // ===========================================================================

  function void add_leaf(ref hf_route_t leaves[$], input int unsigned table_id,
                         input bit [63:0] prefix, input int unsigned length);
    hf_route_t r;
    r.table_id = table_id;
    r.prefix   = prefix & prefix_mask(length);
    r.length   = length;
    if (model.present(table_id, length, r.prefix)) return;
    void'(env.add(table_id, r.prefix, length, 1));
    leaves.push_back(r);
  endfunction

  // Uniform lookups at one per clock in the measured table, one idle slot in 128
  // With v4_lookups the lookups are uniform IPv4 keys in table 0 instead, and with sorted
  // the modifies walk the /48s in key order, four neighbours to a level-48 word.
  task meas_modify_rate_deep(bit ipv6, int unsigned length, int unsigned count, string name,
                             bit v4_lookups = 0, bit sorted = 0);
    hf_route_t leaves[$];
    int unsigned table_id = ipv6 ? 2 : 0;
    int unsigned done_before;
    int unsigned completed;
    longint unsigned start;
    longint unsigned cycles_total;
    longint unsigned budget = 2_400_000;
    lookups_on(v4_lookups ? 4'b0001 : 4'(1 << table_id));
    src.key_mode  = KEYS_UNIFORM;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up(ipv6 ? 4'b0100 : 4'b0000);
    env.setup_next_hops(256, 0);
    if (v4_lookups) begin
      hf_route_gen gen4 = new(0, 0, env.reduced);
      load(gen4, 300);
      zero_low_key_bits();
    end

    // About 400 leaves spread over words and banks of their level
    if (sorted) begin
      for (int i = 0; i < 512; i++) add_leaf(leaves, 2, {48'h2001_0db8_0000 | 48'(i), 16'd0}, 48);
    end else if (!ipv6) begin
      for (int i = 0; i < 50; i++) begin
        bit [63:0] p16 = {8'(1 + $urandom_range(222)), 8'($urandom), 48'd0};
        for (int j = 0; j < 2; j++) begin
          bit [63:0] p24 = p16 | {16'd0, 8'($urandom), 40'd0};
          for (int k = 0; k < 4; k++) add_leaf(leaves, 0, p24 | {24'd0, 8'($urandom), 32'd0}, 32);
        end
        if (bfm.beat_q.size() > 2000) env.cycles(400);
      end
    end else begin
      for (int i = 0; i < 4; i++) begin
        bit [63:0] p40 = 64'h2001_0db8_0000_0000 | {32'd0, 8'($urandom), 24'd0};
        for (int j = 0; j < 2; j++) begin
          bit [63:0] p48 = p40 | {40'd0, 8'($urandom), 16'd0};
          if (length == 48) begin
            for (int k = 0; k < 50; k++)
              add_leaf(leaves, 2, p40 | {40'd0, 8'($urandom), 16'd0}, 48);
          end else begin
            for (int k = 0; k < 3; k++) begin
              bit [63:0] p56 = p48 | {48'd0, 8'($urandom), 8'd0};
              for (int m = 0; m < 17; m++) add_leaf(leaves, 2, p56 | {56'd0, 8'($urandom)}, 64);
            end
          end
          if (bfm.beat_q.size() > 2000) env.cycles(400);
        end
      end
    end
    env.wait_idle();
    env.check_pools();
    env.note($sformatf("%0d /%0d leaves, %0d chunks at the leaf level", leaves.size(), length,
                       model.live[(length-9)/8]));

    // Back-to-back modifies; a stream that outruns the watchdog stops early and fails
    stream_bursts();
    bfm.min_burst_beats = 64;
    bfm.max_burst_beats = 128;
    done_before = bfm.completions;
    start = vif.cycle;
    for (int i = 0; i < count; i++) begin
      hf_route_t r = sorted ? leaves[i%leaves.size()] : leaves[$urandom_range(leaves.size()-1)];
      void'(env.modify(table_id, r.prefix, length, 1 + $urandom_range(250)));
      while (bfm.beat_q.size() > 4096) @(posedge vif.clk);
      if (vif.cycle - start > budget) begin
        env.note($sformatf("stream stopped after %0d of %0d modifies", i + 1, count));
        break;
      end
    end
    env.wait_idle();
    completed = bfm.completions - done_before;
    cycles_total = bfm.last_cpl_time - start;
    if (completed == 0) completed = 1;
    $display("modify rate /%0d: %0d commands in %0d cycles", length, completed, cycles_total);
    $display("MEASURE %s %0d.%02d cycles_per_command", name, cycles_total / completed,
             (cycles_total * 100 / completed) % 100);
    if (sorted) note_restarts("key-ordered modifies");
    env.check(completed == count, $sformatf("%0d of %0d modifies completed", completed, count));
    env.check(cycles_total <= 16 * completed, $sformatf(
              "%0d modifies of /%0d routes took %0d cycles, the limit is 16 each", completed,
              length, cycles_total));
  endtask

  // ===========================================================================
  // Change of a /8 over inheriting level-24 and level-32 chunks
  // ===========================================================================

  task timed_change(int unsigned opcode, int unsigned nh, string what,
                    ref longint unsigned worst);
    hf_cmd c;
    longint unsigned taken;
    env.wait_idle();
    env.cycles(100);
    c = prepare(opcode, 0, v4(10, 0, 0, 0), 8, nh);
    expect_status(c, hf_regs::S_OK, what);
    timed(c, taken);
    env.note($sformatf("%s of 10/8 took %0d cycles", what, taken));
    if (taken > worst) worst = taken;
  endtask

  // /32 hosts under distinct /24 paths of 10/8, per16 of them under each of the
  // first sixteens /16s, with next hops from first_nh on
  task hosts_under8(int unsigned sixteens, int unsigned per16, int unsigned first_nh,
                    int unsigned nh_count, bit own_leaves);
    for (int k = 0; k < sixteens; k++) begin
      bit [7:0] seconds[$];
      while (seconds.size() < per16) begin
        bit [7:0] third = 8'($urandom);
        if (!(third inside {seconds})) seconds.push_back(third);
      end
      foreach (seconds[j]) begin
        void'(env.add(0, v4(10, k, seconds[j], 1 + $urandom_range(253)), 32,
                      first_nh + (k + j) % nh_count));
      end
      // A few own /24 leaves that the change must leave alone
      if (own_leaves && k % 16 == 5) void'(env.add(0, v4(10, k, 8'(seconds[0] + 1), 0), 24, 4));
      if (bfm.beat_q.size() > 2000) env.cycles(400);
    end
  endtask

  task meas_change8();
    longint unsigned worst = 0;
    int unsigned sixteens = env.reduced ? 120 : 256;
    int unsigned per16 = env.reduced ? 2 : 14;
    bit [31:0] value;
    lookups_on();
    src.key_mode  = KEYS_UNIFORM;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up();
    env.setup_next_hops(64, 0);
    steer_keys(0, v4(10, 0, 0, 0), 8, 50);
    env.run(env.add(0, 0, 0, 1));
    env.run(env.add(0, v4(10, 0, 0, 0), 8, 2));

    // /32 hosts under distinct /24 paths, with no route between them and the /8
    hosts_under8(sixteens, per16, 3, 60, 1);
    env.wait_idle();
    check_pools_spec();
    env.note($sformatf("%0d level-24 and %0d level-32 chunks under 10/8", model.live[1],
                       model.live[2]));

    // Modify, delete down to /0 and add back, twice
    for (int trial = 0; trial < 2; trial++) begin
      timed_change(hf_regs::OP_MODIFY, 5 + trial, "modify", worst);
      timed_change(hf_regs::OP_DELETE, 0, "delete", worst);
      timed_change(hf_regs::OP_ADD, 7 + trial, "add", worst);
    end
    env.wait_idle();
    env.cycles(200);
    check_pools_spec();
    measure("change8_route", worst, "cycles", 20000);
    env.check(env.sb.hits > 0, "no lookup matched a route longer than /0");
  endtask

  // ===========================================================================
  // Short-prefix changes
  // ===========================================================================

  task timed_prefix_change(int unsigned opcode, bit [63:0] prefix, int unsigned length,
                           int unsigned nh, string what, ref longint unsigned worst);
    hf_cmd c;
    longint unsigned taken;
    env.wait_idle();
    env.cycles(100);
    c = prepare(opcode, 0, prefix, length, nh);
    expect_status(c, hf_regs::S_OK, what);
    timed(c, taken);
    env.note($sformatf("%s of /%0d took %0d cycles", what, length, taken));
    if (taken > worst) worst = taken;
  endtask

  // Expected cycles of a /1 to /13 change over W level-16 words and C
  // inheriting chunks: 3.9 W + 2 C
  function longint unsigned short_change_expected(int unsigned length, int unsigned chunks);
    longint unsigned words = (longint'(1) << (hf_pkg::ROOT_BITS - length)) / hf_pkg::LANES;
    return (39 * words + 5) / 10 + 2 * chunks;
  endfunction

  // 10/8 over the chunks of meas_change8, and 0/1 over it and over one level-24
  // chunk under each of a set of /16s outside 10/8. The inheriting chunks of a
  // change are those of the level below it with the most chunks whose headers
  // it changes, level 32 for the /8 and level 24 outside the /8 for the /1.
  task meas_change_short();
    longint unsigned worst1 = 0;
    longint unsigned worst8 = 0;
    int unsigned sixteens = env.reduced ? 120 : 256;
    int unsigned per16 = env.reduced ? 2 : 14;
    int unsigned others = env.reduced ? 64 : 1024;
    int unsigned under8;
    int unsigned chunks8;
    int unsigned chunks1;
    bit [15:0] outside[$];
    lookups_on();
    src.key_mode  = KEYS_UNIFORM;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up();
    env.setup_next_hops(64, 0);
    steer_keys(0, v4(10, 0, 0, 0), 8, 25);
    env.run(env.add(0, 0, 0, 1));
    env.run(env.add(0, 0, 1, 2));
    env.run(env.add(0, v4(10, 0, 0, 0), 8, 3));

    // Hosts under distinct /24 paths of 10/8, as in meas_change8
    hosts_under8(sixteens, per16, 4, 56, 0);
    under8 = model.live[1];
    chunks8 = model.live[2] > under8 ? model.live[2] : under8;

    // One /24 under each of the other /16s, inheriting 0/1
    while (outside.size() < others) begin
      bit [15:0] top = 16'($urandom_range(16'h7fff));
      if (top[15:8] != 10 && !(top inside {outside})) outside.push_back(top);
    end
    foreach (outside[i]) begin
      void'(env.add(0, v4(outside[i][15:8], outside[i][7:0], $urandom_range(255), 0), 24,
                    4 + i % 56));
      if (bfm.beat_q.size() > 2000) env.cycles(400);
    end
    env.wait_idle();
    check_pools_spec();
    chunks1 = model.live[1] - under8;
    env.note($sformatf("%0d level-24 and %0d level-32 chunks, %0d level-24 ones under 10/8",
                       model.live[1], model.live[2], under8));

    // Modify, delete and add back of 0/1, then of 10/8
    timed_prefix_change(hf_regs::OP_MODIFY, 0, 1, 60, "modify", worst1);
    timed_prefix_change(hf_regs::OP_DELETE, 0, 1, 0, "delete", worst1);
    timed_prefix_change(hf_regs::OP_ADD, 0, 1, 61, "add", worst1);
    timed_prefix_change(hf_regs::OP_MODIFY, v4(10, 0, 0, 0), 8, 62, "modify", worst8);
    timed_prefix_change(hf_regs::OP_DELETE, v4(10, 0, 0, 0), 8, 0, "delete", worst8);
    timed_prefix_change(hf_regs::OP_ADD, v4(10, 0, 0, 0), 8, 63, "add", worst8);
    env.wait_idle();
    env.cycles(200);
    check_pools_spec();
    $display("change_short: /1 over %0d level-16 words and %0d inheriting chunks, /8 over %0d and %0d",
             (1 << 15) / hf_pkg::LANES, chunks1, (1 << 8) / hf_pkg::LANES, chunks8);

    // The specification gives an expected time, and no limit, for /1 to /15
    $display("MEASURE change1_route %0d cycles", worst1);
    $display("MEASURE change1_route_expected %0d cycles", short_change_expected(1, chunks1));
    measure("change8_route_short", worst8, "cycles", 20000);
    $display("MEASURE change8_route_short_expected %0d cycles", short_change_expected(8, chunks8));
    env.check(env.sb.hits > 0, "no lookup matched a route longer than /0");
  endtask

  // ===========================================================================
  // Random dependent commands, as many in flight as the planner keeps
  // ===========================================================================

  // Three tiers of prefixes under four neighbouring top prefixes: /16, /24 and /32 in an
  // IPv4 table, or /40, /48 and /56 in an IPv6 table
  function bit [63:0] tier(int unsigned level, int unsigned p, int unsigned b = 0,
                           int unsigned h = 0);
    int unsigned hosts[4] = '{1, 2, 66, 200};
    bit [63:0] prefix = tier_ipv6 ? {16'h2001, 16'h0db8, 8'(p), 24'd0} : v4(10, 76 + p, 0, 0);
    if (level >= 1) prefix |= 64'(b & 255) << (64 - tier_length[1]);
    if (level >= 2) prefix |= 64'(hosts[h%4]) << (64 - tier_length[2]);
    return prefix;
  endfunction

  function hf_cmd op_tier(int unsigned level, int unsigned p, int unsigned b = 0,
                          int unsigned h = 0);
    return random_op(tier_table, tier(level, p, b, h), tier_length[level]);
  endfunction

  // Present mid or leaf route, or 0 length when none was found
  function hf_route_t present_route();
    hf_route_t r;
    for (int tries = 0; tries < 16; tries++) begin
      int unsigned p = $urandom_range(3);
      r.table_id = tier_table;
      if ($urandom_range(1)) begin
        r.prefix = tier(1, p, $urandom_range(31));
        r.length = tier_length[1];
      end else begin
        r.prefix = tier(2, p, $urandom_range(tier_leaf_paths - 1), $urandom_range(3));
        r.length = tier_length[2];
      end
      if (model.present(tier_table, r.length, r.prefix)) return r;
    end
    r.length = 0;
    return r;
  endfunction

  // Readback of the top tier's entry, behind the commands already issued
  function hf_cmd readback_top(int unsigned p);
    if (!tier_ipv6) return env.readback(hf_regs::ARR_ENT[0], tier(0, p) >> 48, tier_table);
    return readback_entry(tier_table, 3, tier_top_chunk, tier(0, p));
  endfunction

  // Chunk IDs of the top tier's chunk (IPv6) and of each mid-tier chunk
  task learn_chunks(ref int unsigned chunk_mid[4]);
    hf_cmd c;
    int unsigned chunk;
    if (!tier_ipv6) begin
      for (int p = 0; p < 4; p++) chunk_of(tier_table, tier(0, p), chunk_mid[p]);
      return;
    end
    c = env.readback(hf_regs::ARR_ENT[0], tier(0, 0) >> 48, tier_table);
    expect_readback(c, "level-16 pivot");
    chunk = c.cpl_hi[14:0];
    for (int level = 1; level <= 2; level++) begin
      c = readback_entry(tier_table, level, chunk, tier(0, 0));
      expect_readback(c, $sformatf("level %0d pivot", level));
      chunk = c.cpl_hi[14:0];
    end
    tier_top_chunk = chunk;
    for (int p = 0; p < 4; p++) begin
      c = readback_entry(tier_table, 3, tier_top_chunk, tier(0, p));
      expect_readback(c, "level-40 pivot");
      env.check(c.cpl_hi[21], $sformatf("level-40 entry %0d is no pivot: %h", p, c.cpl_hi));
      chunk_mid[p] = c.cpl_hi[14:0];
    end
  endtask

  // Walkable commands, one per slot: command i and command i + spacing meet on one
  // mid-tier word, and no command splits, collapses or spans a range, so each is walked ahead
  function void walk_train(int unsigned p, int unsigned depth, int unsigned spacing,
                           int unsigned chunk_mid);
    int unsigned words[$];
    while (words.size() < spacing) begin
      int unsigned w = $urandom_range(62);
      if (!(w inside {words})) words.push_back(w);
    end
    for (int i = 0; i < depth; i++) begin
      int unsigned b = 4 * words[i % spacing] + $urandom_range(3);
      bit [63:0] prefix = tier(1, p, b);
      if ($urandom_range(3) == 0)
        void'(readback_entry(tier_table, tier_mid_level, chunk_mid, prefix));
      else if (model.present(tier_table, tier_length[1], prefix))
        void'(env.modify(tier_table, prefix, tier_length[1], env.any_nh()));
      else void'(env.add(tier_table, prefix, tier_length[1], env.any_nh()));
    end
  endfunction

  task random_overlap(bit ipv6, int unsigned depth);
    int unsigned chunk_mid[4];
    int unsigned groups = env.reduced ? 300 : 600;
    int unsigned template_count[10];
    int unsigned queued_beats = 64 * depth;
    int unsigned spacing = 1;
    if (depth < 2) begin
      env.check(0, $sformatf("random_overlap needs two commands in flight, %0d given", depth));
      return;
    end
    tier_ipv6 = ipv6;
    tier_table = ipv6 ? 2 : 0;
    tier_length = ipv6 ? '{40, 48, 56} : '{16, 24, 32};
    tier_wide_length = tier_length[0] - 2;
    tier_leaf_paths = ipv6 ? 6 : 16;
    tier_mid_level = ipv6 ? 4 : 1;
    tier_leaf_level = ipv6 ? 5 : 2;
    lookups_on(4'(1 << tier_table));
    src.uniform_pct = 10;
    env.bring_up(ipv6 ? 4'b0100 : 4'b0000);
    env.setup_next_hops(48, 2);
    for (int i = 0; i < 8; i++) begin
      spare_nh.push_back(50 + i);
      void'(env.nh_write(50 + i, hf_regs::NH_FORWARD, 18'h20000 + i));
    end
    hot(tier_table, tier(0, 0), tier_wide_length);
    for (int p = 0; p < 4; p++) hot(tier_table, tier(1, p, 0), tier_length[1] - 5);

    // An anchor keeps the mid-tier chunk of every top prefix in place
    for (int p = 0; p < 4; p++)
      env.run(env.add(tier_table, tier(1, p, 255), tier_length[1], env.any_nh()));
    learn_chunks(chunk_mid);
    bfm.wr(hf_regs::CTRL, hf_regs::CTRL_COUNTER_CLEAR);

    // One template in four is a train of walked commands as long as the planner's window,
    // its spacing stepping through every distance that two commands in flight can have
    env.note($sformatf("%0d commands in flight, %0d beats queued ahead", depth, queued_beats));
    stream_bursts();
    for (int g = 0; g < groups; g++) begin
      int unsigned kind = $urandom_range(3) == 0 ? 9 : $urandom_range(8);
      int unsigned p = $urandom_range(3);
      int unsigned b = $urandom_range(tier_leaf_paths - 1);
      template_count[kind]++;
      case (kind)
        0: begin
          // Four lanes of one mid-tier word
          int unsigned w = $urandom_range(7);
          repeat (4) void'(op_tier(1, p, 4 * w + $urandom_range(3)));
        end
        1: begin
          // Parent and child
          void'(op_tier(1, p, b));
          void'(op_tier(2, p, b, $urandom_range(3)));
          if ($urandom_range(1)) void'(op_tier(0, p));
          else void'(random_op(tier_table, tier(0, 0), tier_wide_length));
          void'(op_tier(2, p, b, $urandom_range(3)));
        end
        2: begin
          // Split, then a modify under the new chunk
          int unsigned h = $urandom_range(3);
          bit [63:0] leaf;
          for (int tries = 0;
               tries < 8 && model.chunk_live(tier_table, tier_leaf_level, tier(1, p, b));
               tries++)
          b = $urandom_range(tier_leaf_paths - 1);
          leaf = tier(2, p, b, h);
          if (model.present(tier_table, tier_length[2], leaf))
            void'(env.delete_route(tier_table, leaf, tier_length[2]));
          else void'(env.add(tier_table, leaf, tier_length[2], env.any_nh()));
          void'(op_tier(2, p, b, h));
          void'(op_tier(2, p, b, h + 1));
          void'(op_tier(1, p, b));
        end
        3: begin
          // Modify then delete, and back
          hf_route_t r = present_route();
          if (r.length == 0) begin
            r.prefix = tier(1, p, b);
            r.length = tier_length[1];
            void'(env.add(tier_table, r.prefix, r.length, env.any_nh()));
          end else begin
            void'(env.modify(tier_table, r.prefix, r.length, env.any_nh()));
          end
          void'(env.delete_route(tier_table, r.prefix, r.length));
          void'(env.add(tier_table, r.prefix, r.length, env.any_nh()));
          void'(env.modify(tier_table, r.prefix, r.length, env.any_nh()));
        end
        4: begin
          // Next-hop writes behind the modifies that move onto them
          hf_route_t r = present_route();
          int unsigned first = spare_nh[$urandom_range(spare_nh.size()-1)];
          int unsigned second = spare_nh[$urandom_range(spare_nh.size()-1)];
          if (r.length == 0) begin
            r.prefix = tier(0, p);
            r.length = tier_length[0];
          end
          if (model.present(tier_table, r.length, r.prefix))
            void'(env.modify(tier_table, r.prefix, r.length, first));
          else void'(env.add(tier_table, r.prefix, r.length, first));
          void'(env.nh_write(first, $urandom_range(5) ? hf_regs::NH_FORWARD : hf_regs::NH_DROP,
                             $urandom_range(18'h3ffff)));
          void'(env.modify(tier_table, r.prefix, r.length, second));
          void'(env.nh_write(second, hf_regs::NH_FORWARD, $urandom_range(18'h3ffff)));
        end
        5: begin
          // Failing commands behind one that succeeds
          bit [63:0] x = tier(1, p, b);
          hf_cmd c;
          if (model.present(tier_table, tier_length[1], x))
            void'(env.modify(tier_table, x, tier_length[1], env.any_nh()));
          else void'(env.add(tier_table, x, tier_length[1], env.any_nh()));
          void'(env.add(tier_table, x, tier_length[1], env.any_nh()));
          case ($urandom_range(3))
            0: void'(env.add(tier_table, x, ipv6 ? 65 : 33, env.any_nh()));
            1: void'(env.issue(env.make(8'h09, tier_table)));
            2: begin
              bit [63:0] absent = tier(2, p, tier_leaf_paths + $urandom_range(9), 3);
              void'(env.delete_route(tier_table, absent, tier_length[2]));
            end
            default: begin
              c = env.make(hf_regs::OP_DELETE, tier_table);
              c.prefix = x;
              c.length = tier_length[1];
              c.repl_valid = 1;
              c.repl_length = tier_length[1];
              void'(env.issue(c));
            end
          endcase
          void'(op_tier(1, p, b));
        end
        6: begin
          // Readback behind a modify of the same word
          void'(op_tier(0, p));
          void'(readback_top(p));
          void'(op_tier(1, p, b));
          void'(readback_entry(tier_table, tier_mid_level, chunk_mid[p], tier(1, p, b)));
        end
        7: begin
          // Barrier in the middle
          void'(op_tier(1, p, b));
          void'(op_tier(2, p, b, $urandom_range(3)));
          void'(env.barrier());
          void'(op_tier(1, p, b ^ 1));
        end
        8: begin
          // Range of several words ahead of single-entry commands in it
          void'(random_op(tier_table, tier(1, p, b & 8'hf0),
                          tier_length[1] - 4 + 2 * $urandom_range(1)));
          void'(op_tier(1, p, b));
          void'(op_tier(2, p, b, $urandom_range(3)));
          void'(readback_top(p));
        end
        default: begin
          walk_train(p, depth, spacing, chunk_mid[p]);
          spacing = spacing % (depth - 1) + 1;
        end
      endcase
      while (bfm.beat_q.size() > queued_beats) @(posedge vif.clk);
      if (g % 75 == 74) begin
        hf_route_t r = present_route();
        env.wait_idle();
        if (r.length != 0) check_path(tier_table, r.prefix, 6);
        stream_bursts();
      end
    end
    env.wait_idle();
    env.cycles(300);
    check_pools_spec();
    note_restarts($sformatf("templates %p", template_count));
  endtask

  // ===========================================================================
  // Directed restarts: an older command writes a word a younger one has read
  // ===========================================================================

  // A /16 pivot over 40 inheriting level-32 chunks, so its modify pushes 40 headers
  task setup_delay();
    env.run(env.add(0, delay16, 16, 1));
    for (int i = 0; i < 40; i++) void'(env.add(0, v4(21, 1, 3 * i + 1, 7), 32, 2));
    env.wait_idle();
  endtask

  task restart_case(int unsigned kind);
    int unsigned rounds = 8;
    int unsigned delayed = 0;
    bit [31:0] restarts_start;
    bit [31:0] restarts_end;
    string names[5] = '{"walk word at level 16", "walk word at level 24", "range word",
                        "split link", "collapse unlink"};
    lookups_on();
    src.uniform_pct = 10;
    env.bring_up();
    env.setup_next_hops(64, 0);
    setup_delay();
    restarts(restarts_start);

    for (int round = 0; round < rounds; round++) begin
      bit delay = round % 2 == 0;
      bit [63:0] a;
      bit [63:0] b;
      bit [63:0] p;
      bit [63:0] q;
      src.hot.delete();
      hot(0, delay16, 16);

      // Setup, one command at a time
      default_bursts();
      case (kind)
        0: begin
          // The older command turns the pivot lane that the younger walks through between
          // inheriting and own, so a record kept per lane is hit as well
          p = v4(30, round, 0, 0);
          a = v4(30, round, 6, 0);
          b = v4(30, round, 5, 0);
          env.run(env.add(0, b, 24, 3));
          if (round % 4 >= 2) env.run(env.add(0, p, 16, 2));
          hot(0, p, 16);
        end
        1: begin
          p = v4(31, round, 0, 0);
          q = v4(31, round, 9, 0);
          a = v4(31, round, 9, 78);
          b = v4(31, round, 9, 77);
          env.run(env.add(0, p, 16, 1));
          env.run(env.add(0, b, 32, 4));
          if (round % 4 >= 2) env.run(env.add(0, q, 24, 3));
          hot(0, q, 24);
        end
        2: begin
          p = v4(34, round, 0, 0);
          a = v4(34, round, 12, 0);
          b = v4(34, round, 13, 0);
          env.run(env.add(0, p, 16, 1));
          env.run(env.add(0, v4(34, round, 200, 0), 24, 2));
          env.run(env.add(0, a, 24, 3));
          env.run(env.add(0, b, 24, 4));
          hot(0, p, 16);
        end
        3: begin
          p = v4(32, round, 0, 0);
          a = v4(32, round, 7, 0);
          b = v4(32, round, 9, 0);
          env.run(env.add(0, p, 16, 1));
          hot(0, p, 16);
        end
        default: begin
          p = v4(33, round, 0, 0);
          a = v4(33, round, 7, 0);
          b = v4(33, round, 9, 0);
          env.run(env.add(0, p, 16, 1));
          env.run(env.add(0, a, 24, 2));
          hot(0, p, 16);
        end
      endcase
      env.wait_idle();
      env.cycles(50);

      // Older and younger commands in one burst
      bfm.min_burst_beats = 20;
      bfm.max_burst_beats = 20;
      bfm.max_gap = 0;
      if (delay) begin
        void'(env.modify(0, delay16, 16, 3 + round % 8));
        delayed++;
      end
      case (kind)
        0: begin
          if (round % 4 < 2) void'(env.add(0, p, 16, 10 + round));
          else void'(env.delete_route(0, p, 16));
          void'(env.modify(0, b, 24, 30 + round));
          void'(env.add(0, a, 24, 50 - round));
        end
        1: begin
          if (round % 4 < 2) void'(env.add(0, q, 24, 10 + round));
          else void'(env.delete_route(0, q, 24));
          void'(env.modify(0, b, 32, 30 + round));
          void'(env.add(0, a, 32, 50 - round));
        end
        2: begin
          // Every command decides from the lane that the one ahead of it writes
          if (round % 4 < 2) begin
            void'(env.modify(0, a, 24, 10 + round));
            void'(env.modify(0, a, 24, 30 + round));
            void'(env.modify(0, a, 24, 50 - round));
          end else begin
            void'(env.modify(0, a, 24, 10 + round));
            void'(env.delete_route(0, a, 24));
            void'(env.add(0, a, 24, 50 - round));
          end
          void'(env.modify(0, b, 24, 20 + round));
        end
        3: begin
          void'(env.add(0, a, 24, 10 + round));
          void'(env.modify(0, p, 16, 30 + round));
          if (round % 4 < 2) void'(env.readback(hf_regs::ARR_ENT[0], p >> 48, 0));
          else void'(env.add(0, b, 24, 50 - round));
        end
        default: begin
          void'(env.delete_route(0, a, 24));
          void'(env.modify(0, p, 16, 30 + round));
          if (round % 4 < 2) void'(env.readback(hf_regs::ARR_ENT[0], p >> 48, 0));
          else void'(env.add(0, b, 24, 50 - round));
        end
      endcase
      env.wait_idle();
      default_bursts();

      // Entries along each path against the model
      env.cycles(100);
      check_path(0, a, 2);
      check_path(0, b, 2);
      if (kind == 0 || kind >= 3) check_path(0, p, 2);
    end
    env.wait_idle();
    check_pools_spec();
    restarts(restarts_end);
    env.note($sformatf("%s: %0d walk restarts over %0d rounds, %0d with the back held busy",
                       names[kind], restarts_end - restarts_start, rounds, delayed));
    env.check(restarts_end - restarts_start >= delayed, $sformatf(
              "PLAN_RESTARTS rose by %0d over %0d rounds that force a restart (%s)",
              restarts_end - restarts_start, delayed, names[kind]));
  endtask

  // ===========================================================================
  // Stale-read tests with the commands streamed back to back
  // ===========================================================================

  task copy_behind_read_stream();
    int unsigned rounds = 16;
    bit [63:0] modified[$];
    bit [63:0] split[$];
    bit [63:0] host[$];
    lookups_on();
    src.uniform_pct = 5;
    env.bring_up();
    env.setup_next_hops(64, 0);
    for (int round = 0; round < rounds; round++) begin
      bit [63:0] parent = v4(40 + round, 1, 0, 0);
      int unsigned word = $urandom_range(63);
      int unsigned lane_mod = $urandom_range(3);
      int unsigned lane_split = (lane_mod + 1 + $urandom_range(2)) % 4;
      modified.push_back(v4(40 + round, 1, word * 4 + lane_mod, 0));
      split.push_back(v4(40 + round, 1, word * 4 + lane_split, 0));
      host.push_back(split[round] | {24'd0, 8'($urandom), 32'd0});
      hot(0, modified[round], 24);
      hot(0, split[round], 24);
      void'(env.add(0, parent, 16, 1));
      void'(env.add(0, modified[round], 24, 2));
      void'(env.add(0, split[round], 24, 3));
    end
    env.wait_idle();

    // Modify then split, split then modify, modify then collapse, each pass streamed
    for (int pass = 0; pass < 3; pass++) begin
      stream_bursts();
      for (int round = 0; round < rounds; round++) begin
        case (pass)
          0: begin
            void'(env.modify(0, modified[round], 24, 4 + round));
            void'(env.add(0, host[round], 32, 30 + round));
          end
          1: begin
            void'(env.modify(0, modified[round], 24, 5 + round));
            void'(env.delete_route(0, host[round], 32));
          end
          default: begin
            void'(env.add(0, host[round], 32, 31 + round));
            void'(env.modify(0, modified[round], 24, 6 + round));
          end
        endcase
      end
      env.wait_idle();
      default_bursts();
      for (int round = 0; round < rounds; round++) begin
        check_path(0, modified[round], 1);
        check_path(0, host[round], 2);
      end
    end
    env.cycles(200);
    check_pools_spec();
  endtask

  task read_inside_window_stream();
    hf_route_t r[3];
    int unsigned first_nh[3] = '{1, 2, 4};
    bit [63:0] hosts[$];
    window_routes(r, first_nh, 32);

    // Away and back at three levels, every pair streamed behind the last
    for (int pass = 0; pass < 2; pass++) begin
      src.enabled = pass == 1;
      stream_bursts();
      for (int round = 0; round < 24; round++) begin
        hf_route_t route = r[round%3];
        void'(env.modify(0, route.prefix, route.length, 10 + $urandom_range(20)));
        void'(env.modify(0, route.prefix, route.length, first_nh[round%3]));
      end
      env.wait_idle();
      default_bursts();
      check_window_routes(r, first_nh);
    end
    src.enabled = 1;

    // Add and delete of /32s streamed with the scrubber at its highest rate
    env.run(env.add(0, v4(10, 60, 0, 0), 16, 5));
    env.run(env.add(0, v4(10, 61, 0, 0), 16, 6));
    env.run(env.add(0, v4(10, 60, 7, 200), 32, 7));
    bfm.wr(hf_regs::SCRUB_RATE, 1);
    stream_bursts();
    for (int round = 0; round < 24; round++) begin
      bit [63:0] host = v4(10, 60 + round % 2, 7, $urandom_range(199));
      hot(0, host, 32);
      hosts.push_back(host);
      void'(env.add(0, host, 32, 8 + $urandom_range(20)));
      void'(env.delete_route(0, host, 32));
    end
    env.wait_idle();
    default_bursts();
    foreach (hosts[i]) begin
      env.check(!model.present(0, 32, hosts[i]), "model still holds the /32");
      check_path(0, hosts[i], 2);
    end
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.cycles(200);
    check_pools_spec();
  endtask

  // ===========================================================================
  // NO_SPACE at level 56 with lookups through the same /16
  // ===========================================================================

  task no_space_inflight();
    int unsigned level56 = model.pool[5];
    bit [63:0] base40 = 64'h2001_0db8_0100_0000;
    bit [63:0] filled[$];
    hf_cmd c;
    lookups_on(4'b0001);
    src.key_mode  = KEYS_UNIFORM;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up(4'b0001);
    env.setup_next_hops(16, 0);
    steer_keys(0, 64'h2000_0000_0000_0000, 14, 60);
    env.run(env.add(0, 64'h2001_0000_0000_0000, 16, 1));
    env.run(env.add(0, 64'h2002_0000_0000_0000, 16, 2));
    env.run(env.add(0, 64'h2003_0000_0000_0000, 16, 3));
    env.run(env.add(0, 64'h2001_0db8_0000_0000, 32, 4));

    // Every level-56 chunk held by a /56 under its own /48 path
    for (int i = 0; i < level56; i++) begin
      bit [63:0] p = base40 | {40'd0, 8'(i), 8'($urandom), 8'd0};
      void'(env.add(0, p, 56, 1 + (i % 8)));
      filled.push_back(p);
    end
    env.wait_idle();
    check_pools_spec();
    env.check(model.pool_free(5) == 0, $sformatf("%0d level-56 chunks left free",
                                                   model.pool_free(5)));

    // /64 adds that pop chunks down to level 48 and find level 56 empty
    for (int round = 0; round < 8; round++) begin
      bit [63:0] p64;
      if (round % 2 == 0) p64 = {16'h2001, 16'($urandom_range(16'h0d00)), 32'($urandom)};
      else p64 = {16'h2002 + 16'(round % 4 == 1), 48'($urandom)};
      stream_bursts();
      void'(env.modify(0, filled[$urandom_range(filled.size()-1)], 56, 1 + $urandom_range(7)));
      c = env.add(0, p64, 64, 9);
      expect_status(c, hf_regs::S_NO_SPACE, $sformatf("add of %s", prefix_text(p64, 64, 1)));
      void'(env.modify(0, {p64[63:48], 48'd0}, 16, 1 + $urandom_range(7)));
      void'(env.readback(hf_regs::ARR_ENT[0], p64[63:48], 0));
      env.wait_idle();
      default_bursts();
      check_pools_spec();
    end

    // One /56 deleted, so the same kind of add succeeds
    void'(env.delete_route(0, filled[3], 56));
    c = env.add(0, 64'h2001_0abc_0102_0304, 64, 10);
    expect_status(c, hf_regs::S_OK, "add after a level-56 chunk was freed");
    hot(0, 64'h2001_0abc_0102_0304, 64);
    env.wait_idle();
    env.cycles(300);
    check_pools_spec();
  endtask

  // ===========================================================================
  // Double-bit upset in the only free level-64 chunk, taken right after a scrub
  // ===========================================================================

  task free_chunk_double_last();
    int unsigned pool = model.pool[6];
    int unsigned delays[3] = '{0, 5, 30};
    bit [63:0] p48 = 64'h2001_0db8_0102_0000;
    int unsigned chunk;
    int unsigned chunk56;
    int unsigned free_chunk;
    int unsigned bank;
    int unsigned row;
    bit used[int unsigned];
    bit [21:0] lanes[4];
    bit [31:0] value;
    bit [31:0] records[$];
    hf_cmd c;
    bit ok;
    lookups_on(4'b0001);
    src.uniform_pct = 20;
    env.bring_up(4'b0001);
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.setup_next_hops(32, 0);
    hot(0, p48, 48);

    // Every level-64 chunk but one held by a /64 under its own /56 path
    for (int i = 0; i < pool - 1; i++) begin
      void'(env.add(0, p48 | {48'd0, 8'(i), 8'(i * 7 + 3)}, 64, 1 + i));
      hot(0, p48 | {48'd0, 8'(i), 8'(i * 7 + 3)}, 64);
    end
    env.wait_idle();
    check_pools_spec();

    // Chunk IDs from the readback of every pivot on the way down
    c = env.readback(hf_regs::ARR_ENT[0], p48[63:48], 0);
    expect_readback(c, "level-16 pivot");
    chunk = c.cpl_hi[14:0];
    for (int level = 1; level <= 4; level++) begin
      c = readback_entry(0, level, chunk, p48);
      expect_readback(c, $sformatf("level %0d pivot", level));
      chunk = c.cpl_hi[14:0];
    end
    chunk56 = chunk;
    for (int i = 0; i < pool - 1; i++) begin
      c = readback_entry(0, 5, chunk56, p48 | {48'd0, 8'(i), 8'd0});
      expect_readback(c, "level-56 pivot");
      used[c.cpl_hi[14:0]] = 1;
    end
    free_chunk = pool;
    for (int id = 0; id < pool; id++) if (!used.exists(id)) free_chunk = id;
    env.check(used.size() == pool - 1 && free_chunk < pool, $sformatf(
              "%0d distinct level-64 chunks in use, free chunk %0d", used.size(), free_chunk));
    if (free_chunk >= pool) return;
    env.note($sformatf("level-64 chunk %0d is the only free one", free_chunk));

    // Word placement checked on a live chunk: word w sits in bank w[2:0], row {chunk, w[5:3]}.
    // Word 4 of the chunk under path 2 holds its /64, so its lanes are found once.
    c = readback_entry(0, 5, chunk56, p48 | {48'd0, 8'd2, 8'd0});
    expect_readback(c, "level-56 pivot");
    chunk = c.cpl_hi[14:0];
    for (int i = 0; i < 4; i++) begin
      c = readback_entry(0, 6, chunk, p48 | {48'd0, 8'd2, 8'(16 + i)});
      expect_readback(c, "level-64 entry");
      lanes[i] = c.cpl_hi[21:0];
    end
    ok = find_word(hf_pkg::ARR_ENT_L64, lanes, bank, row);
    env.check(ok && bank == 4 && row == chunk * 8, $sformatf(
              "word 4 of chunk %0d sits in bank %0d row %0d, expected bank 4 row %0d", chunk,
              bank, row, chunk * 8));
    if (!ok || bank != 4 || row != chunk * 8) return;

    bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL);
    foreach (delays[round]) begin
      int unsigned word = $urandom_range(63);
      int unsigned leaf_word = (word + 1 + $urandom_range(62)) % 64;
      bit [63:0] leaf = p48 | {48'd0, 8'(100 + round), 8'(4 * leaf_word + $urandom_range(3))};
      bit [63:0] upset = {leaf[63:8], 8'(4 * word)};
      int unsigned found = 0;
      int unsigned waited = 0;
      clear_errors();
      bank = word % 8;
      row  = free_chunk * 8 + word / 8;
      hf_mem_backdoor_pkg::flip2(hf_pkg::ARR_ENT_L64, bank, row, 5, 61);
      env.note($sformatf("double-bit upset in word %0d of free chunk %0d, add %0d cycles later",
                         word, free_chunk, delays[round]));

      // Scrubber on; the add goes out once the error record appears
      bfm.wr(hf_regs::SCRUB_RATE, 1);
      do begin
        bfm.rd(hf_regs::STATUS, value);
        waited++;
      end while ((value & hf_regs::ST_ERRLOG_EMPTY) != 0 && waited < 20000);
      env.check((value & hf_regs::ST_ERRLOG_EMPTY) == 0, "the scrubber logged no error");
      env.cycles(delays[round]);
      // The add writes another word of the chunk, so only a rewrite clears the upset one
      hot(0, leaf, 64);
      hot(0, upset, 62);
      hot(0, upset, 56);
      c = env.add(0, leaf, 64, 20 + round);
      expect_status(c, hf_regs::S_OK, "add that takes the last level-64 chunk");
      env.run(c);

      // The chunk, its entries and the log
      c = readback_entry(0, 5, chunk56, leaf);
      expect_readback(c, "level-56 pivot to the new chunk");
      env.check(c.cpl_hi[14:0] == free_chunk, $sformatf(
                "the add took chunk %0d, the free one was %0d", c.cpl_hi[14:0], free_chunk));
      for (int lane = 0; lane < 4; lane++) begin
        c = readback_entry(0, 6, free_chunk, {upset[63:8], 8'(4 * word + lane)});
        expect_readback(c, $sformatf("lane %0d of the upset word", lane));
      end
      // A scrub pass and a half of the level-64 entries, at least four cycles a word
      env.cycles(6 * 64 * pool + 2000);
      drain_records(records);
      foreach (records[i]) begin
        if (hf_dpi_errlog_array(records[i]) == hf_pkg::ARR_ENT_L64 &&
            hf_dpi_errlog_bank(records[i]) == bank && hf_dpi_errlog_row(records[i]) == row) begin
          found++;
          env.check((records[i] & hf_regs::ERRLOG_DOUBLE) != 0 &&
                    hf_dpi_errlog_source(records[i]) == 2, $sformatf(
                    "record %h of the upset word is not a double-bit scrubber record",
                    records[i]));
        end
      end
      env.check(found == 1, $sformatf(
                "%0d error records for the upset word after a full scrub pass, expected 1", found));
      records.delete();
      bfm.rd(hf_regs::ERR_DOUBLE, value);
      env.check(value == 1, $sformatf("ERR_DOUBLE reads %0d after one double-bit upset", value));

      // Free the chunk again for the next round
      bfm.wr(hf_regs::SCRUB_RATE, 0);
      env.run(env.delete_route(0, leaf, 64));
      env.run(env.barrier());
      env.cycles(500);
      check_pools_spec();
    end
    env.check(env.sb.action_count[hf_regs::ACT_ERR] == 0, $sformatf(
              "%0d lookups returned ERR", env.sb.action_count[hf_regs::ACT_ERR]));
  endtask

  // ===========================================================================
  // Cases from the review of overlapped planning and the push engine
  // ===========================================================================

  // A hit on the first read of one walk while later commands take the freed walk slot
  task restart_slot_reuse();
    bit [63:0] wide = v4(10, 1, 0, 0);
    bit [63:0] c5 = v4(10, 1, 5, 0);
    bit [63:0] c6 = v4(10, 1, 6, 0);
    bit [63:0] d7 = v4(10, 4, 7, 0);
    bit [63:0] d9 = v4(10, 4, 9, 0);
    bit [31:0] restarts_start;
    bit [31:0] restarts_end;
    lookups_on();
    src.uniform_pct = 10;
    env.bring_up();
    env.setup_next_hops(16, 0);
    env.run(env.add(0, c5, 24, 2));
    env.run(env.add(0, c6, 24, 3));
    env.run(env.add(0, d7, 24, 4));
    env.run(env.add(0, d9, 24, 5));
    hot(0, v4(10, 0, 0, 0), 13);
    hot(0, c6, 24);
    hot(0, d7, 24);
    hot(0, d9, 24);
    restarts(restarts_start);
    for (int round = 0; round < 200; round++) begin
      src.enabled = round >= 100;
      bfm.min_burst_beats = 24;
      bfm.max_burst_beats = 24;
      bfm.max_gap = 0;
      void'(env.add(0, wide, 16, 9));
      void'(env.modify(0, c6, 24, round % 2 ? 6 : 3));
      for (int i = 0; i < 4; i++) void'(env.modify(0, d7, 24, i % 2 ? 8 : 7));
      env.wait_idle();
      default_bursts();
      env.run(env.delete_route(0, wide, 16));
      if (round % 50 == 49) begin
        check_path(0, c5, 1);
        check_path(0, c6, 1);
        check_path(0, d7, 1);
        check_path(0, d9, 1);
        env.check(model.route_nh(0, 24, d9) == 5 && model.route_nh(0, 24, c5) == 2,
                  "model changed a bystander route");
      end
    end
    src.enabled = 1;
    env.wait_idle();
    check_pools_spec();
    restarts(restarts_end);
    env.note($sformatf("%0d walk restarts over 200 rounds", restarts_end - restarts_start));
    env.check(restarts_end != restarts_start,
              "PLAN_RESTARTS did not rise, the case was not reached");
  endtask

  // Cover modified, then a delete that collapses (0) or an add that splits (1) under it
  task cover_modify_then(bit split);
    bit [63:0] p24 = v4(10, 1, 5, 0);
    bit [63:0] host = v4(10, 1, 6, 7);
    lookups_on();
    src.uniform_pct = 10;
    env.bring_up();
    env.setup_next_hops(16, 0);
    hot(0, v4(10, 1, 9, 9), 32);
    hot(0, v4(10, 1, 5, 1), 32);
    hot(0, v4(10, 1, 6, 9), 32);
    hot(0, host, 32);
    hot(0, v4(10, 1, 0, 0), 16);
    for (int round = 0; round < 4; round++) begin
      int unsigned wide_length = round % 2 ? 0 : 8;
      bit [63:0] wide = wide_length == 0 ? 64'd0 : v4(10, 0, 0, 0);
      int unsigned first = 1 + round % 4;
      int unsigned changed = 9 + round % 4;
      hf_cmd rb;

      // One burst, no gap
      bfm.min_burst_beats = 20;
      bfm.max_burst_beats = 20;
      bfm.max_gap = 0;
      void'(env.add(0, wide, wide_length, first));
      void'(env.add(0, p24, 24, 2));
      void'(env.modify(0, wide, wide_length, changed));
      if (split) void'(env.add(0, host, 32, 4));
      else void'(env.delete_route(0, p24, 24));
      void'(env.barrier());
      env.wait_idle();
      default_bursts();
      env.cycles(100);

      // Level-16 entry, root header and, after a split, the new level-32 header
      check_path(0, v4(10, 1, 9, 9), 1);
      rb = env.readback(hf_regs::ARR_HDR[0], 0, 0);
      expect_readback(rb, "root header");
      if (split) begin
        int unsigned chunk24;
        hf_cmd c;
        chunk_of(0, v4(10, 1, 0, 0), chunk24);
        c = readback_entry(0, 1, chunk24, host);
        expect_readback(c, "level-24 pivot of the new chunk");
        expect_readback(readback_header(0, 2, c.cpl_hi[14:0], host),
                        "header of the new level-32 chunk");
        check_path(0, host, 2);
      end

      // Back to an empty table
      if (model.present(0, 32, host)) void'(env.delete_route(0, host, 32));
      if (model.present(0, 24, p24)) void'(env.delete_route(0, p24, 24));
      void'(env.delete_route(0, wide, wide_length));
      env.wait_idle();
      env.cycles(100);
    end
    check_pools_spec();
  endtask

  // Header push through 64 inheriting level-40 and 64 level-48 chunks
  task push_fanout_deep();
    bit [63:0] route = 64'h2001_0d00_0000_0000;
    bit [7:0] own40[64];
    bit [7:0] pivot40[64];
    bit [63:0] deep48[64];
    int unsigned nh = 1;
    lookups_on(4'b0001);
    src.key_mode  = KEYS_UNIFORM;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up(4'b0001);
    env.setup_next_hops(32, 0);
    steer_keys(0, route, 24, 60);
    env.run(env.add(0, route, 24, nh));

    // Sixteen level-32 words of four inheriting pivots each
    for (int b = 0; b < 64; b++) begin
      bit [63:0] path32 = route | {24'd0, 8'(b), 32'd0};
      own40[b] = 8'($urandom);
      pivot40[b] = 8'(own40[b] + 1 + $urandom_range(253));
      deep48[b] = path32 | {32'd0, pivot40[b], 8'($urandom), 16'd0};
      void'(env.add(0, path32 | {32'd0, own40[b], 24'd0}, 40, 10 + b % 8));
      void'(env.add(0, deep48[b], 48, 20 + b % 8));
    end
    env.wait_idle();
    check_pools_spec();
    check_fanout_headers(deep48);

    // Route changes under uniform lookups, then with one bank per level hammered
    for (int pass = 0; pass < 4; pass++) begin
      bit [63:0] changed = pass < 2 ? route : 64'd0;
      int unsigned changed_length = pass < 2 ? 24 : 0;
      hf_cmd c;
      if (pass == 2) begin
        // The subtree then inherits the /0 route
        env.run(env.add(0, 0, 0, 3));
        env.run(env.delete_route(0, route, 24));
        check_fanout_headers(deep48);
      end
      if (pass % 2 == 1) begin
        src.key_mode = KEYS_HAMMER;
        foreach (src.hammer_bank[i]) src.hammer_bank[i] = 3'($urandom);
      end else begin
        src.key_mode = KEYS_UNIFORM;
      end
      c = env.modify(0, changed, changed_length, 4 + pass);
      expect_status(c, hf_regs::S_OK, "modify over the subtree");
      env.wait_done(c);
      src.key_mode = KEYS_UNIFORM;
      env.wait_idle();
      check_fanout_headers(deep48);
    end
    check_pools_spec();
  endtask

  // Every header on the paths of the /48s, against the model
  task check_fanout_headers(ref bit [63:0] deep48[64]);
    hf_cmd c;
    int unsigned chunk;
    int unsigned chunk32;
    c = env.readback(hf_regs::ARR_ENT[0], deep48[0][63:48], 0);
    expect_readback(c, "level-16 pivot");
    chunk = c.cpl_hi[14:0];
    c = readback_entry(0, 1, chunk, deep48[0]);
    expect_readback(c, "level-24 entry over the subtree");
    chunk32 = c.cpl_hi[14:0];
    expect_readback(readback_header(0, 2, chunk32, deep48[0]), "level-32 header");
    foreach (deep48[b]) begin
      c = readback_entry(0, 2, chunk32, deep48[b]);
      expect_readback(c, "level-32 pivot");
      chunk = c.cpl_hi[14:0];
      expect_readback(readback_header(0, 3, chunk, deep48[b]), "level-40 header");
      c = readback_entry(0, 3, chunk, deep48[b]);
      expect_readback(c, "level-40 pivot");
      chunk = c.cpl_hi[14:0];
      expect_readback(readback_header(0, 4, chunk, deep48[b]), "level-48 header");
    end
  endtask

  // Root header read back right behind a change of /0, with modifies between
  task root_readback_behind_change();
    bit [63:0] leaves[3] = '{v4(10, 9, 1, 0), v4(10, 9, 2, 0), v4(10, 77, 3, 0)};
    lookups_on();
    src.uniform_pct = 20;
    env.bring_up();
    env.setup_next_hops(16, 0);
    env.run(env.add(0, 0, 0, 1));
    foreach (leaves[i]) begin
      env.run(env.add(0, leaves[i], 24, 2 + i));
      hot(0, leaves[i], 24);
    end
    for (int round = 0; round < 12; round++) begin
      int unsigned between = round % 4;
      bfm.min_burst_beats = 4 * (2 + between);
      bfm.max_burst_beats = 4 * (2 + between);
      bfm.max_gap = 0;
      case (round % 3)
        0: void'(env.modify(0, 0, 0, 7 + round % 5));
        1: void'(env.delete_route(0, 0, 0));
        default: void'(env.add(0, 0, 0, 7 + round % 5));
      endcase
      for (int i = 0; i < between; i++) void'(env.modify(0, leaves[i], 24, 12 + round % 4));
      void'(env.readback(hf_regs::ARR_HDR[0], 0, 0));
      env.wait_idle();
      default_bursts();
      env.cycles(50);
    end
    check_pools_spec();
  endtask

  // ===========================================================================
  // Cases from the planner pipeline model
  // ===========================================================================

  // Add and delete of one /24 in one burst, the bank of its word hammered on odd rounds
  task add_delete_rmw_window();
    bit [63:0] c5 = v4(10, 1, 5, 0);
    bit [63:0] c6 = v4(10, 1, 6, 0);
    int unsigned chunk24;
    lookups_on();
    src.uniform_pct = 10;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up();
    env.setup_next_hops(16, 0);
    env.run(env.add(0, c5, 24, 1));
    chunk_of(0, c5, chunk24);
    hot(0, c5, 24);
    hot(0, c6, 24);
    src.hammer_bank[0] = c6[52:50];
    src.hammer_bank[1] = c6[44:42];
    for (int round = 0; round < 200; round++) begin
      hf_cmd c;
      src.key_mode = round % 2 ? KEYS_HAMMER : KEYS_MIXED;
      for (int level = 2; level < 7; level++) src.hammer_bank[level] = 3'($urandom);
      bfm.min_burst_beats = 8;
      bfm.max_burst_beats = 8;
      bfm.max_gap = 0;
      void'(env.add(0, c6, 24, 2));
      void'(env.delete_route(0, c6, 24));
      env.wait_idle();
      default_bursts();
      c = readback_entry(0, 1, chunk24, c6);
      expect_readback(c, "entry of the deleted /24");
    end
    src.key_mode = KEYS_MIXED;
    check_path(0, c5, 1);
    check_pools_spec();
    note_restarts("add and delete in one burst");
  endtask

  // The away-and-back modifies of read_inside_window, which must restart a walk
  task read_inside_window_restart();
    hf_route_t r[3];
    int unsigned first_nh[3] = '{1, 2, 4};
    bit [31:0] restarts_start;
    bit [31:0] restarts_end;
    window_routes(r, first_nh, 32);
    restarts(restarts_start);
    for (int pass = 0; pass < 2; pass++) begin
      src.enabled = pass == 1;
      for (int round = 0; round < 24; round++) begin
        hf_route_t route = r[round%3];
        bfm.min_burst_beats = 8;
        bfm.max_burst_beats = 8;
        void'(env.modify(0, route.prefix, route.length, 10 + $urandom_range(20)));
        void'(env.modify(0, route.prefix, route.length, first_nh[round%3]));
        if (round % 2) env.wait_idle();
        else env.cycles($urandom_range(20));
      end
      env.wait_idle();
      default_bursts();
      check_window_routes(r, first_nh);
    end
    src.enabled = 1;
    restarts(restarts_end);
    env.note($sformatf("%0d walk restarts", restarts_end - restarts_start));
    env.check(restarts_end != restarts_start,
              "PLAN_RESTARTS did not rise over the away-and-back modifies");
  endtask

  // Modify away and back with 0 to 40 unused window beats between the two commands
  task same_cycle_restart();
    hf_route_t r[3];
    window_routes(r, '{5, 5, 5}, 16);

    // A beat with its strobes low is accepted and dropped, so it spaces the commands
    for (int pass = 0; pass < 2; pass++) begin
      src.enabled = pass == 1;
      for (int gap = 0; gap <= 40; gap++) begin
        for (int rep = 0; rep < 3; rep++) begin
          foreach (r[i]) begin
            bfm.min_burst_beats = 8 + gap;
            bfm.max_burst_beats = 8 + gap;
            bfm.max_gap = 0;
            void'(env.modify(0, r[i].prefix, r[i].length, 1));
            repeat (gap) bfm.push_junk(8'h00);
            void'(env.modify(0, r[i].prefix, r[i].length, 5));
            env.wait_idle();
          end
        end
        if (gap % 10 == 0) foreach (r[i]) check_path(0, r[i].prefix, 2);
      end
    end
    default_bursts();
    src.enabled = 1;
    foreach (r[i]) begin
      env.check(model.route_nh(0, r[i].length, r[i].prefix) == 5, "model lost the next hop");
      check_path(0, r[i].prefix, 2);
    end
    note_restarts("gap sweep");
  endtask

  // A split's link waits in a hammered level-16 bank while the modify behind it is ready
  // ===========================================================================
  // A window's worth of commands behind one whose write waits in a hammered bank
  // ===========================================================================

  // The oldest command commits at once but its write waits for an idle slot, so the
  // commands behind it wrap the sequence numbers of every slot of the window
  task slot_wrap_hammer();
    bit [63:0] held = v4(10, 70, 0, 0);
    int unsigned seconds[12] = '{0, 8, 12, 16, 20, 24, 28, 32, 40, 44, 48, 52};
    bit [63:0] others[12];
    bit [31:0] value;
    bit [31:0] mask;
    hf_cmd c;
    lookups_on();
    src.uniform_pct = 0;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up();
    env.setup_next_hops(32, 0);
    env.run(env.add(0, held, 16, 1));
    foreach (others[i]) begin
      others[i] = v4(11, seconds[i], 0, 0);
      void'(env.add(0, others[i], 16, 2 + i % 8));
    end
    env.wait_idle();

    // Every lookup reads the level-16 word of 10.68/14, in bank 1
    src.hot.delete();
    hot(0, v4(10, 68, 0, 0), 14);
    hot(0, held, 16);
    stream_bursts();
    for (int round = 0; round < 24; round++) begin
      int unsigned behind = plan_depth + 2 + round % 4;
      void'(env.modify(0, held, 16, 1 + round % 4));
      for (int i = 0; i < behind; i++)
        void'(env.modify(0, others[(round + i) % 12], 16, env.any_nh()));
      c = env.readback(hf_regs::ARR_ENT[0], held[63:48], 0);
      model.predict_entry(0, 0, held, value, mask);
      c.exp_data  = value;
      c.data_mask = mask;
      void'(env.modify(0, held, 16, 5 + round % 4));
      env.wait_idle();
    end
    check_path(0, held, 1);
    foreach (others[i]) check_path(0, others[i], 1);
    note_restarts("slot wrap rounds done");

    // Telemetry at a closing barrier
    env.run(env.barrier());
  endtask

  // ===========================================================================
  // One write that restarts several younger walks
  // ===========================================================================

  // With the back held by a header push, the younger adds under lanes 1 to 3 of one
  // level-16 word are walked while the older command waits, so its write to lane 0
  // restarts every one of them that had read the word, at least two on any window
  task restart_fanout();
    int unsigned rounds = 8;
    bit [31:0] first;
    bit [31:0] last;
    lookups_on();
    src.uniform_pct = 10;
    env.bring_up();
    env.setup_next_hops(64, 0);
    setup_delay();

    for (int round = 0; round < rounds; round++) begin
      bit [63:0] lane0 = v4(40, 4 * round, 0, 0);
      src.hot.delete();
      hot(0, delay16, 16);
      hot(0, lane0, 14);

      // Lanes 1 to 3 hold pivots, lane 0 is turned between own and inherited
      default_bursts();
      for (int j = 1; j < 4; j++) begin
        env.run(env.add(0, v4(40, 4 * round + j, 0, 0), 16, 1 + j));
        env.run(env.add(0, v4(40, 4 * round + j, 200, 0), 24, 5 + j));
      end
      if (round % 2) env.run(env.add(0, lane0, 16, 9));
      env.wait_idle();
      env.cycles(50);
      restarts(first);

      bfm.min_burst_beats = 40;
      bfm.max_burst_beats = 40;
      bfm.max_gap = 0;
      void'(env.modify(0, delay16, 16, 3 + round % 8));
      if (round % 2) void'(env.delete_route(0, lane0, 16));
      else void'(env.add(0, lane0, 16, 10 + round));
      for (int k = 0; k < 6; k++)
        void'(env.add(0, v4(40, 4 * round + 1 + k % 3, 10 + k, 0), 24, 20 + k));
      env.wait_idle();
      restarts(last);
      env.note($sformatf("round %0d: PLAN_RESTARTS rose by %0d", round, last - first));
      env.check(last - first >= 2, $sformatf(
                "round %0d: PLAN_RESTARTS rose by %0d after one write under two or more walks",
                round, last - first));
      default_bursts();
      env.cycles(100);
      check_path(0, lane0, 1);
      for (int k = 0; k < 6; k++) check_path(0, v4(40, 4 * round + 1 + k % 3, 10 + k, 0), 1);
    end
    env.wait_idle();
    check_pools_spec();
  endtask

  task split_then_modify_hammer();
    bit [63:0] p24 = v4(10, 1, 5, 0);
    lookups_on();
    src.uniform_pct = 0;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up();
    env.setup_next_hops(16, 0);

    // Every key lies under 10.1/16, so the level-16 bank of 10.1 is busy in all but the idle
    // slots while the level-24 banks are used one cycle in eight or less
    repeat (3) hot(0, v4(10, 1, 0, 0), 16);
    hot(0, v4(10, 1, 5, 1), 32);
    for (int round = 0; round < 100; round++) begin
      bfm.min_burst_beats = 8;
      bfm.max_burst_beats = 8;
      bfm.max_gap = 0;
      expect_status(env.add(0, p24, 24, 1), hf_regs::S_OK, "add that splits");
      expect_status(env.modify(0, p24, 24, 2), hf_regs::S_OK, "modify under the new chunk");
      env.wait_idle();
      default_bursts();
      if (round % 10 == 0) check_path(0, v4(10, 1, 5, 1), 1);
      env.run(env.delete_route(0, p24, 24));
      env.cycles(50);
    end
    check_pools_spec();
    note_restarts("split then modify, level-16 bank hammered");
  endtask

  // Header readback of a level-32 chunk right behind a change that pushes into it
  task readback_behind_push();
    bit [63:0] host = v4(10, 1, 6, 7);
    bit [63:0] others[2] = '{v4(10, 9, 1, 0), v4(10, 9, 2, 0)};
    int unsigned chunk24;
    int unsigned chunk32;
    hf_cmd c;
    lookups_on();
    src.uniform_pct = 10;
    env.bring_up();
    env.setup_next_hops(16, 0);
    env.run(env.add(0, v4(10, 0, 0, 0), 8, 1));
    env.run(env.add(0, host, 32, 5));
    foreach (others[i]) env.run(env.add(0, others[i], 24, 6));
    hot(0, v4(10, 1, 6, 0), 24);
    chunk_of(0, host, chunk24);
    c = readback_entry(0, 1, chunk24, host);
    expect_readback(c, "level-24 pivot");
    chunk32 = c.cpl_hi[14:0];

    // The /8 over the chunk, then the /0 once the /8 is gone
    for (int round = 0; round < 12; round++) begin
      int unsigned between = round % 3;
      int unsigned length = round < 9 ? 8 : 0;
      bit [63:0] wide = round < 9 ? v4(10, 0, 0, 0) : 64'd0;
      if (round == 9) begin
        env.run(env.add(0, 0, 0, 1));
        env.run(env.delete_route(0, v4(10, 0, 0, 0), 8));
      end
      bfm.min_burst_beats = 4 * (2 + between);
      bfm.max_burst_beats = 4 * (2 + between);
      bfm.max_gap = 0;
      void'(env.modify(0, wide, length, 2 + round % 8));
      for (int i = 0; i < between; i++) void'(env.modify(0, others[i], 24, 7 + round % 4));
      void'(readback_header(0, 2, chunk32, host));
      env.wait_idle();
      default_bursts();
    end
    check_pools_spec();
    note_restarts("readback behind a push");
  endtask

  // A split under a leaf whose header a push of the command ahead rewrites
  task split_behind_push();
    bit [63:0] route = 64'h2001_0d00_0000_0000;
    bit [63:0] deep = 64'h2001_0db8_0001_0000;
    bit [63:0] leaf56 = 64'h2001_0db8_0200_0100;
    bit [63:0] host = v4(10, 1, 6, 7);
    lookups_on(4'b0101);
    src.uniform_pct = 10;
    env.bring_up(4'b0100);
    env.setup_next_hops(16, 0);
    hot(2, 64'h2001_0db8_0200_0200, 64);
    hot(2, 64'h2001_0db8_0200_0100, 64);
    hot(2, 64'h2001_0db8_0200_0000, 40);
    hot(0, v4(10, 1, 6, 9), 32);
    hot(0, host, 32);

    // IPv6: the /24 over chunks at levels 32 to 48, a /56 split under level 40
    env.run(env.add(2, route, 24, 1));
    env.run(env.add(2, deep, 48, 3));
    for (int round = 0; round < 8; round++) begin
      bfm.min_burst_beats = 8;
      bfm.max_burst_beats = 8;
      bfm.max_gap = 0;
      void'(env.modify(2, route, 24, 2 + round % 4));
      void'(env.add(2, leaf56, 56, 4));
      env.wait_idle();
      default_bursts();
      check_path(2, 64'h2001_0db8_0200_0200, 6);
      check_path(2, leaf56, 6);
      env.run(env.delete_route(2, leaf56, 56));
    end

    // IPv4: the /0 over a level-24 chunk of inheriting entries, a /32 split under it
    env.run(env.add(0, 0, 0, 1));
    env.run(env.add(0, v4(10, 1, 5, 0), 24, 6));
    for (int round = 0; round < 3; round++) begin
      bfm.min_burst_beats = 8;
      bfm.max_burst_beats = 8;
      bfm.max_gap = 0;
      void'(env.modify(0, 0, 0, 2 + round));
      void'(env.add(0, host, 32, 4));
      env.wait_idle();
      default_bursts();
      check_path(0, v4(10, 1, 6, 9), 2);
      env.run(env.delete_route(0, host, 32));
    end
    check_pools_spec();
    note_restarts("splits behind pushes");
  endtask

endclass
