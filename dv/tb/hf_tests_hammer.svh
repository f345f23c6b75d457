// =============================================================================
// hf_tests_hammer.svh : Hammered idle slots and queued write trains
// =============================================================================

class hf_tests_hammer extends hf_tests_overlap;

  // Worst lookup pattern of the port: one idle slot in every 128 cycles
  localparam longint unsigned IDLE_PERIOD = 128;

  // Timing budgets: a single-word route change and the hammered /24 insert
  localparam longint unsigned CHANGE_LIMIT = 400;
  localparam longint unsigned INSERT24_HAMMERED_LIMIT = 1200;

  // Accesses of a /16 modify in its level-16 bank: walk read, and the read
  // and write of its read-modify-write
  localparam int unsigned MODIFY16_ACCESSES = 3;

  // Offsets from a command's last beat to the idle slot placed behind it
  localparam int unsigned FIRST_OFFSET = 3;
  localparam int unsigned LAST_OFFSET = 50;

  // Cycles from a push to the acceptance of its last beat, as last measured
  longint unsigned push_latency = 6;

  // Focus chunks of the write trains
  typedef struct {
    bit [1:0]    table_id;
    bit [63:0]   pivot;
    int unsigned pivot_length;
    int unsigned level;
    int unsigned chunk;
  } focus_t;

  focus_t focus[$];

  function new(hf_env env);
    super.new(env);
  endfunction

  task run_hammer(string name, output bit found);
    found = 1;
    void'($value$plusargs("PLAN_DEPTH=%d", plan_depth));
    case (name)
      "hammer_modify16_reads_before_slot": reads_before_slot(0);
      "hammer_insert24_reads_before_slot": reads_before_slot(1);
      "write_train": write_train();
      "random_write_train": random_write_train();
      default: found = 0;
    endcase
  endtask

  // ===========================================================================
  // Idle slot taken by a read of another bank
  // ===========================================================================

  // Prefix of a /16 whose level-16 word is in the given bank
  function bit [63:0] prefix16(int unsigned first, int unsigned upper, int unsigned bank,
                               int unsigned lane);
    bit [7:0] second = {3'(upper), 3'(bank), 2'(lane)};
    return v4(first, second, 0, 0);
  endfunction

  // Third address byte with its level-24 bank bits set
  function bit [63:0] third_byte(bit [2:0] bank);
    return {16'd0, 3'($urandom), bank, 2'($urandom), 40'd0};
  endfunction

  task wait_idle_slot();
    longint unsigned seen = src.last_idle;
    while (src.last_idle == seen) @(posedge vif.clk);
  endtask

  task push_and_wait_accept(hf_cmd c);
    longint unsigned pushed = vif.cycle;
    bfm.push(c);
    while (c.accept_time < 0) @(posedge vif.clk);
    push_latency = longint'(c.accept_time) - pushed;
  endtask

  // Each command behind the target is sent so that an idle slot falls offset
  // cycles after its last beat and 125 cycles after the slot before. Once the
  // offset matches the walk's read latency, its read of a free bank is offered
  // in the cycle before the idle slot that the target's write waits for.
  task slot_race_round(hf_cmd target, hf_cmd behind[$], int unsigned offset,
                       output longint unsigned taken);
    longint unsigned done_at = 0;
    longint unsigned waited = 0;
    env.wait_idle();
    env.cycles(8);
    env.check(vif.irq !== 1'b1, "interrupt still raised before a timed round");
    env.drain_enabled = 0;
    wait_idle_slot();
    push_and_wait_accept(target);
    fork
      begin
        while (vif.irq !== 1'b1) @(posedge vif.clk);
        done_at = vif.cycle;
      end
    join_none

    // The target's walk read takes the next idle slot
    wait_idle_slot();

    foreach (behind[i]) begin
      longint unsigned accept_goal = src.last_idle + IDLE_PERIOD - 3 - offset;
      while (vif.cycle + push_latency < accept_goal) @(posedge vif.clk);
      push_and_wait_accept(behind[i]);
      src.idle_at = behind[i].accept_time + offset;
      while (vif.cycle < src.idle_at) @(posedge vif.clk);
    end

    while (done_at == 0 && waited < env.stall_limit()) begin
      @(posedge vif.clk);
      waited++;
    end
    env.check(done_at != 0, $sformatf("no completion of %s", target.describe()));
    taken = done_at - target.accept_time;
    env.drain_enabled = 1;
    env.wait_idle();
  endtask

  // Every lookup hammers one level-16 bank (and in the /24 form one level-24
  // bank). The target writes the hammered banks, and the commands behind it
  // read other banks of the same arrays. Each round tries one offset, so the
  // rounds cover every read latency of the walk up to LAST_OFFSET.
  task reads_before_slot(bit insert24);
    bit [2:0] bank16 = 3'($urandom);
    bit [2:0] bank24 = 3'($urandom);
    bit [63:0] targets[$];
    bit [63:0] others[$];
    longint unsigned limit;
    longint unsigned worst = 0;
    int unsigned over = 0;
    string what = insert24 ? "/24 insert" : "/16 modify";
    lookups_on();
    src.key_mode  = KEYS_UNIFORM;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up();
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.setup_next_hops(32, 0);
    bfm.min_burst_beats = 4;
    bfm.max_burst_beats = 4;
    bfm.max_gap = 0;

    // Routes written by the target, and routes read by the commands behind
    for (int i = 0; i < 64; i++) begin
      int unsigned bank = (bank16 + 1 + i % 7) % 8;
      if (!insert24) begin
        targets.push_back(prefix16(20 + i / 32, i % 8, bank16, i / 8 % 4));
        others.push_back(prefix16(40 + i / 32, i / 8 % 8, bank, i % 4));
      end else begin
        bit [63:0] carrier = prefix16(60 + i / 16, i % 8, bank16, i / 8 % 2);
        bit [ 2:0] other24 = 3'(bank24 + 1 + $urandom_range(6));
        bit [63:0] target = prefix16(20 + i / 32, i % 8, bank16, i / 8 % 4);
        bit [63:0] other = prefix16(40 + i / 32, i / 8 % 8, bank, i % 4);
        targets.push_back(target | third_byte(bank24));
        others.push_back(other | third_byte(other24));
        if (i < 16) begin
          void'(env.add(0, carrier | third_byte(bank24), 24, env.any_nh()));
          hot(0, carrier, 16);
        end
      end
    end
    foreach (targets[i]) begin
      if (!insert24) void'(env.add(0, targets[i], 16, env.any_nh()));
      else if (model.chunk_live(0, 1, targets[i])) env.check(0, "target /24 has a chunk already");
      void'(env.add(0, others[i], insert24 ? 24 : 16, env.any_nh()));
      if (!insert24) hot(0, targets[i], 16);
    end
    env.wait_idle();

    // Keys under the targets, or under the carriers' chunks
    src.key_mode = KEYS_HAMMER;
    src.uniform_pct = 0;
    foreach (src.hammer_bank[i]) src.hammer_bank[i] = 3'($urandom);
    src.hammer_bank[0] = bank16;
    src.hammer_bank[1] = bank24;
    limit = insert24 ? INSERT24_HAMMERED_LIMIT : CHANGE_LIMIT + IDLE_PERIOD * MODIFY16_ACCESSES;
    env.note($sformatf(
             "level-16 bank %0d and level-24 bank %0d hammered, %s limit %0d cycles",
             bank16,
             bank24,
             what,
             limit
             ));

    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
      int unsigned pick = offset - FIRST_OFFSET;
      hf_cmd target;
      hf_cmd behind[$];
      longint unsigned taken;
      if (insert24) begin
        target = prepare(hf_regs::OP_ADD, 0, targets[pick], 24, env.any_nh());
        expect_status(target, hf_regs::S_OK, "timed /24 insert");
      end else begin
        target = prepare(hf_regs::OP_MODIFY, 0, targets[pick], 16, env.any_nh());
      end
      for (int i = 0; i < plan_depth - 1; i++) begin
        behind.push_back(prepare(
                         hf_regs::OP_MODIFY,
                         0,
                         others[(pick*7+i)%others.size()],
                         insert24 ? 24 : 16,
                         env.any_nh()
                         ));
      end
      slot_race_round(target, behind, offset, taken);
      env.note($sformatf("offset %0d: %s took %0d cycles", offset, target.describe(), taken));
      if (taken > worst) worst = taken;
      if (taken > limit) begin
        over++;
        env.check(0, $sformatf(
                  "offset %0d: %s took %0d cycles, limit %0d", offset, what, taken, limit));
      end
      if (insert24) hot(0, targets[pick], 24);
    end

    env.note($sformatf("%0d of %0d rounds over the limit", over, LAST_OFFSET - FIRST_OFFSET + 1));
    $display("MEASURE %s %0d cycles",
             insert24 ? "insert24_reads_before_slot" : "modify16_reads_before_slot", worst);
    src.key_mode = KEYS_UNIFORM;
    default_bursts();
    foreach (targets[i]) begin
      if (i <= LAST_OFFSET - FIRST_OFFSET) check_path(0, targets[i], insert24 ? 1 : 0);
    end
  endtask

  // ===========================================================================
  // Trains of queued writes to one array
  // ===========================================================================

  // Pivot with an anchor route at the far end of its chunk, which keeps the
  // chunk and its ID in place while the train deletes its neighbours
  task add_focus(bit [1:0] table_id, bit [63:0] pivot, int unsigned pivot_length);
    focus_t f;
    hf_cmd  c;
    f.table_id = table_id;
    f.pivot = pivot & prefix_mask(pivot_length);
    f.pivot_length = pivot_length;
    f.level = (pivot_length - hf_pkg::ROOT_BITS) / hf_pkg::STRIDE + 1;
    env.run(env.add(table_id, f.pivot, pivot_length, env.any_nh()));
    env.run(env.add(table_id, entry_prefix(f, 255), pivot_length + 8, env.any_nh()));
    c = env.readback(hf_regs::ARR_ENT[0], f.pivot[63:48], table_id);
    expect_readback(c, "level-16 entry on a focus path");
    f.chunk = c.cpl_hi[14:0];
    for (int level = 1; level < f.level; level++) begin
      c = readback_entry(table_id, level, f.chunk, f.pivot);
      expect_readback(c, $sformatf("level %0d entry on a focus path", level));
      f.chunk = c.cpl_hi[14:0];
    end
    focus.push_back(f);
    hot(table_id, f.pivot, pivot_length);
  endtask

  function bit [63:0] entry_prefix(focus_t f, int unsigned entry);
    return f.pivot | (64'(entry & 8'hff) << (56 - f.pivot_length));
  endfunction

  // Route of the chunk, one entry or a range of two to eight entries
  function hf_cmd train_op(focus_t f, int unsigned entry, int unsigned span_bits = 0);
    return random_op(f.table_id, entry_prefix(f, entry), f.pivot_length + 8 - span_bits);
  endfunction

  // Range change at /1 to /15 in the focus table, over the focus or elsewhere
  function hf_cmd range_op(focus_t f);
    int unsigned pick = $urandom_range(99);
    int unsigned length;
    bit [63:0] prefix = $urandom_range(1) ? f.pivot : {$urandom, $urandom};
    if (pick < 70) length = $urandom_range(15, 12);
    else if (pick < 96) length = $urandom_range(11, 6);
    else length = $urandom_range(5, 1);
    return random_op(f.table_id, prefix & prefix_mask(length), length);
  endfunction

  // Add of a held route (EXISTS) or modify of an absent one (NOT_FOUND)
  function hf_cmd failing_op(focus_t f, int unsigned entry);
    bit [63:0] prefix = entry_prefix(f, entry);
    int unsigned length = f.pivot_length + 8;
    if (model.present(f.table_id, length, prefix)) return env.add(f.table_id, prefix, length, 1);
    return env.modify(f.table_id, prefix, length, 1);
  endfunction

  // Readback of an entry just written, predicted at its place in the train
  function hf_cmd train_readback(focus_t f, int unsigned entry);
    return readback_entry(f.table_id, f.level, f.chunk, entry_prefix(f, entry));
  endfunction

  // A train of commands that write one chunk's array back to back: lanes of
  // one word, neighbouring words, a write then a read of the same word, failing
  // commands, and optionally range changes at /1 to /15 in between
  function void send_train(focus_t f, int unsigned length, bit ranges);
    int unsigned entry = $urandom_range(250);
    for (int i = 0; i < length; i++) begin
      int unsigned pick = $urandom_range(99);
      if (pick < 45) begin
        void'(train_op(f, entry + $urandom_range(3)));
      end else if (pick < 60) begin
        void'(train_op(f, entry));
        void'(train_readback(f, entry));
      end else if (pick < 70) begin
        void'(train_op(f, entry & ~3, $urandom_range(3, 1)));
      end else if (pick < 80) begin
        void'(random_op(f.table_id, f.pivot, f.pivot_length));
      end else if (pick < 88 && ranges) begin
        void'(range_op(f));
      end else if (pick < 93) begin
        void'(failing_op(f, entry + $urandom_range(3)));
      end else begin
        entry = (entry + 4) % 252;
        void'(train_op(f, entry));
      end
    end
  endfunction

  task check_focus(focus_t f);
    for (int entry = 0; entry < 256; entry += 1 + $urandom_range(15)) begin
      check_path(f.table_id, entry_prefix(f, entry), f.level);
    end
  endtask

  task setup_trains();
    lookups_on(4'b0011);
    src.key_mode = KEYS_MIXED;
    src.uniform_pct = 10;
    src.idle_mode = IDLE_MINIMUM;
    env.bring_up(4'b0010);
    bfm.wr(hf_regs::SCRUB_RATE, 0);
    env.setup_next_hops(48, 2);
    add_focus(0, v4(10, 1, 0, 0), 16);
    add_focus(0, v4(10, 2, 0, 0), 24);
    add_focus(1, 64'h2001_0db8_0000_0000, 32);
    add_focus(1, 64'h2001_0db8_7700_0000, 40);
    env.wait_idle();
    stream_bursts();
  endtask

  // Each train goes out in one burst, first without and then with range
  // changes, in IPv4 and IPv6 chunks at levels 24, 32, 40 and 48
  task write_train();
    setup_trains();
    for (int round = 0; round < 8; round++) begin
      foreach (focus[i]) send_train(focus[i], 24, round >= 4);
      env.wait_idle();
      foreach (focus[i]) check_focus(focus[i]);
    end
  endtask

  task random_write_train();
    int unsigned groups = 150;
    setup_trains();
    for (int g = 0; g < groups; g++) begin
      focus_t f = focus[$urandom_range(focus.size()-1)];
      send_train(f, $urandom_range(32, 8), 1);
      if ($urandom_range(3) == 0) send_train(focus[$urandom_range(focus.size()-1)], 8, 0);
      if (bfm.beat_q.size() > 2000) env.cycles(400);
      if (g % 16 == 15) begin
        env.wait_idle();
        check_focus(f);
      end
    end
    env.wait_idle();
    foreach (focus[i]) check_focus(focus[i]);
  endtask

endclass
