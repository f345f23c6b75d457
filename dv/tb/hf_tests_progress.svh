// =============================================================================
// hf_tests_progress.svh : Update progress under bank hammering
// =============================================================================

class hf_tests_progress extends hf_tests;

  function new(hf_env env);
    super.new(env);
  endfunction

  task run_progress(string name, output bit found);
    found = 1;
    case (name)
      "sweep_hammered_scrub": sweep_hammered_scrub();
      default: found = 0;
    endcase
  endtask

  // ===========================================================================
  // Level-16 sweep in a hammered bank
  // ===========================================================================

  // Changes of /0 with one level-16 bank hammered and the scrubber at its
  // fastest rate. The sweep reads the hammered bank only in the lookups' idle
  // slots, and the scrub walk has a read waiting for that bank most of the
  // time, so the sweep must not rank below it. A /24 add queued behind each
  // change must complete after it.
  task sweep_hammered_scrub();
    bit [2:0] bank = 3'($urandom);
    lookups_on(4'b0001);
    src.key_mode  = KEYS_UNIFORM;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up();
    env.setup_next_hops(32, 0);
    env.run(env.add(0, 0, 0, 1));

    // Level-24 chunks that inherit the default, some with level-32 children
    for (int i = 0; i < 24; i++) begin
      bit [63:0] p = v4(1 + i * 9, $urandom_range(255), $urandom_range(255), 0);
      void'(env.add(0, p, 24, env.any_nh()));
      if (i % 3 == 0) void'(env.add(0, p | {24'd0, 8'($urandom), 32'd0}, 32, env.any_nh()));
    end
    env.wait_idle();

    src.key_mode = KEYS_HAMMER;
    foreach (src.hammer_bank[i]) src.hammer_bank[i] = 3'($urandom);
    src.hammer_bank[0] = bank;
    bfm.wr(hf_regs::SCRUB_RATE, 1);
    env.note($sformatf("level-16 bank %0d hammered, scrub rate 1", bank));

    for (int round = 0; round < 2; round++) begin
      hf_cmd change;
      hf_cmd behind;
      longint unsigned start = vif.cycle;
      if (round == 0) change = env.modify(0, 0, 0, env.any_nh());
      else change = env.delete_route(0, 0, 0);
      behind = env.add(0, v4(200 + round, 1, 2, 0), 24, env.any_nh());
      env.run(change);
      env.note($sformatf("%s took %0d cycles", change.describe(), vif.cycle - start));
      env.run(behind);
    end

    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.wait_idle();
    env.check_pools();
  endtask

endclass
