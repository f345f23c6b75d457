// =============================================================================
// hf_ag_snapshot_formal.sv : lookup reads against the write discipline
// =============================================================================

`include "hf_assert.svh"

module hf_ag_snapshot_formal
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Watched lookup, in the cycle it reads its level-16 word
    input logic                   watch_i,
    input logic [TABLE_W-1:0]     watch_table_i,
    input logic [        3:0]     watch_key_i,
    input logic [        1:0]     bucket_pick_i,

    // Array writes, one per array and cycle
    input logic                   l0_we_i,
    input logic [TABLE_W-1:0]     l0_table_i,
    input logic [  LANES-1:0]     l0_lanes_i,
    input logic [LANES-1:0][4:0]  l0_data_i,
    input logic                   root_we_i,
    input logic [TABLE_W-1:0]     root_table_i,
    input logic [        3:0]     root_data_i,
    input logic                   l1_we_i,
    input logic                   l1_live_i,
    input logic [        1:0]     l1_chunk_i,
    input logic [  LANES-1:0]     l1_lanes_i,
    input logic [LANES-1:0][4:0]  l1_data_i,
    input logic                   hdr_we_i,
    input logic                   hdr_live_i,
    input logic [        1:0]     hdr_chunk_i,
    input logic [        3:0]     hdr_data_i,
    input logic                   nh_we_i,
    input logic [        1:0]     nh_index_i,
    input logic [        3:0]     nh_data_i,
    input logic                   group_we_i,
    input logic [        1:0]     group_index_i,
    input logic [        1:0]     group_data_i,
    input logic                   bucket_we_i,
    input logic [        1:0]     bucket_index_i,
    input logic [        1:0]     bucket_data_i,

    // LIVE writes of this cycle belong to a command after the last one
    input logic                   new_cmd_i,

    // Allocator hands out, takes back or releases a chunk
    input logic                   pop_i,
    input logic                   free_i,
    input logic [        1:0]     alloc_chunk_i
);

  localparam int unsigned TABLES = NUM_TABLES;
  localparam int unsigned CHUNKS = 4;
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned AGE_W = 6;
  localparam logic [AGE_W-1:0] DRAIN = AGE_W'(LOOKUP_LATENCY);
  localparam logic [AGE_W-1:0] NEVER = AGE_W'(LOOKUP_LATENCY + 1);

  // Cycles after the level-16 read at which the lookup reads each array, as
  // the walk proof checks them
  localparam logic [AGE_W-1:0] READ_ROOT = AGE_W'(2);
  localparam logic [AGE_W-1:0] READ_L1 = AGE_W'(LEVEL_CYCLES);
  localparam logic [AGE_W-1:0] READ_NH = AGE_W'(LEVEL_CYCLES * NUM_LEVELS + LEVEL_PAD);
  localparam logic [AGE_W-1:0] READ_GROUP = READ_NH + AGE_W'(2);
  localparam logic [AGE_W-1:0] READ_BUCKET = READ_NH + AGE_W'(6);
  localparam logic [AGE_W-1:0] LAST_AGE = AGE_W'(LOOKUP_LATENCY - 1);

  // Ranks in the order lookups read them
  localparam int unsigned RANKS = 4;
  localparam int unsigned RANK_LEVEL = 0;
  localparam int unsigned RANK_NH = 1;
  localparam int unsigned RANK_GROUP = 2;
  localparam int unsigned RANK_BUCKET = 3;

  // Only the fields that steer the walk are kept, and one more bit stands
  // for every other field
  typedef struct packed {
    logic       child;
    logic       inherited;
    logic [1:0] payload;
    logic       other;
  } entry_t;

  typedef struct packed {
    logic       valid;
    logic [1:0] nh;
    logic       other;
  } route_t;

  typedef struct packed {
    logic       ecmp;
    logic [1:0] group;
    logic       other;
  } nh_t;

  typedef struct packed {
    logic usable;
    logic other;
  } group_t;

  typedef enum logic [1:0] {
    CHUNK_FREE,
    CHUNK_OWNED,
    CHUNK_LINKED,
    CHUNK_DRAIN
  } chunk_state_e;

  // ===========================================================================
  // Arrays
  // ===========================================================================

  entry_t [TABLES-1:0][LANES-1:0] l0_q;
  route_t [TABLES-1:0]            root_q;
  entry_t [CHUNKS-1:0][LANES-1:0] l1_q;
  route_t [CHUNKS-1:0]            hdr_q;
  nh_t    [ENTRIES-1:0]           nh_q;
  group_t [ENTRIES-1:0]           group_q;
  logic   [ENTRIES-1:0][1:0]      bucket_q;

  entry_t [TABLES-1:0][LANES-1:0] l0_d;
  route_t [TABLES-1:0]            root_d;
  entry_t [CHUNKS-1:0][LANES-1:0] l1_d;
  route_t [CHUNKS-1:0]            hdr_d;
  nh_t    [ENTRIES-1:0]           nh_d;
  group_t [ENTRIES-1:0]           group_d;
  logic   [ENTRIES-1:0][1:0]      bucket_d;

  always_comb begin
    l0_d     = l0_q;
    root_d   = root_q;
    l1_d     = l1_q;
    hdr_d    = hdr_q;
    nh_d     = nh_q;
    group_d  = group_q;
    bucket_d = bucket_q;
    for (int lane = 0; lane < LANES; lane++) begin
      if (l0_we_i && l0_lanes_i[lane]) begin
        l0_d[l0_table_i][lane] = entry_t'(l0_data_i[lane]);
      end
      if (l1_we_i && l1_lanes_i[lane]) begin
        l1_d[l1_chunk_i][lane] = entry_t'(l1_data_i[lane]);
      end
    end
    if (root_we_i) begin
      root_d[root_table_i] = route_t'(root_data_i);
    end
    if (hdr_we_i) begin
      hdr_d[hdr_chunk_i] = route_t'(hdr_data_i);
    end
    if (nh_we_i) begin
      nh_d[nh_index_i] = nh_t'(nh_data_i);
    end
    if (group_we_i) begin
      group_d[group_index_i] = group_t'(group_data_i);
    end
    if (bucket_we_i) begin
      bucket_d[bucket_index_i] = bucket_data_i;
    end
  end

  // Arrays start clean after initialization, with no pivot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l0_q     <= '0;
      root_q   <= '0;
      l1_q     <= '0;
      hdr_q    <= '0;
      nh_q     <= '0;
      group_q  <= '0;
      bucket_q <= '0;
    end else begin
      l0_q     <= l0_d;
      root_q   <= root_d;
      l1_q     <= l1_d;
      hdr_q    <= hdr_d;
      nh_q     <= nh_d;
      group_q  <= group_d;
      bucket_q <= bucket_d;
    end
  end

  // ===========================================================================
  // Chunk life
  // ===========================================================================

  function automatic logic points_to(entry_t entry, int unsigned chunk);
    return entry.child && (entry.payload == 2'(chunk));
  endfunction

  chunk_state_e [CHUNKS-1:0]            state_q;
  logic         [CHUNKS-1:0][AGE_W-1:0] drain_age_q;
  logic         [CHUNKS-1:0]            link;
  logic         [CHUNKS-1:0]            unlink;
  logic         [CHUNKS-1:0][4:0]       parents;
  logic         [CHUNKS-1:0][4:0]       parents_d;

  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      link[c]    = 1'b0;
      unlink[c]  = 1'b0;
      parents[c] = '0;
      parents_d[c] = '0;
      for (int t = 0; t < TABLES; t++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          link[c]    |= !points_to(l0_q[t][lane], c) && points_to(l0_d[t][lane], c);
          unlink[c]  |= points_to(l0_q[t][lane], c) && !points_to(l0_d[t][lane], c);
          parents[c] += 5'(points_to(l0_q[t][lane], c));
          parents_d[c] += 5'(points_to(l0_d[t][lane], c));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= {CHUNKS{CHUNK_FREE}};
      drain_age_q <= '0;
    end else begin
      for (int c = 0; c < CHUNKS; c++) begin
        if (drain_age_q[c] < DRAIN) begin
          drain_age_q[c] <= drain_age_q[c] + 1'b1;
        end
        if (link[c]) begin
          state_q[c] <= CHUNK_LINKED;
        end else if (unlink[c]) begin
          state_q[c]     <= CHUNK_DRAIN;
          drain_age_q[c] <= AGE_W'(1);
        end else if (pop_i && (alloc_chunk_i == 2'(c))) begin
          state_q[c] <= CHUNK_OWNED;
        end else if (free_i && (alloc_chunk_i == 2'(c))) begin
          state_q[c] <= CHUNK_FREE;
        end
      end
    end
  end

  // ===========================================================================
  // Commands and ranks
  // ===========================================================================

  logic                   live_any;
  logic [RANKS-1:0]       live_rank;
  logic                   cmd_started_q;
  logic [RANKS-1:0]       cmd_rank_q;
  logic                   cmd_root_q;
  logic                   cmd_l0_q;
  logic [RANKS-1:0][AGE_W-1:0] rank_age_q;

  assign live_rank[RANK_LEVEL] = l0_we_i || root_we_i || (l1_we_i && l1_live_i) || (hdr_we_i && hdr_live_i);
  assign live_rank[RANK_NH] = nh_we_i;
  assign live_rank[RANK_GROUP] = group_we_i;
  assign live_rank[RANK_BUCKET] = bucket_we_i;
  assign live_any = |live_rank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_started_q <= 1'b0;
      cmd_rank_q    <= '0;
      cmd_root_q    <= 1'b0;
      cmd_l0_q      <= 1'b0;
      rank_age_q    <= {RANKS{DRAIN}};
    end else begin
      if (live_any) begin
        cmd_started_q <= 1'b1;
        cmd_rank_q    <= live_rank;
        cmd_root_q    <= root_we_i || (cmd_root_q && !new_cmd_i);
        cmd_l0_q      <= l0_we_i || (cmd_l0_q && !new_cmd_i);
      end
      for (int r = 0; r < RANKS; r++) begin
        if (live_rank[r]) begin
          rank_age_q[r] <= AGE_W'(1);
        end else if (rank_age_q[r] < DRAIN) begin
          rank_age_q[r] <= rank_age_q[r] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Watched lookup
  // ===========================================================================

  // Items a lookup can read: its level-16 lane, its root header, its lane
  // and the header of every chunk, and every resolver-table entry
  localparam int unsigned ITEM_L0 = 0;
  localparam int unsigned ITEM_ROOT = 1;
  localparam int unsigned ITEM_L1 = 2;
  localparam int unsigned ITEM_HDR = ITEM_L1 + CHUNKS;
  localparam int unsigned ITEM_NH = ITEM_HDR + CHUNKS;
  localparam int unsigned ITEM_GROUP = ITEM_NH + ENTRIES;
  localparam int unsigned ITEM_BUCKET = ITEM_GROUP + ENTRIES;
  localparam int unsigned ITEMS = ITEM_BUCKET + ENTRIES;

  logic                   active_q;
  logic [AGE_W-1:0]       age_q;
  logic [TABLE_W-1:0]     table_q;
  logic [3:0]             key_q;
  logic [ITEMS-1:0]       changed;
  logic [ITEMS-1:0][AGE_W-1:0] last_change_q;
  logic [ITEMS-1:0]       used_q;
  logic [AGE_W-1:0]       lo_q;
  logic [RANKS-1:0][AGE_W-1:0] hi_rank_q;
  logic [AGE_W-1:0]       hi_q;

  // Path state: walking into a chunk, a route found, a next hop to read,
  // a group to read, a bucket to read, or ended
  logic                   walking_q;
  logic [1:0]             chunk_q;
  logic                   root_route_q;
  logic                   route_q;
  logic [1:0]             route_nh_q;
  logic                   ecmp_q;
  logic [1:0]             group_index_q;
  logic                   bucket_q_used;

  logic [TABLE_W-1:0]     read_table;
  logic [3:0]             read_key;
  logic [AGE_W-1:0]       age;

  assign read_table = watch_i && !active_q ? watch_table_i : table_q;
  assign read_key   = watch_i && !active_q ? watch_key_i : key_q;
  assign age        = active_q ? age_q : '0;

  // The fields a lookup uses: the chunk of a pivot, nothing more of an
  // inheriting entry, the route of an own entry or of a valid header
  function automatic entry_t entry_view(entry_t entry);
    entry_t view;
    view = entry;
    if (entry.child) begin
      view.inherited = 1'b0;
      view.other     = 1'b0;
    end else if (entry.inherited) begin
      view.payload = '0;
      view.other   = 1'b0;
    end
    return view;
  endfunction

  function automatic route_t route_view(route_t route);
    return route.valid ? route : '0;
  endfunction

  // A change of every item this cycle, as a lookup sees it, from the next
  // cycle on
  always_comb begin
    changed = '0;
    changed[ITEM_L0] = (entry_view(l0_d[read_table][read_key[3:2]]) !=
                        entry_view(l0_q[read_table][read_key[3:2]]));
    changed[ITEM_ROOT] = (route_view(root_d[read_table]) != route_view(root_q[read_table]));
    for (int c = 0; c < CHUNKS; c++) begin
      changed[ITEM_L1+c]  = (entry_view(l1_d[c][read_key[1:0]]) != entry_view(l1_q[c][read_key[1:0]]));
      changed[ITEM_HDR+c] = (route_view(hdr_d[c]) != route_view(hdr_q[c]));
    end
    for (int e = 0; e < ENTRIES; e++) begin
      changed[ITEM_NH+e]     = (nh_d[e] != nh_q[e]);
      changed[ITEM_GROUP+e]  = (group_d[e] != group_q[e]);
      changed[ITEM_BUCKET+e] = (bucket_d[e] != bucket_q[e]);
    end
  end

  // Reads of this cycle, following the values read
  logic [ITEMS-1:0] read_now;
  entry_t           l0_entry;
  entry_t           l1_entry;
  route_t           route_now;
  logic             route_now_valid;
  logic             starting;

  assign starting = watch_i && !active_q;
  assign l0_entry = l0_q[read_table][read_key[3:2]];
  assign l1_entry = l1_q[chunk_q][read_key[1:0]];

  always_comb begin
    read_now        = '0;
    route_now       = '0;
    route_now_valid = 1'b0;
    if (starting) begin
      read_now[ITEM_L0] = 1'b1;
    end
    if (active_q && (age_q == READ_ROOT) && root_route_q) begin
      read_now[ITEM_ROOT] = 1'b1;
    end
    if (active_q && (age_q == READ_L1) && walking_q) begin
      read_now[ITEM_L1+chunk_q]  = 1'b1;
      read_now[ITEM_HDR+chunk_q] = !l1_entry.child && l1_entry.inherited;
    end
    if (active_q && (age_q == READ_NH) && route_q) begin
      read_now[ITEM_NH+route_nh_q] = 1'b1;
    end
    if (active_q && (age_q == READ_GROUP) && ecmp_q) begin
      read_now[ITEM_GROUP+group_index_q] = 1'b1;
    end
    if (active_q && (age_q == READ_BUCKET) && bucket_q_used) begin
      read_now[ITEM_BUCKET+bucket_pick_i] = 1'b1;
    end
  end

  function automatic int unsigned item_rank(int unsigned item);
    if (item < ITEM_NH) begin
      return RANK_LEVEL;
    end else if (item < ITEM_GROUP) begin
      return RANK_NH;
    end else if (item < ITEM_BUCKET) begin
      return RANK_GROUP;
    end
    return RANK_BUCKET;
  endfunction

  // The newest change among the items read, and per rank the first change of
  // a read item after its read. Some array state of the flight holds every
  // value read exactly when the first is below the others.
  logic [AGE_W-1:0]            lo_d;
  logic [RANKS-1:0][AGE_W-1:0] hi_rank_d;

  always_comb begin
    lo_d = starting ? '0 : lo_q;
    for (int r = 0; r < RANKS; r++) begin
      hi_rank_d[r] = starting ? NEVER : hi_rank_q[r];
    end
    for (int i = 0; i < ITEMS; i++) begin
      if (read_now[i] && !starting && (last_change_q[i] > lo_d)) begin
        lo_d = last_change_q[i];
      end
      if (((used_q[i] && !starting) || read_now[i]) && changed[i] &&
          (age + 1'b1 < hi_rank_d[item_rank(i)])) begin
        hi_rank_d[item_rank(i)] = age + 1'b1;
      end
    end
  end

  always_comb begin
    hi_q = NEVER;
    for (int r = 0; r < RANKS; r++) begin
      if (hi_rank_q[r] < hi_q) begin
        hi_q = hi_rank_q[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      age_q         <= '0;
      table_q       <= '0;
      key_q         <= '0;
      last_change_q <= '0;
      used_q        <= '0;
      lo_q          <= '0;
      hi_rank_q     <= {RANKS{NEVER}};
      walking_q     <= 1'b0;
      chunk_q       <= '0;
      root_route_q  <= 1'b0;
      route_q       <= 1'b0;
      route_nh_q    <= '0;
      ecmp_q        <= 1'b0;
      group_index_q <= '0;
      bucket_q_used <= 1'b0;
    end else begin
      lo_q      <= lo_d;
      hi_rank_q <= hi_rank_d;
      for (int i = 0; i < ITEMS; i++) begin
        if (starting) begin
          last_change_q[i] <= changed[i] ? AGE_W'(1) : '0;
        end else if (active_q && changed[i]) begin
          last_change_q[i] <= age_q + 1'b1;
        end
      end
      if (starting) begin
        active_q      <= 1'b1;
        age_q         <= AGE_W'(1);
        table_q       <= watch_table_i;
        key_q         <= watch_key_i;
        used_q        <= read_now;
        walking_q     <= l0_entry.child;
        chunk_q       <= l0_entry.payload;
        root_route_q  <= !l0_entry.child && l0_entry.inherited;
        route_q       <= !l0_entry.child && !l0_entry.inherited;
        route_nh_q    <= l0_entry.payload;
        ecmp_q        <= 1'b0;
        bucket_q_used <= 1'b0;
      end else if (active_q) begin
        age_q  <= age_q + 1'b1;
        used_q <= used_q | read_now;
        if (age_q == LAST_AGE) begin
          active_q <= 1'b0;
        end
        if (read_now[ITEM_ROOT]) begin
          root_route_q <= 1'b0;
          route_q      <= root_q[table_q].valid;
          route_nh_q   <= root_q[table_q].nh;
        end
        if ((age_q == READ_L1) && walking_q) begin
          walking_q <= 1'b0;
          if (!l1_entry.child && !l1_entry.inherited) begin
            route_q    <= 1'b1;
            route_nh_q <= l1_entry.payload;
          end else if (!l1_entry.child) begin
            route_q    <= hdr_q[chunk_q].valid;
            route_nh_q <= hdr_q[chunk_q].nh;
          end
        end
        if (read_now[ITEM_NH+route_nh_q] && (age_q == READ_NH)) begin
          ecmp_q        <= nh_q[route_nh_q].ecmp;
          group_index_q <= nh_q[route_nh_q].group;
        end
        if ((age_q == READ_GROUP) && ecmp_q) begin
          bucket_q_used <= group_q[group_index_q].usable;
        end
      end
    end
  end

  logic snapshot_ok;

  assign snapshot_ok = !active_q || (lo_q < hi_q);

  // ===========================================================================
  // Write discipline
  // ===========================================================================

  logic bank_ok;
  logic order_ok;
  logic rule7_ok;
  logic chunk_ok;
  logic env_ok;

  // A lookup owns the bank it reads, so no write meets its read
  always_comb begin
    bank_ok = 1'b1;
    if (starting && l0_we_i && (l0_table_i == watch_table_i)) begin
      bank_ok = 1'b0;
    end
    if (active_q && (age_q == READ_L1) && walking_q &&
        ((l1_we_i && (l1_chunk_i == chunk_q)) || (hdr_we_i && (hdr_chunk_i == chunk_q)))) begin
      bank_ok = 1'b0;
    end
    if (active_q && (age_q == READ_NH) && nh_we_i && (nh_index_i == route_nh_q)) begin
      bank_ok = 1'b0;
    end
    if (active_q && (age_q == READ_GROUP) && group_we_i && (group_index_i == group_index_q)) begin
      bank_ok = 1'b0;
    end
    if (active_q && (age_q == READ_BUCKET) && bucket_we_i && (bucket_index_i == bucket_pick_i)) begin
      bank_ok = 1'b0;
    end
  end

  // LIVE writes come in command order, a command's LIVE writes go to one
  // rank, and a command that writes a root header writes no level-16 entry
  always_comb begin
    order_ok = 1'b1;
    if (live_any) begin
      order_ok = ($countones(live_rank) == 1);
      if (cmd_started_q && !new_cmd_i) begin
        order_ok &= (live_rank == cmd_rank_q);
        order_ok &= !(cmd_root_q && l0_we_i) && !(cmd_l0_q && root_we_i);
      end
      order_ok &= !(root_we_i && l0_we_i);
    end
  end

  // Ordering rule 7
  always_comb begin
    rule7_ok = 1'b1;
    for (int r = 1; r < RANKS; r++) begin
      for (int lower = 0; lower < r; lower++) begin
        if (live_rank[r] && (rank_age_q[lower] < DRAIN)) begin
          rule7_ok = 1'b0;
        end
      end
    end
  end

  // FRESH and cleaning writes go to chunks that no lookup can reach, LIVE
  // writes to linked chunks. Only an owned chunk is linked, and an unlinked
  // chunk is released after its drain.
  always_comb begin
    chunk_ok = 1'b1;
    for (int c = 0; c < CHUNKS; c++) begin
      if (l1_we_i && (l1_chunk_i == 2'(c))) begin
        if (l1_live_i) begin
          chunk_ok &= (state_q[c] == CHUNK_LINKED) && !unlink[c];
        end else begin
          chunk_ok &= (state_q[c] == CHUNK_FREE) || (state_q[c] == CHUNK_OWNED);
        end
      end
      if (hdr_we_i && (hdr_chunk_i == 2'(c))) begin
        if (hdr_live_i) begin
          chunk_ok &= (state_q[c] == CHUNK_LINKED) && !unlink[c];
        end else begin
          chunk_ok &= (state_q[c] == CHUNK_FREE) || (state_q[c] == CHUNK_OWNED);
        end
      end
      if (link[c]) begin
        chunk_ok &= (state_q[c] == CHUNK_OWNED) && !unlink[c];
        chunk_ok &= (parents_d[c] == 5'd1);
      end
      if (alloc_chunk_i == 2'(c)) begin
        if (pop_i) begin
          chunk_ok &= (state_q[c] == CHUNK_FREE) && !link[c];
        end
        if (free_i) begin
          chunk_ok &= !pop_i && !link[c] && !unlink[c] &&
                      ((state_q[c] == CHUNK_OWNED) ||
                       ((state_q[c] == CHUNK_DRAIN) && (drain_age_q[c] == DRAIN)));
        end
      end
    end
  end

  assign env_ok = bank_ok && order_ok && rule7_ok && chunk_ok;

  // ===========================================================================
  // Model invariants
  // ===========================================================================

  // A linked chunk has exactly one parent lane, any other none
  logic links_ok;

  always_comb begin
    links_ok = 1'b1;
    for (int c = 0; c < CHUNKS; c++) begin
      links_ok &= (parents[c] == ((state_q[c] == CHUNK_LINKED) ? 5'd1 : 5'd0));
      links_ok &= (drain_age_q[c] <= DRAIN) && ((state_q[c] != CHUNK_DRAIN) || (drain_age_q[c] != '0));
    end
  end

  // ===========================================================================
  // Lookup invariants
  // ===========================================================================

  // A change that ends the agreement of a level value leaves the walked
  // chunk draining and untouched, or holds back every later rank for the
  // drain time. These keep the induction short.
  localparam logic [AGE_W-1:0] READ_AGE[RANKS] = '{READ_L1, READ_NH, READ_GROUP, READ_BUCKET};

  logic track_ok;

  always_comb begin
    logic [AGE_W-1:0] hi0;
    hi0      = hi_rank_q[RANK_LEVEL];
    track_ok = 1'b1;
    if (active_q) begin
      track_ok &= (age_q != '0) && (age_q <= LAST_AGE) && (lo_q <= age_q) && used_q[ITEM_L0];
      track_ok &= !used_q[ITEM_ROOT] || (age_q > READ_ROOT);
      for (int i = 0; i < ITEMS; i++) begin
        track_ok &= (last_change_q[i] <= age_q);
        if (i > ITEM_ROOT) begin
          track_ok &= !used_q[i] || (age_q > READ_AGE[item_rank(i)]);
        end
        if ((i >= ITEM_L1) && (i < ITEM_NH)) begin
          track_ok &= !used_q[i] || ((i == ITEM_L1 + chunk_q) || (i == ITEM_HDR + chunk_q));
        end
      end
      for (int r = 0; r < RANKS; r++) begin
        track_ok &= (hi_rank_q[r] == NEVER) ||
                    ((hi_rank_q[r] <= age_q) && (hi_rank_q[r] >= AGE_W'(2)) &&
                     ((r == RANK_LEVEL) || (hi_rank_q[r] > READ_AGE[r])));
        if (hi_rank_q[r] <= age_q) begin
          track_ok &= (rank_age_q[r] <= age_q - hi_rank_q[r] + 1'b1);
          for (int i = 0; i < ITEMS; i++) begin
            if (item_rank(i) > r) begin
              track_ok &= (last_change_q[i] < hi_rank_q[r]);
            end
          end
        end
      end
      if (walking_q) begin
        track_ok &= (age_q <= READ_L1) && !root_route_q && !route_q;
        if (hi0 > age_q) begin
          track_ok &= points_to(l0_q[table_q][key_q[3:2]], chunk_q);
        end else begin
          track_ok &= (state_q[chunk_q] == CHUNK_DRAIN) && (drain_age_q[chunk_q] <= age_q) &&
                      (last_change_q[ITEM_L1+chunk_q] < hi0) && (last_change_q[ITEM_HDR+chunk_q] < hi0);
        end
      end
      if (root_route_q) begin
        track_ok &= (age_q <= READ_ROOT) && !route_q && !used_q[ITEM_ROOT];
        if (hi0 <= age_q) begin
          track_ok &= (last_change_q[ITEM_ROOT] < hi0);
        end
      end
      if (used_q[ITEM_L1+chunk_q] || used_q[ITEM_HDR+chunk_q]) begin
        track_ok &= (state_q[chunk_q] == CHUNK_LINKED) ||
                    ((state_q[chunk_q] == CHUNK_DRAIN) && (drain_age_q[chunk_q] <= age_q));
      end
    end
  end

  // ===========================================================================
  // Proof properties
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (env_ok);
  end

  always_comb begin
    if (rst_ni) begin
      p_snapshot : assert (snapshot_ok);
      p_links : assert (links_ok);
      p_track : assert (track_ok);

      c_snapshot_nh : cover (active_q && (age_q == LAST_AGE) && (lo_q > READ_L1));
      c_snapshot_unlink : cover (active_q && (age_q == LAST_AGE) && (hi_q <= READ_L1) && (lo_q != '0));
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_env : assume property (@(posedge clk_i) disable iff (!rst_ni) env_ok);

  `HF_ASSERT(s_snapshot, snapshot_ok)
  `HF_ASSERT(s_links, links_ok)
  `HF_ASSERT(s_track, track_ok)
`endif

endmodule
