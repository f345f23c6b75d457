// =============================================================================
// hf_ag_planner_push_formal_tb.sv : random stimulus for the push harness
// =============================================================================

module hf_ag_planner_push_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_AT = 21000;
  localparam int unsigned POOL = pool_chunks(1);
  localparam int unsigned PUSH_TAG_W = 1 + LEVEL_W + WORD_INDEX_W;

  logic                         clk = 1'b0;
  logic                         rst_n;
  logic        [     SEQ_W-1:0] seq;
  logic        [   TABLE_W-1:0] tbl;
  hf_header_t                   header;
  logic        [   LEVEL_W-1:0] target;
  logic        [          63:0] prefix;
  logic                         seed_valid_pick;
  logic        [   CHUNK_W-1:0] seed_chunk;
  logic        [ ROOT_BITS-1:0] seed_index;
  logic                         rebuild_valid;
  logic        [   LEVEL_W-1:0] rebuild_level;
  logic        [   CHUNK_W-1:0] rebuild_chunk;
  logic                         rd_ready;
  logic                         rsp_valid_pick;
  hf_rd_rsp_t                   rsp;
  logic        [PUSH_TAG_W-1:0] rsp_tag;
  logic                         op_ready;
  hf_meta_t                     meta_rd_data    [NUM_LEVELS];
  logic        [NUM_LEVELS-1:0] meta_rd_double;
  logic                         err_ready;
  int unsigned                  quiet = 0;
  int unsigned                  ops = 0;
  int unsigned                  deep_ops = 0;
  int unsigned                  answers = 0;

  always #5 clk = !clk;

  hf_ag_planner_push_formal u_harness (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .seq_i            (seq),
      .tbl_i            (tbl),
      .header_i         (header),
      .target_i         (target),
      .prefix_i         (prefix),
      .seed_valid_pick_i(seed_valid_pick),
      .seed_chunk_i     (seed_chunk),
      .seed_index_i     (seed_index),
      .rebuild_valid_i  (rebuild_valid),
      .rebuild_level_i  (rebuild_level),
      .rebuild_chunk_i  (rebuild_chunk),
      .rd_ready_i       (rd_ready),
      .rsp_valid_pick_i (rsp_valid_pick),
      .rsp_i            (rsp),
      .rsp_tag_i        (rsp_tag),
      .op_ready_i       (op_ready),
      .meta_rd_data_i   (meta_rd_data),
      .meta_rd_double_i (meta_rd_double),
      .err_ready_i      (err_ready)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // The inputs keep to the harness assumptions and to the engine's own: the
  // command fields change only while the engine is idle, seeds go to a level
  // with a unit, a rebuild comes only to an idle engine with no seed beside
  // it, and each answer carries the tag of the oldest open read
  initial begin
    rst_n           = 1'b0;
    seq             = '0;
    tbl             = '0;
    header          = '0;
    target          = '0;
    prefix          = '0;
    seed_valid_pick = 1'b0;
    seed_chunk      = '0;
    seed_index      = '0;
    rebuild_valid   = 1'b0;
    rebuild_level   = 3'd1;
    rebuild_chunk   = '0;
    rd_ready        = 1'b0;
    rsp_valid_pick  = 1'b0;
    rsp             = '0;
    rsp_tag         = '0;
    op_ready        = 1'b0;
    meta_rd_double  = '0;
    err_ready       = 1'b0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      meta_rd_data[level] = '0;
    end
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      ops += int'(u_harness.op_valid && op_ready);
      deep_ops += int'(u_harness.op_valid && op_ready && (32'(u_harness.op_queue) > 1));
      answers += int'(u_harness.rsp_pop);
      #1;
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        #2 rst_n = 1'b1;
        quiet = 0;
      end

      // Command fields
      if (u_harness.idle && ($urandom_range(7) == 0)) begin
        seq    = SEQ_W'($urandom);
        tbl    = TABLE_W'($urandom);
        header = hf_header_t'($urandom);
        target = LEVEL_W'($urandom_range(NUM_LEVELS - 2));
        prefix = {$urandom, $urandom};
      end

      // Seeds and rebuilds
      rebuild_valid   = u_harness.idle && (quiet == 0) && ($urandom_range(31) == 0);
      rebuild_level   = LEVEL_W'($urandom_range(1, NUM_LEVELS - 1));
      rebuild_chunk   = CHUNK_W'($urandom_range(POOL - 1));
      quiet           = rebuild_valid ? 2 : ((quiet > 0) ? quiet - 1 : 0);
      seed_valid_pick = !rebuild_valid && (quiet == 0) && ($urandom_range(7) == 0);
      seed_chunk      = CHUNK_W'($urandom_range(POOL - 1));
      seed_index      = ROOT_BITS'($urandom);

      // Read port, answers in order with the read's tag
      rd_ready        = ($urandom_range(1) == 0) && (u_harness.open_q != '1);
      rsp_valid_pick  = ($urandom_range(1) == 0);
      rsp             = hf_rd_rsp_t'({$urandom, $urandom, $urandom});
      rsp.double      = ($urandom_range(15) == 0);
      rsp_tag         = u_harness.tag_q[u_harness.oldest_q];

      // Write queues, records and error log
      op_ready        = ($urandom_range(2) != 0);
      for (int level = 0; level < NUM_LEVELS; level++) begin
        meta_rd_data[level]   = hf_meta_t'({$urandom, $urandom, $urandom});
        meta_rd_double[level] = ($urandom_range(15) == 0);
      end
      err_ready = ($urandom_range(1) == 0);
    end

    $display("push harness: %0d header ops, %0d below the first chunk level, %0d answers", ops,
             deep_ops, answers);
    if ((ops == 0) || (deep_ops == 0) || (answers == 0)) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
