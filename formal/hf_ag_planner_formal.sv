// =============================================================================
// hf_ag_planner_formal.sv : planner command contract at its ports
// =============================================================================

`include "hf_assert.svh"

module hf_ag_planner_formal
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

    // Array reads, answered with free words
    input logic                        rd_gnt_i,
    input logic       [ NUM_SCHED-1:0] rd_rsp_valid_i,
    input hf_rd_rsp_t                  rd_rsp_i      [NUM_SCHED],
    input hf_header_t [NUM_TABLES-1:0] root_hdr_i,
    input logic                        hz_hit_i,

    // Level-16 sweep
    input logic                       sw_valid_pick_i,
    input logic                       sw_end_i,
    input hf_rd_rsp_t                 sw_rsp_i,
    input logic       [ROOT_BITS-1:0] sw_index_i,

    // Write queues
    input logic [NUM_WQ-1:0] wq_full_i,

    // Chunk allocator of the second level
    input logic                   pop_valid_pick_i,
    input logic     [CHUNK_W-1:0] pop_id_i,
    input logic                   pop_err_i,
    input hf_meta_t               meta_rd_data_i,
    input logic                   meta_rd_double_i,
    input logic                   release_pick_i,
    input logic     [CHUNK_W-1:0] release_id_i
);

  localparam int unsigned LEVEL = 1;
  localparam int unsigned POOL = pool_chunks(LEVEL);
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned META_LATENCY = 2;

  typedef enum logic [1:0] {
    RANK_LEVEL,
    RANK_NH,
    RANK_GROUP,
    RANK_BUCKET
  } rank_e;

  typedef struct packed {
    logic [SWTAG_W-1:0] tag;
    logic [7:0]         opcode;
  } taken_t;

  function automatic rank_e rank_of(hf_array_e array);
    unique case (array)
      ARR_NH:     return RANK_NH;
      ARR_GROUP:  return RANK_GROUP;
      ARR_BUCKET: return RANK_BUCKET;
      default:    return RANK_LEVEL;
    endcase
  endfunction

  `include "hf_ag_planner_env.svh"

  // Level-16 sweep, busy from its start until the array ends it
  logic sweep_q;
  logic sw_valid;

  assign sw_valid = sweep_q && sw_valid_pick_i;

  // Chunk pops of the second level: one answer per request, at least a cycle
  // later, with a chunk that is free
  logic                    pop_pend_q;
  logic                    pop_valid;
  logic [META_LATENCY-1:0] meta_stage_q;

  assign pop_valid = pop_pend_q && pop_valid_pick_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b0;
      pop_pend_q   <= 1'b0;
      meta_stage_q <= '0;
    end else begin
      if (sw_start) begin
        sweep_q <= 1'b1;
      end else if (sw_end_i && !sw_valid) begin
        sweep_q <= 1'b0;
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
      meta_rd_data[level]    = (level == LEVEL) ? meta_rd_data_i : '0;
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
      .rd_rsp_valid_i   (rd_rsp_valid_i),
      .rd_rsp_i         (rd_rsp_i),
      .root_hdr_i       (root_hdr_i),
      .hz_req_o         (hz_req),
      .hz_hit_i         (hz_hit_i),
      .sw_start_o       (sw_start),
      .sw_tbl_o         (sw_tbl),
      .sw_busy_i        (sweep_q),
      .sw_valid_i       (sw_valid),
      .sw_rsp_i         (sw_rsp_i),
      .sw_index_i       (sw_index_i),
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
  // Command reference
  // ===========================================================================

  taken_t              taken_rec_q   [SLOTS];
  logic   [ SLOTS-1:0] committed_q;
  logic   [ SLOTS-1:0] aborted_q;
  logic   [SLOT_W-1:0] end_slot;
  logic                end_committed;
  logic                end_aborted;
  logic                live_q;
  rank_e               rank_q;
  logic                root_q;
  logic                entry_q;
  logic                push_any;
  logic                push_live;
  logic                push_root;
  logic                push_entry;

  assign take          = cmd_valid && cmd_ready;
  assign start         = seq_commit || seq_abort;
  assign end_slot      = ended_q[SLOT_W-1:0];
  assign end_committed = committed_q[end_slot] || (seq_commit && (seq_id[SLOT_W-1:0] == end_slot));
  assign end_aborted   = aborted_q[end_slot] || (seq_abort && (seq_id[SLOT_W-1:0] == end_slot));
  assign push_any      = (wq_push != '0);
  assign push_live     = push_any && (wq_op.cls == WQ_LIVE);
  assign push_root     = push_any && (wq_op.array == ARR_HDR_ROOT);
  assign push_entry    = push_any && (wq_op.array == ARR_ENT_L16);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q     <= '0;
      started_q   <= '0;
      ended_q     <= '0;
      done_q      <= '0;
      level_q     <= '0;
      committed_q <= '0;
      aborted_q   <= '0;
      live_q      <= 1'b0;
      rank_q      <= RANK_LEVEL;
      root_q      <= 1'b0;
      entry_q     <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        taken_rec_q[s] <= '0;
      end
    end else begin
      if (take) begin
        taken_rec_q[taken_q[SLOT_W-1:0]] <= '{tag: cmd.tag, opcode: cmd.opcode};
        committed_q[taken_q[SLOT_W-1:0]] <= 1'b0;
        aborted_q[taken_q[SLOT_W-1:0]]   <= 1'b0;
      end
      if (seq_commit) begin
        committed_q[seq_id[SLOT_W-1:0]] <= 1'b1;
      end
      if (seq_abort) begin
        aborted_q[seq_id[SLOT_W-1:0]] <= 1'b1;
      end
      taken_q   <= taken_q + SEQ_W'(take);
      started_q <= started_q + SEQ_W'(start);
      ended_q   <= ended_q + SEQ_W'(cmd_end);
      done_q    <= done_q + SEQ_W'(cpl_now);
      level_q   <= level_q + SEQ_W'(cpl_now) - SEQ_W'(cpl_pop);

      // Per-command write record, cleared at the end
      if (cmd_end) begin
        live_q  <= 1'b0;
        root_q  <= 1'b0;
        entry_q <= 1'b0;
      end else begin
        if (push_live) begin
          live_q <= 1'b1;
          rank_q <= rank_of(wq_op.array);
        end
        root_q  <= root_q || push_root;
        entry_q <= entry_q || push_entry;
      end
    end
  end

  // ===========================================================================
  // Chunk owners of the second level
  // ===========================================================================

  // A popped chunk is owned until the planner returns or reclaims it, and a
  // reclaimed chunk comes back free when the allocator releases it

  assign pop_ok = !pop_valid || pop_err_i || ((32'(pop_id_i) < POOL) && (chunk_q[pop_id_i[$clog2(
      POOL
  )-1:0]] == CHUNK_FREE));
  assign release_now = release_pick_i && (32'(release_id_i) < POOL) && (chunk_q[release_id_i[$clog2(
      POOL
  )-1:0]] == CHUNK_RECLAIM);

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
    end else begin
      if (release_now) begin
        chunk_q[release_id_i[$clog2(POOL)-1:0]] <= CHUNK_FREE;
      end
      if (pop_valid && !pop_err_i) begin
        chunk_q[pop_id_i[$clog2(POOL)-1:0]] <= CHUNK_OWNED;
      end
      if (alloc_push[LEVEL]) begin
        chunk_q[alloc_push_id[LEVEL][$clog2(POOL)-1:0]] <= CHUNK_FREE;
      end
      if (reclaim[LEVEL]) begin
        chunk_q[reclaim_id[LEVEL][$clog2(POOL)-1:0]] <= CHUNK_RECLAIM;
      end
    end
  end

  // ===========================================================================
  // Contract
  // ===========================================================================

  // Commands start once each in intake order and one at a time, end once
  // each in start order with the tag and opcode taken, and end with OK
  // exactly when committed
  logic start_ok;
  logic end_ok;
  logic status_ok;
  logic push_ok;
  logic order_ok;
  logic reclaim_ok;
  logic intake_ok;
  logic pop_req_ok;
  logic return_ok;

  assign start_ok = !start || (!(seq_commit && seq_abort) && (seq_id == started_q) &&
      (started_q != taken_q) && (started_q == ended_q));
  assign end_ok = !cmd_end || ((cmd_end_seq == ended_q) &&
      ((ended_q != started_q) || (start && (seq_id == ended_q))) &&
      (cmd_end_cpl.tag == taken_rec_q[end_slot].tag) &&
      (cmd_end_cpl.opcode == taken_rec_q[end_slot].opcode));
  assign status_ok = !cmd_end || ((cmd_end_cpl.status == ST_OK) ? end_committed : end_aborted);

  // Ops belong to the command between its intake and its end, FRESH ops come
  // first, LIVE ops only after the commit and to one rank, and a root header
  // write shares no command with a level-16 entry write
  assign push_ok = !push_any || (((wq_push & (wq_push - 1'b1)) == '0) && (wq_op.seq == ended_q) &&
      (ended_q != taken_q) && !end_aborted && (!push_live || end_committed) &&
      (push_live || !live_q) &&
      (!push_live || !live_q || (rank_of(
      wq_op.array
  ) == rank_q)));
  assign order_ok = !((root_q || push_root) && (entry_q || push_entry));

  // A reclaim waits on the command that ends next, which is committed
  assign reclaim_ok = !reclaim[LEVEL] || ((reclaim_seq[LEVEL] == ended_q) && end_committed &&
      (chunk_q[reclaim_id[LEVEL][$clog2(
      POOL
  )-1:0]] == CHUNK_OWNED) && (32'(reclaim_id[LEVEL]) < POOL));

  // Every command taken holds a sequencer slot and a completion entry until
  // its completion
  assign intake_ok = (open_cmds <= SEQ_W'(SLOTS)) &&
      (open_cmds + level_q <= SEQ_W'(CPL_FIFO_DEPTH));

  // One pop at a time, only while the pool has a chunk, and only owned
  // chunks go back
  assign pop_req_ok = !pop_req[LEVEL] || (!pop_pend_q && ((free_chunks != '0) || alloc_push[LEVEL]));
  assign return_ok = !alloc_push[LEVEL] || ((32'(alloc_push_id[LEVEL]) < POOL) &&
      (chunk_q[alloc_push_id[LEVEL][$clog2(
      POOL
  )-1:0]] == CHUNK_OWNED));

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
      assume (!(reclaim[LEVEL] && alloc_push[LEVEL]));
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_start : assert (start_ok);
      p_end : assert (end_ok);
      p_status : assert (status_ok);
      p_push : assert (push_ok);
      p_root_entry : assert (order_ok);
      p_reclaim : assert (reclaim_ok);
      p_intake : assert (intake_ok);
      p_pop_req : assert (pop_req_ok);
      p_return : assert (return_ok);

      c_end_ok : cover (cmd_end && (cmd_end_cpl.status == ST_OK));
      c_end_failed : cover (cmd_end && (cmd_end_cpl.status != ST_OK));
      c_reclaim : cover (reclaim[LEVEL]);
      c_return : cover (alloc_push[LEVEL]);
      c_full : cover (open_cmds == SEQ_W'(CPL_FIFO_DEPTH));
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_env_pop :
  assume property (@(posedge clk_i) disable iff (!rst_ni) pop_ok);

  `HF_ASSERT(s_start, start_ok)
  `HF_ASSERT(s_end, end_ok)
  `HF_ASSERT(s_status, status_ok)
  `HF_ASSERT(s_push, push_ok)
  `HF_ASSERT(s_root_entry, order_ok)
  `HF_ASSERT(s_reclaim, reclaim_ok)
  `HF_ASSERT(s_intake, intake_ok)
  `HF_ASSERT(s_pop_req, pop_req_ok)
  `HF_ASSERT(s_return, return_ok)
`endif

endmodule
