// =============================================================================
// hf_ag_planner_split_formal_tb.sv : random stimulus for the split harness
// =============================================================================

module hf_ag_planner_split_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_AT = 21000;
  localparam int unsigned POOL = pool_chunks(1);

  logic                             clk = 1'b0;
  logic                             rst_n;
  logic        [         SEQ_W-1:0] seq;
  logic        [       TABLE_W-1:0] tbl;
  logic        [              63:0] prefix;
  logic        [       LEVEL_W-1:0] target;
  logic        [        ELEN_W-1:0] level_length;
  logic        [      NH_IDX_W-1:0] nh;
  logic        [     ROOT_BITS-1:0] range_base;
  logic        [ROOT_BITS-LANE_W:0] range_words;
  logic        [         LANES-1:0] range_lanes;
  logic                             leaf_capture;
  logic        [       LEVEL_W-1:0] walk_level;
  logic        [       CHUNK_W-1:0] walk_chunk;
  hf_entry_t                        walk_entry;
  logic        [     ROOT_BITS-1:0] walk_index;
  logic                             header_load;
  hf_header_t                       header;
  logic                             pop_start_pick;
  logic                             pop_end_pick;
  logic                             emit_advance;
  logic        [    NUM_LEVELS-1:0] pop_valid_pick;
  logic        [       CHUNK_W-1:0] pop_id          [NUM_LEVELS];
  logic        [    NUM_LEVELS-1:0] pop_err;
  logic        [    NUM_LEVELS-1:0] release_pick;
  logic        [       CHUNK_W-1:0] release_id      [NUM_LEVELS];
  logic        [    NUM_LEVELS-1:0] reclaim_pick;
  logic        [       CHUNK_W-1:0] reclaim_id      [NUM_LEVELS];
  int unsigned                      returns = 0;
  int unsigned                      deep_writes = 0;
  int unsigned                      links = 0;
  int unsigned                      reclaims = 0;

  always #5 clk = !clk;

  hf_ag_planner_split_formal u_harness (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .seq_i           (seq),
      .tbl_i           (tbl),
      .prefix_i        (prefix),
      .target_i        (target),
      .level_length_i  (level_length),
      .nh_i            (nh),
      .range_base_i    (range_base),
      .range_words_i   (range_words),
      .range_lanes_i   (range_lanes),
      .leaf_capture_i  (leaf_capture),
      .walk_level_i    (walk_level),
      .walk_chunk_i    (walk_chunk),
      .walk_entry_i    (walk_entry),
      .walk_index_i    (walk_index),
      .header_load_i   (header_load),
      .header_i        (header),
      .pop_start_pick_i(pop_start_pick),
      .pop_end_pick_i  (pop_end_pick),
      .emit_advance_i  (emit_advance),
      .pop_valid_pick_i(pop_valid_pick),
      .pop_id_i        (pop_id),
      .pop_err_i       (pop_err),
      .release_pick_i  (release_pick),
      .release_id_i    (release_id),
      .reclaim_pick_i  (reclaim_pick),
      .reclaim_id_i    (reclaim_id)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // The inputs keep to the harness assumptions: an answer names a free chunk
  // or is an error, the target stays through a round, no leaf is captured in
  // a round, and the emit advances only between its start and its last word
  initial begin
    rst_n          = 1'b0;
    seq            = '0;
    tbl            = '0;
    prefix         = '0;
    target         = '0;
    level_length   = '0;
    nh             = '0;
    range_base     = '0;
    range_words    = '0;
    range_lanes    = '0;
    leaf_capture   = 1'b0;
    walk_level     = '0;
    walk_chunk     = '0;
    walk_entry     = '0;
    walk_index     = '0;
    header_load    = 1'b0;
    header         = '0;
    pop_start_pick = 1'b0;
    pop_end_pick   = 1'b0;
    emit_advance   = 1'b0;
    pop_valid_pick = '0;
    pop_err        = '0;
    release_pick   = '0;
    reclaim_pick   = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      pop_id[level]     = '0;
      release_id[level] = '0;
      reclaim_id[level] = '0;
    end
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      returns += int'(u_harness.alloc_push != '0);
      deep_writes += int'((u_harness.meta_wr & (u_harness.meta_wr - 1'b1)) != '0);
      links += int'(u_harness.in_window && u_harness.emit_done);
      reclaims += int'(u_harness.reclaim_now != '0);
      #1;
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        #2 rst_n = 1'b1;
      end

      // Command fields, held through a round and mostly through its emit
      if (!u_harness.round_q && ($urandom_range(15) == 0)) begin
        seq          = SEQ_W'($urandom);
        tbl          = TABLE_W'($urandom);
        prefix       = {$urandom, $urandom};
        target       = LEVEL_W'($urandom_range(NUM_LEVELS - 1));
        level_length = ELEN_W'($urandom_range(STRIDE));
        nh           = NH_IDX_W'($urandom);
        range_base   = ROOT_BITS'($urandom);
        range_words  = (ROOT_BITS - LANE_W + 1)'($urandom_range(1, CHUNK_WORDS));
        range_lanes  = LANES'($urandom);
      end

      // Leaf and header
      leaf_capture     = !u_harness.round_q && ($urandom_range(7) == 0);
      walk_level       = LEVEL_W'($urandom_range(NUM_LEVELS - 1));
      walk_chunk       = CHUNK_W'($urandom_range(POOL - 1));
      walk_entry       = hf_entry_t'($urandom);
      walk_entry.child = 1'b0;
      walk_index       = ROOT_BITS'($urandom);
      header_load      = ($urandom_range(15) == 0);
      header           = hf_header_t'($urandom);

      // Round controls
      pop_start_pick   = ($urandom_range(3) == 0);
      pop_end_pick     = ($urandom_range(1) == 0);

      // Allocators
      for (int level = 0; level < NUM_LEVELS; level++) begin
        logic [CHUNK_W-1:0] id;
        id = CHUNK_W'($urandom_range(POOL - 1));
        pop_valid_pick[level] = ($urandom_range(1) == 0);
        pop_id[level] = id;
        pop_err[level] = ($urandom_range(5) == 0) ||
            (u_harness.chunk_q[level][id[$clog2(POOL)-1:0]] != u_harness.CHUNK_FREE);
        release_pick[level] = ($urandom_range(3) == 0);
        release_id[level] = CHUNK_W'($urandom_range(POOL - 1));
        reclaim_pick[level] = ($urandom_range(15) == 0);
        reclaim_id[level] = CHUNK_W'($urandom_range(POOL - 1));
      end

      // The emit reads the settled round state
      #1;
      emit_advance = u_harness.emitted_q && !u_harness.round_q && !u_harness.emit_done &&
          ($urandom_range(1) == 0);
    end

    $display(
        "split harness: %0d returns, %0d rounds of two or more chunks, %0d link cycles, %0d reclaims",
        returns, deep_writes, links, reclaims);
    if ((returns == 0) || (deep_writes == 0) || (links == 0) || (reclaims == 0)) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
