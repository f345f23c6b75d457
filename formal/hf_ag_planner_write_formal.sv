// =============================================================================
// hf_ag_planner_write_formal.sv : planner write discipline at its ports
// =============================================================================

`include "hf_assert.svh"

module hf_ag_planner_write_formal
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Environment choices
    input logic                           init_step_i,
    input hf_table_cfg_t [NUM_TABLES-1:0] table_cfg_i,
    input logic                           cmd_new_valid_i,
    input hf_cmd_t                        cmd_new_i,
    input logic          [           8:0] cpl_free_pick_i,
    input logic          [           3:0] inflight_pick_i,
    input logic                           cpl_now_i,
    input logic                           cpl_pop_i,
    input logic                           drained_i,

    // Array reads: the words of the pushed state, with free error flags,
    // and free words of the resolver tables
    input logic       rd_gnt_i,
    input hf_rd_rsp_t rd_rsp_pick_i,
    input logic       hz_hit_i,

    // Level-16 sweep
    input logic sw_valid_pick_i,
    input logic sw_end_i,
    input logic sw_double_i,

    // Write queues
    input logic [NUM_WQ-1:0] wq_full_i,

    // Chunk allocator of the second level
    input logic               pop_valid_pick_i,
    input logic [CHUNK_W-1:0] pop_id_i,
    input logic               pop_err_i,
    input logic               meta_rd_double_i,
    input logic               release_pick_i,
    input logic [CHUNK_W-1:0] release_id_i
);

  localparam int unsigned LEVEL = 1;
  localparam int unsigned POOL = pool_chunks(LEVEL);
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned META_LATENCY = 2;
  localparam int unsigned ID_W = $clog2(POOL);

  `include "hf_ag_planner_env.svh"

  // Level-16 sweep: one word per table at this size, busy from its start
  // until the word is taken and the array ends it
  logic sweep_q;
  logic sweep_word_q;
  logic [TABLE_W-1:0] sweep_tbl_q;
  logic sw_valid;

  assign sw_valid = sweep_word_q && sw_valid_pick_i;

  // Chunk pops of the second level: one answer per request, at least a cycle
  // later, with a chunk that is free
  logic                    pop_pend_q;
  logic                    pop_valid;
  logic [META_LATENCY-1:0] meta_stage_q;

  assign pop_valid = pop_pend_q && pop_valid_pick_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b0;
      sweep_word_q <= 1'b0;
      sweep_tbl_q  <= '0;
      pop_pend_q   <= 1'b0;
      meta_stage_q <= '0;
    end else begin
      if (sw_start) begin
        sweep_q      <= 1'b1;
        sweep_word_q <= 1'b1;
        sweep_tbl_q  <= sw_tbl;
      end else begin
        if (sw_pop) begin
          sweep_word_q <= 1'b0;
        end
        if (sw_end_i && !sweep_word_q) begin
          sweep_q <= 1'b0;
        end
      end
      if (pop_valid) begin
        pop_pend_q <= 1'b0;
      end else if (pop_req[LEVEL]) begin
        pop_pend_q <= 1'b1;
      end
      meta_stage_q <= {meta_stage_q[META_LATENCY-2:0], meta_rd_req[LEVEL]};
    end
  end

  // ===========================================================================
  // Pushed state
  // ===========================================================================

  // The arrays as every op pushed so far leaves them. The read port and the
  // write queues give each read the word as the ops pushed before its grant
  // leave it, and a released chunk is cleaned before it is free again.
  hf_word_t   [NUM_TABLES-1:0] root_word_q;
  hf_word_t   [      POOL-1:0] chunk_word_q;
  hf_header_t [      POOL-1:0] chunk_hdr_q;
  hf_header_t [NUM_TABLES-1:0] root_hdr_q;
  hf_meta_t   [      POOL-1:0] meta_q;
  hf_word_t   [NUM_TABLES-1:0] root_word_d;
  hf_word_t   [      POOL-1:0] chunk_word_d;
  hf_header_t [      POOL-1:0] chunk_hdr_d;
  hf_header_t [NUM_TABLES-1:0] root_hdr_d;
  hf_meta_t   [      POOL-1:0] meta_d;
  logic                        push_any;
  logic       [   CHUNK_W-1:0] op_word;
  hf_word_t                    op_entries;

  assign push_any   = (wq_push != '0);
  assign op_word    = CHUNK_W'({wq_op.row, wq_op.bank});
  assign op_entries = hf_word_t'(wq_op.data);

  function automatic hf_word_t merge_lanes(hf_word_t old_word, hf_word_t new_word,
                                           logic [LANES-1:0] lanes);
    hf_word_t word;
    word = old_word;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lanes[lane]) begin
        word[lane] = new_word[lane];
      end
    end
    return word;
  endfunction

  always_comb begin
    root_word_d  = root_word_q;
    chunk_word_d = chunk_word_q;
    chunk_hdr_d  = chunk_hdr_q;
    root_hdr_d   = root_hdr_q;
    meta_d       = meta_q;
    if (release_now) begin
      chunk_word_d[release_id_i[ID_W-1:0]] = CLEAN_WORD;
      chunk_hdr_d[release_id_i[ID_W-1:0]]  = CLEAN_HEADER;
      meta_d[release_id_i[ID_W-1:0]]       = '0;
    end
    if (push_any) begin
      if ((wq_op.array == ARR_ENT_L16) && (32'(op_word) < NUM_TABLES)) begin
        root_word_d[op_word[TABLE_W-1:0]] =
            merge_lanes(root_word_q[op_word[TABLE_W-1:0]], op_entries, wq_op.lanes);
      end
      if ((wq_op.array == ARR_ENT_L24) && (32'(op_word) < POOL)) begin
        chunk_word_d[op_word[ID_W-1:0]] =
            merge_lanes(chunk_word_q[op_word[ID_W-1:0]], op_entries, wq_op.lanes);
      end
      if ((wq_op.array == ARR_HDR_L24) && (32'(op_word) < POOL)) begin
        chunk_hdr_d[op_word[ID_W-1:0]] = hf_header_t'(wq_op.data);
      end
      if ((wq_op.array == ARR_HDR_ROOT) && (32'(wq_op.row) < NUM_TABLES)) begin
        root_hdr_d[wq_op.row[TABLE_W-1:0]] = hf_header_t'(wq_op.data);
      end
    end
    if (meta_wr[LEVEL] && (32'(meta_wr_id[LEVEL]) < POOL)) begin
      meta_d[meta_wr_id[LEVEL][ID_W-1:0]] = meta_wr_data[LEVEL];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_word_q  <= {NUM_TABLES{CLEAN_WORD}};
      chunk_word_q <= {POOL{CLEAN_WORD}};
      chunk_hdr_q  <= {POOL{CLEAN_HEADER}};
      root_hdr_q   <= {NUM_TABLES{CLEAN_HEADER}};
      meta_q       <= '0;
    end else begin
      root_word_q  <= root_word_d;
      chunk_word_q <= chunk_word_d;
      chunk_hdr_q  <= chunk_hdr_d;
      root_hdr_q   <= root_hdr_d;
      meta_q       <= meta_d;
    end
  end

  // Word of a read at its grant, answered three cycles later as the read
  // port expects. The resolver tables answer with free words.
  localparam int unsigned RSP_LATENCY = 3;

  logic       [ RSP_LATENCY-1:0]                  rsp_known_q;
  logic       [ RSP_LATENCY-1:0][WORD_DATA_W-1:0] rsp_data_q;
  logic                                           grant_known;
  logic       [ WORD_DATA_W-1:0]                  grant_data;
  logic       [     CHUNK_W-1:0]                  rd_word;
  hf_rd_rsp_t                                     rd_rsp      [NUM_SCHED];
  hf_rd_rsp_t                                     sw_rsp;
  hf_meta_t   [META_LATENCY-1:0]                  meta_data_q;

  assign rd_word = CHUNK_W'({rd_req.row, rd_req.bank});

  always_comb begin
    grant_known = 1'b1;
    grant_data  = '0;
    if ((rd_req.array == ARR_ENT_L16) && (32'(rd_word) < NUM_TABLES)) begin
      grant_data = WORD_DATA_W'(root_word_q[rd_word[TABLE_W-1:0]]);
    end else if ((rd_req.array == ARR_ENT_L24) && (32'(rd_word) < POOL)) begin
      grant_data = WORD_DATA_W'(chunk_word_q[rd_word[ID_W-1:0]]);
    end else if ((rd_req.array == ARR_HDR_L24) && (32'(rd_word) < POOL)) begin
      grant_data = WORD_DATA_W'(chunk_hdr_q[rd_word[ID_W-1:0]]);
    end else begin
      grant_known = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_known_q <= '0;
      rsp_data_q  <= '0;
      meta_data_q <= '0;
    end else begin
      rsp_known_q <= {rsp_known_q[RSP_LATENCY-2:0], rd_valid && rd_gnt_i && grant_known};
      rsp_data_q <= {rsp_data_q[RSP_LATENCY-2:0], grant_data};
      meta_data_q <= {
        meta_data_q[META_LATENCY-2:0],
        (32'(meta_rd_id[LEVEL]) < POOL) ? meta_d[meta_rd_id[LEVEL][ID_W-1:0]] : '0
      };
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      rd_rsp[s] = rd_rsp_pick_i;
      if (rsp_known_q[RSP_LATENCY-1]) begin
        rd_rsp[s].data = rsp_data_q[RSP_LATENCY-1];
      end
    end
    sw_rsp        = '0;
    sw_rsp.data   = WORD_DATA_W'(root_word_q[sweep_tbl_q]);
    sw_rsp.double = sw_double_i;
  end

  // ===========================================================================
  // Planner
  // ===========================================================================

  // The level-16 table has no allocator
  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      alloc_pop_valid[level] = (level == LEVEL) && pop_valid;
      alloc_pop_id[level]    = (level == LEVEL) ? pop_id_i : '0;
      alloc_pop_err[level]   = (level == LEVEL) && pop_err_i;
      pool_free[level]       = (level == LEVEL) ? free_chunks : '0;
      pool_reclaiming[level] = (level == LEVEL) ? reclaim_chunks : '0;
      meta_rd_valid[level]   = (level == LEVEL) && meta_stage_q[META_LATENCY-1];
      meta_rd_data[level]    = (level == LEVEL) ? meta_data_q[META_LATENCY-1] : '0;
      meta_rd_double[level]  = (level == LEVEL) && meta_rd_double_i;
    end
  end

  hf_planner u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (init_done_q),
      .table_cfg_i      (table_cfg_i),
      .cmd_valid_i      (cmd_valid),
      .cmd_i            (cmd),
      .cmd_ready_o      (cmd_ready),
      .cpl_free_i       (cpl_free),
      .rd_valid_o       (rd_valid),
      .rd_req_o         (rd_req),
      .rd_next_valid_o  (rd_next_valid),
      .rd_next_req_o    (rd_next_req),
      .rd_gnt_i         (rd_gnt_i),
      .rd_rsp_valid_i   ('1),
      .rd_rsp_i         (rd_rsp),
      .root_hdr_i       (root_hdr_q),
      .hz_req_o         (hz_req),
      .hz_hit_i         (hz_hit_i),
      .sw_start_o       (sw_start),
      .sw_tbl_o         (sw_tbl),
      .sw_busy_i        (sweep_q),
      .sw_valid_i       (sw_valid),
      .sw_rsp_i         (sw_rsp),
      .sw_index_i       ('0),
      .sw_pop_o         (sw_pop),
      .wq_push_o        (wq_push),
      .wq_op_o          (wq_op),
      .wq_full_i        (wq_full_i),
      .seq_commit_o     (seq_commit),
      .seq_abort_o      (seq_abort),
      .seq_id_o         (seq_id),
      .cmd_end_o        (cmd_end),
      .cmd_end_seq_o    (cmd_end_seq),
      .cmd_end_cpl_o    (cmd_end_cpl),
      .inflight_i       (inflight),
      .done_valid_i     (cpl_now),
      .done_seq_i       (done_q),
      .drained_i        (drained_i),
      .alloc_pop_req_o  (pop_req),
      .alloc_pop_valid_i(alloc_pop_valid),
      .alloc_pop_id_i   (alloc_pop_id),
      .alloc_pop_err_i  (alloc_pop_err),
      .alloc_push_o     (alloc_push),
      .alloc_push_id_o  (alloc_push_id),
      .pool_free_i      (pool_free),
      .pool_reclaiming_i(pool_reclaiming),
      .meta_rd_req_o    (meta_rd_req),
      .meta_rd_id_o     (meta_rd_id),
      .meta_rd_valid_i  (meta_rd_valid),
      .meta_rd_data_i   (meta_rd_data),
      .meta_rd_double_i (meta_rd_double),
      .meta_wr_o        (meta_wr),
      .meta_wr_id_o     (meta_wr_id),
      .meta_wr_data_o   (meta_wr_data),
      .reclaim_o        (reclaim),
      .reclaim_id_o     (reclaim_id),
      .reclaim_seq_o    (reclaim_seq),
      .err_o            (err),
      .restart_o        (restart)
  );

  // ===========================================================================
  // Command counts
  // ===========================================================================

  assign take  = cmd_valid && cmd_ready;
  assign start = seq_commit || seq_abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q   <= '0;
      started_q <= '0;
      ended_q   <= '0;
      done_q    <= '0;
      level_q   <= '0;
    end else begin
      taken_q   <= taken_q + SEQ_W'(take);
      started_q <= started_q + SEQ_W'(start);
      ended_q   <= ended_q + SEQ_W'(cmd_end);
      done_q    <= done_q + SEQ_W'(cpl_now);
      level_q   <= level_q + SEQ_W'(cpl_now) - SEQ_W'(cpl_pop);
    end
  end

  // ===========================================================================
  // Links and chunk owners
  // ===========================================================================

  // A chunk is linked while a level-16 pivot names it. A pop hands out a free
  // chunk, the planner returns or reclaims it, and the allocator releases a
  // reclaimed chunk after its drain.
  logic [POOL-1:0] linked;
  logic [POOL-1:0] linked_d;
  logic [POOL-1:0] ever_linked_q;
  logic [POOL-1:0] unlinked_q;

  function automatic logic [POOL-1:0] links_of(hf_word_t [NUM_TABLES-1:0] words);
    logic [POOL-1:0] found;
    found = '0;
    for (int t = 0; t < NUM_TABLES; t++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (words[t][lane].child && (32'(words[t][lane].payload) < POOL)) begin
          found[words[t][lane].payload[ID_W-1:0]] = 1'b1;
        end
      end
    end
    return found;
  endfunction

  assign linked = links_of(root_word_q);
  assign linked_d = links_of(root_word_d);

  assign pop_ok = !pop_valid || pop_err_i ||
      ((32'(pop_id_i) < POOL) && (chunk_q[pop_id_i[ID_W-1:0]] == CHUNK_FREE));
  assign release_now = release_pick_i && (32'(release_id_i) < POOL) &&
      (chunk_q[release_id_i[ID_W-1:0]] == CHUNK_RECLAIM);

  // The free count drops when a pop is taken up, before its answer
  always_comb begin
    free_chunks    = '0;
    reclaim_chunks = '0;
    for (int c = 0; c < POOL; c++) begin
      free_chunks    = free_chunks + 16'(chunk_q[c] == CHUNK_FREE);
      reclaim_chunks = reclaim_chunks + 16'(chunk_q[c] == CHUNK_RECLAIM);
    end
    free_chunks = free_chunks - 16'(pop_pend_q && (free_chunks != '0));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < POOL; c++) begin
        chunk_q[c] <= CHUNK_FREE;
      end
      ever_linked_q <= '0;
      unlinked_q    <= '0;
    end else begin
      if (release_now) begin
        chunk_q[release_id_i[ID_W-1:0]] <= CHUNK_FREE;
      end
      if (pop_valid && !pop_err_i) begin
        chunk_q[pop_id_i[ID_W-1:0]]       <= CHUNK_OWNED;
        ever_linked_q[pop_id_i[ID_W-1:0]] <= 1'b0;
      end
      if (alloc_push[LEVEL]) begin
        chunk_q[alloc_push_id[LEVEL][ID_W-1:0]] <= CHUNK_FREE;
      end
      if (reclaim[LEVEL]) begin
        chunk_q[reclaim_id[LEVEL][ID_W-1:0]] <= CHUNK_RECLAIM;
      end
      ever_linked_q <= ever_linked_q | linked_d;

      // Chunks whose last link an op of this command removed
      if (cmd_end) begin
        unlinked_q <= '0;
      end else begin
        unlinked_q <= (unlinked_q | (linked & ~linked_d)) & ~linked_d;
      end
    end
  end

  // ===========================================================================
  // One chunk's life
  // ===========================================================================

  // An ADD that pops a chunk completes with OK, then a DELETE reclaims a
  // chunk and completes with OK
  logic popped_q;
  logic added_q;
  logic reclaimed_q;
  logic story_done;

  assign story_done = cmd_end && (cmd_end_cpl.status == ST_OK) &&
      (cmd_end_cpl.opcode == 8'(OP_DELETE)) && reclaimed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q    <= 1'b0;
      added_q     <= 1'b0;
      reclaimed_q <= 1'b0;
    end else begin
      if (cmd_end) begin
        popped_q    <= 1'b0;
        reclaimed_q <= 1'b0;
        if (popped_q && (cmd_end_cpl.status == ST_OK) && (cmd_end_cpl.opcode == 8'(OP_ADD))) begin
          added_q <= 1'b1;
        end
      end else begin
        popped_q    <= popped_q || (pop_valid && !pop_err_i);
        reclaimed_q <= reclaimed_q || (reclaim[LEVEL] && added_q);
      end
    end
  end

  // ===========================================================================
  // Write discipline
  // ===========================================================================

  logic            op_chunk_array;
  logic [ID_W-1:0] op_chunk;
  logic            fresh_ok;
  logic            live_ok;
  logic            pivot_ok;
  logic            reclaim_ok;
  logic            return_ok;

  assign op_chunk_array = (wq_op.array == ARR_ENT_L24) || (wq_op.array == ARR_HDR_L24);
  assign op_chunk = op_word[ID_W-1:0];

  // FRESH ops write only chunks handed out and not linked, and the level-16
  // table and root headers take LIVE ops only
  assign fresh_ok = !push_any || (wq_op.cls != WQ_FRESH) ||
      (op_chunk_array ? ((32'(op_word) < POOL) && (chunk_q[op_chunk] == CHUNK_OWNED) &&
                         !linked[op_chunk]) :
                        !((wq_op.array == ARR_ENT_L16) || (wq_op.array == ARR_HDR_ROOT)));

  // LIVE ops write a chunk only while it is linked, so never in or after the
  // op that unlinks it
  assign live_ok = !push_any || (wq_op.cls != WQ_LIVE) || !op_chunk_array ||
      ((32'(op_word) < POOL) && linked[op_chunk]);

  // A new pivot names a chunk handed out and not linked, in one lane only,
  // and the last level holds no pivot
  always_comb begin
    logic [POOL-1:0] named;
    pivot_ok = 1'b1;
    named    = '0;
    if (push_any && (wq_op.array == ARR_ENT_L16) && (32'(op_word) < NUM_TABLES)) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (wq_op.lanes[lane] && op_entries[lane].child &&
            !(root_word_q[op_word[TABLE_W-1:0]][lane].child &&
              (root_word_q[op_word[TABLE_W-1:0]][lane].payload == op_entries[lane].payload))) begin
          if (32'(op_entries[lane].payload) < POOL) begin
            pivot_ok &= (chunk_q[op_entries[lane].payload[ID_W-1:0]] == CHUNK_OWNED) &&
                !linked[op_entries[lane].payload[ID_W-1:0]] &&
                !named[op_entries[lane].payload[ID_W-1:0]];
            named[op_entries[lane].payload[ID_W-1:0]] = 1'b1;
          end else begin
            pivot_ok = 1'b0;
          end
        end
      end
    end
    if (push_any && (wq_op.array == ARR_ENT_L24)) begin
      for (int lane = 0; lane < LANES; lane++) begin
        pivot_ok &= !(wq_op.lanes[lane] && op_entries[lane].child);
      end
    end
  end

  // A reclaim names a chunk that an op of the command ending next unlinked,
  // and a return one that was never linked
  assign reclaim_ok = !reclaim[LEVEL] || ((32'(reclaim_id[LEVEL]) < POOL) &&
      (reclaim_seq[LEVEL] == ended_q) && (chunk_q[reclaim_id[LEVEL][ID_W-1:0]] == CHUNK_OWNED) &&
      unlinked_q[reclaim_id[LEVEL][ID_W-1:0]] && !linked[reclaim_id[LEVEL][ID_W-1:0]]);
  assign return_ok = !alloc_push[LEVEL] || ((32'(alloc_push_id[LEVEL]) < POOL) &&
      (chunk_q[alloc_push_id[LEVEL][ID_W-1:0]] == CHUNK_OWNED) &&
      !ever_linked_q[alloc_push_id[LEVEL][ID_W-1:0]] && !linked_d[alloc_push_id[LEVEL][ID_W-1:0]]);

  // ===========================================================================
  // Proof properties
  // ===========================================================================

`ifdef FORMAL
  logic                           init_q = 1'b1;
  hf_table_cfg_t [NUM_TABLES-1:0] table_cfg_q;

  always_ff @(posedge clk_i) begin
    init_q      <= 1'b0;
    table_cfg_q <= table_cfg_i;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (table_cfg_i == table_cfg_q);
    end
    if (rst_ni) begin
      assume (pop_ok);
    end
  end

`ifdef HF_PLANNER_STEADY
  // A steady environment for the deeper bounded run: IPv4 route commands of
  // one table with the reserved fields clear, every read granted at once
  // without hazard or error, queues never full, and completions, pops and
  // drains as soon as they are allowed
  always_comb begin
    assume (table_cfg_i == '0);
    assume (init_step_i && rd_gnt_i && !hz_hit_i && (wq_full_i == '0));
    assume (!rd_rsp_pick_i.single && !rd_rsp_pick_i.double && !sw_double_i);
    assume (!meta_rd_double_i && !pop_err_i && pop_valid_pick_i && drained_i);
    assume (cpl_now_i && cpl_pop_i && (cpl_free_pick_i == 9'(CPL_FIFO_DEPTH)));
    assume (inflight_pick_i == '0);
    assume (cmd_new_i.opcode inside {8'(OP_ADD), 8'(OP_DELETE)});
    assume ((cmd_new_i.tbl == '0) && (cmd_new_i.array == '0) && (cmd_new_i.index == '0));
    assume ((cmd_new_i.data == '0) && (cmd_new_i.rsvd0_hi == '0) && (cmd_new_i.rsvd0_mid == '0));
    assume ((cmd_new_i.rsvd0_lo == '0) && (cmd_new_i.rsvd2 == '0) && (cmd_new_i.rsvd3 == '0));
    assume ((cmd_new_i.prefix[63-KEY_W:0] == '0) && (32'(cmd_new_i.nh) < NUM_NH));
    assume (!cmd_new_i.repl_valid && (cmd_new_i.repl_length == '0));
  end
`endif

  always_comb begin
    if (rst_ni) begin
      p_fresh : assert (fresh_ok);
      p_live : assert (live_ok);
      p_pivot : assert (pivot_ok);
      p_reclaim_unlinked : assert (reclaim_ok);
      p_return_unlinked : assert (return_ok);

      c_pivot : cover (push_any && (wq_op.array == ARR_ENT_L16) && (linked_d & ~linked) != '0);
      c_unlink : cover (push_any && (linked & ~linked_d) != '0);
      c_reclaim : cover (reclaim[LEVEL]);
      c_story : cover (story_done);
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_env_pop :
  assume property (@(posedge clk_i) disable iff (!rst_ni) pop_ok);

  `HF_ASSERT(s_fresh, fresh_ok)
  `HF_ASSERT(s_live, live_ok)
  `HF_ASSERT(s_pivot, pivot_ok)
  `HF_ASSERT(s_reclaim_unlinked, reclaim_ok)
  `HF_ASSERT(s_return_unlinked, return_ok)
`endif

endmodule
