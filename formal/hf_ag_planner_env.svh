// =============================================================================
// hf_ag_planner_env.svh : shared environment of the planner harnesses
// =============================================================================

// Included inside the harness module after POOL and SLOTS, so it sees the
// harness ports and parameters.

  typedef enum logic [1:0] {
    CHUNK_FREE,
    CHUNK_OWNED,
    CHUNK_RECLAIM
  } chunk_state_e;

  // Chunk owners of the second level
  chunk_state_e                        chunk_q         [      POOL];
  logic                                pop_ok;
  logic         [          15:0]       free_chunks;
  logic         [          15:0]       reclaim_chunks;
  logic                                release_now;

  // Planner outputs
  logic                                rd_valid;
  hf_rd_req_t                          rd_req;
  logic                                rd_next_valid;
  hf_rd_req_t                          rd_next_req;
  hf_rd_req_t                          hz_req;
  logic                                sw_start;
  logic         [   TABLE_W-1:0]       sw_tbl;
  logic                                sw_pop;
  logic         [    NUM_WQ-1:0]       wq_push;
  hf_wq_op_t                           wq_op;
  logic                                seq_commit;
  logic                                seq_abort;
  logic         [     SEQ_W-1:0]       seq_id;
  logic                                cmd_end;
  logic         [     SEQ_W-1:0]       cmd_end_seq;
  hf_cpl_t                             cmd_end_cpl;
  logic         [NUM_LEVELS-1:0]       alloc_pop_valid;
  logic         [   CHUNK_W-1:0]       alloc_pop_id    [NUM_LEVELS];
  logic         [NUM_LEVELS-1:0]       alloc_pop_err;
  logic         [NUM_LEVELS-1:0][15:0] pool_free;
  logic         [NUM_LEVELS-1:0][15:0] pool_reclaiming;
  logic         [   CHUNK_W-1:0]       meta_rd_id      [NUM_LEVELS];
  logic         [NUM_LEVELS-1:0]       meta_rd_valid;
  hf_meta_t                            meta_rd_data    [NUM_LEVELS];
  logic         [NUM_LEVELS-1:0]       meta_rd_double;
  logic         [NUM_LEVELS-1:0]       meta_wr;
  logic         [   CHUNK_W-1:0]       meta_wr_id      [NUM_LEVELS];
  hf_meta_t                            meta_wr_data    [NUM_LEVELS];
  hf_err_rpt_t                         err;
  logic                                restart;
  logic         [NUM_LEVELS-1:0]       pop_req;
  logic         [NUM_LEVELS-1:0]       alloc_push;
  logic         [   CHUNK_W-1:0]       alloc_push_id   [NUM_LEVELS];
  logic         [NUM_LEVELS-1:0]       meta_rd_req;
  logic         [NUM_LEVELS-1:0]       reclaim;
  logic         [   CHUNK_W-1:0]       reclaim_id      [NUM_LEVELS];
  logic         [     SEQ_W-1:0]       reclaim_seq     [NUM_LEVELS];

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The command FIFO holds its head until the planner takes it
  logic                                init_done_q;
  logic                                cmd_held_q;
  hf_cmd_t                             cmd_held;
  logic                                cmd_valid;
  hf_cmd_t                             cmd;
  logic                                cmd_ready;

  assign cmd_valid = cmd_held_q || cmd_new_valid_i;
  assign cmd       = cmd_held_q ? cmd_held : cmd_new_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      cmd_held_q  <= 1'b0;
      cmd_held    <= '0;
    end else begin
      init_done_q <= init_done_q || init_step_i;
      cmd_held_q  <= cmd_valid && !cmd_ready;
      cmd_held    <= cmd;
    end
  end

  // Command counts: taken, started by a commit or abort, ended, completed,
  // and the completions waiting in the completion FIFO
  logic [SEQ_W-1:0] taken_q;
  logic [SEQ_W-1:0] started_q;
  logic [SEQ_W-1:0] ended_q;
  logic [SEQ_W-1:0] done_q;
  logic [SEQ_W-1:0] done_seen_q;
  logic [SEQ_W-1:0] level_q;
  logic             take;
  logic             start;
  logic             cpl_now;
  logic             cpl_pop;
  logic [SEQ_W-1:0] open_cmds;
  logic [SEQ_W-1:0] seq_busy;
  logic [      8:0] cpl_room;
  logic [      8:0] cpl_free;
  logic [      3:0] inflight;

  // The sequencer counts a command from its start until a cycle after its
  // completion leaves, and the register block frees a completion entry a
  // cycle after the pop. Both may report more than that, never less.
  assign open_cmds = taken_q - done_q;
  assign seq_busy = started_q - done_seen_q;
  assign cpl_room = (level_q >= SEQ_W'(CPL_FIFO_DEPTH)) ? '0 : 9'(CPL_FIFO_DEPTH) - 9'(level_q);
  assign cpl_free = (cpl_free_pick_i < cpl_room) ? cpl_free_pick_i : cpl_room;
  assign inflight  = ((SEQ_W'(inflight_pick_i) > seq_busy) && (inflight_pick_i <= 4'(SLOTS + 1))) ?
      inflight_pick_i : 4'(seq_busy);
  assign cpl_now = cpl_now_i && (done_q != ended_q);
  assign cpl_pop = cpl_pop_i && (level_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_seen_q <= '0;
    end else begin
      done_seen_q <= done_q;
    end
  end
