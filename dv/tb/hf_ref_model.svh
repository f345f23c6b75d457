// =============================================================================
// hf_ref_model.svh : Transaction-level reference model with version history
// =============================================================================

// =============================================================================
// Telemetry figures from completions
// =============================================================================

class hf_tel_model;

  typedef struct {
    longint unsigned accept_time;
    longint unsigned cpl_time;
  } churn_event_t;

  // Counts that COUNTER_CLEAR clears
  hf_tel_counts_t  counts;

  // Figures that only a reset clears
  bit [31:0]       routes[4];
  int              chunks[4][7];
  int unsigned     retired[7];

  // Bounds of the figures the model cannot give exactly
  longint unsigned latency_bound[4];
  bit              route_ok[4];
  int unsigned     entry_min[4];
  int unsigned     header_min[4];
  int unsigned     words_min[4];

  // Route changes with OK, for the churn tests
  churn_event_t    churn[4][$];

  // Completions that may have changed their figures on either side of the
  // last COUNTER_CLEAR, because their commands were outstanding at its write
  int unsigned     straddle_left;
  hf_tel_counts_t  straddle[$];

  function new();
    reset();
  endfunction

  function void reset();
    for (int t = 0; t < 4; t++) begin
      routes[t] = 0;
      for (int level = 0; level < 7; level++) chunks[t][level] = 0;
    end
    for (int level = 0; level < 7; level++) retired[level] = 0;
    clear(0);
  endfunction

  function void zero(ref hf_tel_counts_t c);
    for (int t = 0; t < 4; t++) begin
      c.adds[t] = 0;
      c.deletes[t] = 0;
      c.modifies[t] = 0;
      c.failed[t] = 0;
    end
    c.cmd_done = 0;
    c.cmd_failed = 0;
    c.nh_writes = 0;
    c.group_writes = 0;
    c.bucket_writes = 0;
  endfunction

  // Adds or, with sign -1, subtracts b from a
  function void accumulate(ref hf_tel_counts_t a, input hf_tel_counts_t b, input int sign = 1);
    for (int t = 0; t < 4; t++) begin
      a.adds[t] += sign * b.adds[t];
      a.deletes[t] += sign * b.deletes[t];
      a.modifies[t] += sign * b.modifies[t];
      a.failed[t] += sign * b.failed[t];
    end
    a.cmd_done += sign * b.cmd_done;
    a.cmd_failed += sign * b.cmd_failed;
    a.nh_writes += sign * b.nh_writes;
    a.group_writes += sign * b.group_writes;
    a.bucket_writes += sign * b.bucket_writes;
  endfunction

  function void clear(int unsigned in_flight);
    zero(counts);
    for (int t = 0; t < 4; t++) begin
      latency_bound[t] = 0;
      route_ok[t] = 0;
      entry_min[t] = 0;
      header_min[t] = 0;
      words_min[t] = 0;
      churn[t].delete();
    end
    straddle_left = in_flight;
    straddle.delete();
  endfunction

  // Counts if the first k straddling completions landed before the clear
  function hf_tel_counts_t counts_after(int unsigned k);
    hf_tel_counts_t c = counts;
    for (int i = 0; i < k && i < straddle.size(); i++) accumulate(c, straddle[i], -1);
    return c;
  endfunction

  // Status the model settles on: its own, or ECC_ERROR where the test has
  // allowed it and the block gave it
  function int unsigned settled_status(hf_cmd cmd, int unsigned status);
    if (cmd.ecc_any_status && status == hf_regs::S_ECC_ERROR) return hf_regs::S_ECC_ERROR;
    return cmd.exp_status;
  endfunction

  function void complete(hf_cmd cmd, int unsigned status);
    hf_tel_counts_t step;
    int unsigned t = cmd.table_id;
    bit ok = settled_status(cmd, status) == hf_regs::S_OK;
    bit sure = straddle_left == 0;
    bit known_op = cmd.opcode inside {hf_regs::OP_NH_WRITE, hf_regs::OP_GROUP_WRITE,
                                      hf_regs::OP_BUCKET_WRITE, hf_regs::OP_READBACK,
                                      hf_regs::OP_BARRIER};

    // Event counts
    zero(step);
    step.cmd_done = 1;
    step.cmd_failed = !ok;
    if (cmd.route_cmd || !known_op) begin
      if (!ok) step.failed[t] = 1;
      else if (cmd.opcode == hf_regs::OP_ADD) step.adds[t] = 1;
      else if (cmd.opcode == hf_regs::OP_DELETE) step.deletes[t] = 1;
      else step.modifies[t] = 1;
    end else if (ok) begin
      if (cmd.opcode == hf_regs::OP_NH_WRITE) step.nh_writes = 1;
      if (cmd.opcode == hf_regs::OP_GROUP_WRITE) step.group_writes = 1;
      if (cmd.opcode == hf_regs::OP_BUCKET_WRITE) step.bucket_writes = 1;
    end
    accumulate(counts, step);
    if (!sure) begin
      straddle.push_back(step);
      straddle_left--;
    end
    if (!cmd.route_cmd || !ok) return;

    // Routes and chunks
    if (cmd.opcode == hf_regs::OP_ADD) routes[t]++;
    if (cmd.opcode == hf_regs::OP_DELETE) routes[t]--;
    for (int level = 1; level < 7; level++) chunks[t][level] += cmd.chunk_delta[level];

    // Bounds, from the port times of the command
    if (cmd.accept_time >= 0 && cmd.cpl_time >= cmd.accept_time) begin
      longint unsigned span = cmd.cpl_time - cmd.accept_time;
      churn_event_t e;
      if (span > latency_bound[t]) latency_bound[t] = span;
      e.accept_time = cmd.accept_time;
      e.cpl_time = cmd.cpl_time;
      churn[t].push_back(e);
    end
    if (!sure) return;
    route_ok[t] = 1;
    // A MODIFY to the next hop the route already has changes no word, and
    // the planner queues no write for it
    if (cmd.changes && !cmd.same_nh) begin
      bit took_chunk = 0;
      for (int level = 1; level < 7; level++) if (cmd.chunk_delta[level] > 0) took_chunk = 1;
      // A change writes at least one entry word or header; a new chunk takes
      // at least its own entry word and the parent's link, and a /0 change
      // the root header
      if (cmd.length == 0) header_min[t]++;
      if (took_chunk) entry_min[t] += 2;
      words_min[t] += took_chunk ? 2 : 1;
    end
  endfunction

