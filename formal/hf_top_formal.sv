// =============================================================================
// hf_top_formal.sv : whole block against small reference tables
// =============================================================================

`include "hf_assert.svh"

module hf_top_formal
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookups
    input logic               lookup_valid_i,
    input logic [TABLE_W-1:0] lookup_table_i,
    input logic [  KEY_W-1:0] lookup_key_i,
    input logic [ HASH_W-1:0] lookup_hash_i,
    input logic [  TAG_W-1:0] lookup_tag_i,

    // Command window, one beat per burst
    input  logic              cmd_awvalid_i,
    input  logic              cmd_wvalid_i,
    input  logic [BEAT_W-1:0] cmd_wdata_i,
    output logic              cmd_awready_o,
    output logic              cmd_wready_o,

    // Register reads, which pop completions at CPL_HI
    input  logic                  csr_arvalid_i,
    input  logic [CSR_ADDR_W-1:0] csr_araddr_i,
    output logic                  csr_arready_o,

    // Watched table and key, fixed for a run, and the lookup picked
    input logic               watch_i,
    input logic [TABLE_W-1:0] watch_table_i,
    input logic [  KEY_W-1:0] watch_key_i,

    output logic              result_valid_o,
    output logic [       1:0] result_action_o,
    output logic [ ADJ_W-1:0] result_adj_o,
    output logic [RLEN_W-1:0] result_length_o
);

  localparam int unsigned LEVEL = 1;
  localparam int unsigned POOL = pool_chunks(LEVEL);
  localparam int unsigned ID_W = $clog2(POOL);
  localparam int unsigned QUEUE = 8;
  localparam int unsigned QPTR_W = $clog2(QUEUE);
  localparam int unsigned COUNT_W = QPTR_W + 1;
  localparam int unsigned AGE_W = 6;
  localparam int unsigned NH_SEL_W = $clog2(NUM_NH);
  localparam int unsigned GROUP_SEL_W = $clog2(NUM_GROUPS);
  localparam int unsigned BUCKET_SEL_W = $clog2(NUM_BUCKETS);
  localparam int unsigned VERSIONS = 8;

  typedef enum logic [1:0] {
    CHUNK_FREE,
    CHUNK_OWNED,
    CHUNK_RECLAIM,
    CHUNK_CLEAN
  } chunk_state_e;

  typedef struct packed {
    logic [SWTAG_W-1:0]       tag;
    logic [7:0]               opcode;
    logic [TABLE_W-1:0]       tbl;
    logic [PLEN_W-1:0]        length;
    logic [KEY_W-1:0]         prefix;
    logic                     nh_ok;
    logic [NH_SEL_W-1:0]      nh;
    logic [23:0]              index;
    logic [GROUPE_DATA_W-1:0] data;
  } taken_t;

  // One presence bit and next hop per table, length and prefix value
  typedef logic [NUM_TABLES-1:0][MAX_DEPTH:0][(1 << KEY_W)-1:0] routes_t;
  typedef logic [NUM_TABLES-1:0][MAX_DEPTH:0][(1 << KEY_W)-1:0][NH_SEL_W-1:0] route_nh_t;

  // Resolver tables of the control plane
  typedef struct packed {
    hf_nh_t [NUM_NH-1:0]          nh;
    hf_group_t [NUM_GROUPS-1:0]   group;
    hf_bucket_t [NUM_BUCKETS-1:0] bucket;
  } resolve_t;

  // Result of one table version for the watched lookup
  typedef struct packed {
    logic [1:0]        action;
    logic [ADJ_W-1:0]  adj;
    logic [RLEN_W-1:0] length;
  } outcome_t;

  // ===========================================================================
  // Block
  // ===========================================================================

  logic              bvalid;
  logic [TAG_W-1:0]  result_tag;
  logic [AXI_ID_W-1:0] bid;
  logic [       1:0] bresp;
  logic              arready;
  logic [AXI_ID_W-1:0] rid;
  logic [BEAT_W-1:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;
  logic              rvalid;
  logic              csr_awready;
  logic              csr_wready;
  logic [       1:0] csr_bresp;
  logic              csr_bvalid;
  logic [CSR_DATA_W-1:0] csr_rdata;
  logic [       1:0] csr_rresp;
  logic              csr_rvalid;
  logic              irq;

  hf_top u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_valid_i (lookup_valid_i),
      .lookup_table_i (lookup_table_i),
      .lookup_key_i   (lookup_key_i),
      .lookup_hash_i  (lookup_hash_i),
      .lookup_tag_i   (lookup_tag_i),
      .result_valid_o (result_valid_o),
      .result_tag_o   (result_tag),
      .result_action_o(result_action_o),
      .result_adj_o   (result_adj_o),
      .result_length_o(result_length_o),
      .cmd_awid_i     ('0),
      .cmd_awaddr_i   ('0),
      .cmd_awlen_i    ('0),
      .cmd_awsize_i   (3'd3),
      .cmd_awburst_i  (2'd1),
      .cmd_awvalid_i  (cmd_awvalid_i),
      .cmd_awready_o  (cmd_awready_o),
      .cmd_wdata_i    (cmd_wdata_i),
      .cmd_wstrb_i    ('1),
      .cmd_wlast_i    (1'b1),
      .cmd_wvalid_i   (cmd_wvalid_i),
      .cmd_wready_o   (cmd_wready_o),
      .cmd_bid_o      (bid),
      .cmd_bresp_o    (bresp),
      .cmd_bvalid_o   (bvalid),
      .cmd_bready_i   (1'b1),
      .cmd_arid_i     ('0),
      .cmd_araddr_i   ('0),
      .cmd_arlen_i    ('0),
      .cmd_arsize_i   (3'd3),
      .cmd_arburst_i  (2'd1),
      .cmd_arvalid_i  (1'b0),
      .cmd_arready_o  (arready),
      .cmd_rid_o      (rid),
      .cmd_rdata_o    (rdata),
      .cmd_rresp_o    (rresp),
      .cmd_rlast_o    (rlast),
      .cmd_rvalid_o   (rvalid),
      .cmd_rready_i   (1'b1),
      .csr_awaddr_i   ('0),
      .csr_awvalid_i  (1'b0),
      .csr_awready_o  (csr_awready),
      .csr_wdata_i    ('0),
      .csr_wstrb_i    ('0),
      .csr_wvalid_i   (1'b0),
      .csr_wready_o   (csr_wready),
      .csr_bresp_o    (csr_bresp),
      .csr_bvalid_o   (csr_bvalid),
      .csr_bready_i   (1'b1),
      .csr_araddr_i   (csr_araddr_i),
      .csr_arvalid_i  (csr_arvalid_i),
      .csr_arready_o  (csr_arready_o),
      .csr_rdata_o    (csr_rdata),
      .csr_rresp_o    (csr_rresp),
      .csr_rvalid_o   (csr_rvalid),
      .csr_rready_i   (1'b1),
      .irq_o          (irq)
  );

  // ===========================================================================
  // Taps inside the block
  // ===========================================================================

  logic                   cmd_valid;
  hf_cmd_t                cmd;
  logic                   cmd_taken;
  logic                   cpl_push;
  hf_cpl_t                cpl;
  logic                   done_valid;
  logic [SEQ_W-1:0]       done_seq;
  logic                   init_done;
  hf_lk_ctx_t             level1_ctx;
  logic                   pop_valid;
  logic                   pop_err;
  logic [ID_W-1:0]        pop_id;
  logic                   pop_req;
  logic                   push;
  logic [ID_W-1:0]        push_id;
  logic                   reclaim;
  logic [ID_W-1:0]        reclaim_id;
  logic                   take;
  logic [ID_W-1:0]        take_id;
  logic                   release_chunk;
  logic [ID_W-1:0]        release_id;
  logic                   alloc_ready;
  logic [15:0]            pool_free;
  logic [NUM_WQ-1:0]      wq_pop;
  hf_wq_op_t              wq_head [NUM_WQ];

  assign cmd_valid     = u_dut.cmd_valid;
  assign cmd           = u_dut.cmd;
  assign cmd_taken     = u_dut.cmd_valid && u_dut.cmd_ready;
  assign cpl_push      = u_dut.cpl_push;
  assign cpl           = u_dut.cpl;
  assign done_valid    = u_dut.done_valid;
  assign done_seq      = u_dut.done_seq;
  assign init_done     = u_dut.init_done;
  assign level1_ctx    = u_dut.level_ctx[LEVEL];
  assign pop_valid     = u_dut.alloc_pop_valid[LEVEL];
  assign pop_err       = u_dut.alloc_pop_err[LEVEL];
  assign pop_id        = ID_W'(u_dut.alloc_pop_id[LEVEL]);
  assign pop_req       = u_dut.alloc_pop_req[LEVEL];
  assign push          = u_dut.alloc_push[LEVEL];
  assign push_id       = ID_W'(u_dut.alloc_push_id[LEVEL]);
  assign reclaim       = u_dut.reclaim[LEVEL];
  assign reclaim_id    = ID_W'(u_dut.reclaim_id[LEVEL]);
  assign take          = u_dut.g_alloc[LEVEL].u_alloc.u_wait.take_i;
  assign take_id       = ID_W'(u_dut.g_alloc[LEVEL].u_alloc.u_wait.ready_id_o);
  assign release_chunk = u_dut.g_alloc[LEVEL].u_alloc.release_chunk;
  assign release_id    = ID_W'(u_dut.g_alloc[LEVEL].u_alloc.clean_id_q);
  assign alloc_ready   = u_dut.alloc_init_done[LEVEL];
  assign pool_free     = u_dut.pool_free[LEVEL];
  assign wq_pop        = u_dut.wq_pop;
  for (genvar q = 0; q < NUM_WQ; q++) begin : g_wq_tap
    assign wq_head[q] = u_dut.wq_head[q];
  end

  // ===========================================================================
  // Reference tables
  // ===========================================================================

  // The control plane's tables: a change is entered at its completion with
  // status OK. An ADD sets a route and its next hop, a MODIFY changes the
  // next hop of a route present, a DELETE clears it, and the next-hop, group
  // and bucket writes set their entry.
  routes_t            routes_q;
  routes_t            routes_next;
  route_nh_t          route_nh_q;
  route_nh_t          route_nh_next;
  resolve_t           resolve_q;
  resolve_t           resolve_next;
  taken_t             queue_q      [QUEUE];
  logic [QPTR_W-1:0]  queue_rd_q;
  logic [QPTR_W-1:0]  queue_wr_q;
  logic [COUNT_W-1:0] queue_count_q;
  taken_t             head;
  logic               repl_valid;
  logic [PLEN_W-1:0]  repl_length;
  logic [NH_SEL_W-1:0] repl_nh;

  function automatic logic [KEY_W-1:0] prefix_value(logic [KEY_W-1:0] prefix, int unsigned length);
    return KEY_W'(prefix >> (KEY_W - length));
  endfunction

  // Longest route, resolved through its next hop, group and bucket. A miss
  // drops with length 0, and an empty group gives ERROR with length 0.
  function automatic outcome_t outcome_of(routes_t routes, route_nh_t route_nh, resolve_t resolve,
                                          logic [TABLE_W-1:0] tbl, logic [KEY_W-1:0] key,
                                          logic [HASH_W-1:0] hash);
    outcome_t                   outcome;
    logic                       found;
    logic [NH_SEL_W-1:0]        nh_sel;
    hf_nh_t                     next_hop;
    hf_group_t                  group;
    logic [BUCKET_W+HASH_W-1:0] product;
    found   = 1'b0;
    nh_sel  = '0;
    outcome = '{action: 2'(ACT_DROP), adj: '0, length: '0};
    for (int length = 0; length <= MAX_DEPTH; length++) begin
      if (routes[tbl][length][prefix_value(key, length)]) begin
        found          = 1'b1;
        nh_sel         = route_nh[tbl][length][prefix_value(key, length)];
        outcome.length = RLEN_W'(length);
      end
    end
    if (found) begin
      next_hop = resolve.nh[nh_sel];
      group    = resolve.group[GROUP_SEL_W'(next_hop.value)];
      product  = ((BUCKET_W + HASH_W)'(group.base) << HASH_W) +
          (BUCKET_W + HASH_W)'(hash) * (BUCKET_W + HASH_W)'(group.count);
      unique case (next_hop.kind)
        NH_FORWARD: begin
          outcome.action = 2'(ACT_FORWARD);
          outcome.adj    = next_hop.value;
        end
        NH_ECMP: begin
          if (group.count == '0) begin
            outcome = '{action: 2'(ACT_ERROR), adj: '0, length: '0};
          end else begin
            outcome.action = 2'(ACT_FORWARD);
            outcome.adj    = resolve.bucket[BUCKET_SEL_W'(product >> HASH_W)].adj;
          end
        end
        NH_DROP: outcome.action = 2'(ACT_DROP);
        default: outcome.action = 2'(ACT_PUNT);
      endcase
    end
    return outcome;
  endfunction

  assign head = queue_q[queue_rd_q];

  always_comb begin
    logic [KEY_W-1:0] value;
    routes_next   = routes_q;
    route_nh_next = route_nh_q;
    resolve_next  = resolve_q;
    value         = prefix_value(head.prefix, 32'(head.length));
    if (cpl_push && (queue_count_q != '0) && (cpl.status == ST_OK)) begin
      if (32'(head.length) <= MAX_DEPTH) begin
        if ((head.opcode == 8'(OP_ADD)) && head.nh_ok) begin
          routes_next[head.tbl][head.length][value]   = 1'b1;
          route_nh_next[head.tbl][head.length][value] = head.nh;
        end else if ((head.opcode == 8'(OP_MODIFY)) && head.nh_ok &&
                     routes_q[head.tbl][head.length][value]) begin
          route_nh_next[head.tbl][head.length][value] = head.nh;
        end else if (head.opcode == 8'(OP_DELETE)) begin
          routes_next[head.tbl][head.length][value] = 1'b0;
        end
      end
      if ((head.opcode == 8'(OP_NH_WRITE)) && (32'(head.index) < NUM_NH)) begin
        resolve_next.nh[NH_SEL_W'(head.index)] = hf_nh_t'(head.data[NH_DATA_W-1:0]);
      end else if ((head.opcode == 8'(OP_GROUP_WRITE)) && (32'(head.index) < NUM_GROUPS)) begin
        resolve_next.group[GROUP_SEL_W'(head.index)] = hf_group_t'(head.data);
      end else if ((head.opcode == 8'(OP_BUCKET_WRITE)) && (32'(head.index) < NUM_BUCKETS)) begin
        resolve_next.bucket[BUCKET_SEL_W'(head.index)] =
            hf_bucket_t'(head.data[BUCKETE_DATA_W-1:0]);
      end
    end
  end

  // Longest remaining route that covers the command's prefix
  always_comb begin
    repl_valid  = 1'b0;
    repl_length = '0;
    repl_nh     = '0;
    for (int length = 0; length <= MAX_DEPTH; length++) begin
      if ((length < 32'(cmd.length)) &&
          routes_q[cmd.tbl][length][prefix_value(cmd.prefix[63-:KEY_W], length)]) begin
        repl_valid  = 1'b1;
        repl_length = PLEN_W'(length);
        repl_nh     = route_nh_q[cmd.tbl][length][prefix_value(cmd.prefix[63-:KEY_W], length)];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      routes_q      <= '0;
      route_nh_q    <= '0;
      resolve_q     <= '0;
      queue_rd_q    <= '0;
      queue_wr_q    <= '0;
      queue_count_q <= '0;
    end else begin
      routes_q   <= routes_next;
      route_nh_q <= route_nh_next;
      resolve_q  <= resolve_next;
      if (cmd_taken) begin
        queue_q[queue_wr_q] <= '{
            tag: cmd.tag,
            opcode: cmd.opcode,
            tbl: cmd.tbl,
            length: cmd.length,
            prefix: cmd.prefix[63-:KEY_W],
            nh_ok: (32'(cmd.nh) < NUM_NH),
            nh: NH_SEL_W'(cmd.nh),
            index: cmd.index,
            data: cmd.data[GROUPE_DATA_W-1:0]
        };
        queue_wr_q <= queue_wr_q + 1'b1;
      end
      if (cpl_push && (queue_count_q != '0)) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
      queue_count_q <= queue_count_q + COUNT_W'(cmd_taken) -
          COUNT_W'(cpl_push && (queue_count_q != '0));
    end
  end

  // ===========================================================================
  // Watched lookup
  // ===========================================================================

  // The lookup may return the longest match of the table as it stood at its
  // sampling, or after any completion of a command taken before its result.
  // The check waits for the completions of the commands still in flight
  // when its result left.
  logic                watch_start;
  logic                watch_active_q;
  logic [AGE_W-1:0]    watch_age_q;
  logic                watch_bypass_q;
  logic [HASH_W-1:0]   watch_hash_q;
  outcome_t [VERSIONS-1:0] watch_allowed_q;
  logic [VERSIONS-1:0] watch_allowed_valid_q;
  logic                watch_overflow_q;
  outcome_t            watch_now;
  outcome_t            watch_next;
  logic [COUNT_W-1:0]  watch_left_q;
  logic                watch_result_q;
  logic [1:0]          watch_action_q;
  logic [ADJ_W-1:0]    watch_adj_q;
  logic [RLEN_W-1:0]   watch_length_q;
  logic                watch_check;
  logic                watch_match;
  logic                watch_at_result;
  logic                watch_counts;
  logic [ID_W-1:0]     watch_chunk;

  // A lookup counts from the release of the block's synchronized reset
  assign watch_start = lookup_valid_i && watch_i && !watch_active_q && u_dut.rst_n &&
      (lookup_table_i == watch_table_i) && (lookup_key_i == watch_key_i);
  assign watch_at_result = watch_active_q && !watch_result_q &&
      (watch_age_q == AGE_W'(LOOKUP_LATENCY));
  assign watch_counts = cpl_push && (queue_count_q != '0) &&
      (!watch_result_q || (watch_left_q != '0));

  // Results of the table as it stands and after this cycle's completion,
  // for the hash of the watched lookup
  assign watch_now = outcome_of(routes_q, route_nh_q, resolve_q, watch_table_i, watch_key_i,
                                watch_start ? lookup_hash_i : watch_hash_q);
  assign watch_next = outcome_of(routes_next, route_nh_next, resolve_next, watch_table_i,
                                 watch_key_i, watch_start ? lookup_hash_i : watch_hash_q);

  // The versions seen in flight, each result kept once. A flight with more
  // distinct results than VERSIONS is not checked.
  function automatic logic [VERSIONS:0] version_slot(outcome_t [VERSIONS-1:0] allowed,
                                                     logic [VERSIONS-1:0] valid, outcome_t result);
    logic [VERSIONS:0] slot;
    slot = '0;
    for (int v = 0; v < VERSIONS; v++) begin
      if (valid[v] && (allowed[v] == result)) begin
        return '0;
      end
    end
    for (int v = VERSIONS - 1; v >= 0; v--) begin
      if (!valid[v]) begin
        slot = '0;
        slot[v] = 1'b1;
      end
    end
    if (valid == '1) begin
      slot[VERSIONS] = 1'b1;
    end
    return slot;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_active_q  <= 1'b0;
      watch_age_q     <= '0;
      watch_bypass_q  <= 1'b0;
      watch_hash_q    <= '0;
      watch_allowed_q <= '0;
      watch_allowed_valid_q <= '0;
      watch_overflow_q <= 1'b0;
      watch_left_q    <= '0;
      watch_result_q  <= 1'b0;
      watch_action_q  <= '0;
      watch_adj_q     <= '0;
      watch_length_q  <= '0;
    end else begin
      if (watch_start) begin
        watch_active_q  <= 1'b1;
        watch_age_q     <= AGE_W'(1);
        watch_bypass_q  <= !init_done;
        watch_hash_q    <= lookup_hash_i;
        watch_allowed_q <= '0;
        watch_allowed_q[0] <= watch_now;
        watch_allowed_q[1] <= watch_next;
        watch_allowed_valid_q <= (watch_next == watch_now) ? VERSIONS'(1) : VERSIONS'(3);
        watch_overflow_q <= 1'b0;
        watch_result_q  <= 1'b0;
      end else if (watch_active_q) begin
        if (!watch_result_q) begin
          watch_age_q <= watch_age_q + 1'b1;
        end
        if (watch_counts) begin
          logic [VERSIONS:0] slot;
          slot = version_slot(watch_allowed_q, watch_allowed_valid_q, watch_next);
          for (int v = 0; v < VERSIONS; v++) begin
            if (slot[v]) begin
              watch_allowed_q[v]       <= watch_next;
              watch_allowed_valid_q[v] <= 1'b1;
            end
          end
          if (slot[VERSIONS]) begin
            watch_overflow_q <= 1'b1;
          end
        end
        if (watch_at_result) begin
          watch_result_q <= 1'b1;
          watch_action_q <= result_action_o;
          watch_adj_q    <= result_adj_o;
          watch_length_q <= result_length_o;
          watch_left_q   <= queue_count_q - COUNT_W'(cpl_push && (queue_count_q != '0));
        end else if (watch_result_q && watch_counts) begin
          watch_left_q <= watch_left_q - 1'b1;
        end
        if (watch_check) begin
          watch_active_q <= 1'b0;
        end
      end
    end
  end

  assign watch_check = watch_active_q && watch_result_q && (watch_left_q == '0) &&
      !watch_overflow_q;

  always_comb begin
    watch_match = 1'b0;
    if (watch_bypass_q) begin
      watch_match = (watch_action_q == 2'(ACT_DROP)) && (watch_adj_q == '0) &&
          (watch_length_q == '0);
    end else begin
      for (int v = 0; v < VERSIONS; v++) begin
        if (watch_allowed_valid_q[v] && (watch_allowed_q[v].action == watch_action_q) &&
            (watch_allowed_q[v].adj == watch_adj_q) &&
            (watch_allowed_q[v].length == watch_length_q)) begin
          watch_match = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Chunk owners of the second level
  // ===========================================================================

  chunk_state_e       chunk_q         [POOL];
  logic [POOL-1:0]    released_q;
  logic               pop_wait_q;
  logic               chunk_pop_ok;
  logic               chunk_owner_ok;
  logic               chunk_count_ok;
  logic               chunk_reach_ok;
  logic [ID_W:0]      free_seen;

  always_comb begin
    chunk_pop_ok = !(pop_valid && !pop_err) || (chunk_q[pop_id] == CHUNK_FREE);
    chunk_owner_ok = (!push || (chunk_q[push_id] == CHUNK_OWNED)) &&
        (!reclaim || (chunk_q[reclaim_id] == CHUNK_OWNED)) &&
        (!take || (chunk_q[take_id] == CHUNK_RECLAIM)) &&
        (!release_chunk || (chunk_q[release_id] == CHUNK_CLEAN));
    free_seen = '0;
    for (int c = 0; c < POOL; c++) begin
      free_seen = free_seen + (ID_W + 1)'(chunk_q[c] == CHUNK_FREE);
    end
    chunk_count_ok = !alloc_ready || pop_wait_q || pop_req ||
        (pool_free == 16'(free_seen));
  end

  // The watched lookup reaches level 2 three cycles after level 1
  assign watch_chunk = ID_W'(level1_ctx.chunk);
  assign chunk_reach_ok = !(watch_active_q && !watch_result_q &&
      (watch_age_q == AGE_W'(LEVEL_CYCLES * LEVEL + 1)) && level1_ctx.walking) ||
      ((chunk_q[watch_chunk] inside {CHUNK_OWNED, CHUNK_RECLAIM}) && !released_q[watch_chunk] &&
       (32'(level1_ctx.chunk) < POOL));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < POOL; c++) begin
        chunk_q[c] <= CHUNK_FREE;
      end
      released_q <= '0;
      pop_wait_q <= 1'b0;
    end else begin
      if (pop_valid && !pop_err) begin
        chunk_q[pop_id] <= CHUNK_OWNED;
      end
      if (push) begin
        chunk_q[push_id] <= CHUNK_FREE;
      end
      if (reclaim) begin
        chunk_q[reclaim_id] <= CHUNK_RECLAIM;
      end
      if (take) begin
        chunk_q[take_id] <= CHUNK_CLEAN;
      end
      if (release_chunk) begin
        chunk_q[release_id] <= CHUNK_FREE;
      end
      if (watch_start) begin
        released_q <= '0;
      end else if (take) begin
        released_q[take_id] <= 1'b1;
      end
      if (pop_valid) begin
        pop_wait_q <= 1'b0;
      end else if (pop_req) begin
        pop_wait_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Life of one chunk
  // ===========================================================================

  // A popped chunk is followed through the completion of an ADD, a lookup
  // that walks into it, the completion of a DELETE of the same route, its
  // reclaim and its release. A return of the chunk starts over.
  typedef enum logic [2:0] {
    STORY_IDLE,
    STORY_POPPED,
    STORY_ADDED,
    STORY_WALKED,
    STORY_DELETED,
    STORY_RECLAIMED
  } story_e;

  story_e          story_q;
  logic [ID_W-1:0] story_chunk_q;
  taken_t          story_route_q;
  logic            story_done;
  logic            story_same_route;

  assign story_same_route = (head.tbl == story_route_q.tbl) &&
      (head.length == story_route_q.length) && (head.prefix == story_route_q.prefix);
  assign story_done = (story_q == STORY_RECLAIMED) && release_chunk &&
      (release_id == story_chunk_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      story_q       <= STORY_IDLE;
      story_chunk_q <= '0;
      story_route_q <= '0;
    end else if ((story_q != STORY_IDLE) && push && (push_id == story_chunk_q)) begin
      story_q <= STORY_IDLE;
    end else begin
      unique case (story_q)
        STORY_IDLE: begin
          if (pop_valid && !pop_err) begin
            story_q       <= STORY_POPPED;
            story_chunk_q <= pop_id;
          end
        end
        STORY_POPPED: begin
          if (cpl_push && (queue_count_q != '0) && (cpl.status == ST_OK) &&
              (head.opcode == 8'(OP_ADD))) begin
            story_q       <= STORY_ADDED;
            story_route_q <= head;
          end
        end
        STORY_ADDED: begin
          if (level1_ctx.walking && (watch_chunk == story_chunk_q)) begin
            story_q <= STORY_WALKED;
          end
        end
        STORY_WALKED: begin
          if (cpl_push && (queue_count_q != '0) && (cpl.status == ST_OK) &&
              (head.opcode == 8'(OP_DELETE)) && story_same_route) begin
            story_q <= STORY_DELETED;
          end
        end
        STORY_DELETED: begin
          if (reclaim && (reclaim_id == story_chunk_q)) begin
            story_q <= STORY_RECLAIMED;
          end
        end
        STORY_RECLAIMED: begin
          if (story_done) begin
            story_q <= STORY_IDLE;
          end
        end
        default: begin
          story_q <= STORY_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Completions
  // ===========================================================================

  // Commands in flight stay below the queue depth, so a sequence number
  // modulo the depth names one command
  logic [QUEUE-1:0]  performed_q;
  logic [SEQ_W-1:0]  next_done_q;
  logic              cpl_order_ok;
  logic              failed_quiet_ok;
  logic              queue_ok;
  logic [QUEUE-1:0]  performed_now;

  always_comb begin
    performed_now = '0;
    for (int q = 0; q < NUM_WQ; q++) begin
      if (wq_pop[q]) begin
        performed_now[wq_head[q].seq[QPTR_W-1:0]] = 1'b1;
      end
    end
  end

  assign cpl_order_ok = (!cpl_push || ((queue_count_q != '0) && (cpl.tag == head.tag) &&
      (cpl.opcode == head.opcode) && done_valid && (done_seq == next_done_q))) &&
      (!done_valid || cpl_push);
  assign failed_quiet_ok = !cpl_push || (cpl.status == ST_OK) ||
      !(performed_q[done_seq[QPTR_W-1:0]] || performed_now[done_seq[QPTR_W-1:0]]);
  assign queue_ok = (queue_count_q < COUNT_W'(QUEUE)) || !cmd_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      performed_q <= '0;
      next_done_q <= '0;
    end else begin
      performed_q <= performed_q | performed_now;
      if (cpl_push) begin
        performed_q[done_seq[QPTR_W-1:0]] <= 1'b0;
        next_done_q <= next_done_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // A command waits at the FIFO output until the planner takes it. Route,
  // next-hop, group and bucket commands are sent. A DELETE carries the
  // replacement route and next hop that the control plane keeps, so it is
  // sent only when every earlier command has completed. Every other field,
  // and the hash and tag of lookups, is free.
  logic   cmd_held_q;
  hf_cmd_t cmd_q;
  logic   env_cmd_ok;
  logic   csr_held_q;
  logic [CSR_ADDR_W-1:0] csr_araddr_q;
  logic   env_csr_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_held_q   <= 1'b0;
      cmd_q        <= '0;
      csr_held_q   <= 1'b0;
      csr_araddr_q <= '0;
    end else begin
      cmd_held_q   <= cmd_valid && !cmd_taken;
      cmd_q        <= cmd;
      csr_held_q   <= csr_arvalid_i && !csr_arready_o;
      csr_araddr_q <= csr_araddr_i;
    end
  end

  // A register read is held until taken
  assign env_csr_ok = !csr_held_q || (csr_arvalid_i && (csr_araddr_i == csr_araddr_q));


  assign env_cmd_ok = (!cmd_held_q || (cmd_valid && (cmd == cmd_q))) &&
      (!cmd_valid || (cmd.opcode inside {8'(OP_ADD), 8'(OP_DELETE), 8'(OP_MODIFY),
                                         8'(OP_NH_WRITE), 8'(OP_GROUP_WRITE),
                                         8'(OP_BUCKET_WRITE)})) &&
      (!cmd_valid || (cmd.opcode != 8'(OP_DELETE)) ||
       ((queue_count_q == '0) && (cmd.repl_valid == repl_valid) &&
        (!repl_valid || ((cmd.repl_length == repl_length) && (cmd.nh == NH_IDX_W'(repl_nh))))));

  // ===========================================================================
  // Proof properties
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;
  logic [TABLE_W-1:0] watch_table_q;
  logic [KEY_W-1:0] watch_key_q;

  always_ff @(posedge clk_i) begin
    init_q        <= 1'b0;
    watch_table_q <= watch_table_i;
    watch_key_q   <= watch_key_i;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (!cmd_awvalid_i && !cmd_wvalid_i);
    if (!init_q) begin
      assume (watch_table_i == watch_table_q);
      assume (watch_key_i == watch_key_q);
    end
    if (rst_ni) begin
      assume (env_cmd_ok);
      assume (env_csr_ok);
      assume (csr_araddr_i == CSR_CPL_HI);
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_longest_match : assert (!watch_check || watch_match);
      p_result_on_time : assert (!watch_at_result || result_valid_o);
      p_chunk_pop : assert (chunk_pop_ok);
      p_chunk_owner : assert (chunk_owner_ok);
      p_chunk_count : assert (chunk_count_ok);
      p_chunk_reach : assert (chunk_reach_ok);
      p_cpl_order : assert (cpl_order_ok);
      p_failed_quiet : assert (failed_quiet_ok);
      p_queue : assert (queue_ok);

      c_completion : cover (cpl_push);
      c_failed : cover (cpl_push && (cpl.status != ST_OK));
      c_watch_hit : cover (watch_check && watch_match && (watch_action_q == 2'(ACT_FORWARD)));
      c_watch_deep : cover (watch_check && (watch_length_q > RLEN_W'(ROOT_BITS)));
      c_watch_versions : cover (watch_check && ($countones(watch_allowed_valid_q) > 1));
      c_reclaim : cover (take);
      c_story : cover (story_done);
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_env_cmd : assume property (@(posedge clk_i) disable iff (!rst_ni) env_cmd_ok);
  a_env_csr : assume property (@(posedge clk_i) disable iff (!rst_ni) env_csr_ok);

  `HF_ASSERT(s_longest_match, watch_check |-> watch_match)
  `HF_ASSERT(s_result_on_time, watch_at_result |-> result_valid_o)
  `HF_ASSERT(s_chunk_pop, chunk_pop_ok)
  `HF_ASSERT(s_chunk_owner, chunk_owner_ok)
  `HF_ASSERT(s_chunk_count, chunk_count_ok)
  `HF_ASSERT(s_chunk_reach, chunk_reach_ok)
  `HF_ASSERT(s_cpl_order, cpl_order_ok)
  `HF_ASSERT(s_failed_quiet, failed_quiet_ok)
  `HF_ASSERT(s_queue, queue_ok)

  c_failed : cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_push && (cpl.status != ST_OK));
  c_watch_deep : cover property (@(posedge clk_i) disable iff (!rst_ni)
      watch_check && (watch_length_q > RLEN_W'(ROOT_BITS)));
  c_watch_versions : cover property (@(posedge clk_i) disable iff (!rst_ni)
      watch_check && ($countones(watch_allowed_valid_q) > 1));
  c_reclaim : cover property (@(posedge clk_i) disable iff (!rst_ni) take);
  c_story : cover property (@(posedge clk_i) disable iff (!rst_ni) story_done);
`endif

endmodule
