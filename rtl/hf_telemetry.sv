// =============================================================================
// hf_telemetry.sv : per-table occupancy, churn and pool figures
// =============================================================================

`include "hf_assert.svh"

module hf_telemetry
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Completions
    input logic        cpl_push_i,
    input hf_cpl_t     cpl_i,
    input hf_tel_rec_t rec_i,

    // Chunk pools
    input logic [NUM_LEVELS-1:0][POOL_COUNT_W-1:0] pool_free_i,
    input logic [NUM_LEVELS-1:0][POOL_COUNT_W-1:0] pool_awaiting_i,
    input logic [NUM_LEVELS-1:0][POOL_COUNT_W-1:0] pool_retired_i,

    // Register block
    input  logic                  clear_i,
    input  logic                  snapshot_i,
    input  logic [          15:0] interval_i,
    input  logic                  interval_write_i,
    input  logic [CSR_ADDR_W-3:0] rd_index_i,
    output logic [CSR_DATA_W-1:0] rd_data_o,
    output logic                  rd_mapped_o,
    input  logic [CSR_ADDR_W-3:0] wr_index_i,
    output logic                  wr_mapped_o,
    output logic [     TEL_W-1:0] cmd_done_o,
    output logic [     TEL_W-1:0] cmd_failed_o,

    // Sequencer
    output logic [TEL_W-1:0] cycle_o,

    // Block identity
    output logic                                                    idle_o,
    output logic [NUM_TABLES-1:0][NUM_LEVELS-1:0][POOL_COUNT_W-1:0] held_o
);

  localparam int unsigned INDEX_W = CSR_ADDR_W - 2;
  localparam int unsigned LOW_W = 8;

  // Figures of a table window, block window and level window, in word order
  localparam int unsigned TABLE_COUNTS = TEL_CHUNKS_L24 / 4;
  localparam int unsigned F_ROUTES = TEL_ROUTES / 4;
  localparam int unsigned F_ADDS = TEL_ADDS / 4;
  localparam int unsigned F_DELETES = TEL_DELETES / 4;
  localparam int unsigned F_MODIFIES = TEL_MODIFIES / 4;
  localparam int unsigned F_FAILED = TEL_FAILED / 4;
  localparam int unsigned F_ENTRY_WRITES = TEL_ENTRY_WRITES / 4;
  localparam int unsigned F_HEADER_WRITES = TEL_HEADER_WRITES / 4;
  localparam int unsigned F_LATENCY_MAX = TEL_LATENCY_MAX / 4;
  localparam int unsigned F_CHURN_LAST = TEL_CHURN_LAST / 4;
  localparam int unsigned F_CHURN_MAX = TEL_CHURN_MAX / 4;

  localparam int unsigned BLOCK_COUNTS = TEL_BUCKET_WRITES / 4 + 1;
  localparam int unsigned F_CMD_DONE = TEL_CMD_DONE / 4;
  localparam int unsigned F_CMD_FAILED = TEL_CMD_FAILED / 4;
  localparam int unsigned F_NH_WRITES = TEL_NH_WRITES / 4;
  localparam int unsigned F_GROUP_WRITES = TEL_GROUP_WRITES / 4;
  localparam int unsigned F_BUCKET_WRITES = TEL_BUCKET_WRITES / 4;

  localparam int unsigned POOL_FIGURES = TEL_LEVEL_STRIDE / 4;
  localparam int unsigned F_FREE = TEL_FREE / 4;
  localparam int unsigned F_AWAITING = TEL_AWAITING / 4;
  localparam int unsigned F_RETIRED = TEL_RETIRED / 4;
  localparam int unsigned F_LOW_WATER = TEL_LOW_WATER / 4;

  // Read page, as 16 groups of 16 words over the low eight index bits
  localparam int unsigned WORD_SEL_W = 4;
  localparam int unsigned GROUPS = 16;
  localparam int unsigned GROUP_WORDS = 16;
  localparam int unsigned PAGE_SEL_W = 2 * WORD_SEL_W;

  localparam int unsigned PRESCALE_W = $clog2(CHURN_STEP);

  typedef logic [TEL_W-1:0] count_t;
  typedef logic [POOL_COUNT_W-1:0] pool_count_t;
  typedef logic [INDEX_W-1:0] index_t;

  function automatic int unsigned table_word(int unsigned tbl, int unsigned offset);
    return (int'(CSR_TEL_TABLE0) + tbl * TEL_TABLE_STRIDE + offset) / 4;
  endfunction

  function automatic int unsigned block_word(int unsigned offset);
    return (int'(CSR_TEL_BLOCK) + offset) / 4;
  endfunction

  function automatic int unsigned level_word(int unsigned level, int unsigned offset);
    return (int'(CSR_TEL_LEVEL0) + (level - 1) * TEL_LEVEL_STRIDE + offset) / 4;
  endfunction

  // Write counts are added to the low half, whose carry selects the high
  // half or its increment, formed from the register alone
  function automatic count_t add_writes(count_t value, logic [TEL_WRITES_W-1:0] writes);
    logic [TEL_WRITES_W:0] low;
    logic [TEL_W-TEL_WRITES_W-1:0] high;
    low  = {1'b0, value[TEL_WRITES_W-1:0]} + {1'b0, writes};
    high = value[TEL_W-1:TEL_WRITES_W];
    if (low[TEL_WRITES_W]) begin
      high = high + 1'b1;
    end
    return {high, low[TEL_WRITES_W-1:0]};
  endfunction

  // ===========================================================================
  // Cycle count
  // ===========================================================================

  count_t cycle;

  hf_event_counter #(
      .WIDTH   (TEL_W),
      .LOW_W   (LOW_W),
      .SATURATE(1'b0)
  ) u_cycle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .inc_i  (1'b1),
      .value_o(cycle)
  );

  assign cycle_o = cycle;

  // ===========================================================================
  // Completion decode
  // ===========================================================================

  logic                         route_op;
  logic                         known_op;
  logic                         status_ok;
  logic        [NUM_TABLES-1:0] table_hit;
  hf_cmd_sum_t                  summary;
  count_t                       latency;

  assign route_op = (cpl_i.opcode == OP_ADD) || (cpl_i.opcode == OP_DELETE) ||
      (cpl_i.opcode == OP_MODIFY);
  assign known_op = (cpl_i.opcode >= OP_ADD) && (cpl_i.opcode <= OP_BARRIER);
  assign status_ok = (cpl_i.status == ST_OK);
  assign summary = rec_i.summary;
  // The latency subtract is split at its middle, with both high results
  // formed beside the low half's borrow, so no borrow runs the whole width
  localparam int unsigned HALF_W = TEL_W / 2;

  logic [  HALF_W:0] latency_low;
  logic [HALF_W-1:0] latency_high_borrow;
  logic [HALF_W-1:0] latency_high;

  assign latency_low = {1'b0, cycle[HALF_W-1:0]} - {1'b0, rec_i.stamp[HALF_W-1:0]};
  assign latency_high_borrow = cycle[TEL_W-1:HALF_W] + ~rec_i.stamp[TEL_W-1:HALF_W];
  assign latency_high = cycle[TEL_W-1:HALF_W] - rec_i.stamp[TEL_W-1:HALF_W];
  assign latency = rec_i.stamp_over ? '1 :
      {latency_low[HALF_W] ? latency_high_borrow : latency_high, latency_low[HALF_W-1:0]};

  always_comb begin
    for (int unsigned t = 0; t < NUM_TABLES; t++) begin
      table_hit[t] = cpl_push_i && (summary.tbl == TABLE_W'(t));
    end
  end

  // Registered at the edge that puts the record into the completion FIFO
  logic                      done_q;
  logic                      failed_q;
  logic                      nh_q;
  logic                      group_q;
  logic                      bucket_q;
  logic   [  NUM_TABLES-1:0] add_q;
  logic   [  NUM_TABLES-1:0] delete_q;
  logic   [  NUM_TABLES-1:0] modify_q;
  logic   [  NUM_TABLES-1:0] route_q;
  logic   [  NUM_TABLES-1:0] fail_q;
  logic   [TEL_WRITES_W-1:0] entry_writes_q;
  logic   [TEL_WRITES_W-1:0] header_writes_q;
  logic   [  NUM_LEVELS-1:0] popped_q;
  logic   [  NUM_LEVELS-1:0] unlinked_q;
  count_t                    latency_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q          <= 1'b0;
      failed_q        <= 1'b0;
      nh_q            <= 1'b0;
      group_q         <= 1'b0;
      bucket_q        <= 1'b0;
      add_q           <= '0;
      delete_q        <= '0;
      modify_q        <= '0;
      route_q         <= '0;
      fail_q          <= '0;
      entry_writes_q  <= '0;
      header_writes_q <= '0;
      popped_q        <= '0;
      unlinked_q      <= '0;
      latency_q       <= '0;
    end else begin
      done_q   <= cpl_push_i;
      failed_q <= cpl_push_i && !status_ok;
      nh_q     <= cpl_push_i && status_ok && (cpl_i.opcode == OP_NH_WRITE);
      group_q  <= cpl_push_i && status_ok && (cpl_i.opcode == OP_GROUP_WRITE);
      bucket_q <= cpl_push_i && status_ok && (cpl_i.opcode == OP_BUCKET_WRITE);
      for (int unsigned t = 0; t < NUM_TABLES; t++) begin
        add_q[t]    <= table_hit[t] && status_ok && (cpl_i.opcode == OP_ADD);
        delete_q[t] <= table_hit[t] && status_ok && (cpl_i.opcode == OP_DELETE);
        modify_q[t] <= table_hit[t] && status_ok && (cpl_i.opcode == OP_MODIFY);
        route_q[t]  <= table_hit[t] && status_ok && route_op;
        fail_q[t]   <= table_hit[t] && !status_ok && (route_op || !known_op);
      end
      if (cpl_push_i) begin
        entry_writes_q  <= rec_i.entry_writes;
        header_writes_q <= rec_i.header_writes;
        popped_q        <= summary.popped;
        unlinked_q      <= summary.unlinked;
        latency_q       <= latency;
      end
    end
  end

  // Only the sequence fields of the record are counted
  logic unused_ok;
  assign unused_ok = ^{cpl_i.tag, cpl_i.data, cpl_i.rsvd};

  assign idle_o = !cpl_push_i && !done_q;

  // ===========================================================================
  // Churn interval timer
  // ===========================================================================

  // The interval ends at the edge after churn_end_q is set. The flag and the
  // step compare are registered a cycle ahead, which the prescaler allows
  // because the step count changes at most once in CHURN_STEP cycles.
  logic [PRESCALE_W-1:0] prescale_q;
  logic [          15:0] step_q;
  logic                  step_last_q;
  logic                  churn_end_q;
  logic                  churn_stop;

  assign churn_stop = (interval_i == '0) && !interval_write_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q  <= '0;
      step_q      <= '0;
      step_last_q <= 1'b0;
      churn_end_q <= 1'b0;
    end else begin
      step_last_q <= (step_q == interval_i - 1'b1);
      if (interval_write_i) begin
        prescale_q  <= '0;
        step_q      <= '0;
        churn_end_q <= 1'b0;
      end else begin
        prescale_q  <= prescale_q + 1'b1;
        churn_end_q <= (prescale_q == PRESCALE_W'(CHURN_STEP - 2)) && step_last_q && !churn_stop;
        if (churn_end_q) begin
          step_q <= '0;
        end else if (&prescale_q) begin
          step_q <= step_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Table figures
  // ===========================================================================

  count_t      [NUM_TABLES-1:0][TABLE_COUNTS-1:0] table_live;
  count_t      [NUM_TABLES-1:0][      F_FAILED:0] event_count;
  count_t      [NUM_TABLES-1:0]                   running;
  count_t      [NUM_TABLES-1:0]                   entry_count_q;
  count_t      [NUM_TABLES-1:0]                   header_count_q;
  count_t      [NUM_TABLES-1:0]                   latency_max_q;
  count_t      [NUM_TABLES-1:0]                   churn_last_q;
  count_t      [NUM_TABLES-1:0]                   churn_max_q;
  logic        [NUM_TABLES-1:0]                   above_q;
  pool_count_t [NUM_TABLES-1:0][  NUM_LEVELS-1:0] held_q;

  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_table

    // ROUTES counts up and down in two halves. The high half steps on flags
    // that say the low half will wrap, formed a cycle ahead from the low
    // half alone, so the value is exact in every cycle and no adder spans
    // the whole width.
    logic [TEL_W/2-1:0] routes_low_q;
    logic [TEL_W/2-1:0] routes_high_q;
    logic               routes_ones_q;
    logic               routes_zero_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        routes_low_q  <= '0;
        routes_high_q <= '0;
        routes_ones_q <= 1'b0;
        routes_zero_q <= 1'b1;
      end else if (add_q[t]) begin
        routes_low_q  <= routes_low_q + 1'b1;
        routes_ones_q <= (routes_low_q == {{(TEL_W / 2 - 1) {1'b1}}, 1'b0});
        routes_zero_q <= (routes_low_q == '1);
        if (routes_ones_q) begin
          routes_high_q <= routes_high_q + 1'b1;
        end
      end else if (delete_q[t]) begin
        routes_low_q  <= routes_low_q - 1'b1;
        routes_ones_q <= (routes_low_q == '0);
        routes_zero_q <= (routes_low_q == (TEL_W / 2)'(1));
        if (routes_zero_q) begin
          routes_high_q <= routes_high_q - 1'b1;
        end
      end
    end

    assign event_count[t][F_ROUTES] = {routes_high_q, routes_low_q};

    `HF_ASSERT(a_routes_ones, routes_ones_q == (&routes_low_q))
    `HF_ASSERT(a_routes_zero, routes_zero_q == (routes_low_q == '0))

    // Event counts, in the order of their words
    logic [F_FAILED:F_ADDS] event_step;

    assign event_step[F_ADDS]     = add_q[t];
    assign event_step[F_DELETES]  = delete_q[t];
    assign event_step[F_MODIFIES] = modify_q[t];
    assign event_step[F_FAILED]   = fail_q[t];

    for (genvar f = F_ADDS; f <= F_FAILED; f++) begin : g_event
      hf_event_counter #(
          .WIDTH   (TEL_W),
          .LOW_W   (LOW_W),
          .SATURATE(1'b0)
      ) u_count (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .clear_i(clear_i),
          .inc_i  (event_step[f]),
          .value_o(event_count[t][f])
      );
    end

    // A route change at the edge that ends an interval, restarts the timer
    // or clears counts in the next interval
    logic running_clear;
    logic running_step;
    logic max_zero;
    logic max_zero_next;

    assign running_clear = clear_i || interval_write_i || churn_end_q || churn_stop;
    assign running_step  = route_q[t] && !churn_stop;

    hf_event_counter #(
        .WIDTH   (TEL_W),
        .LOW_W   (LOW_W),
        .SATURATE(1'b0)
    ) u_running (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(running_clear),
        .inc_i  (running_step),
        .value_o(running[t])
    );

    // Whether the running count is above CHURN_MAX, kept step by step so
    // that the end of an interval needs no wide compare. The count rises by
    // one at most, so it passes the maximum only from equality.
    assign max_zero = (churn_max_q[t] == '0);
    assign max_zero_next = clear_i || (churn_end_q ? (!above_q[t] && max_zero) : max_zero);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        above_q[t] <= 1'b0;
      end else if (running_clear) begin
        above_q[t] <= running_step && max_zero_next;
      end else if (running_step && (running[t] == churn_max_q[t])) begin
        above_q[t] <= 1'b1;
      end
    end

  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_count_q  <= '0;
      header_count_q <= '0;
      latency_max_q  <= '0;
      churn_last_q   <= '0;
      churn_max_q    <= '0;
      held_q         <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TABLES; t++) begin

        // Write counts and the latency maximum
        if (clear_i) begin
          entry_count_q[t]  <= route_q[t] ? count_t'(entry_writes_q) : '0;
          header_count_q[t] <= route_q[t] ? count_t'(header_writes_q) : '0;
          latency_max_q[t]  <= route_q[t] ? latency_q : '0;
        end else if (route_q[t]) begin
          entry_count_q[t]  <= add_writes(entry_count_q[t], entry_writes_q);
          header_count_q[t] <= add_writes(header_count_q[t], header_writes_q);
          if (latency_q > latency_max_q[t]) begin
            latency_max_q[t] <= latency_q;
          end
        end

        // Interval figures
        if (clear_i) begin
          churn_last_q[t] <= '0;
          churn_max_q[t]  <= '0;
        end else if (churn_end_q) begin
          churn_last_q[t] <= running[t];
          if (above_q[t]) begin
            churn_max_q[t] <= running[t];
          end
        end

        // Chunks held, one level-16 slot left at zero
        for (int unsigned l = 1; l < NUM_LEVELS; l++) begin
          if (route_q[t] && popped_q[l] && !unlinked_q[l]) begin
            held_q[t][l] <= held_q[t][l] + 1'b1;
          end else if (route_q[t] && unlinked_q[l] && !popped_q[l]) begin
            held_q[t][l] <= held_q[t][l] - 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NUM_TABLES; t++) begin
      for (int unsigned f = 0; f <= F_FAILED; f++) begin
        table_live[t][f] = event_count[t][f];
      end
      table_live[t][F_ENTRY_WRITES]  = entry_count_q[t];
      table_live[t][F_HEADER_WRITES] = header_count_q[t];
      table_live[t][F_LATENCY_MAX]   = latency_max_q[t];
      table_live[t][F_CHURN_LAST]    = churn_last_q[t];
      table_live[t][F_CHURN_MAX]     = churn_max_q[t];
    end
  end

  assign held_o = held_q;

  // ===========================================================================
  // Block figures
  // ===========================================================================

  count_t [BLOCK_COUNTS-1:0] block_live;

  logic   [BLOCK_COUNTS-1:0] block_step;

  assign block_step[F_CMD_DONE]      = done_q;
  assign block_step[F_CMD_FAILED]    = failed_q;
  assign block_step[F_NH_WRITES]     = nh_q;
  assign block_step[F_GROUP_WRITES]  = group_q;
  assign block_step[F_BUCKET_WRITES] = bucket_q;

  for (genvar f = 0; f < BLOCK_COUNTS; f++) begin : g_block
    hf_event_counter #(
        .WIDTH   (TEL_W),
        .LOW_W   (LOW_W),
        .SATURATE(1'b0)
    ) u_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i),
        .inc_i  (block_step[f]),
        .value_o(block_live[f])
    );
  end

  assign cmd_done_o   = block_live[F_CMD_DONE];
  assign cmd_failed_o = block_live[F_CMD_FAILED];

  // ===========================================================================
  // Pool figures
  // ===========================================================================

  // Pool counts are sampled one cycle late, and LOW_WATER follows the same
  // samples, so a snapshot never shows it above FREE. It holds the pool size
  // until initialization ends, also through a clear, because the free lists
  // are still being built.
  pool_count_t [NUM_LEVELS-1:0][POOL_FIGURES-1:0] pool_live;
  pool_count_t [NUM_LEVELS-1:0]                   free_q;
  pool_count_t [NUM_LEVELS-1:0]                   awaiting_q;
  pool_count_t [NUM_LEVELS-1:0]                   retired_q;
  pool_count_t [NUM_LEVELS-1:0]                   low_water_q;
  logic                                           init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b0;
      for (int unsigned l = 0; l < NUM_LEVELS; l++) begin
        free_q[l]      <= '0;
        awaiting_q[l]  <= '0;
        retired_q[l]   <= '0;
        low_water_q[l] <= POOL_COUNT_W'(pool_chunks(l));
      end
    end else begin
      init_q <= init_done_i;
      for (int unsigned l = 1; l < NUM_LEVELS; l++) begin
        free_q[l]     <= pool_free_i[l];
        awaiting_q[l] <= pool_awaiting_i[l];
        retired_q[l]  <= pool_retired_i[l];
        if (init_done_i && (clear_i || pool_free_i[l] < low_water_q[l])) begin
          low_water_q[l] <= pool_free_i[l];
        end
      end
    end
  end

  always_comb begin
    pool_live = '0;
    for (int unsigned l = 1; l < NUM_LEVELS; l++) begin
      pool_live[l][F_FREE]      = free_q[l];
      pool_live[l][F_AWAITING]  = awaiting_q[l];
      pool_live[l][F_RETIRED]   = retired_q[l];
      pool_live[l][F_LOW_WATER] = low_water_q[l];
    end
  end

  // Level 16 has no pool
  logic unused_pool;
  assign unused_pool = ^{pool_free_i[0], pool_awaiting_i[0], pool_retired_i[0], free_q[0],
                         awaiting_q[0], retired_q[0], low_water_q[0]};

  // ===========================================================================
  // Shadows
  // ===========================================================================

  count_t      [  NUM_TABLES-1:0][TABLE_COUNTS-1:0] table_shadow_q;
  pool_count_t [  NUM_TABLES-1:0][  NUM_LEVELS-1:0] held_shadow_q;
  count_t      [BLOCK_COUNTS-1:0]                   block_shadow_q;
  pool_count_t [  NUM_LEVELS-1:0][POOL_FIGURES-1:0] pool_shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_shadow_q <= '0;
      held_shadow_q  <= '0;
      block_shadow_q <= '0;
      pool_shadow_q  <= '0;
    end else if (snapshot_i) begin
      table_shadow_q <= table_live;
      block_shadow_q <= block_live;
      for (int unsigned l = 1; l < NUM_LEVELS; l++) begin
        pool_shadow_q[l] <= pool_live[l];
        for (int unsigned t = 0; t < NUM_TABLES; t++) begin
          held_shadow_q[t][l] <= held_q[t][l];
        end
      end
    end
  end

  // ===========================================================================
  // Read page
  // ===========================================================================

  logic [GROUPS-1:0][GROUP_WORDS-1:0][CSR_DATA_W-1:0] page_word;
  logic [GROUPS-1:0][GROUP_WORDS-1:0]                 page_mapped;

  // Word placement, from the window offsets
  always_comb begin
    int unsigned word;
    page_word   = '0;
    page_mapped = '0;
    for (int unsigned t = 0; t < NUM_TABLES; t++) begin
      for (int unsigned f = 0; f < TABLE_COUNTS; f++) begin
        word = table_word(t, 4 * f);
        page_word[word/GROUP_WORDS][word%GROUP_WORDS] = table_shadow_q[t][f];
        page_mapped[word/GROUP_WORDS][word%GROUP_WORDS] = 1'b1;
      end
      for (int unsigned l = 1; l < NUM_LEVELS; l++) begin
        word = table_word(t, TEL_CHUNKS_L24 + 4 * (l - 1));
        page_word[word/GROUP_WORDS][word%GROUP_WORDS] = CSR_DATA_W'(held_shadow_q[t][l]);
        page_mapped[word/GROUP_WORDS][word%GROUP_WORDS] = 1'b1;
      end
    end
    for (int unsigned f = 0; f < BLOCK_COUNTS; f++) begin
      word = block_word(4 * f);
      page_word[word/GROUP_WORDS][word%GROUP_WORDS] = block_shadow_q[f];
      page_mapped[word/GROUP_WORDS][word%GROUP_WORDS] = 1'b1;
    end
    for (int unsigned l = 1; l < NUM_LEVELS; l++) begin
      for (int unsigned f = 0; f < POOL_FIGURES; f++) begin
        word = level_word(l, 4 * f);
        page_word[word/GROUP_WORDS][word%GROUP_WORDS] = CSR_DATA_W'(pool_shadow_q[l][f]);
        page_mapped[word/GROUP_WORDS][word%GROUP_WORDS] = 1'b1;
      end
    end
  end

  // Two balanced stages of 16 inputs, word within group then group, because
  // the read address arrives late from the register port
  logic [GROUPS-1:0][CSR_DATA_W-1:0] group_data;
  logic [GROUPS-1:0]                 group_mapped;
  logic [GROUPS-1:0]                 group_wr_mapped;
  logic                              rd_in_page;
  logic                              wr_in_page;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_data[g]      = page_word[g][rd_index_i[WORD_SEL_W-1:0]];
      group_mapped[g]    = page_mapped[g][rd_index_i[WORD_SEL_W-1:0]];
      group_wr_mapped[g] = page_mapped[g][wr_index_i[WORD_SEL_W-1:0]];
    end
  end

  assign rd_in_page  = (rd_index_i[INDEX_W-1:PAGE_SEL_W] == '0);
  assign wr_in_page  = (wr_index_i[INDEX_W-1:PAGE_SEL_W] == '0);
  assign rd_data_o   = rd_in_page ? group_data[rd_index_i[PAGE_SEL_W-1:WORD_SEL_W]] : '0;
  assign rd_mapped_o = rd_in_page && group_mapped[rd_index_i[PAGE_SEL_W-1:WORD_SEL_W]];
  assign wr_mapped_o = wr_in_page && group_wr_mapped[wr_index_i[PAGE_SEL_W-1:WORD_SEL_W]];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_page_fits, level_word(NUM_LEVELS - 1, TEL_LOW_WATER) < GROUPS * GROUP_WORDS)
  `HF_ASSERT_STATIC(a_page_above_registers, table_word(0, 0) > int'(CSR_CHURN_INTERVAL) / 4)
  `HF_ASSERT_STATIC(a_table_window, table_word(0, TEL_CHUNKS_L24 + 4 * (NUM_LEVELS - 2)
                    ) < table_word(1, 0))

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // Record and pipeline
  `HF_ASSERT(a_no_level16_pop, cpl_push_i |-> !summary.popped[0] && !summary.unlinked[0])
  `HF_ASSERT(a_one_table, $onehot0(add_q | delete_q | modify_q | fail_q))
  `HF_ASSERT(a_route_class, route_q == (add_q | delete_q | modify_q))
  `HF_ASSERT(a_class_done, |{route_q, fail_q, nh_q, group_q, bucket_q} |-> done_q)
  `HF_ASSERT(a_fail_failed, |fail_q |-> failed_q)
  `HF_ASSERT(a_cmd_done_step, done_q && !clear_i |=> cmd_done_o == $past(cmd_done_o) + 1'b1)
  `HF_ASSERT(a_cmd_done_hold, !done_q && !clear_i |=> $stable(cmd_done_o))
  `HF_ASSERT(a_cycle_step, $past(rst_ni) |=> cycle_o == $past(cycle_o) + 1'b1)

  // Chunks held never pass zero or the pool size
  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_table_check
    for (genvar l = 1; l < NUM_LEVELS; l++) begin : g_level_check
      `HF_ASSERT(a_held_floor, route_q[t] && unlinked_q[l] && !popped_q[l] |-> held_q[t][l] != '0)
      `HF_ASSERT(a_held_ceiling, held_q[t][l] <= POOL_COUNT_W'(pool_chunks(l)))
    end
    `HF_ASSERT(a_held_level16, held_q[t][0] == '0)
    `HF_ASSERT(a_above_exact, above_q[t] == (running[t] > churn_max_q[t]))
  end

  // Pool figures
  for (genvar l = 1; l < NUM_LEVELS; l++) begin : g_pool_check
    `HF_ASSERT(a_low_water_ceiling, low_water_q[l] <= POOL_COUNT_W'(pool_chunks(l)))
    `HF_ASSERT(a_low_water_floor, init_q && !clear_i |=> low_water_q[l] <= $past(low_water_q[l]))
  end

  // Churn timer
  `HF_ASSERT(a_churn_end, churn_end_q |-> &prescale_q && step_q == interval_i - 1'b1)
  `HF_ASSERT(a_churn_stopped, churn_stop |-> !churn_end_q)

  // Snapshot
  `HF_ASSERT(a_snapshot_block, snapshot_i |=> block_shadow_q == $past(block_live))
  `HF_ASSERT(a_snapshot_table, snapshot_i |=> table_shadow_q == $past(table_live))
  `HF_ASSERT(a_shadow_hold, !snapshot_i |=> $stable({table_shadow_q, held_shadow_q, block_shadow_q,
                                                     pool_shadow_q}))
  `HF_ASSERT(a_unmapped_zero, !rd_mapped_o |-> rd_data_o == '0)

  `HF_ASSERT_KNOWN(a_rd_data_known, rd_data_o)
  `HF_ASSERT_KNOWN(a_rd_mapped_known, rd_mapped_o)
  `HF_ASSERT_KNOWN(a_wr_mapped_known, wr_mapped_o)
  `HF_ASSERT_KNOWN(a_idle_known, idle_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