endclass

class hf_ref_model;

  typedef struct packed {
    int unsigned version;
    bit          present;
    bit [14:0]   nh;
  } route_event_t;

  typedef struct packed {
    int unsigned version;
    bit [31:0]   value;
  } value_event_t;

  // Sizes
  int unsigned num_nh;
  int unsigned num_groups;
  int unsigned num_buckets;
  int unsigned pool[7];

  // Table contents, one event per change
  route_event_t route_hist[bit [72:0]][$];
  value_event_t nh_hist[int unsigned][$];
  value_event_t group_hist[int unsigned][$];
  value_event_t bucket_hist[int unsigned][$];
  bit len_used[4][65];

  // Chunk use per level, keyed by table and path
  int unsigned under_count[7][bit [65:0]];
  int unsigned live[7];
  int unsigned route_count;

  // Telemetry, and the command whose chunk changes are being recorded
  hf_tel_model tel;
  hf_cmd applying;

  // Level-16 words with an uncorrectable upset, keyed by table and word
  bit poisoned16[bit [15:0]];

  bit [31:0] table_cfg;
  int unsigned version;
  hf_cmd cmds[$];

  // Interrupt causes held until written with 1, and the enables
  bit [31:0] int_held;
  bit [31:0] int_enable;

  // Error log records as {DOUBLE, array, bank, row}, oldest first, and the counters
  bit [31:0] errlog[$];
  int unsigned err_single;
  int unsigned err_double;
  int unsigned err_ovfl;

  function new();
    num_nh = hf_pkg::NUM_NH;
    num_groups = hf_pkg::NUM_GROUPS;
    num_buckets = hf_pkg::NUM_BUCKETS;
    for (int level = 0; level < 7; level++) pool[level] = hf_pkg::pool_chunks(level);
    tel = new();
    reset();
  endfunction

  function void reset();
    route_hist.delete();
    nh_hist.delete();
    group_hist.delete();
    bucket_hist.delete();
    poisoned16.delete();
    for (int t = 0; t < 4; t++) for (int l = 0; l <= 64; l++) len_used[t][l] = 0;
    for (int level = 0; level < 7; level++) begin
      under_count[level].delete();
      live[level] = 0;
    end
    route_count = 0;
    tel.reset();
    applying = null;
    table_cfg = 0;
    version = 0;
    cmds.delete();
    int_held = 0;
    int_enable = 0;
    errlog.delete();
    err_single = 0;
    err_double = 0;
    err_ovfl = 0;
  endfunction

  // ===========================================================================
  // Current contents
  // ===========================================================================

  function int unsigned width(int unsigned table_id, bit [31:0] cfg = table_cfg);
    return cfg[8*table_id] ? hf_pkg::IPV6_DEPTH : hf_pkg::IPV4_DEPTH;
  endfunction

  function bit [72:0] route_key(int unsigned table_id, int unsigned length, bit [63:0] prefix);
    return {table_id[1:0], length[6:0], prefix & prefix_mask(length)};
  endfunction

  function bit present(int unsigned table_id, int unsigned length, bit [63:0] prefix);
    bit [72:0] key = route_key(table_id, length, prefix);
    if (!len_used[table_id][length]) return 0;
    if (!route_hist.exists(key)) return 0;
    return route_hist[key][$].present;
  endfunction

  function bit [14:0] route_nh(int unsigned table_id, int unsigned length, bit [63:0] prefix);
    bit [72:0] key = route_key(table_id, length, prefix);
    if (!route_hist.exists(key)) return 0;
    return route_hist[key][$].nh;
  endfunction

  // Every key of the prefix matches a longer prefix
  // Depth of the level that stores a prefix of this length
  function int unsigned level_depth(int unsigned length);
    if (length <= hf_pkg::ROOT_BITS) return hf_pkg::ROOT_BITS;
    return hf_pkg::ROOT_BITS +
        hf_pkg::STRIDE * ((length - hf_pkg::ROOT_BITS + hf_pkg::STRIDE - 1) / hf_pkg::STRIDE);
  endfunction

  // Every key of the prefix matches a longer prefix no longer than limit
  function bit full_cover(int unsigned table_id, int unsigned length, bit [63:0] prefix,
                          int unsigned limit);
    if (length >= limit) return 0;
    for (int b = 0; b < 2; b++) begin
      bit [63:0] half = (prefix & prefix_mask(length)) | (64'(b) << (63 - length));
      if (present(table_id, length + 1, half)) continue;
      if (!full_cover(table_id, length + 1, half, limit)) return 0;
    end
    return 1;
  endfunction

  // A prefix is held when it is the longest prefix, among those no longer
  // than its level's depth, of at least one entry of its range. The root
  // route is held whenever it is present.
  function bit held(int unsigned table_id, int unsigned length, bit [63:0] prefix);
    if (!present(table_id, length, prefix)) return 0;
    if (length == 0) return 1;
    return !full_cover(table_id, length, prefix, level_depth(length));
  endfunction

  // Longest remaining prefix shorter than length that covers prefix
  function bit covering(int unsigned table_id, int unsigned length, bit [63:0] prefix,
                        output int unsigned cover_length, output bit [14:0] cover_nh);
    cover_length = 0;
    cover_nh = 0;
    for (int l = int'(length) - 1; l >= 0; l--) begin
      if (present(table_id, l, prefix)) begin
        cover_length = l;
        cover_nh = route_nh(table_id, l, prefix);
        return 1;
      end
    end
    return 0;
  endfunction

  // Longest present prefix with length in [low, high] that covers prefix
  function bit longest_in(int unsigned table_id, int unsigned low, int unsigned high,
                          bit [63:0] prefix, output int unsigned found_length,
                          output bit [14:0] found_nh);
    found_length = 0;
    found_nh = 0;
    for (int l = int'(high); l >= int'(low); l--) begin
      if (present(table_id, l, prefix)) begin
        found_length = l;
        found_nh = route_nh(table_id, l, prefix);
        return 1;
      end
    end
    return 0;
  endfunction

  function int unsigned path_length(int unsigned level);
    return hf_pkg::ROOT_BITS - hf_pkg::STRIDE + hf_pkg::STRIDE * level;
  endfunction

  function bit [65:0] path_key(int unsigned table_id, int unsigned level, bit [63:0] prefix);
    return {table_id[1:0], prefix & prefix_mask(path_length(level))};
  endfunction

  function bit chunk_live(int unsigned table_id, int unsigned level, bit [63:0] prefix);
    bit [65:0] key = path_key(table_id, level, prefix);
    return under_count[level].exists(key) && under_count[level][key] != 0;
  endfunction

  function int unsigned pool_free(int unsigned level);
    return pool[level] - live[level] - tel.retired[level];
  endfunction

  // ===========================================================================
  // Changes
  // ===========================================================================

  function void set_route(int unsigned table_id, int unsigned length, bit [63:0] prefix, bit on,
                          bit [14:0] nh);
    bit [72:0] key = route_key(table_id, length, prefix);
    bit was = present(table_id, length, prefix);
    route_event_t event_now;
    event_now.version = version;
    event_now.present = on;
    event_now.nh = nh;
    route_hist[key].push_back(event_now);
    len_used[table_id][length] = 1;
    if (was == on) return;
    if (on) route_count++;
    else route_count--;
    for (int level = 1; level < hf_pkg::NUM_LEVELS; level++) begin
      bit [65:0] path;
      if (length <= path_length(level)) continue;
      path = path_key(table_id, level, prefix);
      if (on) begin
        if (!under_count[level].exists(path)) under_count[level][path] = 0;
        if (under_count[level][path] == 0) begin
          live[level]++;
          if (applying != null) applying.chunk_delta[level]++;
        end
        under_count[level][path]++;
      end else begin
        under_count[level][path]--;
        if (under_count[level][path] == 0) begin
          live[level]--;
          if (applying != null) applying.chunk_delta[level]--;
          under_count[level].delete(path);
        end
      end
    end
  endfunction

  function void set_value(ref value_event_t hist[int unsigned][$], input int unsigned index,
                          input bit [31:0] value);
    value_event_t event_now;
    event_now.version = version;
    event_now.value   = value;
    hist[index].push_back(event_now);
  endfunction

  function bit [31:0] value_now(ref value_event_t hist[int unsigned][$], input int unsigned index);
    if (!hist.exists(index)) return 0;
    return hist[index][$].value;
  endfunction

  // Poisoned level-16 word on the command's walk or range
  function bit touches_poison(int unsigned table_id, int unsigned length, bit [63:0] prefix);
    int unsigned first;
    int unsigned last;
    if (poisoned16.size() == 0 || length == 0) return 0;
    first = prefix[63:48] & (length >= 16 ? 16'hffff : 16'(prefix_mask(length) >> 48));
    last  = length >= 16 ? first : first | 16'(~(prefix_mask(length) >> 48));
    foreach (poisoned16[key]) begin
      if (key[15:14] != table_id) continue;
      if (key[13:0] >= first[15:2] && key[13:0] <= last[15:2]) return 1;
    end
    return 0;
  endfunction

  // ===========================================================================
  // Commands
  // ===========================================================================

  function void apply(hf_cmd cmd);
    version++;
    cmd.seq = version;
    cmd.exp_data = 0;
    cmd.data_mask = '1;
    cmd.changes = 0;
    cmd.same_nh = 0;
    cmd.route_cmd = 0;
    cmds.push_back(cmd);
    foreach (cmd.chunk_delta[level]) cmd.chunk_delta[level] = 0;
    if (cmd.opcode inside {hf_regs::OP_ADD, hf_regs::OP_DELETE, hf_regs::OP_MODIFY}) begin
      cmd.route_cmd = 1;
      applying = cmd;
      apply_route(cmd);
      applying = null;
    end else if (cmd.opcode == hf_regs::OP_NH_WRITE) begin
      bit [1:0] kind = cmd.data[19:18];
      if (cmd.index >= num_nh) cmd.exp_status = hf_regs::S_BAD_ARG;
      else if (kind == hf_regs::NH_ECMP && cmd.data[11:0] >= num_groups)
        cmd.exp_status = hf_regs::S_BAD_ARG;
      else begin
        cmd.exp_status = hf_regs::S_OK;
        cmd.changes = 1;
        set_value(nh_hist, cmd.index, {12'd0, cmd.data[19:0]});
      end
    end else if (cmd.opcode == hf_regs::OP_GROUP_WRITE) begin
      int unsigned count = cmd.data[28:18];
      int unsigned base = cmd.data[17:0];
      if (cmd.index >= num_groups) cmd.exp_status = hf_regs::S_BAD_ARG;
      else if (!(count == 0 || (count >= 16 && count <= 1024))) cmd.exp_status = hf_regs::S_BAD_ARG;
      else if (base + count > num_buckets) cmd.exp_status = hf_regs::S_BAD_ARG;
      else begin
        cmd.exp_status = hf_regs::S_OK;
        cmd.changes = 1;
        set_value(group_hist, cmd.index, {3'd0, cmd.data[28:0]});
      end
    end else if (cmd.opcode == hf_regs::OP_BUCKET_WRITE) begin
      if (cmd.index >= num_buckets) cmd.exp_status = hf_regs::S_BAD_ARG;
      else begin
        cmd.exp_status = hf_regs::S_OK;
        cmd.changes = 1;
        set_value(bucket_hist, cmd.index, {14'd0, cmd.data[17:0]});
      end
    end else if (cmd.opcode == hf_regs::OP_READBACK) begin
      apply_readback(cmd);
    end else if (cmd.opcode == hf_regs::OP_BARRIER) begin
      cmd.exp_status = hf_regs::S_OK;
    end else begin
      cmd.exp_status = hf_regs::S_BAD_OPCODE;
    end
    if (cmd.exp_status != hf_regs::S_OK) raise(hf_regs::INT_CMD_ERROR);
  endfunction

  function void apply_route(hf_cmd cmd);
    int unsigned t = cmd.table_id;
    int unsigned l = cmd.length;
    bit [63:0] p = cmd.prefix & prefix_mask(cmd.length);
    bit is_present;
    bit is_full;
    if (l > width(t)) begin
      cmd.exp_status = hf_regs::S_BAD_ARG;
      return;
    end
    if (cmd.opcode != hf_regs::OP_DELETE && cmd.nh >= num_nh) begin
      cmd.exp_status = hf_regs::S_BAD_ARG;
      return;
    end
    if (cmd.opcode == hf_regs::OP_DELETE &&
        cmd.repl_valid && (cmd.repl_length >= cmd.length || cmd.nh >= num_nh)) begin
      cmd.exp_status = hf_regs::S_BAD_ARG;
      return;
    end
    if (touches_poison(t, l, p)) begin
      cmd.exp_status = hf_regs::S_ECC_ERROR;
      return;
    end
    is_present = present(t, l, p);
    is_full = (l != 0) && full_cover(t, l, p, level_depth(l));
    if (cmd.opcode == hf_regs::OP_ADD) begin
      if (is_present && !is_full) cmd.exp_status = hf_regs::S_EXISTS;
      else if (is_full) begin
        cmd.exp_status = hf_regs::S_OK;
        set_route(t, l, p, 1, cmd.nh);
      end else begin
        for (int level = 1; level < hf_pkg::NUM_LEVELS; level++) begin
          if (l > path_length(level) && !chunk_live(t, level, p) && pool_free(level) == 0) begin
            cmd.exp_status = hf_regs::S_NO_SPACE;
            return;
          end
        end
        cmd.exp_status = hf_regs::S_OK;
        cmd.changes = 1;
        set_route(t, l, p, 1, cmd.nh);
      end
    end else if (cmd.opcode == hf_regs::OP_DELETE) begin
      if (is_present && !is_full) begin
        cmd.exp_status = hf_regs::S_OK;
        cmd.changes = 1;
        set_route(t, l, p, 0, 0);
      end else if (is_full) begin
        cmd.exp_status = hf_regs::S_OK;
        if (is_present) set_route(t, l, p, 0, 0);
      end else begin
        cmd.exp_status = hf_regs::S_NOT_FOUND;
      end
    end else begin
      if (is_present && !is_full) begin
        cmd.exp_status = hf_regs::S_OK;
        cmd.changes = 1;
        cmd.same_nh = route_nh(t, l, p) == cmd.nh;
        set_route(t, l, p, 1, cmd.nh);
      end else if (is_full) begin
        cmd.exp_status = hf_regs::S_OK;
        if (is_present) set_route(t, l, p, 1, cmd.nh);
      end else begin
        cmd.exp_status = hf_regs::S_NOT_FOUND;
      end
    end
  endfunction

  function void apply_readback(hf_cmd cmd);
    int unsigned a = cmd.array;
    int unsigned index = cmd.index;
    cmd.exp_status = hf_regs::S_OK;
    if (a == hf_regs::ARR_ENT[0]) begin
      bit [31:0] value;
      bit [31:0] mask;
      if (index >= 65536) cmd.exp_status = hf_regs::S_BAD_ARG;
      else if (poisoned16.exists({cmd.table_id, index[15:2]}))
        cmd.exp_status = hf_regs::S_ECC_ERROR;
      else begin
        predict_entry(cmd.table_id, 0, {index[15:0], 48'd0}, value, mask);
        cmd.exp_data  = value;
        cmd.data_mask = mask;
      end
    end else if (a == hf_regs::ARR_HDR[0]) begin
      cmd.exp_data = present(cmd.table_id, 0, 0) ?
          {9'd0, 1'b1, 7'd0, route_nh(cmd.table_id, 0, 0)} : 0;
    end else if (a == hf_regs::ARR_NH) begin
      if (index >= num_nh) cmd.exp_status = hf_regs::S_BAD_ARG;
      else cmd.exp_data = value_now(nh_hist, index) & 32'h000f_ffff;
    end else if (a == hf_regs::ARR_GROUP) begin
      if (index >= num_groups) cmd.exp_status = hf_regs::S_BAD_ARG;
      else cmd.exp_data = value_now(group_hist, index) & 32'h1fff_ffff;
    end else if (a == hf_regs::ARR_BUCKET) begin
      if (index >= num_buckets) cmd.exp_status = hf_regs::S_BAD_ARG;
      else cmd.exp_data = value_now(bucket_hist, index) & 32'h0003_ffff;
    end else begin
      int unsigned level = 0;
      bit header = 0;
      for (int j = 1; j <= 6; j++) begin
        if (a == hf_regs::ARR_ENT[j]) level = j;
        if (a == hf_regs::ARR_HDR[j]) begin
          level  = j;
          header = 1;
        end
      end
      if (level == 0) cmd.exp_status = hf_regs::S_BAD_ARG;
      else if (header && index >= pool[level]) cmd.exp_status = hf_regs::S_BAD_ARG;
      else if (!header && (index >> 8) >= pool[level]) cmd.exp_status = hf_regs::S_BAD_ARG;
      else cmd.data_mask = 0;
    end
  endfunction

  // ===========================================================================
  // Readback contents of the level arrays
  // ===========================================================================

  // Entry for the key prefix at a level: {child, inherited, length, payload}.
  // Fields that the chunk allocation decides are left out of the mask.
  function void predict_entry(int unsigned table_id, int unsigned level, bit [63:0] key,
                              output bit [31:0] value, output bit [31:0] mask);
    int unsigned low = level == 0 ? 1 : path_length(level) + 1;
    int unsigned high = level == 0 ? hf_pkg::ROOT_BITS : path_length(level) + hf_pkg::STRIDE;
    int unsigned found_length;
    bit [14:0] found_nh;
    bit own = longest_in(table_id, low, high, key, found_length, found_nh);
    int unsigned origin = found_length - (low - 1);
    if (level < hf_pkg::NUM_LEVELS - 1 && chunk_live(table_id, level + 1, key)) begin
      value = {10'd0, 1'b1, !own, 20'd0};
      mask  = {10'd0, 2'b11, 20'd0};
    end else if (own) begin
      value = {10'd0, 1'b0, 1'b0, 5'(origin), found_nh};
      mask  = {10'd0, 22'h3f_ffff};
    end else begin
      value = {10'd0, 1'b0, 1'b1, 20'd0};
      mask  = {10'd0, 2'b11, 20'd0};
    end
  endfunction

  // Header of the chunk at a level: {valid, length, next hop}
  function bit [31:0] predict_header(int unsigned table_id, int unsigned level, bit [63:0] key);
    int unsigned found_length;
    bit [14:0] found_nh;
    if (!longest_in(table_id, 0, path_length(level), key, found_length, found_nh)) return 0;
    return {9'd0, 1'b1, 7'(found_length), found_nh};
  endfunction

  // ===========================================================================
  // Lookups against a past version
  // ===========================================================================

  function bit route_at(bit [72:0] key, int unsigned at_version, output bit [14:0] nh);
    nh = 0;
    if (!route_hist.exists(key)) return 0;
    for (int i = route_hist[key].size() - 1; i >= 0; i--) begin
      if (route_hist[key][i].version <= at_version) begin
        nh = route_hist[key][i].nh;
        return route_hist[key][i].present;
      end
    end
    return 0;
  endfunction

  function bit [31:0] value_at(ref value_event_t hist[int unsigned][$], input int unsigned index,
                               input int unsigned at_version);
    if (!hist.exists(index)) return 0;
    for (int i = hist[index].size() - 1; i >= 0; i--) begin
      if (hist[index][i].version <= at_version) return hist[index][i].value;
    end
    return 0;
  endfunction

  function tb_outcome_t eval(int unsigned table_id, bit [127:0] key, bit [15:0] hash,
                             int unsigned at_version, bit [31:0] cfg);
    tb_outcome_t outcome;
    int unsigned w = width(table_id, cfg);
    bit [63:0] k = key[127:64];
    for (int l = int'(w); l >= 0; l--) begin
      bit [14:0] nh;
      if (!len_used[table_id][l]) continue;
      if (route_at(route_key(table_id, l, k), at_version, nh))
        return resolve(nh, l, hash, at_version);
    end
    outcome.action = cfg[8*table_id+1] ? 2'(hf_regs::ACT_PUNT) : 2'(hf_regs::ACT_DROP);
    outcome.adj = 0;
    outcome.length = 0;
    return outcome;
  endfunction

  // Route, next hop and group behind a lookup, for failure reports
  function string explain(int unsigned table_id, bit [127:0] key, int unsigned at_version,
                          bit [31:0] cfg);
    int unsigned w = width(table_id, cfg);
    for (int l = int'(w); l >= 0; l--) begin
      bit [14:0] nh;
      if (!len_used[table_id][l]) continue;
      if (route_at(route_key(table_id, l, key[127:64]), at_version, nh)) begin
        bit [31:0] entry = value_at(nh_hist, nh, at_version);
        string text = $sformatf("v%0d: /%0d nh %0d = %h", at_version, l, nh, entry[19:0]);
        if (entry[19:18] == hf_regs::NH_ECMP) begin
          text = {text, $sformatf(" group %h", value_at(group_hist, entry[11:0], at_version))};
        end
        return text;
      end
    end
    return $sformatf("v%0d: miss", at_version);
  endfunction

  function tb_outcome_t resolve(bit [14:0] nh, int unsigned length, bit [15:0] hash,
                                int unsigned at_version);
    tb_outcome_t outcome;
    bit [31:0] entry = value_at(nh_hist, nh, at_version);
    bit [1:0] kind = entry[19:18];
    outcome.length = length;
    outcome.adj = 0;
    if (kind == hf_regs::NH_FORWARD) begin
      outcome.action = hf_regs::ACT_FWD;
      outcome.adj = entry[17:0];
    end else if (kind == hf_regs::NH_DROP) begin
      outcome.action = hf_regs::ACT_DROP;
    end else if (kind == hf_regs::NH_PUNT) begin
      outcome.action = hf_regs::ACT_PUNT;
    end else begin
      bit [31:0] group = value_at(group_hist, entry[11:0], at_version);
      int unsigned count = group[28:18];
      int unsigned base = group[17:0];
      if (count == 0) begin
        outcome.action = hf_regs::ACT_ERR;
        outcome.length = 0;
      end else begin
        int unsigned bucket = base + ((int'(hash) * count) >> 16);
        outcome.action = hf_regs::ACT_FWD;
        outcome.adj = value_at(bucket_hist, bucket, at_version);
      end
    end
    return outcome;
  endfunction

  // ===========================================================================
  // Interrupt and error log
  // ===========================================================================

  // The held causes are raised when the event is predicted, so the register
  // matches the model once every command sent has completed.
  function void raise(bit [31:0] cause);
    int_held |= cause & (hf_regs::INT_CMD_ERROR | hf_regs::INT_INIT_DONE | hf_regs::INT_WIN_ERROR);
  endfunction

  function void int_status_write(bit [31:0] data, bit [3:0] strobes);
    if (strobes[0]) int_held &= ~data;
  endfunction

  function void int_enable_write(bit [31:0] data, bit [3:0] strobes);
    for (int b = 0; b < 4; b++) if (strobes[b]) int_enable[8*b+:8] = data[8*b+:8];
    int_enable &= 32'h1f;
  endfunction

  // Level causes follow the completion FIFO and the error log
  function bit [31:0] int_status(bit completions_waiting);
    bit [31:0] value = int_held;
    if (completions_waiting) value |= hf_regs::INT_CPL_AVAIL;
    if (errlog.size() != 0) value |= hf_regs::INT_ERRLOG;
    return value;
  endfunction

  function bit irq(bit completions_waiting);
    return (int_status(completions_waiting) & int_enable) != 0;
  endfunction

  // Bank and row of the level-16 word of a table index: the word's linear
  // number is the table above the word's index, its low three bits the bank
  function void place16(int unsigned table_id, bit [15:0] index, output int unsigned bank,
                        output int unsigned row);
    bit [15:0] word = {table_id[1:0], index[15:2]};
    bank = word[2:0];
    row  = word[15:3];
  endfunction

  // Last cycle by which a report of a read made in the given cycle must be
  // logged, counted, dropped or counted as lost
  localparam longint unsigned REPORT_BOUND = 64;

  function longint unsigned report_deadline(longint unsigned read_cycle);
    return read_cycle + REPORT_BOUND;
  endfunction

  // One error that the filter passes: counted, and logged while the log has room
  function void error_logged(hf_pkg::hf_array_e array, int unsigned bank, int unsigned row,
                             bit double);
    if (double) begin
      if (err_double != '1) err_double++;
    end else begin
      if (err_single != '1) err_single++;
    end
    if (errlog.size() < 16) errlog.push_back({double, 6'd0, 6'(array), 3'(bank), 16'(row)});
    else if (err_ovfl != '1) err_ovfl++;
  endfunction

  function void errlog_clear();
    errlog.delete();
  endfunction

  function void counters_clear();
    err_single = 0;
    err_double = 0;
    err_ovfl = 0;
  endfunction

  // ===========================================================================
  // Telemetry
  // ===========================================================================

  // A completion drained by the testbench, in completion order
  function void tel_complete(hf_cmd cmd, int unsigned status);
    tel.complete(cmd, status);
  endfunction

  // COUNTER_CLEAR, with the number of commands outstanding at its write
  function void tel_clear(int unsigned in_flight = 0);
    tel.clear(in_flight);
  endfunction

  // A command failed with ECC_ERROR on an uncorrectable free-list entry
  function void tel_retire(int unsigned level);
    tel.retired[level]++;
  endfunction

  // Chunks the model's routes hold at a level, over every table
  function int unsigned tel_chunks_held(int unsigned level);
    int total = 0;
    for (int t = 0; t < 4; t++) total += tel.chunks[t][level];
    return total;
  endfunction

  // A command that may change the result of this key
  function bit may_affect(hf_cmd cmd, int unsigned table_id, bit [127:0] key);
    if (!cmd.changes) return 0;
    if (!cmd.route_cmd) return 1;
    if (cmd.table_id != table_id) return 0;
    return ((key[127:64] ^ cmd.prefix) & prefix_mask(cmd.length)) == 0;
  endfunction

endclass
