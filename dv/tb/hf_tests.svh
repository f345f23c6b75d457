// =============================================================================
// hf_tests.svh : Directed, random, reset and measurement tests
// =============================================================================

typedef enum int {
  RANDOM_PLAIN,
  RANDOM_HAMMER,
  RANDOM_DENSE,
  RANDOM_DENSE6,
  RANDOM_SCRUB
} hf_random_e;

typedef class hf_tests_overlap;
typedef class hf_tests_progress;
typedef class hf_tests_errors;
typedef class hf_tests_hammer;
typedef class hf_tests_bounds;
typedef class hf_tests_update;
typedef class hf_tests_telemetry;

class hf_tests;

  hf_env env;
  hf_ref_model model;
  hf_lookup_src src;
  hf_cpu_bfm bfm;
  virtual hf_dut_if vif;
  hf_route_t routes[$];

  // Register reads of reset_in_traffic run while this is set. It is a member
  // and not a local of that task, because Verilator gives a join_none
  // process its own copy of the task's locals.
  bit reading;

  function new(hf_env env);
    this.env = env;
    model = env.model;
    src = env.src;
    bfm = env.bfm;
    vif = env.vif;
  endfunction

  task run(string name);
    env.test_name = name;
    env.start();
    case (name)
      "smoke": smoke();
      "prefix_lengths": prefix_lengths();
      "split_deep": split_deep();
      "delete_replacement": delete_replacement();
      "modify_pivot": modify_pivot();
      "status_codes": status_codes();
      "hidden_prefix": hidden_prefix();
      "hidden_deep": hidden_deep();
      "dependent_pairs": dependent_pairs();
      "nh_reuse_hammer": nh_reuse_hammer();
      "ecmp_resize": ecmp_resize();
      "default_flap": default_flap();
      "default_modify_deep": default_modify_deep();
      "no_space": no_space();
      "bad_args": bad_args();
      "readback": readback_walk();
      "barrier": barrier_test();
      "barrier_behind_ranges": barrier_behind_ranges();
      "window_backpressure": window_backpressure();
      "cpl_fifo_full": cpl_fifo_full();
      "window_protocol": window_protocol();
      "cpl_pop_empty": cpl_pop_empty();
      "csr_regs": csr_regs();
      "irq_causes": irq_causes();
      "irq_win_error_read": irq_win_error_read();
      "ecc_double_chunk": ecc_double_chunk();
      "ecc_single": ecc_single();
      "ecc_log_overflow": ecc_log_overflow();
      "collapse_reuse": collapse_reuse();
      "link_before_fill": link_before_fill();
      "read_inside_window": read_inside_window();
      "copy_behind_read": copy_behind_read();
      "scrub_churn": scrub_churn();
      "hammered_upset": hammered_upset();
      "errlog": errlog_repeat_upset();
      "errlog_rewrite": errlog_rewrite();
      "errlog_hold_upset": errlog_hold_upset();
      "freelist_upset": freelist_upset();
      "free_chunk_double": free_chunk_double();
      "small_tables": small_tables();
      "random_mixed": random_mixed(RANDOM_PLAIN);
      "random_hammer": random_mixed(RANDOM_HAMMER);
      "random_dense": random_mixed(RANDOM_DENSE);
      "random_dense6": random_mixed(RANDOM_DENSE6);
      "random_scrub": random_mixed(RANDOM_SCRUB);
      "reset_traffic": reset_traffic();
      "reset_first_access": reset_first_access();
      "meas_insert24": meas_insert24(0);
      "meas_insert24_hammer": meas_insert24(1);
      "meas_default_change": meas_default_change();
      "meas_modify_rate_short": meas_modify_rate(5000);
      "meas_modify_rate": meas_modify_rate(100000);
      "meas_modify_rate_v6_short": meas_modify_rate_v6(4000);
      "meas_modify_rate_v6": meas_modify_rate_v6(100000);
      default: begin
        hf_tests_overlap more;
        hf_tests_progress progress;
        hf_tests_errors errors;
        hf_tests_hammer hammer;
        hf_tests_bounds bounds;
        hf_tests_update update;
        hf_tests_telemetry telemetry;
        bit found;
        more = new(env);
        more.run_overlap(name, found);
        if (!found) begin
          progress = new(env);
          progress.run_progress(name, found);
        end
        if (!found) begin
          errors = new(env);
          errors.run_errors(name, found);
        end
        if (!found) begin
          hammer = new(env);
          hammer.run_hammer(name, found);
        end
        if (!found) begin
          bounds = new(env);
          bounds.run_bounds(name, found);
        end
        if (!found) begin
          update = new(env);
          update.run_update(name, found);
        end
        if (!found) begin
          telemetry = new(env);
          telemetry.run_telemetry(name, found);
        end
        if (!found) $fatal(1, "unknown test %s", name);
      end
    endcase
    env.finish();
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function void hot(int unsigned table_id, bit [63:0] prefix, int unsigned length);
    src.add_hot(table_id, prefix, length);
  endfunction

  function void track(int unsigned table_id, bit [63:0] prefix, int unsigned length);
    hf_route_t r;
    r.table_id = table_id;
    r.prefix   = prefix & prefix_mask(length);
    r.length   = length;
    routes.push_back(r);
    hot(table_id, prefix, length);
  endfunction

  function void expect_status(hf_cmd c, int unsigned status, string what);
    env.check(c.exp_status == status, $sformatf(
              "%s: model predicts %s, the test expects %s",
              what,
              hf_regs::status_name(
                  c.exp_status
              ),
              hf_regs::status_name(
                  status
              )
              ));
  endfunction

  task lookups_on(int unsigned tables_mask = 4'b0001);
    src.tables.delete();
    for (int t = 0; t < 4; t++) if (tables_mask[t]) src.tables.push_back(t);
    src.enabled = 1;
  endtask

  task load(hf_route_gen gen, int unsigned count);
    for (int i = 0; i < count; i++) begin
      bit [63:0] prefix;
      int unsigned length;
      gen.next(prefix, length);
      void'(env.add(gen.table_id, prefix, length, env.any_nh()));
      track(gen.table_id, prefix, length);
      if (bfm.beat_q.size() > 2000) env.cycles(400);
    end
    env.wait_idle();
  endtask

  // Routes from the generator, added and tracked without waiting
  task add_generated(hf_route_gen gen, int unsigned count);
    for (int i = 0; i < count; i++) begin
      bit [63:0] prefix;
      int unsigned length;
      gen.next(prefix, length);
      void'(env.add(gen.table_id, prefix, length, env.any_nh()));
      track(gen.table_id, prefix, length);
    end
  endtask

  // IPv4 keys carry zero below bit 96, written between the source's edges
  task zero_low_key_bits();
    fork
      forever begin
        @(negedge vif.clk);
        vif.lookup_key[95:0] = '0;
      end
    join_none
  endtask

  function hf_route_t pick_route();
    return routes[$urandom_range(routes.size()-1)];
  endfunction

  // ===========================================================================
  // Smoke
  // ===========================================================================

  task smoke();
    hf_cmd c;
    lookups_on();
    env.bring_up();
    void'(env.nh_write(5, hf_regs::NH_FORWARD, 18'h1234));
    c = env.add(0, v4(10, 0, 0, 0), 8, 5);
    env.run(c);
    expect_status(c, hf_regs::S_OK, "add 10/8");
    hot(0, v4(10, 0, 0, 0), 8);
    env.cycles(2000);
  endtask

  // ===========================================================================
  // Prefix lengths in all four tables
  // ===========================================================================

  task prefix_lengths();
    int unsigned v4_spread[] = '{0, 8, 15, 16, 17, 23, 24, 25, 31, 32, 33};
    int unsigned v6_spread[] = '{0, 8, 15, 16, 17, 23, 24, 25, 31, 32, 33, 47, 48, 49, 63, 64, 65};
    hf_route_t added[$];
    lookups_on(4'b1111);
    env.bring_up(4'b1100);
    env.setup_next_hops(64);
    for (int t = 0; t < 4; t++) begin
      bit [63:0] base = {$urandom, $urandom};
      int unsigned lengths[$];

      // Every length in the nested tables, where a short prefix's range is mostly
      // covered by the longer ones, and a sample in the spread tables
      if (t % 2 == 0) for (int length = 0; length <= (t < 2 ? 33 : 65); length++)
        lengths.push_back(length);
      else if (t < 2) foreach (v4_spread[i]) lengths.push_back(v4_spread[i]);
      else foreach (v6_spread[i]) lengths.push_back(v6_spread[i]);
      foreach (lengths[i]) begin
        // Tables 0 and 2 nest every length on one base, tables 1 and 3 spread them
        bit [63:0] prefix = (t % 2 == 0) ? base : {$urandom, $urandom};
        int unsigned limit = t < 2 ? 32 : 64;
        hf_cmd c = env.add(t, prefix, lengths[i], env.any_nh());
        if (lengths[i] > limit) expect_status(c, hf_regs::S_BAD_ARG, "add past the family width");
        else begin
          hf_route_t r;
          r.table_id = t;
          r.prefix   = prefix & prefix_mask(lengths[i]);
          r.length   = lengths[i];
          added.push_back(r);
          hot(t, prefix, lengths[i]);
        end
      end
    end
    env.wait_idle();
    env.cycles(1000);
    foreach (added[i])
      void'(env.modify(added[i].table_id, added[i].prefix, added[i].length, env.any_nh()));
    env.wait_idle();
    env.cycles(1000);
    added.shuffle();
    foreach (added[i]) begin
      hf_cmd c = env.delete_route(added[i].table_id, added[i].prefix, added[i].length);
      expect_status(c, hf_regs::S_OK, "delete of an added length");
      if (i % 8 == 7) env.cycles(200);
    end
    env.wait_idle();
    env.cycles(500);
    env.check_pools();
    env.check(model.route_count == 0, "routes left after deleting every length");
  endtask

  // ===========================================================================
  // Split from level 16 to level 32 in one command
  // ===========================================================================

  task split_deep();
    bit [63:0] parent = v4(10, 20, 0, 0);
    lookups_on();
    src.uniform_pct = 5;
    env.bring_up();
    env.setup_next_hops(32, 1);
    env.run(env.add(0, parent, 16, 3));
    hot(0, parent, 16);
    env.cycles(300);
    for (int i = 0; i < 6; i++) begin
      bit [63:0] host = v4(10, 20, $urandom_range(255), $urandom_range(255));
      hf_cmd c = env.add(0, host, 32, env.any_nh());
      expect_status(c, hf_regs::S_OK, "split to /32");
      hot(0, host, 32);
      hot(0, host, 24);
      env.run(c);
      env.cycles(200);
      env.run(env.delete_route(0, host, 32));
      env.cycles(200);
    end
    env.check_pools();
  endtask

  // ===========================================================================
  // Delete with a replacement inside and above the level
  // ===========================================================================

  task delete_replacement();
    lookups_on(4'b0101);
    src.uniform_pct = 5;
    env.bring_up(4'b0100);
    env.setup_next_hops(32, 1);
    // Inside level 24, then above it
    env.run(env.add(0, v4(10, 1, 0, 0), 20, 1));
    env.run(env.add(0, v4(10, 1, 2, 0), 24, 2));
    env.run(env.add(0, v4(10, 0, 0, 0), 12, 3));
    env.run(env.add(0, v4(10, 2, 3, 0), 24, 4));
    hot(0, v4(10, 1, 0, 0), 20);
    hot(0, v4(10, 2, 0, 0), 16);
    env.cycles(300);
    env.run(env.delete_route(0, v4(10, 1, 2, 0), 24));
    env.run(env.delete_route(0, v4(10, 2, 3, 0), 24));
    env.cycles(300);
    // Inside level 32, then above it
    env.run(env.add(0, v4(10, 1, 2, 64), 26, 5));
    env.run(env.add(0, v4(10, 1, 2, 80), 28, 6));
    env.run(env.add(0, v4(10, 1, 2, 8), 30, 7));
    hot(0, v4(10, 1, 2, 0), 24);
    env.cycles(300);
    env.run(env.delete_route(0, v4(10, 1, 2, 80), 28));
    env.run(env.delete_route(0, v4(10, 1, 2, 8), 30));
    env.run(env.delete_route(0, v4(10, 1, 2, 64), 26));
    // No replacement at all
    env.run(env.add(0, v4(99, 9, 9, 0), 24, 8));
    hot(0, v4(99, 9, 9, 0), 24);
    env.cycles(200);
    env.run(env.delete_route(0, v4(99, 9, 9, 0), 24));
    // IPv6, inside level 48 and above it
    env.run(env.add(2, 64'h2001_0db8_0000_0000, 32, 9));
    env.run(env.add(2, 64'h2001_0db8_1200_0000, 42, 10));
    env.run(env.add(2, 64'h2001_0db8_1234_0000, 48, 11));
    env.run(env.add(2, 64'h2001_0db8_5678_0000, 48, 12));
    hot(2, 64'h2001_0db8_0000_0000, 32);
    hot(2, 64'h2001_0db8_1234_0000, 44);
    env.cycles(300);
    env.run(env.delete_route(2, 64'h2001_0db8_1234_0000, 48));
    env.run(env.delete_route(2, 64'h2001_0db8_5678_0000, 48));
    env.cycles(300);
    env.check_pools();
  endtask

  // ===========================================================================
  // Modify of a pivot's route
  // ===========================================================================

  task modify_pivot();
    lookups_on(4'b0101);
    src.uniform_pct = 5;
    env.bring_up(4'b0100);
    env.setup_next_hops(32, 1);
    env.run(env.add(0, v4(10, 3, 0, 0), 24, 1));
    env.run(env.add(0, v4(10, 3, 0, 7), 32, 2));
    env.run(env.add(0, v4(10, 4, 0, 0), 16, 3));
    env.run(env.add(0, v4(10, 4, 5, 0), 24, 4));
    env.run(env.add(0, v4(10, 0, 0, 0), 8, 5));
    env.run(env.add(0, v4(10, 9, 9, 9), 32, 6));
    env.run(env.add(2, 64'h2001_0db8_0000_0000, 32, 7));
    env.run(env.add(2, 64'h2001_0db8_0001_0000, 48, 8));
    hot(0, v4(10, 3, 0, 0), 24);
    hot(0, v4(10, 4, 0, 0), 16);
    hot(0, v4(10, 0, 0, 0), 8);
    hot(2, 64'h2001_0db8_0000_0000, 32);
    hot(2, 64'h2001_0db8_0001_0000, 48);
    env.cycles(300);
    for (int round = 0; round < 4; round++) begin
      env.run(env.modify(0, v4(10, 3, 0, 0), 24, env.any_nh()));
      env.run(env.modify(0, v4(10, 4, 0, 0), 16, env.any_nh()));
      env.run(env.modify(0, v4(10, 0, 0, 0), 8, env.any_nh()));
      env.run(env.modify(2, 64'h2001_0db8_0000_0000, 32, env.any_nh()));
      env.cycles(200);
    end
  endtask

  // ===========================================================================
  // EXISTS and NOT_FOUND
  // ===========================================================================

  task status_codes();
    hf_cmd c;
    lookups_on();
    env.bring_up();
    env.setup_next_hops(16, 0);
    env.run(env.add(0, v4(20, 1, 0, 0), 16, 1));
    c = env.add(0, v4(20, 1, 0, 0), 16, 2);
    expect_status(c, hf_regs::S_EXISTS, "duplicate add");
    c = env.add(0, v4(20, 1, 77, 0), 16, 2);
    expect_status(c, hf_regs::S_EXISTS, "duplicate add with host bits");
    c = env.delete_route(0, v4(20, 2, 0, 0), 16);
    expect_status(c, hf_regs::S_NOT_FOUND, "absent delete");
    c = env.modify(0, v4(20, 2, 0, 0), 16, 3);
    expect_status(c, hf_regs::S_NOT_FOUND, "absent modify");
    c = env.delete_route(0, v4(20, 1, 0, 0), 17);
    expect_status(c, hf_regs::S_NOT_FOUND, "delete of a longer absent prefix");
    c = env.delete_route(0, v4(20, 1, 0, 0), 16);
    expect_status(c, hf_regs::S_OK, "delete");
    c = env.delete_route(0, v4(20, 1, 0, 0), 16);
    expect_status(c, hf_regs::S_NOT_FOUND, "second delete");
    c = env.modify(0, 0, 0, 4);
    expect_status(c, hf_regs::S_NOT_FOUND, "modify of an absent default");
    hot(0, v4(20, 1, 0, 0), 16);
    env.wait_idle();
    env.cycles(200);
  endtask

  // ===========================================================================
  // Hidden prefixes
  // ===========================================================================

  task hidden_prefix();
    hf_cmd c;
    lookups_on();
    src.uniform_pct = 5;
    env.bring_up();
    env.setup_next_hops(16, 0);
    hot(0, v4(10, 0, 0, 0), 22);
    env.run(env.add(0, v4(10, 0, 0, 0), 23, 1));
    env.run(env.add(0, v4(10, 0, 0, 0), 24, 2));
    env.run(env.add(0, v4(10, 0, 1, 0), 24, 3));
    c = env.add(0, v4(10, 0, 0, 0), 23, 4);
    expect_status(c, hf_regs::S_OK, "add of a hidden /23");
    c = env.modify(0, v4(10, 0, 0, 0), 23, 5);
    expect_status(c, hf_regs::S_OK, "modify of a hidden /23");
    c = env.delete_route(0, v4(10, 0, 0, 0), 23);
    expect_status(c, hf_regs::S_OK, "delete of a hidden /23");
    env.wait_idle();
    env.cycles(200);
    // Hidden again, then uncovered by deleting one /24
    env.run(env.add(0, v4(10, 0, 0, 0), 23, 6));
    env.run(env.delete_route(0, v4(10, 0, 0, 0), 24));
    env.cycles(200);
    c = env.add(0, v4(10, 0, 0, 0), 23, 7);
    expect_status(c, hf_regs::S_EXISTS, "add of an uncovered /23");
    env.wait_idle();
    env.cycles(200);
  endtask

  // A hidden /24 uncovered at level 32, where the replacement lies above the level
  task hidden_deep();
    hf_cmd c;
    lookups_on();
    src.uniform_pct = 5;
    env.bring_up();
    env.setup_next_hops(16, 0);
    hot(0, v4(10, 1, 1, 0), 24);
    env.run(env.add(0, v4(10, 1, 0, 0), 16, 1));
    env.run(env.add(0, v4(10, 1, 1, 0), 25, 2));
    env.run(env.add(0, v4(10, 1, 1, 128), 25, 3));
    // The /24 is held at level 24 by the pivot's child header, although no
    // key matches it, so the statuses follow a present prefix
    c = env.add(0, v4(10, 1, 1, 0), 24, 4);
    expect_status(c, hf_regs::S_OK, "add of a /24 under its two /25 halves");
    env.run(c);
    c = env.add(0, v4(10, 1, 1, 0), 24, 5);
    expect_status(c, hf_regs::S_EXISTS, "second add of a held /24");
    env.run(c);
    c = env.modify(0, v4(10, 1, 1, 0), 24, 6);
    expect_status(c, hf_regs::S_OK, "modify of a held /24");
    env.run(c);
    c = env.delete_route(0, v4(10, 1, 1, 0), 24);
    expect_status(c, hf_regs::S_OK, "delete of a held /24");
    env.run(c);
    c = env.delete_route(0, v4(10, 1, 1, 0), 24);
    expect_status(c, hf_regs::S_NOT_FOUND, "second delete of the /24");
    env.run(c);
    c = env.add(0, v4(10, 1, 1, 0), 24, 7);
    expect_status(c, hf_regs::S_OK, "add of the /24 after its delete");
    env.run(c);
    env.cycles(200);
    env.run(env.delete_route(0, v4(10, 1, 1, 0), 25));
    env.cycles(300);
    env.run(env.delete_route(0, v4(10, 1, 1, 128), 25));
    env.cycles(300);
  endtask

  // ===========================================================================
  // Dependent commands back to back on one word and one path
  // ===========================================================================

  task dependent_pairs();
    bit [63:0] base = v4(10, 7, 0, 0);
    lookups_on();
    src.uniform_pct = 5;
    env.bring_up();
    env.setup_next_hops(32, 1);
    hot(0, base, 16);
    env.run(env.add(0, base, 16, 1));
    for (int round = 0; round < 40; round++) begin
      bit [63:0] p24 = v4(10, 7, $urandom_range(15), 0);
      bit [63:0] p32 = p24 | {24'd0, 8'($urandom), 32'd0};
      case (round % 4)
        0: begin
          void'(env.add(0, p24, 24, env.any_nh()));
          void'(env.delete_route(0, p24, 24));
        end
        1: begin
          if (!model.present(0, 24, p24)) env.run(env.add(0, p24, 24, env.any_nh()));
          void'(env.add(0, p32, 32, env.any_nh()));
          void'(env.modify(0, p24, 24, env.any_nh()));
        end
        2: begin
          void'(env.add(0, p32, 32, env.any_nh()));
          void'(env.modify(0, p32, 32, env.any_nh()));
          void'(env.delete_route(0, p32, 32));
        end
        default: begin
          void'(env.add(0, p24 | {16'd0, 8'd0, 40'd0}, 22, env.any_nh()));
          void'(env.add(0, p24, 24, env.any_nh()));
          void'(env.delete_route(0, p24, 22));
        end
      endcase
      env.cycles($urandom_range(100));
    end
    env.wait_idle();
    env.cycles(200);
    env.check_pools();
  endtask

  // ===========================================================================
  // Next-hop write after the route stops using the entry, bank hammered
  // ===========================================================================

  task nh_reuse_hammer();
    lookups_on();
    src.key_mode = KEYS_HAMMER;
    src.uniform_pct = 0;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up();
    for (int i = 1; i <= 8; i++) void'(env.nh_write(i, hf_regs::NH_FORWARD, 1000 + i));
    env.wait_idle();
    for (int round = 0; round < 16; round++) begin
      bit [63:0] prefix = v4(30 + round, 1 + $urandom_range(200), $urandom_range(255), 0);
      int unsigned old_nh = 1 + (round % 4);
      int unsigned new_nh = 5 + (round % 4);
      int unsigned length = round % 2 ? 16 : 24;
      src.hot.delete();
      hot(0, prefix, length);
      src.hammer_bank[0] = prefix[52:50];
      src.hammer_bank[1] = prefix[44:42];
      src.hammer_bank[2] = 3'($urandom);
      env.run(env.add(0, prefix, length, old_nh));
      env.cycles(100);
      if (round % 4 == 3) begin
        // Delete, then reuse the freed entry at once
        void'(env.delete_route(0, prefix, length));
        void'(env.nh_write(old_nh, hf_regs::NH_FORWARD, 20000 + round));
      end else begin
        void'(env.modify(0, prefix, length, new_nh));
        void'(env.nh_write(old_nh, hf_regs::NH_FORWARD, 20000 + round));
      end
      env.wait_idle();
      env.cycles(150);
      env.run(env.delete_route(0, prefix, length));
    end

    // Telemetry at a closing barrier
    env.run(env.barrier());
  endtask

  // ===========================================================================
  // ECMP group resize under lookups
  // ===========================================================================

  task ecmp_resize();
    bit [63:0] prefix = v4(40, 1, 0, 0);
    int unsigned base = 0;
    lookups_on();
    src.uniform_pct = 0;
    env.bring_up();
    for (int b = 0; b < 16; b++) void'(env.bucket_write(b, 100 + b));
    void'(env.group_write(7, 16, 0));
    void'(env.nh_write(9, hf_regs::NH_ECMP, 7));
    env.run(env.add(0, prefix, 16, 9));
    hot(0, prefix, 16);
    env.cycles(300);
    for (int round = 0; round < 10; round++) begin
      int unsigned new_count = 16 << $urandom_range(3);
      int unsigned new_base = (base == 0) ? 4096 : 0;
      for (int b = 0; b < new_count; b++) begin
        void'(env.bucket_write(new_base + b, 1000 * (round + 1) + b));
      end
      void'(env.group_write(7, new_count, new_base));
      env.wait_idle();
      env.cycles(200);
      base = new_base;
    end
    // Unprogrammed group gives ERROR
    env.run(env.group_write(7, 0, 0));
    env.cycles(200);
  endtask

  // ===========================================================================
  // Default route flap with deep chunks present
  // ===========================================================================

  task default_flap();
    lookups_on(4'b0101);
    src.uniform_pct = 40;
    env.bring_up(4'b0100);
    env.setup_next_hops(64, 2);
    env.run(env.add(0, 0, 0, 1));
    env.run(env.add(2, 0, 0, 2));
    for (int i = 0; i < 60; i++) begin
      bit [63:0] p = v4(1 + $urandom_range(200), $urandom_range(255), $urandom_range(255), 0);
      void'(env.add(0, p, 24, env.any_nh()));
      if (i % 4 == 0) void'(env.add(0, p | {24'd0, 8'($urandom), 32'd0}, 32, env.any_nh()));
      void'(env.add(2, {16'h2001, 16'($urandom), 16'($urandom), 16'd0}, 48, env.any_nh()));
    end
    env.wait_idle();
    for (int round = 0; round < 3; round++) begin
      env.run(env.delete_route(0, 0, 0));
      env.run(env.delete_route(2, 0, 0));
      env.cycles(400);
      env.run(env.add(0, 0, 0, env.any_nh()));
      env.run(env.add(2, 0, 0, env.any_nh()));
      env.cycles(400);
      env.run(env.modify(0, 0, 0, env.any_nh()));
      env.cycles(400);
    end
  endtask

  // Modify of /0 seen through headers two or more levels down
  task default_modify_deep();
    bit [63:0] host = v4(77, 1, 2, 3);
    bit [63:0] deep = 64'h2001_0db8_aaaa_bbbb;
    lookups_on(4'b0101);
    src.uniform_pct = 0;
    env.bring_up(4'b0100);
    void'(env.nh_write(1, hf_regs::NH_FORWARD, 111));
    void'(env.nh_write(2, hf_regs::NH_FORWARD, 222));
    void'(env.nh_write(3, hf_regs::NH_FORWARD, 333));
    env.run(env.add(0, 0, 0, 1));
    env.run(env.add(2, 0, 0, 1));
    env.run(env.add(0, host, 32, 3));
    env.run(env.add(2, deep, 64, 3));
    hot(0, host, 24);
    hot(0, host, 16);
    hot(2, deep, 56);
    hot(2, deep, 40);
    env.cycles(300);
    for (int round = 0; round < 4; round++) begin
      env.run(env.modify(0, 0, 0, round % 2 ? 1 : 2));
      env.run(env.modify(2, 0, 0, round % 2 ? 1 : 2));
      env.cycles(300);
    end
  endtask

  // ===========================================================================
  // Pool exhaustion
  // ===========================================================================

  task no_space();
    int unsigned level56 = model.pool[5];
    bit [63:0] base = 64'h2001_0db8_0100_0000;
    hf_cmd c;
    lookups_on(4'b0001);
    env.bring_up(4'b0001);
    env.setup_next_hops(16, 0);
    // One level-56 chunk per /48 path under one /40
    for (int i = 0; i < level56; i++) begin
      bit [63:0] p = base | {40'd0, 8'(i), 8'($urandom), 8'd0};
      void'(env.add(0, p, 56, 1 + (i % 8)));
      track(0, p, 56);
    end
    env.wait_idle();
    env.check_pools();
    // Needs a level-48 and a level-56 chunk while level 56 is empty
    c = env.add(0, 64'h2001_0db8_0200_0000 | {40'd0, 8'h11, 16'h2200}, 56, 3);
    expect_status(c, hf_regs::S_NO_SPACE, "add with the level-56 pool empty");
    env.wait_idle();
    env.check_pools();
    c = env.delete_route(0, routes[0].prefix, 56);
    c = env.add(0, 64'h2001_0db8_0200_0000 | {40'd0, 8'h11, 16'h2200}, 56, 3);
    expect_status(c, hf_regs::S_OK, "add after a chunk was freed");
    hot(0, 64'h2001_0db8_0200_0000 | {40'd0, 8'h11, 16'h2200}, 56);
    env.wait_idle();
    env.cycles(300);
    env.check_pools();
  endtask

  // ===========================================================================
  // BAD_ARG and BAD_OPCODE
  // ===========================================================================

  task bad_args();
    hf_cmd c;
    bit [7:0] bad_ops[] = '{8'h00, 8'h09, 8'h10, 8'h80, 8'hff};
    bit [5:0] bad_arrays[] = '{6'h07, 6'h0f, 6'h13, 6'h14, 6'h3f};
    bit [31:0] value;
    int unsigned first_counted;
    int unsigned counts[4] = '{1, 15, 1025, 2047};
    lookups_on(4'b0011);
    env.bring_up(4'b0010);
    env.setup_next_hops(8, 1);
    env.run(env.add(0, v4(10, 0, 0, 0), 16, 1));
    env.run(env.add(1, 64'h2001_0db8_0000_0000, 32, 1));
    hot(0, v4(10, 0, 0, 0), 16);
    hot(1, 64'h2001_0db8_0000_0000, 32);
    env.wait_idle();
    bfm.wr(hf_regs::CTRL, hf_regs::CTRL_COUNTER_CLEAR);
    first_counted = model.cmds.size();

    // Route commands
    expect_status(env.add(0, v4(10, 0, 0, 0), 33, 1), hf_regs::S_BAD_ARG, "IPv4 /33");
    expect_status(env.add(0, v4(10, 0, 0, 0), 127, 1), hf_regs::S_BAD_ARG, "IPv4 /127");
    expect_status(env.modify(0, v4(10, 0, 0, 0), 40, 1), hf_regs::S_BAD_ARG, "IPv4 modify /40");
    expect_status(env.modify(0, v4(10, 0, 0, 0), 33, 1), hf_regs::S_BAD_ARG, "IPv4 modify /33");
    expect_status(env.add(1, 64'h2001_0db8_0000_0000, 65, 1), hf_regs::S_BAD_ARG, "IPv6 /65");
    expect_status(env.delete_route(1, 64'h2001_0db8_0000_0000, 65), hf_regs::S_BAD_ARG,
                  "IPv6 delete /65");
    expect_status(env.modify(1, 64'h2001_0db8_0000_0000, 65, 1), hf_regs::S_BAD_ARG,
                  "IPv6 modify /65");
    c = env.make(hf_regs::OP_DELETE, 0);
    c.prefix = v4(10, 0, 0, 0);
    c.length = 16;
    c.repl_valid = 1;
    c.repl_length = 16;
    expect_status(env.issue(c), hf_regs::S_BAD_ARG, "delete with replacement as long");
    c = env.make(hf_regs::OP_DELETE, 0);
    c.prefix = v4(10, 0, 0, 0);
    c.length = 16;
    c.repl_valid = 1;
    c.repl_length = 20;
    expect_status(env.issue(c), hf_regs::S_BAD_ARG, "delete with a longer replacement");
    if (model.num_nh < 32768) begin
      expect_status(env.add(0, v4(11, 0, 0, 0), 16, model.num_nh), hf_regs::S_BAD_ARG,
                    "add nh range");
      expect_status(env.modify(0, v4(10, 0, 0, 0), 16, 15'h7fff), hf_regs::S_BAD_ARG,
                    "modify nh range");
      c = env.make(hf_regs::OP_DELETE, 0);
      c.prefix = v4(10, 0, 0, 0);
      c.length = 16;
      c.repl_valid = 1;
      c.repl_length = 8;
      c.nh = model.num_nh;
      expect_status(env.issue(c), hf_regs::S_BAD_ARG, "delete nh range");
    end

    // Table writes
    expect_status(env.nh_write(model.num_nh, hf_regs::NH_FORWARD, 1), hf_regs::S_BAD_ARG,
                  "nh index");
    if (model.num_groups < 4096)
      expect_status(env.nh_write(3, hf_regs::NH_ECMP, model.num_groups), hf_regs::S_BAD_ARG,
                    "ecmp group");
    expect_status(env.group_write(model.num_groups, 16, 0), hf_regs::S_BAD_ARG, "group index");
    foreach (counts[i])
      expect_status(env.group_write(2, counts[i], 0), hf_regs::S_BAD_ARG, "group count");
    expect_status(env.group_write(2, 16, model.num_buckets - 15), hf_regs::S_BAD_ARG,
                  "group past pool");
    expect_status(env.group_write(2, 16, model.num_buckets - 16), hf_regs::S_OK,
                  "group at pool end");
    expect_status(env.bucket_write(model.num_buckets, 1), hf_regs::S_BAD_ARG, "bucket index");

    // Readback
    foreach (bad_arrays[i])
      expect_status(env.readback(bad_arrays[i], 0), hf_regs::S_BAD_ARG, "array code");
    expect_status(env.readback(hf_regs::ARR_ENT[0], 65536), hf_regs::S_BAD_ARG, "level-16 index");
    for (int level = 1; level <= 6; level++) begin
      expect_status(env.readback(hf_regs::ARR_ENT[level], model.pool[level] << 8),
                    hf_regs::S_BAD_ARG, "chunk entry index");
      expect_status(env.readback(hf_regs::ARR_HDR[level], model.pool[level]), hf_regs::S_BAD_ARG,
                    "chunk header index");
    end
    expect_status(env.readback(hf_regs::ARR_NH, model.num_nh), hf_regs::S_BAD_ARG,
                  "nh readback index");
    expect_status(env.readback(hf_regs::ARR_GROUP, model.num_groups), hf_regs::S_BAD_ARG,
                  "group readback");
    expect_status(env.readback(hf_regs::ARR_BUCKET, model.num_buckets), hf_regs::S_BAD_ARG,
                  "bucket readback");

    // Opcodes
    foreach (bad_ops[i])
      expect_status(env.issue(env.make(bad_ops[i])), hf_regs::S_BAD_OPCODE, "opcode");
    env.wait_idle();
    env.cycles(100);

    // Failed commands since the counter clear
    begin
      int unsigned failed = 0;
      for (int i = first_counted; i < model.cmds.size(); i++) begin
        if (model.cmds[i].exp_status != hf_regs::S_OK) failed++;
      end
      bfm.rd(hf_regs::CMD_FAILED, value);
      env.check(value == failed, $sformatf("CMD_FAILED reads %0d, expected %0d", value, failed));
    end
    env.check_pools();
  endtask

  // ===========================================================================
  // Readback of every array kind
  // ===========================================================================

  task expect_readback(hf_cmd c, string what);
    env.run(c);
    env.check(c.done && hf_dpi_cpl_status(c.cpl_lo) == hf_regs::S_OK, {what, " readback status"});
  endtask

  task readback_walk();
    bit [63:0] deep = 64'h2001_0db8_1234_5678;
    bit [63:0] v4p = v4(10, 5, 6, 7);
    int unsigned chunk;
    hf_cmd c;
    bit [31:0] value;
    bit [31:0] mask;
    lookups_on(4'b0101);
    env.bring_up(4'b0100);
    env.setup_next_hops(16, 2);
    env.run(env.add(2, 0, 0, 1));
    env.run(env.add(2, deep, 20, 2));
    env.run(env.add(2, deep, 44, 3));
    env.run(env.add(2, deep, 64, 4));
    env.run(env.add(0, v4p, 14, 5));
    env.run(env.add(0, v4p, 24, 6));
    env.run(env.add(0, v4p, 30, 7));
    hot(2, deep, 64);
    hot(2, deep, 40);
    hot(0, v4p, 20);

    // Root headers
    expect_readback(env.readback(hf_regs::ARR_HDR[0], 0, 2), "root header");
    expect_readback(env.readback(hf_regs::ARR_HDR[0], 0, 0), "empty root header");

    // IPv6 chain from level 16 down to level 64
    for (int t = 0; t < 2; t++) begin
      bit [1:0] table_id = t == 0 ? 2 : 0;
      bit [63:0] key = t == 0 ? deep : v4p;
      int unsigned last = t == 0 ? 6 : 2;
      c = env.readback(hf_regs::ARR_ENT[0], key[63:48], table_id);
      expect_readback(c, "level-16 entry");
      chunk = c.cpl_hi[14:0];
      for (int level = 1; level <= last; level++) begin
        int unsigned byte_low = 48 - 8 * level;
        env.check(chunk < model.pool[level], $sformatf(
                  "level %0d chunk ID %0d beyond the pool", level, chunk));
        c = env.readback(hf_regs::ARR_HDR[level], chunk, table_id);
        c.exp_data = model.predict_header(table_id, level, key);
        c.data_mask = 32'h007f_ffff;
        expect_readback(c, $sformatf("level %0d header", level));
        // A neighbour entry in the same chunk, then the entry on the path
        c = env.readback(hf_regs::ARR_ENT[level], (chunk << 8) | 8'(key[byte_low+:8] ^ 8'h80),
                         table_id);
        model.predict_entry(table_id, level, key ^ (64'h80 << byte_low), value, mask);
        c.exp_data  = value;
        c.data_mask = mask;
        expect_readback(c, $sformatf("level %0d neighbour entry", level));
        c = env.readback(hf_regs::ARR_ENT[level], (chunk << 8) | key[byte_low+:8], table_id);
        model.predict_entry(table_id, level, key, value, mask);
        c.exp_data  = value;
        c.data_mask = mask;
        expect_readback(c, $sformatf("level %0d entry", level));
        chunk = c.cpl_hi[14:0];
      end
    end

    // Level-16 leaves and inherited entries of the IPv4 table
    c = env.readback(hf_regs::ARR_ENT[0], v4p[63:48] ^ 16'h0001, 0);
    expect_readback(c, "level-16 own leaf");
    c = env.readback(hf_regs::ARR_ENT[0], v4p[63:48] ^ 16'h8000, 0);
    expect_readback(c, "level-16 inherited leaf");

    // Resolver tables
    for (int i = 0; i < 8; i++) expect_readback(env.readback(hf_regs::ARR_NH, i), "next hop");
    for (int g = 0; g < 4; g++) expect_readback(env.readback(hf_regs::ARR_GROUP, g), "group");
    for (int b = 0; b < 8; b++) expect_readback(env.readback(hf_regs::ARR_BUCKET, b * 5), "bucket");
  endtask

  // ===========================================================================
  // Barrier
  // ===========================================================================

  task barrier_test();
    hf_route_gen gen;
    lookups_on();
    env.bring_up();
    env.setup_next_hops(64, 2);
    gen = new(0, 0, env.reduced);
    for (int round = 0; round < 5; round++) begin
      hf_cmd b;
      add_generated(gen, 60);
      for (int i = 0; i < 40; i++) begin
        hf_route_t r = pick_route();
        void'(env.delete_route(r.table_id, r.prefix, r.length));
      end
      b = env.barrier();
      env.run(b);
      // Reclamation is complete at the barrier, so the pools match at once
      for (int level = 1; level <= 2; level++) begin
        bit [31:0] value;
        bfm.rd(hf_regs::POOL_FREE[level], value);
        env.check(value[15:0] == model.pool_free(level), $sformatf(
                  "after barrier POOL_FREE level %0d reads %0d, expected %0d",
                  level,
                  value[15:0],
                  model.pool_free(
                      level
                  )
                  ));
      end
    end
  endtask

  // A barrier queued behind /1 changes in every table. Each change rewrites
  // half of a level-16 table under full lookup load, so the barrier completes
  // well past the 200,000 cycles that a single command is given.
  task barrier_behind_ranges();
    hf_cmd changes[$];
    lookups_on(4'b1111);
    src.uniform_pct = 50;
    env.bring_up(4'b1100, 4'b0010);
    env.setup_next_hops(64, 1);

    // Deep routes under both halves of the IPv6 tables
    for (int t = 2; t < 4; t++) begin
      void'(env.add(t, 64'h2001_0db8_0000_1100, 56, env.any_nh()));
      void'(env.add(t, 64'ha001_0db8_0000_1100, 64, env.any_nh()));
    end
    env.check_pools();

    // Queued /1 adds and deletes
    for (int round = 0; round < 3; round++) begin
      for (int t = 0; t < 4; t++) begin
        changes.push_back(env.add(t, 64'h8000_0000_0000_0000, 1, env.any_nh()));
        changes.push_back(env.delete_route(t, 64'h8000_0000_0000_0000, 1));
      end
    end
    env.check_pools();
    foreach (changes[i]) expect_status(changes[i], hf_regs::S_OK, changes[i].describe());

    // Pools back to the deep routes alone
    for (int t = 2; t < 4; t++) begin
      void'(env.delete_route(t, 64'h2001_0db8_0000_1100, 56));
      void'(env.delete_route(t, 64'ha001_0db8_0000_1100, 64));
    end
    env.check_pools();
  endtask

  // ===========================================================================
  // Window backpressure and FIFO limits
  // ===========================================================================

  task window_backpressure();
    bit [31:0] status;
    bit [31:0] level;
    bit saw_full = 0;
    lookups_on();
    bfm.min_burst_beats = 16;
    bfm.max_burst_beats = 64;
    bfm.max_gap = 0;
    env.reset_dut(10);
    env.cycles(4);
    // 600 commands go in before initialization ends
    for (int i = 0; i < 600; i++) begin
      if (i % 3 == 0) void'(env.nh_write(1 + i, hf_regs::NH_FORWARD, i));
      else if (i % 3 == 1) void'(env.add(0, v4(50, i % 200, i / 200, 0), 24, 1 + i));
      else void'(env.readback(hf_regs::ARR_NH, i - 1));
    end
    repeat (40) begin
      env.cycles(64);
      bfm.rd(hf_regs::STATUS, status);
      bfm.rd(hf_regs::FIFO_LEVEL, level);
      if (status & hf_regs::ST_CMD_FIFO_FULL) begin
        saw_full = 1;
        env.check(hf_dpi_fifo_level_cmd(level) == 512, $sformatf(
                  "command FIFO full at level %0d", hf_dpi_fifo_level_cmd(level)));
        env.check((status & hf_regs::ST_INIT_DONE) == 0, "FIFO filled only after initialization");
        break;
      end
    end
    env.check(saw_full, "CMD_FIFO_FULL never seen with 600 commands during initialization");
    env.check(bfm.completions == 0, "completions posted during initialization");
    env.wait_init();
    env.wait_idle();
    for (int i = 0; i < 200; i++) hot(0, v4(50, i, 0, 0), 16);
    env.cycles(500);
  endtask

  task cpl_fifo_full();
    bit [31:0] status;
    bit [31:0] level;
    lookups_on();
    env.bring_up();
    env.drain_enabled = 0;
    env.cycles(50);
    for (int i = 0; i < 300; i++) void'(env.nh_write(1 + i, hf_regs::NH_FORWARD, 7 * i));
    env.cycles(3000);
    bfm.rd(hf_regs::STATUS, status);
    bfm.rd(hf_regs::FIFO_LEVEL, level);
    env.check((status & hf_regs::ST_CPL_FIFO_FULL) != 0,
              "CPL_FIFO_FULL not set with 300 completions");
    env.check(hf_dpi_fifo_level_cpl(level) == 256, $sformatf(
              "completion FIFO level %0d, expected 256", hf_dpi_fifo_level_cpl(level)));
    env.check(hf_dpi_fifo_level_cmd(level) == 300 - 256, $sformatf(
              "command FIFO level %0d, expected 44", hf_dpi_fifo_level_cmd(level)));
    env.drain_enabled = 1;
    env.wait_idle();
    bfm.rd(hf_regs::STATUS, status);
    env.check((status & hf_regs::ST_CPL_FIFO_EMPTY) != 0, "CPL_FIFO_EMPTY after draining");
  endtask

  // Partial strobes, wrong beat size, commands across bursts and read bursts
  task window_protocol();
    bit [31:0] value;
    lookups_on();
    env.bring_up();
    bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL);
    bfm.min_burst_beats = 1;
    bfm.max_burst_beats = 7;
    bfm.bready_pct = 40;
    for (int i = 0; i < 40; i++) void'(env.nh_write(1 + i, hf_regs::NH_FORWARD, 300 + i));
    env.wait_idle();
    env.check(bfm.slverr_seen == 0, "SLVERR for full-strobe bursts");
    bfm.rd(hf_regs::INT_STATUS, value);
    env.check((value & hf_regs::INT_WIN_ERROR) == 0, "WIN_ERROR set by good bursts");

    // Partial-strobe beats between command beats are dropped
    bfm.min_burst_beats = 6;
    bfm.max_burst_beats = 6;
    for (int i = 0; i < 10; i++) begin
      hf_cmd c = env.make(hf_regs::OP_NH_WRITE);
      bit [63:0] beat[4];
      c.index = 100 + i;
      c.data  = (hf_regs::NH_FORWARD << 18) | (500 + i);
      model.apply(c);
      c.beats(beat);
      for (int k = 0; k < 4; k++) begin
        hf_cpu_bfm::beat_t b;
        if (k == 1 || k == 3) bfm.push_junk(8'hff >> (1 + $urandom_range(6)));
        b.data = beat[k];
        b.strb = 8'hff;
        b.cmd  = k == 3 ? c : null;
        bfm.beat_q.push_back(b);
      end
    end
    env.wait_idle();
    env.check(bfm.slverr_seen >= 10, $sformatf(
              "%0d SLVERR responses for 10 partial bursts", bfm.slverr_seen));
    bfm.rd(hf_regs::INT_STATUS, value);
    env.check((value & hf_regs::INT_WIN_ERROR) != 0, "WIN_ERROR not set after SLVERR");
    bfm.wr(hf_regs::INT_STATUS, hf_regs::INT_WIN_ERROR);
    bfm.rd(hf_regs::INT_STATUS, value);
    env.check((value & hf_regs::INT_WIN_ERROR) == 0, "WIN_ERROR not cleared by W1C");

    // Wrong beat size: every beat dropped
    bfm.awsize = 2;
    bfm.min_burst_beats = 4;
    bfm.max_burst_beats = 4;
    for (int i = 0; i < 3; i++) begin
      hf_cmd c = env.make(hf_regs::OP_NH_WRITE);
      bit [63:0] beat[4];
      c.index = 200;
      c.data  = 32'h12345;
      c.beats(beat);
      for (int k = 0; k < 4; k++) begin
        hf_cpu_bfm::beat_t b;
        b.data = beat[k];
        b.strb = 8'hff;
        b.cmd  = null;
        bfm.beat_q.push_back(b);
      end
    end
    env.wait_idle();
    bfm.awsize = 3;
    env.cycles(100);
    bfm.rd(hf_regs::CMD_DONE, value);
    env.check(value == bfm.completions, $sformatf(
              "CMD_DONE %0d, %0d completions seen", value, bfm.completions));
    expect_readback(env.readback(hf_regs::ARR_NH, 200), "next hop after dropped beats");

    // Read bursts on the window
    for (int i = 0; i < 4; i++) bfm.window_read(4'(i), 8'($urandom_range(15)));
    bfm.min_burst_beats = 4;
    bfm.max_burst_beats = 32;
    for (int i = 0; i < 20; i++) void'(env.nh_write(300 + i, hf_regs::NH_DROP, 0));
  endtask

  // ===========================================================================
  // Completion FIFO pop when empty
  // ===========================================================================

  task cpl_pop_empty();
    bit [31:0] value;
    bit [31:0] level;
    lookups_on();
    env.bring_up();
    env.drain_enabled = 0;
    env.cycles(100);
    bfm.rd(hf_regs::CPL_LO, value);
    env.check(value == 0, $sformatf("CPL_LO on an empty FIFO reads %h", value));
    bfm.rd(hf_regs::CPL_HI, value);
    env.check(value == 0, $sformatf("CPL_HI on an empty FIFO reads %h", value));
    for (int i = 0; i < 3; i++) void'(env.readback(hf_regs::ARR_NH, i));
    void'(env.nh_write(5, hf_regs::NH_FORWARD, 55));
    env.cycles(400);
    bfm.rd(hf_regs::FIFO_LEVEL, level);
    env.check(hf_dpi_fifo_level_cpl(level) == 4, $sformatf(
              "completion level %0d, expected 4", hf_dpi_fifo_level_cpl(level)));
    // Pop all four, then pop twice more on the empty FIFO
    env.drain_enabled = 1;
    env.wait_idle();
    env.drain_enabled = 0;
    bfm.rd(hf_regs::CPL_HI, value);
    env.check(value == 0, "CPL_HI pop on an empty FIFO");
    bfm.rd(hf_regs::CPL_HI, value);
    bfm.rd(hf_regs::FIFO_LEVEL, level);
    env.check(hf_dpi_fifo_level_cpl(level) == 0, "empty pop changed the completion level");
    void'(env.readback(hf_regs::ARR_NH, 5));
    env.cycles(300);
    env.drain_enabled = 1;
    env.wait_idle();
  endtask

  // ===========================================================================
  // Registers through the header
  // ===========================================================================

  task csr_regs();
    bit [31:0] value;
    bit [1:0] resp;
    longint unsigned t;
    bit [11:0] unmapped[] = '{12'h070, 12'h0fc, 12'h214, 12'h280, 12'hffc};
    int unsigned lookups_before;
    int unsigned error_regs[3];
    int unsigned counter_regs[4];
    lookups_on();
    env.bring_up();
    bfm.rd(hf_regs::ID, value);
    env.check(value == hf_regs::ID_VALUE, $sformatf("ID %h", value));
    bfm.rd(hf_regs::ID | 12'h3, value);
    env.check(value == hf_regs::ID_VALUE, "address bits 1:0 not ignored");
    bfm.rd(hf_regs::CONFIG, value);
    env.check(value[1:0] == (env.reduced ? 1 : 0) && value[7:4] == 7, $sformatf("CONFIG %h", value
              ));
    bfm.rd(hf_regs::STATUS, value);
    env.check(
        value == (hf_regs::ST_INIT_DONE | hf_regs::ST_CMD_FIFO_EMPTY | hf_regs::ST_CPL_FIFO_EMPTY |
                        hf_regs::ST_ERRLOG_EMPTY),
        $sformatf("idle STATUS %h", value));
    foreach (hf_regs::POOL_FREE[level]) begin
      if (level == 0) continue;
      bfm.rd(hf_regs::POOL_FREE[level], value);
      env.check(value == model.pool[level], $sformatf("POOL_FREE level %0d reads %0d", level, value
                ));
    end
    error_regs = '{hf_regs::ERR_SINGLE, hf_regs::ERR_DOUBLE, hf_regs::ERR_OVFL};
    foreach (error_regs[i]) begin
      bfm.rd(error_regs[i], value);
      env.check(value == 0, $sformatf("error counter %h reads %0d", error_regs[i], value));
    end
    bfm.rd(hf_regs::SCRUB_RATE, value);
    env.check(value == 0, "SCRUB_RATE reset value");
    bfm.rd(hf_regs::CTRL, value);
    env.check(value == 0, "CTRL reads 0");
    bfm.csr_read(hf_regs::CSR_SNAPSHOT, value, resp, t);
    env.check(value == 0 && resp == 0, $sformatf("SNAPSHOT reads %h resp %0d", value, resp));
    bfm.rd(hf_regs::CSR_CHURN_INTERVAL, value);
    env.check(value == 0, "CHURN_INTERVAL reset value");
    bfm.rd(hf_regs::ERRLOG_LO, value);
    env.check(value == 0, "ERRLOG_LO on an empty log");

    // Read-write fields and strobes
    bfm.wr(hf_regs::SCRUB_RATE, 32'hffff_ffff);
    bfm.rd(hf_regs::SCRUB_RATE, value);
    env.check(value == 32'h0000_ffff, $sformatf("SCRUB_RATE reads %h", value));
    bfm.csr_write(hf_regs::SCRUB_RATE, 32'h0000_1234, resp, 4'b0010, -1, t);
    bfm.rd(hf_regs::SCRUB_RATE, value);
    env.check(value == 32'h0000_12ff, $sformatf("SCRUB_RATE byte strobe gives %h", value));
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    bfm.wr(hf_regs::INT_ENABLE, 32'hffff_ffff);
    bfm.rd(hf_regs::INT_ENABLE, value);
    env.check(value == 32'h1f, $sformatf("INT_ENABLE reads %h", value));
    bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL);
    env.set_table_cfg(32'h0303_0303);
    bfm.rd(hf_regs::TABLE_CFG, value);
    env.check(value == 32'h0303_0303, $sformatf("TABLE_CFG reads %h", value));
    bfm.csr_write(hf_regs::TABLE_CFG, 32'h0000_0000, resp, 4'b0100, -1, t);
    model.table_cfg = 32'h0300_0303;
    env.sb.cfg_write(t - 4, t + 1, 32'h0300_0303);
    bfm.rd(hf_regs::TABLE_CFG, value);
    env.check(value == 32'h0300_0303, $sformatf("TABLE_CFG byte strobe gives %h", value));
    env.set_table_cfg(0);

    // Read-only registers ignore writes with OKAY
    bfm.csr_write(hf_regs::ID, 0, resp, 4'hf, -1, t);
    env.check(resp == 0, "write to ID not OKAY");
    bfm.rd(hf_regs::ID, value);
    env.check(value == hf_regs::ID_VALUE, "ID changed by a write");
    bfm.csr_write(hf_regs::POOL_FREE[1], 0, resp, 4'hf, -1, t);
    env.check(resp == 0, "write to POOL_FREE not OKAY");
    bfm.csr_write(hf_regs::PLAN_RESTARTS, 32'hffff_ffff, resp, 4'hf, -1, t);
    env.check(resp == 0, "write to PLAN_RESTARTS not OKAY");
    bfm.rd(hf_regs::POOL_FREE[1], value);
    env.check(value == model.pool[1], "POOL_FREE changed by a write");

    // Unmapped addresses
    foreach (unmapped[i]) begin
      bfm.csr_read(unmapped[i], value, resp, t);
      env.check(resp == 2'b10 && value == 0, $sformatf(
                "unmapped read %h gave %h resp %0d", unmapped[i], value, resp));
      bfm.csr_write(unmapped[i], 32'hffff_ffff, resp, 4'hf, i % 3, t);
      env.check(resp == 2'b10, $sformatf("unmapped write %h resp %0d", unmapped[i], resp));
    end

    // Counters
    void'(env.nh_write(1, hf_regs::NH_FORWARD, 1));
    void'(env.issue(env.make(8'h33)));
    void'(env.readback(hf_regs::ARR_NH, 1));
    env.wait_idle();
    bfm.rd(hf_regs::CMD_DONE, value);
    env.check(value == 3, $sformatf("CMD_DONE reads %0d, expected 3", value));
    bfm.rd(hf_regs::CMD_FAILED, value);
    env.check(value == 1, $sformatf("CMD_FAILED reads %0d, expected 1", value));
    src.enabled = 0;
    env.cycles(40);
    bfm.rd(hf_regs::LOOKUPS, value);
    env.check(value == env.sb.lookups_seen, $sformatf(
              "LOOKUPS reads %0d, %0d accepted", value, env.sb.lookups_seen));
    // Act-on-one bits need byte strobe 0
    bfm.csr_write(hf_regs::CTRL, hf_regs::CTRL_COUNTER_CLEAR, resp, 4'b1110, -1, t);
    bfm.rd(hf_regs::CMD_DONE, value);
    env.check(value == 3, $sformatf(
              "COUNTER_CLEAR without byte strobe 0 cleared CMD_DONE to %0d", value));
    bfm.wr(hf_regs::CTRL, hf_regs::CTRL_COUNTER_CLEAR);
    counter_regs = '{hf_regs::CMD_DONE, hf_regs::CMD_FAILED, hf_regs::LOOKUPS,
                     hf_regs::PLAN_RESTARTS};
    foreach (counter_regs[i]) begin
      bfm.rd(counter_regs[i], value);
      env.check(value == 0, $sformatf(
                "counter %h reads %0d after COUNTER_CLEAR", counter_regs[i], value));
    end
    lookups_before = env.sb.lookups_seen;
    src.enabled = 1;
    env.cycles(500);
    src.enabled = 0;
    env.cycles(40);
    bfm.rd(hf_regs::LOOKUPS, value);
    env.check(value == env.sb.lookups_seen - lookups_before, $sformatf(
              "LOOKUPS reads %0d, %0d accepted since the clear",
              value,
              env.sb.lookups_seen - lookups_before
              ));
    bfm.rd(hf_regs::FIFO_LEVEL, value);
    env.check(value == 0, $sformatf("FIFO_LEVEL %h when idle", value));
    read_only_writes();
    src.enabled = 1;
  endtask

  // Every register that reads without side effects
  task read_registers(ref bit [31:0] values[int unsigned]);
    int unsigned plain[] = '{
        hf_regs::ID, hf_regs::CONFIG, hf_regs::STATUS, hf_regs::TABLE_CFG, hf_regs::INT_STATUS,
        hf_regs::INT_ENABLE, hf_regs::FIFO_LEVEL, hf_regs::CPL_LO, hf_regs::ERRLOG_LO,
        hf_regs::ERR_SINGLE, hf_regs::ERR_DOUBLE, hf_regs::ERR_OVFL, hf_regs::SCRUB_RATE,
        hf_regs::CMD_DONE, hf_regs::CMD_FAILED, hf_regs::LOOKUPS, hf_regs::PLAN_RESTARTS,
        hf_regs::POOL_FREE[1], hf_regs::POOL_FREE[2], hf_regs::POOL_FREE[3],
        hf_regs::POOL_FREE[4], hf_regs::POOL_FREE[5], hf_regs::POOL_FREE[6]
    };
    values.delete();
    foreach (plain[i]) begin
      bit [31:0] value;
      bfm.rd(plain[i], value);
      values[plain[i]] = value;
    end
  endtask

  // Writes to read-only registers, with completions waiting and an error record
  // logged, must leave every register as it was and pop neither FIFO
  task read_only_writes();
    int unsigned read_only[] = '{
        hf_regs::ID, hf_regs::CONFIG, hf_regs::STATUS, hf_regs::FIFO_LEVEL, hf_regs::CPL_LO,
        hf_regs::CPL_HI, hf_regs::ERRLOG_LO, hf_regs::ERRLOG_HI, hf_regs::ERR_SINGLE,
        hf_regs::ERR_DOUBLE, hf_regs::ERR_OVFL, hf_regs::CMD_DONE, hf_regs::CMD_FAILED,
        hf_regs::LOOKUPS, hf_regs::PLAN_RESTARTS, hf_regs::POOL_FREE[1], hf_regs::POOL_FREE[2],
        hf_regs::POOL_FREE[3], hf_regs::POOL_FREE[4], hf_regs::POOL_FREE[5],
        hf_regs::POOL_FREE[6]
    };
    hf_pkg::hf_array_e nh_array = hf_pkg::ARR_NH;
    bit [31:0] earlier[int unsigned];
    bit [31:0] later[int unsigned];
    bit [31:0] patterns[2] = '{32'hffff_ffff, $urandom};
    bit [1:0] resp;
    longint unsigned t;
    hf_cmd c;
    if (!hf_mem_backdoor_pkg::exists(nh_array, 1)) begin
      env.check(0, "next-hop bank 1 not registered with the backdoor");
      return;
    end
    src.enabled = 1;
    env.cycles(200);
    src.enabled = 0;
    env.drain_enabled = 0;

    // A command read finds the upset, and its completion stays in the FIFO
    hf_mem_backdoor_pkg::flip(nh_array, 1, 0, 4);
    model.error_logged(hf_pkg::ARR_NH, 1, 0, 0);
    c = env.readback(hf_regs::ARR_NH, 1);
    void'(env.issue(env.make(8'h51)));
    env.cycles(400);
    bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL | hf_regs::INT_ERRLOG |
           hf_regs::INT_CMD_ERROR);
    env.cycles(40);
    read_registers(earlier);
    env.check((earlier[hf_regs::CPL_LO] & hf_regs::CPL_VALID) != 0 &&
              (earlier[hf_regs::ERRLOG_LO] & hf_regs::ERRLOG_VALID) != 0, $sformatf(
              "no completion or no error record waiting: CPL_LO %h ERRLOG_LO %h",
              earlier[hf_regs::CPL_LO], earlier[hf_regs::ERRLOG_LO]));

    foreach (read_only[i]) begin
      foreach (patterns[p]) begin
        bfm.csr_write(read_only[i], patterns[p], resp, 4'hf, -1, t);
        env.check(resp == 0, $sformatf("write to read-only %h gave response %0d", read_only[i],
                                       resp));
        env.cycles(2);
        read_registers(later);
        foreach (earlier[a]) begin
          env.check(later[a] == earlier[a], $sformatf(
                    "register %h reads %h after a write of %h to read-only %h, before %h", a,
                    later[a], patterns[p], read_only[i], earlier[a]));
        end
        env.check(vif.irq === 1'b1, $sformatf("irq_o dropped by a write to read-only %h",
                                              read_only[i]));
      end
    end

    // The completions and the record are still there, in full
    env.drain_enabled = 1;
    env.wait_idle();
    expect_readback(c, "next hop read through its upset");
    expect_errlog("after writes to read-only registers");
  endtask

  // ===========================================================================
  // Interrupt causes
  // ===========================================================================

  task expect_irq(bit level, string what);
    env.cycles(3);
    env.check(vif.irq === level, $sformatf("irq_o %b, expected %b: %s", vif.irq, level, what));
  endtask

  // INT_STATUS and irq_o against the model, with every command sent completed
  task expect_causes(string what);
    bit [31:0] value;
    bit waiting;
    bit [31:0] expected;
    env.cycles(3);
    waiting  = bfm.outstanding.size() != 0;
    expected = model.int_status(waiting);
    bfm.rd(hf_regs::INT_STATUS, value);
    env.check(value == expected, $sformatf("INT_STATUS %h, the model gives %h: %s", value, expected,
                                           what));
    env.check(vif.irq === model.irq(waiting), $sformatf(
              "irq_o %b with INT_ENABLE %h, the model gives %b: %s", vif.irq, model.int_enable,
              model.irq(waiting), what));
  endtask

  // Enabled, masked, cleared by a write of 1 and left by one without byte strobe 0
  task cause_cycle(bit [31:0] cause, bit level_cause, string name);
    bit [1:0] resp;
    longint unsigned t;
    bfm.wr(hf_regs::INT_ENABLE, cause);
    expect_causes({name, " set and enabled"});
    env.check(vif.irq === 1'b1, {name, ": irq_o low with the cause set and enabled"});
    bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL & ~cause);
    expect_causes({name, " masked"});
    bfm.csr_write(hf_regs::INT_STATUS, cause, resp, 4'b1110, -1, t);
    expect_causes({name, " written with 1 without byte strobe 0"});
    bfm.wr(hf_regs::INT_ENABLE, cause);
    bfm.wr(hf_regs::INT_STATUS, cause);
    expect_causes({name, level_cause ? " written with 1, a level cause" : " cleared"});
  endtask

  // A read burst on the window is answered with SLVERR, which sets WIN_ERROR
  task irq_win_error_read();
    lookups_on();
    env.bring_up();
    bfm.wr(hf_regs::INT_STATUS, hf_regs::INT_INIT_DONE);
    bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_WIN_ERROR);
    expect_causes("before the read burst");
    bfm.window_read(4'd3, 8'd1);
    expect_causes("after a read burst");
    bfm.wr(hf_regs::INT_STATUS, hf_regs::INT_WIN_ERROR);
    expect_causes("WIN_ERROR cleared");
    bfm.window_read(4'd5, 8'd0);
    expect_causes("after a second read burst");
    bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL);
  endtask

  // Lookups of one table in every cycle but the idle slot, scrubber stopped
  task hot_word_bring_up();
    lookups_on();
    src.uniform_pct = 0;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up();
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.setup_next_hops(16, 0);
  endtask

  // Level-16 word of a parent under 10.68/14, which every lookup then reads
  task find_hot_parent(bit [63:0] parent, output int unsigned bank, output int unsigned row,
                       output bit found);
    hf_cmd c;
    src.hot.delete();
    hot(0, v4(10, 68, 0, 0), 14);
    c = env.readback(hf_regs::ARR_ENT[0], parent[63:48], 0);
    expect_readback(c, "pivot entry");
    find_level16_word(0, parent[63:48], c.cpl_hi[21:0], bank, row, found);
    env.check(found, $sformatf("level-16 word of %s not found through the backdoor",
                               prefix_text(parent, 16, 0)));
  endtask

  // One single-bit upset in a word that lookups read all the time, predicted logged once
  task hot_upset(int unsigned bank, int unsigned row, int unsigned bit_index);
    hf_mem_backdoor_pkg::flip(hf_pkg::ARR_ENT_L16, bank, row, bit_index);
    model.error_logged(hf_pkg::ARR_ENT_L16, bank, row, 0);
    env.cycles(3000);
  endtask

  // Error records and counters against the model; the records are drained from both
  task expect_errlog(string what);
    bit [31:0] value;
    expect_records(model.errlog, what);
    model.errlog_clear();
    bfm.rd(hf_regs::ERR_SINGLE, value);
    env.check(value == model.err_single, $sformatf("ERR_SINGLE reads %0d %s, the model gives %0d",
                                                   value, what, model.err_single));
    bfm.rd(hf_regs::ERR_DOUBLE, value);
    env.check(value == model.err_double, $sformatf("ERR_DOUBLE reads %0d %s, the model gives %0d",
                                                   value, what, model.err_double));
    bfm.rd(hf_regs::ERR_OVFL, value);
    env.check(value == model.err_ovfl, $sformatf("ERR_OVFL reads %0d %s, the model gives %0d",
                                                 value, what, model.err_ovfl));
  endtask

  task irq_causes();
    int unsigned bank;
    int unsigned row;
    bit [21:0] pivot;
    lookups_on();
    env.bring_up();
    env.drain_enabled = 0;
    bfm.wr(hf_regs::INT_ENABLE, 0);
    expect_causes("after initialization, no cause enabled");
    cause_cycle(hf_regs::INT_INIT_DONE, 0, "INIT_DONE");

    // INIT_DONE raised again by the reset of the upset setup
    env.drain_enabled = 1;
    ecc_setup(bank, row, pivot);
    env.drain_enabled = 0;
    bfm.wr(hf_regs::INT_ENABLE, 0);
    expect_causes("INIT_DONE after a second reset");
    cause_cycle(hf_regs::INT_INIT_DONE, 0, "INIT_DONE after a second reset");

    // CPL_AVAIL follows the FIFO and ignores writes
    void'(env.readback(hf_regs::ARR_NH, 0));
    env.cycles(200);
    cause_cycle(hf_regs::INT_CPL_AVAIL, 1, "CPL_AVAIL");
    bfm.drain_once();
    expect_causes("completion FIFO emptied");
    void'(env.readback(hf_regs::ARR_NH, 1));
    env.cycles(200);
    expect_causes("CPL_AVAIL raised again");
    bfm.drain_once();

    // CMD_ERROR, set by a failed completion only
    bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CMD_ERROR);
    void'(env.readback(hf_regs::ARR_NH, 0));
    env.cycles(200);
    bfm.drain_once();
    expect_causes("OK completion");
    void'(env.issue(env.make(8'h42)));
    env.cycles(200);
    bfm.drain_once();
    expect_causes("BAD_OPCODE completion, popped");
    cause_cycle(hf_regs::INT_CMD_ERROR, 0, "CMD_ERROR");
    void'(env.add(0, v4(10, 1, 0, 0), 16, 4));
    env.cycles(200);
    bfm.drain_once();
    expect_causes("CMD_ERROR raised again by EXISTS");
    bfm.wr(hf_regs::INT_STATUS, hf_regs::INT_CMD_ERROR);

    // WIN_ERROR, from partial-strobe beats
    bfm.min_burst_beats = 1;
    bfm.max_burst_beats = 1;
    bfm.push_junk(8'h0f);
    env.wait_idle();
    bfm.min_burst_beats = 4;
    bfm.max_burst_beats = 32;
    cause_cycle(hf_regs::INT_WIN_ERROR, 0, "WIN_ERROR");
    bfm.min_burst_beats = 1;
    bfm.max_burst_beats = 1;
    bfm.push_junk(8'hf0);
    env.wait_idle();
    bfm.min_burst_beats = 4;
    bfm.max_burst_beats = 32;
    expect_causes("WIN_ERROR raised again by a second partial-strobe beat");
    bfm.wr(hf_regs::INT_STATUS, hf_regs::INT_WIN_ERROR);

    // ERRLOG follows the error log and ignores writes
    bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_ERRLOG);
    expect_causes("empty error log");
    hot_upset(bank, row, 22 + 3);
    cause_cycle(hf_regs::INT_ERRLOG, 1, "ERRLOG");
    expect_errlog("after one upset");
    expect_causes("error log drained");
    hot_upset(bank, row, 44 + 5);
    expect_causes("ERRLOG raised again by a second upset");
    bfm.wr(hf_regs::CTRL, hf_regs::CTRL_ERRLOG_CLEAR);
    expect_causes("error log emptied by ERRLOG_CLEAR");
    expect_errlog("after ERRLOG_CLEAR");

    bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL);
    expect_causes("every cause cleared");
    env.drain_enabled = 1;
  endtask

  // ===========================================================================
  // Upsets
  // ===========================================================================

  // Level-16 word of a key: bank from key[116:114], row found by its contents
  task find_level16_word(int unsigned table_id, bit [15:0] index, bit [21:0] lane_value,
                         output int unsigned bank, output int unsigned row, output bit found);
    hf_pkg::hf_array_e array = hf_pkg::ARR_ENT_L16;
    int unsigned guess;
    bank  = index[4:2];
    found = 0;
    row   = 0;
    if (!hf_mem_backdoor_pkg::exists(array, bank)) return;
    guess = (table_id << 11) | index[15:5];
    if (guess < hf_mem_backdoor_pkg::rows(
            array, bank
        ) && hf_mem_backdoor_pkg::peek(
            array, bank, guess
        ) [22*index[1:0]+:22] == lane_value) begin
      row   = guess;
      found = 1;
      return;
    end
    for (int r = 0; r < hf_mem_backdoor_pkg::rows(array, bank); r++) begin
      if (hf_mem_backdoor_pkg::peek(array, bank, r) [22*index[1:0]+:22] == lane_value) begin
        row   = r;
        found = 1;
        return;
      end
    end
  endtask

  task ecc_setup(output int unsigned bank, output int unsigned row, output bit [21:0] pivot);
    hf_cmd c;
    bit found;
    lookups_on();
    src.uniform_pct = 10;
    env.bring_up();
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.setup_next_hops(16, 0);
    env.run(env.add(0, v4(10, 1, 0, 0), 16, 1));
    env.run(env.add(0, v4(10, 1, 2, 0), 24, 2));
    env.run(env.add(0, v4(10, 0, 0, 0), 16, 3));
    env.run(env.add(0, v4(10, 2, 0, 0), 16, 4));
    env.run(env.add(0, v4(10, 8, 0, 0), 16, 5));
    hot(0, v4(10, 0, 0, 0), 14);
    hot(0, v4(10, 8, 0, 0), 16);
    c = env.readback(hf_regs::ARR_ENT[0], 16'h0a01, 0);
    expect_readback(c, "pivot entry");
    pivot = c.cpl_hi[21:0];
    env.wait_idle();
    find_level16_word(0, 16'h0a01, pivot, bank, row, found);
    env.check(found, "level-16 word of 10.1/16 not found through the backdoor");
    env.note($sformatf("10.1/16 pivot %h sits in bank %0d row %0d", pivot, bank, row));
  endtask

  task ecc_double_chunk();
    int unsigned bank;
    int unsigned row;
    bit [21:0] pivot;
    bit [31:0] value;
    hf_cmd c;
    ecc_setup(bank, row, pivot);
    bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL | hf_regs::INT_ERRLOG);

    // Two bits of the pivot's chunk ID
    hf_mem_backdoor_pkg::flip2(hf_pkg::ARR_ENT_L16, bank, row, 22 + 0, 22 + 5);
    model.poisoned16[{2'd0, 14'h0a01>>2}]   = 1;
    env.sb.poison_time[{2'd0, 14'h0a01>>2}] = vif.cycle;
    env.cycles(500);

    // Commands whose walk or range meets the word fail, others pass
    expect_status(env.add(0, v4(10, 1, 3, 0), 24, 6), hf_regs::S_ECC_ERROR, "add below the word");
    expect_status(env.add(0, v4(10, 0, 5, 0), 24, 6), hf_regs::S_ECC_ERROR, "add through the word");
    expect_status(env.modify(0, v4(10, 0, 0, 0), 16, 7), hf_regs::S_ECC_ERROR,
                  "modify in the word");
    expect_status(env.add(0, v4(10, 8, 3, 0), 24, 6), hf_regs::S_OK, "add elsewhere");
    expect_status(env.add(0, 0, 0, 8), hf_regs::S_OK, "default route over the word");
    c = env.readback(hf_regs::ARR_ENT[0], 16'h0a01, 0);
    env.check(c.exp_status == hf_regs::S_ECC_ERROR, "model predicts ECC_ERROR for the readback");
    env.wait_idle();
    env.cycles(300);

    // Error log, counter and interrupt
    bfm.rd(hf_regs::ERR_DOUBLE, value);
    env.check(value >= 1, $sformatf("ERR_DOUBLE reads %0d", value));
    bfm.rd(hf_regs::ERRLOG_LO, value);
    env.check(
        (value & hf_regs::ERRLOG_VALID) != 0 && (value & hf_regs::ERRLOG_DOUBLE) != 0 &&
              hf_dpi_errlog_array(
        value) == 0 && hf_dpi_errlog_bank(value) == bank && hf_dpi_errlog_row(value) == row,
        $sformatf(
        "ERRLOG_LO %h, expected a double-bit record of array 0 bank %0d row %0d", value, bank, row
        ));
    env.check(vif.irq === 1'b1, "irq_o low with an error record and ERRLOG enabled");
    bfm.wr(hf_regs::CTRL, hf_regs::CTRL_ERRLOG_CLEAR);
    bfm.rd(hf_regs::STATUS, value);
    env.check((value & hf_regs::ST_ERRLOG_EMPTY) != 0, "ERRLOG_CLEAR left records");
    bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL);
    ecc_double_ipv6();
  endtask

  // The same upset in the level-16 pivot of an IPv6 /32 in table 2
  task ecc_double_ipv6();
    bit [63:0] prefix = 64'h2001_0db8_0000_0000;
    int unsigned bank;
    int unsigned row;
    bit found;
    hf_cmd c;
    int unsigned errors_before;
    env.set_table_cfg(hf_dpi_cfg_ipv6(2));
    env.run(env.add(2, prefix, 32, 9));
    env.run(env.add(2, 64'h2001_0000_0000_0000, 16, 10));
    lookups_on(4'b0101);
    hot(2, prefix, 16);
    c = env.readback(hf_regs::ARR_ENT[0], 16'h2001, 2);
    expect_readback(c, "IPv6 pivot entry");
    env.wait_idle();
    find_level16_word(2, 16'h2001, c.cpl_hi[21:0], bank, row, found);
    env.check(found, "level-16 word of 2001::/16 in table 2 not found through the backdoor");
    if (!found) return;
    errors_before = env.sb.action_count[3];
    hf_mem_backdoor_pkg::flip2(hf_pkg::ARR_ENT_L16, bank, row, 22 + 1, 22 + 9);
    model.poisoned16[{2'd2, 14'h2001>>2}]   = 1;
    env.sb.poison_time[{2'd2, 14'h2001>>2}] = vif.cycle;
    env.cycles(2000);
    env.check(env.sb.action_count[3] > errors_before, "no ERROR result from the IPv6 word");
    expect_status(env.add(2, 64'h2001_0db8_0100_0000, 40, 11), hf_regs::S_ECC_ERROR,
                  "add below the IPv6 word");
    env.wait_idle();
    bfm.wr(hf_regs::CTRL, hf_regs::CTRL_ERRLOG_CLEAR);
  endtask

  task ecc_single();
    int unsigned bank;
    int unsigned row;
    bit [21:0] pivot;
    bit [31:0] value;
    hf_pkg::hf_array_e nh_array = hf_pkg::ARR_NH;
    hf_pkg::hf_array_e bucket_array = hf_pkg::ARR_BUCKET;
    hf_mem_backdoor_pkg::word_t original;
    ecc_setup(bank, row, pivot);

    // One upset in a word that lookups read every few cycles
    original = hf_mem_backdoor_pkg::peek(hf_pkg::ARR_ENT_L16, bank, row);
    hf_mem_backdoor_pkg::flip(hf_pkg::ARR_ENT_L16, bank, row, 22 + 3);
    env.cycles(2000);
    bfm.rd(hf_regs::ERR_SINGLE, value);
    env.check(value == 1, $sformatf("ERR_SINGLE reads %0d after one upset in a hot word", value));
    bfm.rd(hf_regs::ERRLOG_LO, value);
    env.check(
        (value & hf_regs::ERRLOG_VALID) != 0 && (value & hf_regs::ERRLOG_DOUBLE) == 0 &&
              hf_dpi_errlog_array(
        value) == 0 && hf_dpi_errlog_bank(value) == bank && hf_dpi_errlog_row(value) == row,
        $sformatf("ERRLOG_LO %h, expected a single-bit record of bank %0d row %0d", value, bank, row
        ));
    bfm.rd(hf_regs::ERRLOG_HI, value);
    bfm.rd(hf_regs::ERRLOG_LO, value);
    env.check(value == 0, $sformatf("second error record %h for one upset", value));
    env.check(hf_mem_backdoor_pkg::peek(hf_pkg::ARR_ENT_L16, bank, row) == original,
              "level-16 word not repaired");

    // Next hop used by 10.8/16, index 5
    if (hf_mem_backdoor_pkg::exists(nh_array, 5)) begin
      hf_mem_backdoor_pkg::flip(nh_array, 5, 0, 7);
      env.cycles(1000);
      bfm.rd(hf_regs::ERR_SINGLE, value);
      env.check(value == 2, $sformatf("ERR_SINGLE reads %0d after a next-hop upset", value));
    end else begin
      env.check(0, "next-hop bank 5 not registered with the backdoor");
    end

    // Scrubber finds an upset that no lookup reads
    if (hf_mem_backdoor_pkg::exists(bucket_array, 3)) begin
      original = hf_mem_backdoor_pkg::peek(bucket_array, 3, 100);
      hf_mem_backdoor_pkg::flip(bucket_array, 3, 100, 2);
      bfm.wr(hf_regs::SCRUB_RATE, 1);
      env.cycles(env.reduced ? 60000 : 300000);
      bfm.wr(hf_regs::SCRUB_RATE, 0);
      bfm.rd(hf_regs::ERR_SINGLE, value);
      env.check(value == 3, $sformatf("ERR_SINGLE reads %0d after the scrub", value));
      env.check(hf_mem_backdoor_pkg::peek(bucket_array, 3, 100) == original,
                "bucket word not scrubbed");
    end else begin
      env.check(0, "bucket bank 3 not registered with the backdoor");
    end
    env.wait_idle();
  endtask

  // Twenty upsets found by the scrubber against a 16-entry log
  task ecc_log_overflow();
    hf_pkg::hf_array_e bucket_array = hf_pkg::ARR_BUCKET;
    bit [31:0] value;
    bit [31:0] record;
    int unsigned records = 0;
    lookups_on();
    env.bring_up();
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    for (int i = 0; i < 20; i++) begin
      int unsigned bank = i % 8;
      int unsigned row = 200 + i;
      if (!hf_mem_backdoor_pkg::exists(bucket_array, bank)) begin
        env.check(0, $sformatf("bucket bank %0d not registered with the backdoor", bank));
        return;
      end
      hf_mem_backdoor_pkg::flip(bucket_array, bank, row, i % 18);
    end
    bfm.wr(hf_regs::SCRUB_RATE, 1);
    env.cycles(env.reduced ? 60000 : 300000);
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    bfm.rd(hf_regs::ERR_SINGLE, value);
    env.check(value == 20, $sformatf("ERR_SINGLE reads %0d after 20 upsets", value));
    bfm.rd(hf_regs::ERR_OVFL, value);
    env.check(value >= 4, $sformatf("ERR_OVFL reads %0d with 20 records for 16 entries", value));
    bfm.rd(hf_regs::STATUS, value);
    env.check((value & hf_regs::ST_ERRLOG_EMPTY) == 0, "error log empty after 20 upsets");
    do begin
      bfm.rd(hf_regs::ERRLOG_LO, record);
      if (record & hf_regs::ERRLOG_VALID) begin
        records++;
        env.check(hf_dpi_errlog_array(record) == hf_regs::ARR_BUCKET && hf_dpi_errlog_source(record
                  ) == 2 && (record & hf_regs::ERRLOG_DOUBLE) == 0, $sformatf(
                  "error record %h is not a scrubbed single-bit bucket error", record));
        bfm.rd(hf_regs::ERRLOG_HI, value);
      end
    end while ((record & hf_regs::ERRLOG_VALID) != 0 && records < 40);
    env.check(records == 16, $sformatf("%0d error records, expected 16", records));
    bfm.wr(hf_regs::CTRL, hf_regs::CTRL_COUNTER_CLEAR);
    bfm.rd(hf_regs::ERR_OVFL, value);
    env.check(value == 0, "ERR_OVFL not cleared by COUNTER_CLEAR");
  endtask

  // ===========================================================================
  // Random command streams on a loaded table
  // ===========================================================================

  // Random adds, deletes and modifies of every prefix length in all four
  // tables, sized for the formal configuration, whose pools run out often
  task small_tables();
    int unsigned depth = hf_pkg::IPV6_DEPTH;
    lookups_on(4'b1111);
    src.uniform_pct = 50;
    env.bring_up(4'b1100, 4'b0010);
    env.setup_next_hops(hf_pkg::NUM_NH - 1, 1);
    for (int i = 0; i < 1500; i++) begin
      int unsigned table_id = $urandom_range(3);
      int unsigned length = $urandom_range(depth);
      bit [63:0] prefix = {$urandom, $urandom} & prefix_mask(length);
      int unsigned pick = $urandom_range(99);
      if (pick < 45) void'(env.add(table_id, prefix, length, env.any_nh()));
      else if (pick < 75) void'(env.delete_route(table_id, prefix, length));
      else if (pick < 95) void'(env.modify(table_id, prefix, length, env.any_nh()));
      else void'(env.nh_write(env.any_nh(), hf_regs::NH_FORWARD, 1 + $urandom_range(18'h3fffe)));
      hot(table_id, prefix, length);
      if (bfm.beat_q.size() > 64) env.cycles(200);
      if (i % 300 == 299) env.check_pools();
    end
    env.wait_idle();
    env.check_pools();
    env.note($sformatf("%0d routes at the end", model.route_count));
  endtask

  task random_mixed(hf_random_e variant);
    hf_route_gen gen4;
    hf_route_gen gen6;
    hf_route_gen dense_gen;
    bit hammered = variant == RANDOM_HAMMER;
    bit dense = variant inside {RANDOM_DENSE, RANDOM_DENSE6};
    int unsigned count = env.reduced ? 1500 : 4000;
    int unsigned commands = env.reduced ? 3000 : 4000;
    int unsigned upsets = 0;
    lookups_on(4'b0101);
    src.uniform_pct = 20;
    src.idle_mode   = hammered ? IDLE_MINIMUM : IDLE_BURSTS;
    if (hammered) commands = 1000;
    env.bring_up(4'b0100);
    env.setup_next_hops(env.reduced ? 200 : 1000, 6);
    gen4 = new(0, 0, env.reduced);
    gen6 = new(2, 1, env.reduced);
    if (variant == RANDOM_DENSE) begin
      // Every prefix under one /16, so commands overlap on the same words
      gen4.paths16 = '{v4(10, 77, 0, 0)};
      gen4.paths24 = '{v4(10, 77, 1, 0), v4(10, 77, 2, 0), v4(10, 77, 3, 0)};
      dense_gen = gen4;
    end else if (variant == RANDOM_DENSE6) begin
      // Every prefix under one /32, so header pushes run through several levels
      gen6.paths16 = '{64'h2001_0000_0000_0000};
      gen6.paths32 = '{64'h2001_0db8_0000_0000};
      gen6.paths40 = '{64'h2001_0db8_0100_0000, 64'h2001_0db8_0200_0000};
      gen6.paths48 = '{64'h2001_0db8_0101_0000, 64'h2001_0db8_0201_0000};
      gen6.paths56 = '{64'h2001_0db8_0101_0100};
      dense_gen = gen6;
    end
    if (dense) load(dense_gen, 200);
    else begin
      load(gen4, count);
      load(gen6, count / 3);
    end
    env.check_pools();
    env.note($sformatf("loaded %0d routes", model.route_count));
    // The table is loaded under random keys, and the stream runs under hammering
    if (hammered) begin
      src.key_mode = KEYS_HAMMER;
      foreach (src.hammer_bank[i]) src.hammer_bank[i] = 3'($urandom);
    end
    if (variant == RANDOM_SCRUB) bfm.wr(hf_regs::SCRUB_RATE, 1);
    for (int i = 0; i < commands; i++) begin
      int unsigned pick = $urandom_range(99);
      hf_route_gen gen = dense ? dense_gen : ($urandom_range(3) != 0 ? gen4 : gen6);
      bit [63:0] p;
      int unsigned l;
      if (pick < 30) begin
        gen.next(p, l);
        void'(env.add(gen.table_id, p, l, env.any_nh()));
        track(gen.table_id, p, l);
      end else if (pick < 55) begin
        hf_route_t r = pick_route();
        void'(env.delete_route(r.table_id, r.prefix, r.length));
      end else if (pick < 85) begin
        hf_route_t r = pick_route();
        void'(env.modify(r.table_id, r.prefix, r.length, env.any_nh()));
      end else if (pick < 90) begin
        int unsigned index = 1 + $urandom_range(env.nh_forward.size() + env.nh_special.size());
        bit is_ecmp = 0;
        foreach (env.nh_ecmp[k]) if (env.nh_ecmp[k] == index) is_ecmp = 1;
        if (!is_ecmp)
          void'(env.nh_write(
              index,
              $urandom_range(
                  9
              ) == 0 ? hf_regs::NH_DROP : hf_regs::NH_FORWARD,
              $urandom_range(
                  18'h3ffff)
          ));
      end else if (pick < 93) begin
        void'(env.bucket_write($urandom_range(200), $urandom_range(18'h3ffff)));
      end else if (pick < 97) begin
        int unsigned arrays[4] = '{
            hf_regs::ARR_NH,
            hf_regs::ARR_GROUP,
            hf_regs::ARR_BUCKET,
            hf_regs::ARR_HDR[0]
        };
        int unsigned a = arrays[$urandom_range(3)];
        void'(env.readback(a, $urandom_range(64), 2 * $urandom_range(1)));
      end else if (pick < 98) begin
        void'(env.barrier());
      end else begin
        hf_route_t r = pick_route();
        void'(env.readback(hf_regs::ARR_ENT[0], r.prefix[63:48], r.table_id));
      end
      if (bfm.beat_q.size() > 400) env.cycles(200);
      if ($urandom_range(199) == 0) env.cycles($urandom_range(2000));
      // Miss action of table 0 flips under traffic
      if (i % 500 == 250) env.set_table_cfg(model.table_cfg ^ hf_dpi_cfg_miss_punt(0));
      // Correctable upsets in live entry words while the scrubber runs
      if (variant == RANDOM_SCRUB && i % 100 == 50) begin
        hf_pkg::hf_array_e array = hf_pkg::hf_array_e'($urandom_range(2));
        int unsigned bank;
        int unsigned row;
        int unsigned bits[$];
        if (hf_mem_backdoor_pkg::upset_random_in(array, 1, bank, row, bits)) upsets++;
      end
    end
    env.wait_idle();
    env.cycles(300);
    env.check_pools();
    if (variant == RANDOM_SCRUB) begin
      bit [31:0] value;
      bfm.wr(hf_regs::SCRUB_RATE, 0);
      bfm.rd(hf_regs::ERR_SINGLE, value);
      env.note($sformatf("%0d upsets injected, ERR_SINGLE %0d", upsets, value));
      env.check(upsets > 0 && value > 0 && value <= upsets, $sformatf(
                "ERR_SINGLE reads %0d after %0d single-bit upsets", value, upsets));
      bfm.rd(hf_regs::ERR_DOUBLE, value);
      env.check(value == 0, $sformatf("ERR_DOUBLE reads %0d with single-bit upsets only", value));
    end
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  task reset_traffic();
    hf_route_gen gen;
    lookups_on();
    src.hold_after_reset = 0;
    env.bring_up();
    for (int round = 0; round < 3; round++) begin
      env.setup_next_hops(32, 1);
      gen = new(0, 0, env.reduced);
      routes.delete();
      src.hot.delete();
      add_generated(gen, 200);
      // Reset lands with commands in the window, FIFO and planner
      env.cycles(200 + $urandom_range(600));
      env.note(
          $sformatf(
          "reset with %0d beats and %0d commands pending", bfm.beat_q.size(), bfm.outstanding.size()
          ));
      env.reset_dut(3 + $urandom_range(20));
      if (round == 1) begin
        // Second reset during initialization
        env.cycles(500 + $urandom_range(2000));
        env.reset_dut(5);
      end
      env.cycles(4);
      env.wait_init();
      begin
        bit [31:0] value;
        bfm.rd(hf_regs::CMD_DONE, value);
        env.check(value == 0, "CMD_DONE not cleared by reset");
        bfm.rd(hf_regs::TABLE_CFG, value);
        env.check(value == 0, "TABLE_CFG not cleared by reset");
      end
      env.set_table_cfg(0);
      bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL);
      // Old routes must miss, and the tables load again
      env.cycles(500);
      env.check_pools();
    end
    env.setup_next_hops(32, 1);
    for (int i = 0; i < 50; i++) begin
      hf_route_t r = pick_route();
      void'(env.add(r.table_id, r.prefix, r.length, env.any_nh()));
    end
    env.wait_idle();
    env.cycles(500);
  endtask

  // Each round asserts rst_ni in mid-traffic and presents the first window
  // command and register access from edge R+1, R+2 or R+3. The last round
  // writes a register instead of reading one.
  task reset_first_access();
    int unsigned request_offsets[4] = '{1, 2, 3, 2};
    hf_route_gen gen;
    lookups_on();
    src.idle_mode = IDLE_MINIMUM;
    src.hold_after_reset = 0;
    env.bring_up();

    for (int round = 0; round < 4; round++) begin
      longint unsigned release_edge;
      longint unsigned request_edge;
      bit register_write = round == 3;
      bit [31:0] value;
      bit [1:0] resp;
      longint unsigned t;
      hf_cmd c;

      // Routes streaming into the window
      env.setup_next_hops(32, 1);
      gen = new(0, 0, env.reduced);
      routes.delete();
      src.hot.delete();
      add_generated(gen, 200);
      env.cycles(100 + $urandom_range(300));

      // Round 1 holds the reset for the shortest time allowed, two periods
      reset_in_traffic((round == 1) ? 2 : 4 + $urandom_range(12), release_edge);
      request_edge = release_edge + request_offsets[round];
      env.note($sformatf("round %0d: edge R is %0d, requests from R+%0d", round, release_edge,
                         request_offsets[round]));

      // Requests for the first edges after the release
      env.drain_enabled = 0;
      bfm.start_edge = request_edge;
      c = env.nh_write(3 + round, hf_regs::NH_FORWARD, 33 + round);
      fork
        watch_release(release_edge, request_offsets[round], register_write);
        begin
          @(posedge vif.clk);
          while (vif.cycle + 1 < request_edge) @(posedge vif.clk);
          if (register_write) begin
            bfm.csr_write(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL, resp, 4'hf, 0, t);
            env.check(resp == 0, "first register write after reset");
          end else begin
            bfm.csr_read(hf_regs::ID, value, resp, t);
            env.check(value == hf_regs::ID_VALUE && resp == 0, "first register read after reset");
          end
        end
      join
      env.drain_enabled = 1;

      env.wait_init();
      env.run(c);
      expect_readback(env.readback(hf_regs::ARR_NH, 3 + round), "next hop written first");
      if (register_write) begin
        bfm.rd(hf_regs::INT_ENABLE, value);
        env.check(value == hf_regs::INT_CPL_AVAIL, $sformatf(
                  "INT_ENABLE reads %h after the first write, %h written", value,
                  hf_regs::INT_CPL_AVAIL));
      end
      env.set_table_cfg(0);
      bfm.wr(hf_regs::INT_ENABLE, hf_regs::INT_CPL_AVAIL);
    end
  endtask

  function logic [10:0] transfer_outputs();
    return {vif.result_valid, vif.cmd_awready, vif.cmd_wready, vif.cmd_bvalid, vif.cmd_arready,
            vif.cmd_rvalid, vif.csr_awready, vif.csr_wready, vif.csr_bvalid, vif.csr_arready,
            vif.csr_rvalid};
  endfunction

  // Asserts rst_ni at a falling edge, half a cycle from the rising edges,
  // once a result, a window beat and a register read are all in flight, and
  // holds it for the given number of rising edges. A registered reset would
  // still show the result at the next rising edge, so the outputs are checked
  // there. The lookup source is set up before the release so that edges R+1
  // and R+2 carry lookups, the second under a route loaded before the reset.
  task reset_in_traffic(int unsigned hold, output longint unsigned release_edge);
    int unsigned waited = 0;
    hf_route_t route;
    bit [127:0] key;

    // Register reads running
    reading = 1;
    fork
      while (reading) begin
        bit [31:0] value;
        bfm.rd(hf_regs::FIFO_LEVEL, value);
      end
    join_none
    do begin
      @(negedge vif.clk);
      waited++;
    end while (!(vif.result_valid === 1'b1 && vif.lookup_valid === 1'b1 &&
                 vif.cmd_wvalid === 1'b1 && vif.csr_rready === 1'b1) && waited < 4000);
    env.check(waited < 4000, "no cycle with a result, a window beat and a register read in flight");
    env.note($sformatf("reset with %0d beats and %0d commands pending", bfm.beat_q.size(),
                       bfm.outstanding.size()));

    // Assertion between rising edges, where vif.cycle already holds the index
    // of the next rising edge
    env.cov.reset(!env.sb.init_seen, bfm.outstanding.size() != 0);
    release_edge = vif.cycle + hold;
    vif.rst_n = 0;
    reading = 0;
    model.reset();
    env.sb.reset();
    bfm.flush();
    bfm.idle_outputs();

    // Lookup source for edges R to R+2
    route = pick_route();
    key = src.random_key();
    key[127:64] = route.prefix | (key[127:64] & ~prefix_mask(route.length));
    src.idle_at = release_edge;
    src.probe_at = release_edge + 2;
    src.probe_table = route.table_id;
    src.probe_key = key;

    @(posedge vif.clk);
    env.check(transfer_outputs() === '0, $sformatf(
              "transfer outputs %b at the first rising edge after rst_ni fell",
              transfer_outputs()));
    repeat (hold - 1) @(posedge vif.clk);
    @(negedge vif.clk);
    vif.rst_n = 1;
  endtask

  // Edges R to R+34, and on until the first handshakes are taken. Only a
  // lookup from edge R+2 may return, exactly 32 cycles later. The handshakes
  // are taken at R+3, or at the edge they are presented if later, and the
  // window's first beat at the edge after its address.
  task watch_release(longint unsigned release_edge, int unsigned request_offset,
                     bit register_write);
    string names[5] = '{"window write address", "window write data", "register read address",
                        "register write address", "register write data"};
    int presented[5] = '{-1, -1, -1, -1, -1};
    int ready[5] = '{-1, -1, -1, -1, -1};
    int taken[5] = '{-1, -1, -1, -1, -1};
    bit wanted[5] = '{1, 1, !register_write, register_write, register_write};
    tb_lookup_t first;
    tb_outcome_t expected;
    int offset = 0;
    bit waiting = 1;

    while (offset <= 34 || (waiting && offset < 2000)) begin
      logic valid[5];
      logic ready_now[5];
      @(posedge vif.clk);
      offset = int'(vif.cycle - release_edge);
      valid = '{vif.cmd_awvalid, vif.cmd_wvalid, vif.csr_arvalid, vif.csr_awvalid,
                vif.csr_wvalid};
      ready_now = '{vif.cmd_awready, vif.cmd_wready, vif.csr_arready, vif.csr_awready,
                    vif.csr_wready};

      // Handshakes
      foreach (valid[i]) begin
        if (valid[i] === 1'b1 && presented[i] < 0) presented[i] = offset;
        if (ready_now[i] === 1'b1 && ready[i] < 0) ready[i] = offset;
        if (valid[i] !== 1'b1 || ready_now[i] !== 1'b1 || taken[i] >= 0) continue;
        taken[i] = offset;
        env.check(offset >= 3, $sformatf("%s taken at edge R+%0d", names[i], offset));
      end
      if (offset < 3) begin
        env.check({vif.cmd_awready, vif.cmd_wready, vif.cmd_arready} === 3'b000, $sformatf(
                  "window ready high at edge R+%0d", offset));
      end
      waiting = 0;
      foreach (wanted[i]) if (wanted[i] && taken[i] < 0) waiting = 1;

      // Lookups at R+1 and R+2 and their result edges
      if (offset == 1) env.check(vif.lookup_valid === 1'b1, "no lookup presented at edge R+1");
      if (offset == 2) begin
        env.check(vif.lookup_valid === 1'b1 &&
                  vif.lookup_key === src.probe_key[127-:hf_pkg::KEY_W],
                  "probe lookup not presented at edge R+2");
        first.cycle = vif.cycle;
        first.table_id = vif.lookup_table;
        first.key = 128'(vif.lookup_key) << (128 - hf_pkg::KEY_W);
        first.hash = vif.lookup_hash;
        first.tag = vif.lookup_tag;
      end
      if (offset <= 33) begin
        env.check(vif.result_valid === 1'b0, $sformatf(
                  "result at edge R+%0d, before the lookup of edge R+2 can return", offset));
      end
      // No command completes during initialization, so the lookup sees the
      // emptied tables of version 0
      if (offset == 34) begin
        expected = model.eval(first.table_id, first.key, first.hash, 0, model.table_cfg);
        env.check(vif.result_valid === 1'b1 && vif.result_tag === first.tag, $sformatf(
                  "result valid %b tag %h at edge R+34, lookup of edge R+2 has tag %h",
                  vif.result_valid, vif.result_tag, first.tag));
        env.check(vif.result_action === expected.action && vif.result_adj === expected.adj &&
                  vif.result_length === expected.length, $sformatf(
                  "lookup of edge R+2 returned %0d/%0d/%0d, the model gives %0d/%0d/%0d",
                  vif.result_action, vif.result_adj, vif.result_length, expected.action,
                  expected.adj, expected.length));
      end
    end

    // Edges relative to R of the first valid, ready and handshake
    foreach (wanted[i]) begin
      if (!wanted[i]) continue;
      env.note($sformatf("%s: valid from R+%0d, ready from R+%0d, taken at R+%0d", names[i],
                         presented[i], ready[i], taken[i]));
      env.check(presented[i] == int'(request_offset), $sformatf(
                "%s presented from edge R+%0d, the test asked for R+%0d", names[i], presented[i],
                request_offset));
    end

    // Every ready but the window's write data is high at R+3, and a beat
    // follows its burst's address by at least one edge
    foreach (wanted[i]) begin
      int first_edge;
      if (!wanted[i]) continue;
      first_edge = (int'(request_offset) > 3) ? int'(request_offset) : 3;
      if (i == 1 && first_edge <= taken[0]) first_edge = taken[0] + 1;
      env.check(taken[i] == first_edge, $sformatf(
                "%s taken at edge R+%0d, the first edge allowed is R+%0d", names[i], taken[i],
                first_edge));
    end
  endtask

  // ===========================================================================
  // Measurements
  // ===========================================================================

  function void measure(string name, longint unsigned value, string unit, longint unsigned limit);
    $display("MEASURE %s %0d %s", name, value, unit);
    env.check(value <= limit, $sformatf("%s is %0d %s, the limit is %0d", name, value, unit, limit
              ));
  endfunction

  // Cycles from acceptance of the last beat to irq_o, with the FIFO empty original
  task timed(hf_cmd c, output longint unsigned cycles_taken);
    longint unsigned stalled = 0;
    longint unsigned limit;
    int unsigned seen = bfm.completions;
    int unsigned resets = vif.reset_count;
    bit give_up = 0;
    env.drain_enabled = 0;
    bfm.push(c);
    limit = env.stall_limit();
    while (c.accept_time < 0 && !give_up) env.progress_step(stalled, limit, seen, resets, give_up);
    stalled = 0;
    while (vif.irq !== 1'b1 && !give_up) env.progress_step(stalled, limit, seen, resets, give_up);
    env.check(!give_up, $sformatf("no interrupt for %s after %0d cycles", c.describe(), stalled));
    cycles_taken = vif.cycle - c.accept_time;
    env.drain_enabled = 1;
    env.run(c);
  endtask

  task meas_insert24(bit hammered);
    longint unsigned worst = 0;
    hf_route_gen gen;
    lookups_on();
    src.key_mode  = KEYS_UNIFORM;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up();
    env.setup_next_hops(64, 0);
    gen = new(0, 0, env.reduced);
    load(gen, 300);
    for (int trial = 0; trial < 20; trial++) begin
      bit [63:0] p;
      hf_cmd c;
      longint unsigned taken;
      do
      p = v4(224 + $urandom_range(15), $urandom_range(255), $urandom_range(255), 0);
      while (model.chunk_live(
          0, 1, p
      ));
      if (hammered) begin
        src.key_mode = KEYS_HAMMER;
        src.hammer_bank[0] = p[52:50];
        src.hammer_bank[1] = p[44:42];
        for (int level = 2; level < 7; level++) src.hammer_bank[level] = 3'($urandom);
      end
      // Every fourth trial follows a collapse, so cleaning writes are queued
      if (trial % 4 == 3) begin
        bit [63:0] q = v4(100 + trial, 1, 1, 0);
        env.run(env.add(0, q, 24, 1));
        env.run(env.delete_route(0, q, 24));
      end
      env.cycles(50);
      c = env.make(hf_regs::OP_ADD, 0);
      c.prefix = p;
      c.length = 24;
      c.nh = env.any_nh();
      model.apply(c);
      expect_status(c, hf_regs::S_OK, "timed /24 insert");
      timed(c, taken);
      if (taken > worst) worst = taken;
      hot(0, p, 24);
      env.cycles(100);
    end
    if (hammered) measure("insert24_new_chunk_hammered", worst, "cycles", 1200);
    else measure("insert24_new_chunk", worst, "cycles", 400);
  endtask

  task meas_default_change();
    longint unsigned worst = 0;
    int unsigned children = model.pool[1] - 16;
    lookups_on();
    src.key_mode  = KEYS_UNIFORM;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up();
    env.setup_next_hops(64, 0);
    env.run(env.add(0, 0, 0, 1));
    // One level-24 chunk per /16, every one inheriting the default
    for (int i = 0; i < children; i++) begin
      bit [63:0] p = {16'(i * 97 + 5), 8'($urandom), 40'd0};
      void'(env.add(0, p, 24, 2 + (i % 60)));
      if (i < model.pool[2] - 16) void'(env.add(0, p | {24'd0, 8'($urandom), 32'd0}, 32, 3));
    end
    env.wait_idle();
    env.note(
        $sformatf(
        "%0d level-24 and %0d level-32 chunks inherit the default", model.live[1], model.live[2]));
    for (int trial = 0; trial < 4; trial++) begin
      hf_cmd c;
      longint unsigned taken;
      c = env.make(trial % 2 ? hf_regs::OP_MODIFY : hf_regs::OP_DELETE, 0);
      c.length = 0;
      c.nh = trial % 2 ? 5 + trial : 0;
      model.apply(c);
      timed(c, taken);
      env.note($sformatf("%s of /0 took %0d cycles", trial % 2 ? "modify" : "delete", taken));
      if (taken > worst) worst = taken;
      env.cycles(100);
      if (trial % 2 == 0) begin
        c = env.make(hf_regs::OP_ADD, 0);
        c.length = 0;
        c.nh = 9;
        model.apply(c);
        timed(c, taken);
        env.note($sformatf("add of /0 took %0d cycles", taken));
        if (taken > worst) worst = taken;
      end
    end
    measure("default_route_change", worst, "cycles", 20000);
  endtask

  // Modifies of random leaves in long bursts, timed from the first beat queued
  // to the last completion read
  task modify_rate_run(hf_route_t leaves[$], int unsigned count, string name);
    longint unsigned start;
    longint unsigned cycles_total;
    bfm.min_burst_beats = 64;
    bfm.max_burst_beats = 128;
    bfm.max_gap = 0;
    start = vif.cycle;
    for (int i = 0; i < count; i++) begin
      hf_route_t r = leaves[$urandom_range(leaves.size()-1)];
      void'(env.modify(r.table_id, r.prefix, r.length, 1 + $urandom_range(250)));
      while (bfm.beat_q.size() > 4096) @(posedge vif.clk);
    end
    env.wait_idle();
    cycles_total = bfm.last_cpl_time - start;
    $display("%s: %0d commands in %0d cycles", name, count, cycles_total);
    $display("MEASURE %s %0d.%02d cycles_per_command", name, cycles_total / count,
             (cycles_total * 100 / count) % 100);
    env.check(cycles_total <= 16 * count, $sformatf(
              "%0d modifies took %0d cycles, the limit is 16 each", count, cycles_total));
  endtask

  task meas_modify_rate(int unsigned count);
    hf_route_t leaves[$];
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
    modify_rate_run(leaves, count, count == 100000 ? "modify_rate" : "modify_rate_short");
  endtask

  // ===========================================================================
  // Shared steps of the ordering and upset tests
  // ===========================================================================

  // Entries from level 16 down the key's path, each against the model
  task check_path(int unsigned table_id, bit [63:0] key, int unsigned last_level);
    hf_cmd c;
    bit [31:0] value;
    bit [31:0] mask;
    int unsigned chunk;
    c = env.readback(hf_regs::ARR_ENT[0], key[63:48], table_id);
    expect_readback(c, $sformatf("level-16 entry of %s", prefix_text(key, 64, 0)));
    chunk = c.cpl_hi[14:0];
    for (int level = 1; level <= last_level; level++) begin
      if (!model.chunk_live(table_id, level, key)) break;
      c = env.readback(hf_regs::ARR_ENT[level], (chunk << 8) | key[48-8*level+:8], table_id);
      model.predict_entry(table_id, level, key, value, mask);
      c.exp_data  = value;
      c.data_mask = mask;
      expect_readback(c, $sformatf("level %0d entry on the path of %h", level, key));
      chunk = c.cpl_hi[14:0];
    end
  endtask

  // Chunk ID held by a pivot entry at level 16
  task chunk_of(int unsigned table_id, bit [63:0] key, output int unsigned chunk);
    hf_cmd c = env.readback(hf_regs::ARR_ENT[0], key[63:48], table_id);
    expect_readback(c, "pivot entry");
    env.check(c.cpl_hi[21], $sformatf("level-16 entry of %h is no pivot: %h", key, c.cpl_hi));
    chunk = c.cpl_hi[14:0];
  endtask

  // Word of a chunk array found by the four lanes that readback returned
  function bit find_word(hf_pkg::hf_array_e array, bit [21:0] lanes[4], output int unsigned bank,
                         output int unsigned row);
    for (bank = 0; bank < 8; bank++) begin
      if (!hf_mem_backdoor_pkg::exists(array, bank)) continue;
      for (row = 0; row < hf_mem_backdoor_pkg::rows(array, bank); row++) begin
        hf_mem_backdoor_pkg::word_t w = hf_mem_backdoor_pkg::peek(array, bank, row);
        if (w[0+:22] == lanes[0] && w[22+:22] == lanes[1] && w[44+:22] == lanes[2] &&
            w[66+:22] == lanes[3])
          return 1;
      end
    end
    return 0;
  endfunction

  // Records are kept as word_id values with DOUBLE in bit 31
  task drain_errlog(ref bit [31:0] records[$]);
    bit [31:0] lo;
    bit [31:0] hi;
    int unsigned guard = 0;
    forever begin
      bfm.rd(hf_regs::ERRLOG_LO, lo);
      if ((lo & hf_regs::ERRLOG_VALID) == 0 || guard++ > 64) break;
      bfm.rd(hf_regs::ERRLOG_HI, hi);
      records.push_back({(lo & hf_regs::ERRLOG_DOUBLE) != 0, 6'd0, 6'(hf_dpi_errlog_array(lo)),
                         3'(hf_dpi_errlog_bank(lo)), 16'(hf_dpi_errlog_row(lo))});
    end
  endtask

  function bit [31:0] word_id(hf_pkg::hf_array_e array, int unsigned bank, int unsigned row);
    return {7'd0, 6'(array), 3'(bank), 16'(row)};
  endfunction

  task clear_errors();
    bfm.wr(hf_regs::CTRL, hf_regs::CTRL_COUNTER_CLEAR | hf_regs::CTRL_ERRLOG_CLEAR);
  endtask

  // ===========================================================================
  // Chunk reuse after a collapse with the level-24 pool exhausted
  // ===========================================================================

  task collapse_reuse();
    bit [63:0] leaf[2] = '{v4(10, 1, 5, 0), v4(10, 2, 7, 0)};
    int unsigned leaf_nh[2] = '{40, 41};
    int unsigned fill = model.pool[1] - 1;
    int unsigned live;
    lookups_on();
    src.uniform_pct = 10;
    env.bring_up();
    env.setup_next_hops(32, 0);
    void'(env.nh_write(leaf_nh[0], hf_regs::NH_FORWARD, 18'h10105));
    void'(env.nh_write(leaf_nh[1], hf_regs::NH_FORWARD, 18'h10207));
    env.run(env.add(0, v4(10, 1, 0, 0), 16, 1));
    env.run(env.add(0, v4(10, 2, 0, 0), 16, 2));
    for (int i = 0; i < 2; i++) begin
      hot(0, leaf[i], 24);
      hot(0, leaf[i], 16);
    end

    // Every level-24 chunk but one taken by /24s under other /16s
    for (int i = 0; i < fill; i++) begin
      void'(env.add(0, v4(20 + i / 200, i % 200, 9, 0), 24, env.any_nh()));
      if (bfm.beat_q.size() > 1000) env.cycles(400);
    end
    env.wait_idle();
    env.check_pools();
    env.check(model.pool_free(1) == 1, $sformatf(
              "%0d level-24 chunks free after the fill, expected 1", model.pool_free(1)));

    // Delete the holder of the last chunk and add the other /24 in the same burst
    bfm.min_burst_beats = 8;
    bfm.max_burst_beats = 8;
    env.run(env.add(0, leaf[0], 24, leaf_nh[0]));
    live = 0;
    env.cycles(200);
    for (int round = 0; round < 20; round++) begin
      hf_cmd c;
      void'(env.delete_route(0, leaf[live], 24));
      c = env.add(0, leaf[1-live], 24, leaf_nh[1-live]);
      expect_status(c, hf_regs::S_OK, "add that needs the chunk being reclaimed");
      env.run(c);
      live = 1 - live;
      env.cycles(200 + $urandom_range(400));
    end
    env.wait_idle();
    check_path(0, leaf[0], 1);
    check_path(0, leaf[1], 1);
    env.check_pools();
  endtask

  // ===========================================================================
  // Splits with the new chunk's entry bank hammered
  // ===========================================================================

  task link_before_fill();
    lookups_on();
    src.key_mode = KEYS_HAMMER;
    src.uniform_pct = 0;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up();
    env.setup_next_hops(32, 0);
    for (int round = 0; round < 24; round++) begin
      bit [63:0] parent = v4(30 + round, 1 + $urandom_range(250), 0, 0);
      bit [63:0] leaf = parent | {16'd0, 8'($urandom), 40'd0};
      bit [63:0] host = leaf | {24'd0, 8'($urandom), 32'd0};
      src.hot.delete();
      hot(0, parent, 16);
      hot(0, leaf, 24);
      hot(0, host, 32);
      src.hammer_bank[0] = parent[52:50];
      src.hammer_bank[1] = leaf[44:42];
      src.hammer_bank[2] = host[36:34];
      env.run(env.add(0, parent, 16, env.any_nh()));
      env.cycles(100);
      if (round % 2 == 0) begin
        env.run(env.add(0, leaf, 24, env.any_nh()));
        env.cycles(150);
        env.run(env.add(0, host, 32, env.any_nh()));
      end else begin
        // Two new chunks in one command
        env.run(env.add(0, host, 32, env.any_nh()));
      end
      env.cycles(150);
      check_path(0, host, 2);
      void'(env.delete_route(0, host, 32));
      if (model.present(0, 24, leaf)) void'(env.delete_route(0, leaf, 24));
      env.run(env.delete_route(0, parent, 16));
      env.cycles(100);
    end
    env.check_pools();
  endtask

  // ===========================================================================
  // Dependent commands inside one read latency
  // ===========================================================================

  // /16, /24 and /32 routes of the read-window tests, added under their own
  // /16 parents, and lookups under each
  task window_routes(output hf_route_t r[3], input int unsigned first_nh[3],
                     input int unsigned next_hops);
    lookups_on();
    src.uniform_pct = 5;
    env.bring_up();
    env.setup_next_hops(next_hops, 0);
    r[0] = '{0, v4(10, 50, 0, 0), 16};
    r[1] = '{0, v4(10, 51, 3, 0), 24};
    r[2] = '{0, v4(10, 52, 3, 9), 32};
    env.run(env.add(0, v4(10, 51, 0, 0), 16, 3));
    env.run(env.add(0, v4(10, 52, 0, 0), 16, 3));
    foreach (r[i]) begin
      env.run(env.add(0, r[i].prefix, r[i].length, first_nh[i]));
      hot(0, r[i].prefix, r[i].length);
    end
    env.wait_idle();
  endtask

  // The read-window routes hold their first next hops again, paths read back
  task check_window_routes(hf_route_t r[3], int unsigned first_nh[3]);
    foreach (r[i]) begin
      env.check(model.route_nh(0, r[i].length, r[i].prefix) == first_nh[i],
                "model lost the original next hop");
      check_path(0, r[i].prefix, 2);
    end
  endtask

  task read_inside_window();
    hf_route_t r[3];
    int unsigned first_nh[3] = '{1, 2, 4};
    window_routes(r, first_nh, 32);

    // Modify away and back in one burst, first with the lookup port idle
    bfm.min_burst_beats = 8;
    bfm.max_burst_beats = 8;
    for (int pass = 0; pass < 2; pass++) begin
      src.enabled = pass == 1;
      for (int round = 0; round < 24; round++) begin
        hf_route_t route = r[round % 3];
        void'(env.modify(0, route.prefix, route.length, 10 + $urandom_range(20)));
        void'(env.modify(0, route.prefix, route.length, first_nh[round % 3]));
        if (round % 2) env.wait_idle();
        else env.cycles($urandom_range(20));
      end
      env.wait_idle();
      check_window_routes(r, first_nh);
    end
    src.enabled = 1;

    // Add and delete of one /32 in one burst with the scrubber at its highest rate
    env.run(env.add(0, v4(10, 60, 0, 0), 16, 5));
    env.run(env.add(0, v4(10, 61, 0, 0), 16, 6));
    env.run(env.add(0, v4(10, 60, 7, 200), 32, 7));
    bfm.wr(hf_regs::SCRUB_RATE, 1);
    for (int round = 0; round < 24; round++) begin
      // Under 10.60.7 the level-32 chunk stays, so both are single-entry writes
      bit [63:0] host = v4(10, 60 + round % 2, 7, $urandom_range(199));
      hot(0, host, 32);
      void'(env.add(0, host, 32, 8 + $urandom_range(20)));
      void'(env.delete_route(0, host, 32));
      env.wait_idle();
      env.check(!model.present(0, 32, host), "model still holds the /32");
      check_path(0, host, 2);
    end
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.cycles(200);
    env.check_pools();
  endtask

  // ===========================================================================
  // Single-entry modify followed by a split in the same word
  // ===========================================================================

  task copy_behind_read();
    lookups_on();
    src.uniform_pct = 5;
    env.bring_up();
    env.setup_next_hops(64, 0);
    for (int round = 0; round < 24; round++) begin
      bit [63:0] parent = v4(40 + round, 1, 0, 0);
      int unsigned word = $urandom_range(63);
      int unsigned lane_mod = $urandom_range(3);
      int unsigned lane_split = (lane_mod + 1 + $urandom_range(2)) % 4;
      bit [63:0] modified = v4(40 + round, 1, word * 4 + lane_mod, 0);
      bit [63:0] split = v4(40 + round, 1, word * 4 + lane_split, 0);
      bit [63:0] host = split | {24'd0, 8'($urandom), 32'd0};
      src.hot.delete();
      hot(0, modified, 24);
      hot(0, split, 24);
      hot(0, parent, 16);
      // Odd rounds hammer the bank of the word, so the modify's write waits
      src.key_mode = round % 2 ? KEYS_HAMMER : KEYS_MIXED;
      src.hammer_bank[0] = parent[52:50];
      src.hammer_bank[1] = 3'(word);
      src.hammer_bank[2] = 3'($urandom);
      bfm.min_burst_beats = 4;
      bfm.max_burst_beats = 32;
      env.run(env.add(0, parent, 16, 1));
      env.run(env.add(0, modified, 24, 2));
      env.run(env.add(0, split, 24, 3));
      env.cycles(100);
      bfm.min_burst_beats = 8;
      bfm.max_burst_beats = 8;
      void'(env.modify(0, modified, 24, 4 + round));
      void'(env.add(0, host, 32, 30 + round));
      env.wait_idle();
      check_path(0, modified, 1);
      check_path(0, host, 2);
      env.cycles(200);
    end
    src.key_mode = KEYS_MIXED;
    env.check_pools();
  endtask

  // ===========================================================================
  // Scrubber at its highest rate during churn with upsets
  // ===========================================================================

  task scrub_churn();
    hf_pkg::hf_array_e visible[] = '{
        hf_pkg::ARR_ENT_L16, hf_pkg::ARR_ENT_L24, hf_pkg::ARR_ENT_L32, hf_pkg::ARR_ENT_L40,
        hf_pkg::ARR_ENT_L48, hf_pkg::ARR_ENT_L56, hf_pkg::ARR_ENT_L64, hf_pkg::ARR_HDR_L24,
        hf_pkg::ARR_HDR_L32, hf_pkg::ARR_HDR_L40, hf_pkg::ARR_HDR_L48, hf_pkg::ARR_HDR_L56,
        hf_pkg::ARR_HDR_L64, hf_pkg::ARR_NH, hf_pkg::ARR_GROUP, hf_pkg::ARR_BUCKET
    };
    // Upper halves of the resolver tables, which no command of this test writes
    hf_pkg::hf_array_e quiet[] = '{hf_pkg::ARR_NH, hf_pkg::ARR_GROUP, hf_pkg::ARR_BUCKET};
    int unsigned upset_count[bit [31:0]];
    int unsigned record_count[bit [31:0]];
    hf_mem_backdoor_pkg::word_t quiet_value[bit [31:0]];
    bit [31:0] records[$];
    hf_route_gen gen4;
    hf_route_gen gen6;
    int unsigned upsets = 0;
    int unsigned repaired;
    int unsigned singles;
    int unsigned lost;
    int unsigned unlogged = 0;
    longint unsigned pass_start;
    longint unsigned pass_cycles;
    bit [31:0] value;
    lookups_on(4'b0101);
    src.uniform_pct = 20;
    src.idle_mode = IDLE_BURSTS;
    env.bring_up(4'b0100);
    env.setup_next_hops(200, 6);
    gen4 = new(0, 0, env.reduced);
    gen6 = new(2, 1, env.reduced);
    load(gen4, 1000);
    load(gen6, 300);
    env.check_pools();
    clear_errors();
    bfm.wr(hf_regs::SCRUB_RATE, 1);

    for (int i = 0; i < 2000; i++) begin
      int unsigned pick = $urandom_range(99);
      hf_route_gen gen = $urandom_range(3) != 0 ? gen4 : gen6;
      bit [63:0] p;
      int unsigned l;
      if (pick < 35) begin
        gen.next(p, l);
        void'(env.add(gen.table_id, p, l, env.any_nh()));
        track(gen.table_id, p, l);
      end else if (pick < 65) begin
        hf_route_t r = pick_route();
        void'(env.delete_route(r.table_id, r.prefix, r.length));
      end else if (pick < 92) begin
        hf_route_t r = pick_route();
        void'(env.modify(r.table_id, r.prefix, r.length, env.any_nh()));
      end else if (pick < 96) begin
        void'(env.nh_write(env.nh_forward[$urandom_range(env.nh_forward.size()-1)],
                           hf_regs::NH_FORWARD, $urandom_range(18'h3ffff)));
      end else begin
        void'(env.bucket_write($urandom_range(200), $urandom_range(18'h3ffff)));
      end
      if (bfm.beat_q.size() > 400) env.cycles(200);

      // One single-bit upset every 20 commands, in a word not upset before
      if (i % 20 == 10) begin
        bit quiet_pick = (i / 20) % 4 == 0;
        for (int tries = 0; tries < 8; tries++) begin
          hf_pkg::hf_array_e array;
          int unsigned bank;
          int unsigned row;
          int unsigned bits[$];
          bit [31:0] id;
          if (quiet_pick) begin
            array = quiet[$urandom_range(2)];
            bank = $urandom_range(7);
            if (!hf_mem_backdoor_pkg::exists(array, bank)) continue;
            row = hf_mem_backdoor_pkg::rows(array, bank) / 2 +
                $urandom_range(hf_mem_backdoor_pkg::rows(array, bank) / 2 - 1);
            if (!hf_mem_backdoor_pkg::is_known(array, bank, row)) continue;
            id = word_id(array, bank, row);
            if (upset_count.exists(id)) continue;
            quiet_value[id] = hf_mem_backdoor_pkg::peek(array, bank, row);
            hf_mem_backdoor_pkg::flip_random(array, bank, row, 1, bits);
          end else begin
            array = visible[$urandom_range(visible.size() - 1)];
            bank = $urandom_range(7);
            if (!hf_mem_backdoor_pkg::exists(array, bank)) continue;
            if (!hf_mem_backdoor_pkg::pick_known_row(array, bank, row)) continue;
            id = word_id(array, bank, row);
            if (upset_count.exists(id)) continue;
            hf_mem_backdoor_pkg::flip_random(array, bank, row, 1, bits);
          end
          upset_count[id] = 1;
          upsets++;
          break;
        end
      end
      if (i % 40 == 39) drain_errlog(records);
    end
    env.wait_idle();

    // Every quiet word repaired by the scrubber
    pass_start = vif.cycle;
    do begin
      env.cycles(2000);
      repaired = 0;
      foreach (quiet_value[id])
        if (hf_mem_backdoor_pkg::peek(hf_pkg::hf_array_e'(id[24:19]), id[18:16], id[15:0]) ==
            quiet_value[id])
          repaired++;
    end while (repaired < quiet_value.size() && vif.cycle - pass_start < 600000);
    pass_cycles = vif.cycle - pass_start;
    env.note($sformatf("%0d of %0d quiet upsets repaired after %0d cycles", repaired,
                       quiet_value.size(), pass_cycles));
    env.check(repaired == quiet_value.size(), $sformatf(
              "%0d of %0d upsets in quiet words left unrepaired", quiet_value.size() - repaired,
              quiet_value.size()));
    env.cycles(pass_cycles);
    drain_errlog(records);

    // Counters and records against the upsets, where a lost record counts in ERR_OVFL
    bfm.rd(hf_regs::ERR_SINGLE, singles);
    bfm.rd(hf_regs::ERR_OVFL, lost);
    env.note($sformatf("%0d upsets (%0d quiet), ERR_SINGLE %0d, ERR_OVFL %0d, %0d records",
                       upsets, quiet_value.size(), singles, lost, records.size()));
    env.check(singles >= quiet_value.size() && singles <= upsets, $sformatf(
              "ERR_SINGLE reads %0d after %0d upsets in distinct words, %0d of them quiet",
              singles, upsets, quiet_value.size()));
    env.check(records.size() <= singles && records.size() + lost >= singles, $sformatf(
              "%0d error records and ERR_OVFL %0d for ERR_SINGLE %0d", records.size(), lost,
              singles));
    bfm.rd(hf_regs::ERR_DOUBLE, value);
    env.check(value == 0, $sformatf("ERR_DOUBLE reads %0d with single-bit upsets only", value));
    foreach (records[i]) begin
      bit [31:0] id = records[i] & 32'h7fff_ffff;
      env.check(!records[i][31], $sformatf("double-bit record for word %h", id));
      env.check(upset_count.exists(id), $sformatf("error record for word %h, never upset", id));
      if (!record_count.exists(id)) record_count[id] = 0;
      record_count[id]++;
    end
    foreach (record_count[id])
      env.check(record_count[id] <= 1, $sformatf("%0d records for one upset of word %h",
                                                 record_count[id], id));
    foreach (quiet_value[id]) if (!record_count.exists(id)) unlogged++;
    env.check(unlogged <= lost, $sformatf(
              "%0d quiet upsets without a record, ERR_OVFL %0d", unlogged, lost));

    // A further wait logs no repaired word again. It is shorter than a scrub pass of the
    // largest array, so upsets that the walk has not reached yet may still be found.
    clear_errors();
    env.cycles(pass_cycles);
    records.delete();
    drain_errlog(records);
    bfm.rd(hf_regs::ERR_SINGLE, value);
    foreach (records[i]) begin
      bit [31:0] id = records[i] & 32'h7fff_ffff;
      env.check(upset_count.exists(id) && !record_count.exists(id), $sformatf(
                "record for word %h after its repair", id));
    end
    env.check(value <= upsets - record_count.size(), $sformatf(
              "ERR_SINGLE reads %0d after the repairs, %0d upset words were not logged yet",
              value, upsets - record_count.size()));
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.check_pools();
  endtask

  // ===========================================================================
  // Single-bit upset in a word read by every lookup
  // ===========================================================================

  task hammer_one_word(hf_pkg::hf_array_e array, int unsigned bank, int unsigned row,
                       bit [63:0] key, int unsigned level, int unsigned scrub_cycles);
    hf_mem_backdoor_pkg::word_t original;
    bit [31:0] records[$];
    bit [31:0] value;
    string where = $sformatf("array %h bank %0d row %0d", array, bank, row);
    clear_errors();
    original = hf_mem_backdoor_pkg::peek(array, bank, row);
    hf_mem_backdoor_pkg::flip(array, bank, row, $urandom_range(87));
    env.cycles(3000);
    bfm.rd(hf_regs::ERR_SINGLE, value);
    env.check(value == 1, $sformatf("ERR_SINGLE reads %0d after one upset in %s", value, where));
    drain_errlog(records);
    env.check(records.size() == 1, $sformatf("%0d error records for one upset in %s",
                                             records.size(), where));
    if (records.size() != 0)
      env.check(records[0] == word_id(array, bank, row), $sformatf(
                "error record %h, expected a single-bit record of %s", records[0], where));
    env.check(hf_mem_backdoor_pkg::peek(array, bank, row) == original, {where, " not repaired"});

    // Readback and a scrub pass find the word clean
    check_path(0, key, level);
    bfm.wr(hf_regs::SCRUB_RATE, 1);
    env.cycles(scrub_cycles);
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    records.delete();
    drain_errlog(records);
    bfm.rd(hf_regs::ERR_SINGLE, value);
    env.check(value == 1 && records.size() == 0, $sformatf(
              "ERR_SINGLE %0d and %0d new records after the readback and a scrub of %s", value,
              records.size(), where));
  endtask

  task hammered_upset();
    bit [63:0] parent = v4(10, 70, 0, 0);
    int unsigned bank;
    int unsigned row;
    bit found;
    bit [21:0] lanes[4];
    hf_cmd c;
    int unsigned chunk;
    hot_word_bring_up();
    env.run(env.add(0, parent, 16, 1));
    for (int i = 0; i < 4; i++) env.run(env.add(0, v4(10, 70, 20 + i, 0), 24, 2 + i));
    env.wait_idle();

    // Level-16 word: every key under 10.68/14
    find_hot_parent(parent, bank, row, found);
    if (found) hammer_one_word(hf_pkg::ARR_ENT_L16, bank, row, parent, 0, 140000);

    // Level-24 word: every key under 10.70.20/22
    src.hot.delete();
    hot(0, v4(10, 70, 20, 0), 22);
    chunk_of(0, parent, chunk);
    for (int i = 0; i < 4; i++) begin
      c = env.readback(hf_regs::ARR_ENT[1], (chunk << 8) | (20 + i), 0);
      expect_readback(c, "level-24 entry");
      lanes[i] = c.cpl_hi[21:0];
    end
    found = find_word(hf_pkg::ARR_ENT_L24, lanes, bank, row);
    env.check(found, "level-24 word of 10.70.20/22 not found through the backdoor");
    if (found) hammer_one_word(hf_pkg::ARR_ENT_L24, bank, row, v4(10, 70, 20, 0), 1, 80000);

    // Telemetry at a closing barrier
    env.run(env.barrier());
  endtask

  // ===========================================================================
  // Repeated reports of one word against the error log's last record
  // ===========================================================================

  // Waits until the stored word equals good, and returns the cycle it did
  task wait_repair(hf_pkg::hf_array_e array, int unsigned bank, int unsigned row,
                   hf_mem_backdoor_pkg::word_t good, int unsigned limit,
                   output longint unsigned repaired_at);
    int unsigned waited = 0;
    while (hf_mem_backdoor_pkg::peek(array, bank, row) != good && waited < limit) begin
      @(posedge vif.clk);
      waited++;
    end
    repaired_at = vif.cycle;
    env.check(hf_mem_backdoor_pkg::peek(array, bank, row) == good, $sformatf(
              "array %h bank %0d row %0d not repaired %0d cycles after its upset", array, bank,
              row, waited));
  endtask

  // Error counters against the values the filter rule gives
  task expect_error_counts(int unsigned singles, int unsigned doubles, string what);
    bit [31:0] value;
    bfm.rd(hf_regs::ERR_SINGLE, value);
    env.check(value == singles, $sformatf("ERR_SINGLE reads %0d %s, expected %0d", value, what,
                                          singles));
    bfm.rd(hf_regs::ERR_DOUBLE, value);
    env.check(value == doubles, $sformatf("ERR_DOUBLE reads %0d %s, expected %0d", value, what,
                                          doubles));
  endtask

  // Records drained since the last call against one expected word each
  task expect_records(bit [31:0] expected[$], string what);
    bit [31:0] records[$];
    drain_errlog(records);
    env.check(records.size() == expected.size(), $sformatf(
              "%0d error records %s, expected %0d: %p", records.size(), what, expected.size(),
              records));
    foreach (expected[i]) begin
      int found[$] = records.find_first_index(r) with (r == expected[i]);
      env.check(found.size() != 0, $sformatf("no error record %h %s, records %p", expected[i],
                                             what, records));
      if (found.size() != 0) records.delete(found[0]);
    end
  endtask

  task errlog_repeat_upset();
    bit [63:0] parent = v4(10, 70, 0, 0);
    int unsigned bank;
    int unsigned row;
    bit found;
    hf_cmd c;
    longint unsigned repaired_at;
    hf_mem_backdoor_pkg::word_t original;
    hf_pkg::hf_array_e group_array = hf_pkg::ARR_GROUP;
    int unsigned persistent = 300;
    int unsigned other = 301;
    int unsigned scrub_pass = 4 * model.num_groups;
    bit [31:0] persistent_id;
    bit [31:0] other_id;
    hf_mem_backdoor_pkg::word_t persistent_good;
    bit [31:0] no_records[$];
    hot_word_bring_up();
    env.run(env.add(0, parent, 16, 1));
    env.run(env.add(0, v4(10, 70, 20, 0), 24, 2));
    env.wait_idle();

    // Level-16 word read by every lookup under 10.68/14
    find_hot_parent(parent, bank, row, found);
    if (!found) return;
    clear_errors();
    env.cycles(200);

    // First upset: one record and one count while lookups hammer the word
    original = hf_mem_backdoor_pkg::peek(hf_pkg::ARR_ENT_L16, bank, row);
    hf_mem_backdoor_pkg::flip(hf_pkg::ARR_ENT_L16, bank, row, $urandom_range(43));
    wait_repair(hf_pkg::ARR_ENT_L16, bank, row, original, 3000, repaired_at);
    env.note($sformatf("first upset of bank %0d row %0d repaired at cycle %0d", bank, row,
                       repaired_at));
    env.cycles(3000);
    expect_error_counts(1, 0, "after one upset of a hammered word");
    expect_records('{word_id(hf_pkg::ARR_ENT_L16, bank, row)}, "after one upset");

    // Second upset of the same word once its repair and 64 cycles have passed
    hf_mem_backdoor_pkg::flip(hf_pkg::ARR_ENT_L16, bank, row, 44 + $urandom_range(43));
    env.note($sformatf("second upset at cycle %0d, %0d cycles after the repair", vif.cycle,
                       vif.cycle - repaired_at));
    env.cycles(3000);
    expect_error_counts(2, 0, "after a new upset of the repaired word");
    expect_records('{word_id(hf_pkg::ARR_ENT_L16, bank, row)}, "after the second upset");
    env.check(hf_mem_backdoor_pkg::peek(hf_pkg::ARR_ENT_L16, bank, row) == original,
              "level-16 word not repaired after its second upset");
    check_path(0, v4(10, 70, 20, 0), 1);

    // A word left failing here would be reported again after the clear below, so it is
    // restored through the backdoor and the group checks see only their own words
    if (hf_mem_backdoor_pkg::peek(hf_pkg::ARR_ENT_L16, bank, row) != original)
      hf_mem_backdoor_pkg::poke(hf_pkg::ARR_ENT_L16, bank, row, original);

    // Group words that no lookup reads, so only the scrubber reports them
    if (!hf_mem_backdoor_pkg::exists(group_array, persistent % 8) ||
        !hf_mem_backdoor_pkg::exists(group_array, other % 8)) begin
      env.check(0, "group banks not registered with the backdoor");
      return;
    end
    persistent_id = word_id(group_array, persistent % 8, persistent / 8);
    persistent_id[31] = 1;
    other_id = word_id(group_array, other % 8, other / 8);
    clear_errors();

    // Double-bit error in a live word, logged by the first scrub pass only
    persistent_good = hf_mem_backdoor_pkg::peek(group_array, persistent % 8, persistent / 8);
    hf_mem_backdoor_pkg::flip2(group_array, persistent % 8, persistent / 8, 2, 17);
    bfm.wr(hf_regs::SCRUB_RATE, 1);
    env.cycles(2 * scrub_pass);
    expect_error_counts(0, 1, "after one scrub pass over a double-bit group word");
    expect_records('{persistent_id}, "after one scrub pass over a double-bit group word");
    env.cycles(4 * scrub_pass);
    expect_error_counts(0, 1, "after further scrub passes with the word as the last record");
    expect_records(no_records, "after further scrub passes with the word as the last record");
    env.check(hf_mem_backdoor_pkg::peek(group_array, persistent % 8, persistent / 8) !=
                  persistent_good, "double-bit error in a live group word was rewritten");

    // Another record in between lets the persistent error be logged once more
    hf_mem_backdoor_pkg::flip(group_array, other % 8, other / 8, 5);
    env.cycles(4 * scrub_pass);
    expect_error_counts(1, 2, "after a single-bit upset of another group word");
    expect_records('{other_id, persistent_id}, "after a record of another word");

    // A rewrite, found clean by a scrub read, ends the filter of the last record
    c = env.group_write(persistent, 0, 0);
    expect_status(c, hf_regs::S_OK, "group write over the double-bit word");
    env.run(c);
    env.cycles(2 * scrub_pass);
    expect_error_counts(1, 2, "after the rewrite of the persistent word");
    expect_records(no_records, "after the rewrite of the persistent word");
    hf_mem_backdoor_pkg::flip2(group_array, persistent % 8, persistent / 8, 9, 30);
    env.cycles(4 * scrub_pass);
    expect_error_counts(1, 3, "after a new double-bit error in the rewritten word");
    expect_records('{persistent_id}, "after a new double-bit error in the rewritten word");
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.wait_idle();
  endtask

  // ===========================================================================
  // Error log outcomes of one upset
  // ===========================================================================

  // Level-16 word of 10.68/14, read by every lookup, with 10.69/16 and 10.70/16
  // in two of its lanes
  task hot_word_setup(output int unsigned bank, output int unsigned row, output bit found);
    bit [63:0] parent = v4(10, 70, 0, 0);
    hot_word_bring_up();
    env.run(env.add(0, parent, 16, 1));
    env.run(env.add(0, v4(10, 70, 20, 0), 24, 2));
    env.run(env.add(0, v4(10, 69, 0, 0), 16, 3));
    env.wait_idle();
    find_hot_parent(parent, bank, row, found);
    clear_errors();
    env.cycles(200);
  endtask

  // An upset of the word at a random point of a modify that rewrites it. Every
  // lookup reads the word, so the upset is reported at once, and its record
  // must be in the log 64 cycles after that read, whether the command's write
  // comes before or after it. A further rewrite must not bring a second record.
  task errlog_rewrite();
    int unsigned bank;
    int unsigned row;
    bit found;
    hf_cmd c;
    int unsigned rewritten_first = 0;
    lookups_on();
    hot_word_setup(bank, row, found);
    if (!found) return;
    for (int round = 0; round < 64 && (round < 16 || rewritten_first < 4); round++) begin
      int unsigned delay = $urandom_range(300);
      hf_mem_backdoor_pkg::word_t clean;
      hf_mem_backdoor_pkg::word_t upset;
      hf_mem_backdoor_pkg::word_t now;
      bit raced = 0;
      bit changed = 0;
      string what;
      clear_errors();
      c = env.modify(0, v4(10, 69, 0, 0), 16, 4 + round % 8);
      env.cycles(delay);
      clean = hf_mem_backdoor_pkg::peek(hf_pkg::ARR_ENT_L16, bank, row);
      hf_mem_backdoor_pkg::flip(hf_pkg::ARR_ENT_L16, bank, row, $urandom_range(87));
      upset = hf_mem_backdoor_pkg::peek(hf_pkg::ARR_ENT_L16, bank, row);

      // A write in the next cycle can remove the upset before any read
      @(posedge vif.clk);
      raced = hf_mem_backdoor_pkg::peek(hf_pkg::ARR_ENT_L16, bank, row) != upset;
      if (!raced) model.error_logged(hf_pkg::ARR_ENT_L16, bank, row, 0);

      // Whether the command's write or the repair removed the upset first
      for (int cycle = 0; cycle < 70; cycle++) begin
        @(posedge vif.clk);
        now = hf_mem_backdoor_pkg::peek(hf_pkg::ARR_ENT_L16, bank, row);
        if (!changed && now != upset) begin
          changed = 1;
          if (now != clean) rewritten_first++;
        end
      end
      what = $sformatf("round %0d, 72 cycles after an upset %0d cycles behind a modify of its word",
                       round, delay);
      if (raced) begin
        bit [31:0] records[$];
        env.note($sformatf("round %0d: the word was rewritten in the cycle after its upset",
                           round));
        drain_errlog(records);
        env.check(records.size() <= 1, $sformatf("%0d error records %s", records.size(), what));
        if (records.size() == 1) model.error_logged(hf_pkg::ARR_ENT_L16, bank, row, 0);
        model.errlog_clear();
      end else begin
        expect_errlog(what);
      end
      env.run(c);
      env.run(env.modify(0, v4(10, 69, 0, 0), 16, 12 + round % 4));
      env.cycles(300);
      expect_errlog($sformatf("round %0d, after a further modify of the word", round));
    end
    env.note($sformatf("%0d rounds had the upset removed by the command's write before any repair",
                       rewritten_first));
    env.check(rewritten_first != 0, "no round had the command's write before the repair");
    check_path(0, v4(10, 70, 20, 0), 1);
  endtask

  // A second upset of a word 1 to 63 cycles after the repair of its first one
  // is a new upset and must be logged and counted once, like the first
  task errlog_hold_upset();
    int unsigned bank;
    int unsigned row;
    bit found;
    int unsigned delays[] = '{1, 2, 3, 5, 8, 13, 20, 32, 40, 50, 63, 0, 0, 0, 0, 100};
    hf_mem_backdoor_pkg::word_t original;
    longint unsigned repaired_at;
    lookups_on();
    hot_word_setup(bank, row, found);
    if (!found) return;
    original = hf_mem_backdoor_pkg::peek(hf_pkg::ARR_ENT_L16, bank, row);
    foreach (delays[round]) begin
      int unsigned delay = delays[round] != 0 ? delays[round] : 1 + $urandom_range(62);
      string what = $sformatf("round %0d, second upset %0d cycles after the first repair", round,
                              delay);
      clear_errors();
      env.cycles(200);
      hf_mem_backdoor_pkg::flip(hf_pkg::ARR_ENT_L16, bank, row, $urandom_range(43));
      model.error_logged(hf_pkg::ARR_ENT_L16, bank, row, 0);
      wait_repair(hf_pkg::ARR_ENT_L16, bank, row, original, 3000, repaired_at);
      while (vif.cycle < repaired_at + delay) @(posedge vif.clk);
      hf_mem_backdoor_pkg::flip(hf_pkg::ARR_ENT_L16, bank, row, 44 + $urandom_range(43));
      model.error_logged(hf_pkg::ARR_ENT_L16, bank, row, 0);
      wait_repair(hf_pkg::ARR_ENT_L16, bank, row, original, 3000, repaired_at);
      env.cycles(3000);
      expect_errlog(what);
    end
    check_path(0, v4(10, 70, 20, 0), 1);
  endtask

  // ===========================================================================
  // Upsets in the level-24 free list and in a free chunk
  // ===========================================================================

  // Splits 10.<second>.37/24 under a new /16 leaf and returns its chunk
  task split_one(int unsigned second, output int unsigned chunk);
    bit [63:0] parent = v4(10, second, 0, 0);
    hf_cmd c;
    env.run(env.add(0, parent, 16, 1 + second % 8));
    c = env.add(0, v4(10, second, 37, 0), 24, 9 + second % 8);
    expect_status(c, hf_regs::S_OK, "split to a new level-24 chunk");
    hot(0, parent, 16);
    hot(0, v4(10, second, 37, 0), 24);
    env.run(c);
    chunk_of(0, parent, chunk);
  endtask

  function int unsigned free_id(int unsigned row);
    hf_mem_backdoor_pkg::word_t w = hf_mem_backdoor_pkg::peek(hf_pkg::ARR_FREE_L24, 0, row);
    return w & ((1 << $clog2(model.pool[1])) - 1);
  endfunction

  // Free-list row that holds a chunk ID, by its data bits
  function bit free_row_of(int unsigned chunk, output int unsigned row);
    for (row = 0; row < hf_mem_backdoor_pkg::rows(hf_pkg::ARR_FREE_L24, 0); row++)
      if (free_id(row) == chunk) return 1;
    return 0;
  endfunction

  // Free-list row of the chunk that one split takes, so the next pops follow it
  task learn_free_row(output int unsigned row, output bit ok);
    int unsigned chunk;
    ok = 0;
    if (!hf_mem_backdoor_pkg::exists(hf_pkg::ARR_FREE_L24, 0)) begin
      env.check(0, "level-24 free list not registered with the backdoor");
      return;
    end
    split_one(80, chunk);
    if (!free_row_of(chunk, row)) begin
      env.check(0, $sformatf("chunk %0d not found in the level-24 free list", chunk));
      return;
    end
    env.note($sformatf("chunk %0d came from free-list row %0d", chunk, row));
    ok = 1;
  endtask

  task freelist_upset();
    int unsigned rows;
    int unsigned row;
    int unsigned expected;
    int unsigned chunk;
    int unsigned used[$];
    bit ok;
    hf_cmd c;
    bit [31:0] value;
    bit [31:0] records[$];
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
    chunk_of(0, v4(10, 80, 0, 0), chunk);
    used.push_back(chunk);

    // Single-bit upset in a data bit two entries ahead, past any entry read early
    clear_errors();
    row = (row + 2) % rows;
    expected = free_id(row);
    hf_mem_backdoor_pkg::flip(hf_pkg::ARR_FREE_L24, 0, row, $urandom_range($clog2(model.pool[1]) - 1));
    split_one(81, chunk);
    used.push_back(chunk);
    split_one(82, chunk);
    env.check(chunk == expected, $sformatf(
              "split took chunk %0d, the corrected free-list row %0d holds %0d", chunk, row,
              expected));
    foreach (used[i]) env.check(chunk != used[i], $sformatf("chunk %0d linked twice", chunk));
    used.push_back(chunk);
    bfm.rd(hf_regs::ERR_SINGLE, value);
    env.check(value == 1, $sformatf("ERR_SINGLE reads %0d after a free-list upset", value));
    drain_errlog(records);
    env.check(records.size() == 1 && records[0] == word_id(hf_pkg::ARR_FREE_L24, 0, row),
              $sformatf("%0d error records, first %h, expected one for free-list row %0d",
                        records.size(), records.size() ? records[0] : 0, row));

    // Double-bit upset two entries further on
    row = (row + 2) % rows;
    hf_mem_backdoor_pkg::flip2(hf_pkg::ARR_FREE_L24, 0, row, 0, 1);
    split_one(83, chunk);
    used.push_back(chunk);
    env.run(env.add(0, parent, 16, 3));
    c = env.make(hf_regs::OP_ADD, 0);
    c.prefix = leaf;
    c.length = 24;
    c.nh = 11;
    c.ecc_any_status = 1;
    void'(env.issue(c));
    hot(0, parent, 16);
    hot(0, leaf, 24);
    env.run(c);
    if (c.done && hf_dpi_cpl_status(c.cpl_lo) == hf_regs::S_ECC_ERROR) begin
      // No command has been issued since, so the command's own version loses the route
      env.note("split over the double-bit free-list entry failed with ECC_ERROR");
      model.set_route(0, 24, leaf, 0, 0);
      model.tel_retire(1);
    end else begin
      chunk_of(0, parent, chunk);
      env.note($sformatf("split over the double-bit free-list entry took chunk %0d", chunk));
      foreach (used[i]) env.check(chunk != used[i], $sformatf("chunk %0d linked twice", chunk));
      used.push_back(chunk);
    end
    bfm.rd(hf_regs::ERR_DOUBLE, value);
    env.check(value == 1, $sformatf("ERR_DOUBLE reads %0d after a free-list double upset", value));

    // Later splits take distinct chunks
    for (int second = 85; second < 93; second++) begin
      split_one(second, chunk);
      foreach (used[i]) env.check(chunk != used[i], $sformatf("chunk %0d linked twice", chunk));
      used.push_back(chunk);
    end
    env.cycles(2000);

    // A pool one short is accepted when the unreadable entry is dropped
    env.run(env.barrier());
    bfm.rd(hf_regs::POOL_FREE[1], value);
    env.note($sformatf("POOL_FREE level 1 reads %0d, the model %0d", value, model.pool_free(1)));
    env.check(value == model.pool_free(1) || value + 1 == model.pool_free(1), $sformatf(
              "POOL_FREE level 1 reads %0d, expected %0d or one less", value, model.pool_free(1)));
  endtask

  task free_chunk_double();
    int unsigned next_chunk;
    int unsigned chunk;
    int unsigned bank;
    int unsigned row;
    int unsigned entry = 8'h5d;
    int unsigned words[2];
    bit ok;
    hf_cmd c;
    bit [21:0] lanes[4];
    bit [63:0] parent = v4(10, 91, 0, 0);
    bit [63:0] leaf = v4(10, 91, entry, 0);
    lookups_on();
    src.uniform_pct = 5;
    env.bring_up();
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.setup_next_hops(32, 0);
    learn_free_row(row, ok);
    if (!ok) return;
    next_chunk = free_id((row + 1) % hf_mem_backdoor_pkg::rows(hf_pkg::ARR_FREE_L24, 0));

    // Word 9 of the live chunk of 10.80/16 places a chunk word in bank and row
    chunk_of(0, v4(10, 80, 0, 0), chunk);
    for (int i = 0; i < 4; i++) begin
      c = env.readback(hf_regs::ARR_ENT[1], (chunk << 8) | (36 + i), 0);
      expect_readback(c, "level-24 entry");
      lanes[i] = c.cpl_hi[21:0];
    end
    ok = find_word(hf_pkg::ARR_ENT_L24, lanes, bank, row);
    env.check(ok && bank == 1 && row == chunk * 8 + 1, $sformatf(
              "word 9 of chunk %0d sits in bank %0d row %0d, expected bank 1 row %0d", chunk,
              bank, row, chunk * 8 + 1));
    if (!ok || bank != 1 || row != chunk * 8 + 1) return;

    // Two bits in the leaf's word and in another word of the next free chunk
    words[0] = entry / 4;
    words[1] = (words[0] + 1 + $urandom_range(62)) % 64;
    clear_errors();
    foreach (words[i]) begin
      hf_mem_backdoor_pkg::flip2(hf_pkg::ARR_ENT_L24, words[i] % 8,
                                 next_chunk * 8 + words[i] / 8, 3, 40);
      env.note($sformatf("double-bit upset in word %0d of free chunk %0d", words[i], next_chunk));
    end

    // The scrubber rewrites both words on its pass, before the split takes the chunk
    bfm.wr(hf_regs::SCRUB_RATE, 1);
    begin
      int unsigned seen[2] = '{0, 0};
      longint unsigned deadline = vif.cycle + 6 * 64 * model.pool[1] + 20000;
      bit [31:0] lo;
      bit [31:0] hi;
      while ((seen[0] == 0 || seen[1] == 0) && vif.cycle < deadline) begin
        bfm.rd(hf_regs::ERRLOG_LO, lo);
        if ((lo & hf_regs::ERRLOG_VALID) == 0) begin
          env.cycles(64);
          continue;
        end
        bfm.rd(hf_regs::ERRLOG_HI, hi);
        foreach (words[i]) begin
          if (hf_dpi_errlog_array(lo) == hf_pkg::ARR_ENT_L24 &&
              hf_dpi_errlog_bank(lo) == words[i] % 8 &&
              hf_dpi_errlog_row(lo) == next_chunk * 8 + words[i] / 8) begin
            seen[i]++;
            env.check((lo & hf_regs::ERRLOG_DOUBLE) != 0 && hf_dpi_errlog_source(lo) == 2,
                      $sformatf("record %h is not a double-bit scrubber record", lo));
          end
        end
      end
      env.check(seen[0] == 1 && seen[1] == 1, $sformatf(
                "%0d and %0d scrubber records for the two upset words, expected one each",
                seen[0], seen[1]));
    end
    env.run(env.add(0, parent, 16, 2));
    hot(0, parent, 16);
    hot(0, leaf, 24);
    hot(0, parent | {16'd0, 8'(words[1] * 4), 40'd0}, 22);
    c = env.add(0, leaf, 24, 3);
    expect_status(c, hf_regs::S_OK, "split into the upset chunk");
    env.run(c);
    chunk_of(0, parent, chunk);
    env.check(chunk == next_chunk, $sformatf(
              "split took chunk %0d, the free list gave %0d next", chunk, next_chunk));
    env.cycles(3000);
    check_path(0, leaf, 1);
    check_path(0, parent | {16'd0, 8'(words[1] * 4), 40'd0}, 1);
    env.check(env.sb.action_count[hf_regs::ACT_ERR] == 0, $sformatf(
              "%0d lookups returned ERR", env.sb.action_count[hf_regs::ACT_ERR]));
  endtask

  // ===========================================================================
  // IPv6 modify rate beside IPv4 lookups
  // ===========================================================================

  task meas_modify_rate_v6(int unsigned count);
    hf_route_t leaves[$];
    hf_route_gen gen4;
    hf_route_gen gen6;
    lookups_on(4'b0001);
    src.key_mode  = KEYS_UNIFORM;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up(4'b0100);
    env.setup_next_hops(256, 0);

    zero_low_key_bits();

    gen4 = new(0, 0, env.reduced);
    load(gen4, 300);
    gen6 = new(2, 1, env.reduced);
    for (int i = 0; i < 400; i++) begin
      hf_route_t r;
      r.table_id = 2;
      r.prefix = gen6.fill(gen6.paths40[$urandom_range(gen6.paths40.size()-1)], 40) &
          prefix_mask(48);
      r.length = 48;
      if (model.present(2, 48, r.prefix)) continue;
      void'(env.add(2, r.prefix, 48, 1));
      leaves.push_back(r);
    end
    env.wait_idle();
    env.check_pools();

    modify_rate_run(leaves, count, count == 100000 ? "modify_rate_v6" : "modify_rate_v6_short");
  endtask

endclass
