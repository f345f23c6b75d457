// =============================================================================
// hf_planner_split.sv : split pool checks, pops, new chunks and link
// =============================================================================

`include "hf_assert.svh"

module hf_planner_split
  import hf_pkg::*;
#(
    parameter int unsigned WQ_IDX_W = $clog2(NUM_WQ)
) (
    input logic clk_i,
    input logic rst_ni,

    // Command fields
    input logic [         SEQ_W-1:0] seq_i,
    input logic [       TABLE_W-1:0] tbl_i,
    input logic [              63:0] prefix_i,
    input logic [       LEVEL_W-1:0] target_i,
    input logic [        ELEN_W-1:0] level_length_i,
    input logic [      NH_IDX_W-1:0] nh_i,
    input logic [     ROOT_BITS-1:0] range_base_i,
    input logic [ROOT_BITS-LANE_W:0] range_words_i,
    input logic [         LANES-1:0] range_lanes_i,

    // Leaf met by the walk
    input logic                       leaf_capture_i,
    input logic       [  LEVEL_W-1:0] walk_level_i,
    input logic       [  CHUNK_W-1:0] walk_chunk_i,
    input hf_entry_t                  walk_entry_i,
    input logic       [ROOT_BITS-1:0] walk_index_i,
    input logic                       header_load_i,
    input hf_header_t                 header_i,

    // Phase controls
    input  logic pop_start_i,
    input  logic pop_return_i,
    input  logic chunk_write_i,
    input  logic emit_start_i,
    input  logic emit_advance_i,
    output logic pool_short_o,
    output logic pool_dead_o,
    output logic pop_busy_o,
    output logic pop_failed_o,
    output logic emit_done_o,

    // Operations
    output hf_wq_op_t                split_op_o,
    output logic      [WQ_IDX_W-1:0] split_queue_o,
    output hf_wq_op_t                link_op_o,
    output logic      [ LEVEL_W-1:0] leaf_level_o,
    output logic                     leaf_inherited_o,
    output logic      [  LANE_W-1:0] leaf_lane_o,

    // Chunk allocators
    output logic     [NUM_LEVELS-1:0]              alloc_pop_req_o,
    input  logic     [NUM_LEVELS-1:0]              alloc_pop_valid_i,
    input  logic     [   CHUNK_W-1:0]              alloc_pop_id_i   [NUM_LEVELS],
    input  logic     [NUM_LEVELS-1:0]              alloc_pop_err_i,
    output logic     [NUM_LEVELS-1:0]              alloc_push_o,
    input  logic     [NUM_LEVELS-1:0][       15:0] pool_free_i,
    input  logic     [NUM_LEVELS-1:0][       15:0] pool_reclaiming_i,
    output logic     [NUM_LEVELS-1:0][CHUNK_W-1:0] new_id_o,
    output logic     [NUM_LEVELS-1:0]              meta_wr_o,
    output hf_meta_t                               meta_wr_data_o   [NUM_LEVELS]
);

  localparam int unsigned IDX_W = ROOT_BITS;
  localparam int unsigned WORDS_W = ROOT_BITS - LANE_W + 1;
  localparam int unsigned WORD_IDX_W = WORD_INDEX_W;

  logic       [   LEVEL_W-1:0]              leaf_level_q;
  logic                                     leaf_inherited_q;
  logic       [    ELEN_W-1:0]              leaf_length_q;
  hf_rd_req_t                               leaf_addr_q;
  logic       [    LANE_W-1:0]              leaf_lane_q;
  hf_header_t                               split_header_q;
  logic       [NUM_LEVELS-1:0]              split_need;
  logic       [NUM_LEVELS-1:0]              pop_pend_q;
  logic       [NUM_LEVELS-1:0]              pop_err_q;
  logic       [NUM_LEVELS-1:0][CHUNK_W-1:0] new_id_q;
  logic       [   CHUNK_W-1:0]              emit_id;
  logic       [   CHUNK_W-1:0]              next_id;
  logic       [   CHUNK_W-1:0]              link_id;
  logic       [   LEVEL_W-1:0]              emit_level_q;
  logic       [   WORDS_W-1:0]              emit_step_q;
  logic                                     split_last;

  // ===========================================================================
  // Pool checks
  // ===========================================================================

  // One chunk per level from below the leaf down to the target
  always_comb begin
    split_need   = '0;
    pool_short_o = 1'b0;
    pool_dead_o  = 1'b0;
    for (int level = 1; level < NUM_LEVELS; level++) begin
      if ((LEVEL_W'(level) > leaf_level_q) && (LEVEL_W'(level) <= target_i)) begin
        split_need[level] = 1'b1;
        if (pool_free_i[level] == '0) begin
          pool_short_o = 1'b1;
          if (pool_reclaiming_i[level] == '0) begin
            pool_dead_o = 1'b1;
          end
        end
      end
    end
  end

  assign pop_busy_o   = (pop_pend_q != '0);
  assign pop_failed_o = (pop_err_q != '0);
  assign emit_done_o  = (emit_level_q > target_i);

  // A level index is 3 bits wide and passes the last level, where the new
  // ID reads as zero rather than past the end of the array
  function automatic logic [CHUNK_W-1:0] level_id(logic [NUM_LEVELS-1:0][CHUNK_W-1:0] ids,
                                                  logic [LEVEL_W-1:0] level);
    level_id = '0;
    for (int slot = 0; slot < NUM_LEVELS; slot++) begin
      if (level == LEVEL_W'(slot)) begin
        level_id = ids[slot];
      end
    end
  endfunction

  assign emit_id = level_id(new_id_q, emit_level_q);
  assign next_id = level_id(new_id_q, emit_level_q + 1'b1);
  assign link_id = level_id(new_id_q, leaf_level_q + 1'b1);

  // ===========================================================================
  // New chunk words
  // ===========================================================================

  // Header first, then one pivot above the target or the prefix's entries at it
  always_comb begin
    hf_word_t              word;
    hf_entry_t             own;
    logic      [IDX_W-1:0] index;
    own.child     = 1'b0;
    own.inherited = 1'b0;
    own.length    = level_length_i;
    own.payload   = nh_i;
    word          = CLEAN_WORD;
    index         = '0;
    split_queue_o = WQ_IDX_W'(emit_level_q);
    split_last    = 1'b0;
    if (emit_step_q == '0) begin
      split_op_o = make_op(seq_i, WQ_FRESH, header_addr(emit_level_q, emit_id), '1,
                           WORD_DATA_W'(split_header_q));
    end else if (emit_level_q != target_i) begin
      index = key_index(prefix_i, emit_level_q);
      word[index[LANE_W-1:0]] = '{child: 1'b1, inherited: 1'b1, length: '0, payload: next_id};
      split_op_o = make_op(seq_i, WQ_FRESH, entry_addr(emit_level_q, tbl_i, emit_id, index), '1,
                           WORD_DATA_W'(word));
    end else begin
      index = range_base_i + IDX_W'(32'(emit_step_q - 1'b1) << LANE_W);
      for (int lane = 0; lane < LANES; lane++) begin
        if (range_lanes_i[lane]) begin
          word[lane] = own;
        end
      end
      split_op_o = make_op(seq_i, WQ_FRESH, entry_addr(emit_level_q, tbl_i, emit_id, index), '1,
                           WORD_DATA_W'(word));
      split_last = (emit_step_q == range_words_i);
    end
  end

  // Leaf rewritten as a pivot to the first new chunk
  always_comb begin
    hf_word_t  word;
    hf_entry_t pivot;
    pivot.child = 1'b1;
    pivot.inherited = leaf_inherited_q;
    pivot.length = leaf_length_q;
    pivot.payload = link_id;
    word = '0;
    word[leaf_lane_q] = pivot;
    link_op_o = make_op(seq_i, WQ_LIVE, leaf_addr_q, LANES'(1) << leaf_lane_q, WORD_DATA_W'(word));
  end

  assign leaf_level_o     = leaf_level_q;
  assign leaf_inherited_o = leaf_inherited_q;
  assign leaf_lane_o      = leaf_lane_q;
  assign new_id_o         = new_id_q;

  // ===========================================================================
  // Records of the new chunks
  // ===========================================================================

  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic     [     IDX_W-1:0] index;
      logic     [WORD_IDX_W-1:0] word_index;
      logic     [          63:0] path;
      hf_meta_t                  meta;
      index          = key_index(prefix_i, LEVEL_W'(level));
      word_index     = index_word(index);
      path           = chunk_path(prefix_i, LEVEL_W'(level));
      meta           = '0;
      meta.allocated = 1'b1;
      meta.tbl       = tbl_i;
      meta.path      = path[63-:PATH_W];
      meta.header    = split_header_q;
      if (LEVEL_W'(level) == target_i) begin
        meta.owns = CNT_W'(1) << (STRIDE - int'(level_length_i));
        for (int word = 0; word < CHUNK_WORDS; word++) begin
          meta.dirty_mask[word] = (WORDS_W'(word) >= WORDS_W'(32'(range_base_i) >> LANE_W)) &&
              (WORDS_W'(word) < WORDS_W'(32'(range_base_i) >> LANE_W) + range_words_i);
        end
      end else begin
        meta.pivots                   = CNT_W'(1);
        meta.inherit_mask[word_index] = 1'b1;
        meta.dirty_mask[word_index]   = 1'b1;
      end
      meta_wr_data_o[level] = meta;
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_level_q   <= '0;
      leaf_inherited_q <= 1'b0;
      leaf_length_q  <= '0;
      leaf_addr_q    <= '0;
      leaf_lane_q    <= '0;
      split_header_q <= '0;
      emit_level_q   <= '0;
      emit_step_q    <= '0;
    end else begin
      // The leaf's own route is the default header of the new chunks
      if (leaf_capture_i) begin
        leaf_level_q          <= walk_level_i;
        leaf_inherited_q      <= walk_entry_i.inherited;
        leaf_length_q         <= walk_entry_i.length;
        leaf_addr_q           <= entry_addr(walk_level_i, tbl_i, walk_chunk_i, walk_index_i);
        leaf_lane_q           <= walk_index_i[LANE_W-1:0];
        split_header_q.valid  <= 1'b1;
        split_header_q.length <= level_base(walk_level_i) + PLEN_W'(walk_entry_i.length);
        split_header_q.nh     <= walk_entry_i.payload;
      end else if (header_load_i) begin
        split_header_q <= header_i;
      end

      // Fresh chunks top down, the header first and then the words
      if (emit_start_i) begin
        emit_level_q <= leaf_level_q + 1'b1;
        emit_step_q  <= '0;
      end else if (emit_advance_i) begin
        if (((emit_level_q != target_i) && (emit_step_q == WORDS_W'(1))) || split_last) begin
          emit_level_q <= emit_level_q + 1'b1;
          emit_step_q  <= '0;
        end else begin
          emit_step_q <= emit_step_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_pop_req_o <= '0;
      alloc_push_o    <= '0;
      meta_wr_o       <= '0;
      pop_pend_q      <= '0;
      pop_err_q       <= '0;
      new_id_q        <= '0;
    end else begin
      alloc_pop_req_o <= pop_start_i ? split_need : '0;
      alloc_push_o    <= pop_return_i ? (split_need & ~pop_err_q) : '0;
      meta_wr_o       <= chunk_write_i ? split_need : '0;
      if (pop_start_i) begin
        pop_err_q <= '0;
      end
      for (int level = 0; level < NUM_LEVELS; level++) begin
        if (alloc_pop_valid_i[level] && pop_pend_q[level]) begin
          new_id_q[level]  <= alloc_pop_id_i[level];
          pop_err_q[level] <= alloc_pop_err_i[level];
        end
      end
      pop_pend_q <= (pop_pend_q & ~alloc_pop_valid_i) | (pop_start_i ? split_need : '0);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT(a_pop_one_outstanding, !(pop_start_i && pop_busy_o))
  `HF_ASSERT(a_pop_answered, (alloc_pop_valid_i & ~pop_pend_q) == '0)
  `HF_ASSERT(a_pop_after_check, pop_start_i |-> !pool_short_o)
  `HF_ASSERT(a_emit_level_range, emit_advance_i |-> (emit_level_q < LEVEL_W'(NUM_LEVELS)))
  `HF_ASSERT(a_split_below_leaf, pop_start_i |-> (leaf_level_q < target_i))
  `HF_ASSERT(a_emit_after_pops, (emit_start_i || emit_advance_i) |-> !pop_busy_o)
  `HF_ASSERT(a_emit_in_range, emit_advance_i |-> !emit_done_o)
  `HF_ASSERT(a_leaf_not_pivot, leaf_capture_i |-> !walk_entry_i.child)
  `HF_ASSERT(
      a_next_level_range,
      (emit_advance_i && (emit_step_q != '0) && (emit_level_q != target_i)) |-> (32'(emit_level_q) + 1 < NUM_LEVELS))
  `HF_ASSERT(a_link_level_range, chunk_write_i |-> (32'(leaf_level_q) + 1 < NUM_LEVELS))

endmodule
