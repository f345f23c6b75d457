// =============================================================================
// hf_ag_planner_split_formal.sv : split pops, returns and ops
// =============================================================================

`include "hf_assert.svh"

module hf_ag_planner_split_formal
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

    // Back
    input logic                       leaf_capture_i,
    input logic       [  LEVEL_W-1:0] walk_level_i,
    input logic       [  CHUNK_W-1:0] walk_chunk_i,
    input hf_entry_t                  walk_entry_i,
    input logic       [ROOT_BITS-1:0] walk_index_i,
    input logic                       header_load_i,
    input hf_header_t                 header_i,
    input logic                       pop_start_pick_i,
    input logic                       pop_end_pick_i,
    input logic                       emit_advance_i,

    // Chunk allocators
    input logic [NUM_LEVELS-1:0] pop_valid_pick_i,
    input logic [   CHUNK_W-1:0] pop_id_i        [NUM_LEVELS],
    input logic [NUM_LEVELS-1:0] pop_err_i,
    input logic [NUM_LEVELS-1:0] release_pick_i,
    input logic [   CHUNK_W-1:0] release_id_i    [NUM_LEVELS],
    input logic [NUM_LEVELS-1:0] reclaim_pick_i,
    input logic [   CHUNK_W-1:0] reclaim_id_i    [NUM_LEVELS]
);

  localparam int unsigned POOL = pool_chunks(1);
  localparam int unsigned POOL_W = $clog2(POOL);

  typedef enum logic [1:0] {
    CHUNK_FREE,
    CHUNK_OWNED,
    CHUNK_RECLAIM
  } chunk_state_e;

  function automatic logic entry_array(hf_array_e array);
    return 6'(array) <= 6'(ARR_ENT_L64);
  endfunction

  function automatic logic chunk_array(hf_array_e array);
    return ((6'(array) >= 6'(ARR_ENT_L24)) && (6'(array) <= 6'(ARR_ENT_L64))) ||
        ((6'(array) >= 6'(ARR_HDR_L24)) && (6'(array) <= 6'(ARR_HDR_L64)));
  endfunction

  function automatic logic same_word(hf_wq_op_t op, hf_rd_req_t addr);
    return (op.array == addr.array) && (op.bank == addr.bank) && (op.row == addr.row);
  endfunction

  function automatic logic in_pool(logic [CHUNK_W-1:0] id);
    return 32'(id) < POOL;
  endfunction

  // ===========================================================================
  // Back model
  // ===========================================================================

  // A pop round starts below the leaf's level and runs from the pop start to
  // the cycle the back sees no pop in flight. There the back either returns
  // the chunks of a failed round or writes their records and starts the
  // emit. The leaf and target stay in place through the round, and the emit
  // advances only between its start and its last word, as the plan's proof
  // shows (p_split_round).
  logic                     round_q;
  logic      [ LEVEL_W-1:0] round_target_q;
  logic                     emitted_q;
  logic                     pop_start;
  logic                     round_end;
  logic                     pop_return;
  logic                     chunk_write;
  logic                     pool_short;
  logic                     pool_dead;
  logic                     pop_busy;
  logic                     pop_failed;
  logic                     emit_done;
  hf_wq_op_t                split_op;
  logic      [WQ_IDX_W-1:0] split_queue;
  hf_wq_op_t                link_op;
  logic      [ LEVEL_W-1:0] leaf_level;
  logic                     leaf_inherited;
  logic      [  LANE_W-1:0] leaf_lane;
  logic                     in_window;
  logic                     window_reclaim;

  assign pop_start = pop_start_pick_i && !round_q && !pool_short && !leaf_capture_i &&
      (leaf_level < target_i);
  assign round_end = pop_end_pick_i && round_q && !pop_busy;
  assign pop_return = round_end && pop_failed;
  assign chunk_write = round_end && !pop_failed;

  // ===========================================================================
  // Allocator model
  // ===========================================================================

  // One answer per request, at least a cycle later, with a free chunk or an
  // error, and a reclaimed chunk comes back free when the allocator releases
  // it. Level 16 has no pool.
  chunk_state_e [NUM_LEVELS-1:0][   POOL-1:0] chunk_q;
  logic         [NUM_LEVELS-1:0][   POOL-1:0] written_q;
  logic         [NUM_LEVELS-1:0][   POOL-1:0] linked_q;
  logic         [NUM_LEVELS-1:0][CHUNK_W-1:0] last_pop_q;
  logic         [NUM_LEVELS-1:0]              pop_pend_q;
  logic         [NUM_LEVELS-1:0]              pop_req;
  logic         [NUM_LEVELS-1:0]              alloc_push;
  logic         [NUM_LEVELS-1:0]              pop_answer;
  logic         [NUM_LEVELS-1:0]              pop_ok;
  logic         [NUM_LEVELS-1:0]              pop_err;
  logic         [NUM_LEVELS-1:0]              release_now;
  logic         [NUM_LEVELS-1:0]              reclaim_now;
  logic         [NUM_LEVELS-1:0][       15:0] free_chunks;
  logic         [NUM_LEVELS-1:0][       15:0] reclaim_chunks;
  logic         [NUM_LEVELS-1:0][CHUNK_W-1:0] new_id;
  logic         [NUM_LEVELS-1:0]              meta_wr;
  hf_meta_t                                   meta_wr_data    [NUM_LEVELS];
  logic                                       window_q;
  logic         [   LEVEL_W-1:0]              window_target_q;
  logic         [   LEVEL_W-1:0]              leaf_q;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic [POOL_W-1:0] pop_slot;
      logic [POOL_W-1:0] release_slot;
      logic [POOL_W-1:0] reclaim_slot;
      pop_slot = pop_id_i[level][POOL_W-1:0];
      release_slot = release_id_i[level][POOL_W-1:0];
      reclaim_slot = reclaim_id_i[level][POOL_W-1:0];
      pop_answer[level] = (level > 0) && pop_pend_q[level] && pop_valid_pick_i[level];
      pop_err[level] = pop_answer[level] && pop_err_i[level];
      pop_ok[level] = !pop_answer[level] || pop_err_i[level] ||
          (in_pool(pop_id_i[level]) && (chunk_q[level][pop_slot] == CHUNK_FREE));
      release_now[level] = (level > 0) && release_pick_i[level] && in_pool(release_id_i[level]) &&
          (chunk_q[level][release_slot] == CHUNK_RECLAIM);

      // A chunk whose record was written may be reclaimed by a later command
      reclaim_now[level] = (level > 0) && reclaim_pick_i[level] && in_pool(reclaim_id_i[level]) &&
          !round_q && (chunk_q[level][reclaim_slot] == CHUNK_OWNED) &&
          written_q[level][reclaim_slot];

      free_chunks[level] = '0;
      reclaim_chunks[level] = '0;
      if (level > 0) begin
        for (int c = 0; c < POOL; c++) begin
          free_chunks[level]    = free_chunks[level] + 16'(chunk_q[level][c] == CHUNK_FREE);
          reclaim_chunks[level] = reclaim_chunks[level] + 16'(chunk_q[level][c] == CHUNK_RECLAIM);
        end
      end
      free_chunks[level] = free_chunks[level] -
          16'(pop_pend_q[level] && (free_chunks[level] != '0));
    end
  end

  // ===========================================================================
  // Split
  // ===========================================================================

  hf_planner_split #(
      .WQ_IDX_W(WQ_IDX_W)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .seq_i            (seq_i),
      .tbl_i            (tbl_i),
      .prefix_i         (prefix_i),
      .target_i         (target_i),
      .level_length_i   (level_length_i),
      .nh_i             (nh_i),
      .range_base_i     (range_base_i),
      .range_words_i    (range_words_i),
      .range_lanes_i    (range_lanes_i),
      .leaf_capture_i   (leaf_capture_i),
      .walk_level_i     (walk_level_i),
      .walk_chunk_i     (walk_chunk_i),
      .walk_entry_i     (walk_entry_i),
      .walk_index_i     (walk_index_i),
      .header_load_i    (header_load_i),
      .header_i         (header_i),
      .pop_start_i      (pop_start),
      .pop_return_i     (pop_return),
      .chunk_write_i    (chunk_write),
      .emit_start_i     (chunk_write),
      .emit_advance_i   (emit_advance_i),
      .pool_short_o     (pool_short),
      .pool_dead_o      (pool_dead),
      .pop_busy_o       (pop_busy),
      .pop_failed_o     (pop_failed),
      .emit_done_o      (emit_done),
      .split_op_o       (split_op),
      .split_queue_o    (split_queue),
      .link_op_o        (link_op),
      .leaf_level_o     (leaf_level),
      .leaf_inherited_o (leaf_inherited),
      .leaf_lane_o      (leaf_lane),
      .alloc_pop_req_o  (pop_req),
      .alloc_pop_valid_i(pop_answer),
      .alloc_pop_id_i   (pop_id_i),
      .alloc_pop_err_i  (pop_err),
      .alloc_push_o     (alloc_push),
      .pool_free_i      (free_chunks),
      .pool_reclaiming_i(reclaim_chunks),
      .new_id_o         (new_id),
      .meta_wr_o        (meta_wr),
      .meta_wr_data_o   (meta_wr_data)
  );

  // ===========================================================================
  // Links
  // ===========================================================================

  // A chunk counts as linked from the first op that names it as a pivot:
  // the pivot of an upper new chunk in a pushed FRESH word, or the link
  // offered at the end of the emit. Ops before a pop never count for it.
  hf_word_t                            split_word;
  hf_word_t                            link_word;
  logic     [NUM_LEVELS-1:0][POOL-1:0] link_mark;

  assign split_word = hf_word_t'(split_op.data);
  assign link_word  = hf_word_t'(link_op.data);

  always_comb begin
    link_mark = '0;
    for (int level = 1; level + 1 < NUM_LEVELS; level++) begin
      if (emit_advance_i && (split_op.array == hf_pkg::entry_array(level))) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (split_word[lane].child && in_pool(split_word[lane].payload)) begin
            link_mark[level+1][split_word[lane].payload[POOL_W-1:0]] = 1'b1;
          end
        end
      end
    end
    for (int level = 1; level < NUM_LEVELS; level++) begin
      if (in_window && emit_done && (32'(leaf_q) + 1 == level)) begin
        for (int lane = 0; lane < LANES; lane++) begin
          logic [PAYLOAD_W-1:0] payload;
          payload = link_word[lane].payload;
          if (link_op.lanes[lane] && link_word[lane].child && in_pool(payload)) begin
            link_mark[level][payload[POOL_W-1:0]] = 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Chunk owners
  // ===========================================================================

  // A popped chunk is owned until returned or reclaimed. Its record is
  // written when the round commits, which is the step before its link.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q         <= 1'b0;
      round_target_q  <= '0;
      emitted_q       <= 1'b0;
      pop_pend_q      <= '0;
      chunk_q         <= {NUM_LEVELS * POOL{CHUNK_FREE}};
      written_q       <= '0;
      linked_q        <= '0;
      last_pop_q      <= '0;
      window_q        <= 1'b0;
      window_target_q <= '0;
      leaf_q          <= '0;
    end else begin
      if (pop_start) begin
        round_q        <= 1'b1;
        round_target_q <= target_i;
      end else if (round_end) begin
        round_q <= 1'b0;
      end
      emitted_q <= emitted_q || chunk_write;
      if (leaf_capture_i) begin
        leaf_q <= walk_level_i;
      end
      linked_q <= linked_q | link_mark;
      for (int level = 1; level < NUM_LEVELS; level++) begin
        if (pop_answer[level]) begin
          pop_pend_q[level] <= 1'b0;
        end else if (pop_req[level]) begin
          pop_pend_q[level] <= 1'b1;
        end
        if (release_now[level]) begin
          chunk_q[level][release_id_i[level][POOL_W-1:0]] <= CHUNK_FREE;
        end
        if (reclaim_now[level]) begin
          chunk_q[level][reclaim_id_i[level][POOL_W-1:0]] <= CHUNK_RECLAIM;
        end
        if (pop_answer[level] && !pop_err_i[level]) begin
          chunk_q[level][pop_id_i[level][POOL_W-1:0]]   <= CHUNK_OWNED;
          written_q[level][pop_id_i[level][POOL_W-1:0]] <= 1'b0;
          linked_q[level][pop_id_i[level][POOL_W-1:0]]  <= 1'b0;
          last_pop_q[level]                             <= pop_id_i[level];
        end
        if (alloc_push[level]) begin
          chunk_q[level][new_id[level][POOL_W-1:0]] <= CHUNK_FREE;
        end
        if (meta_wr[level]) begin
          written_q[level][new_id[level][POOL_W-1:0]] <= 1'b1;
        end
      end

      // The span from a round's commit to the next leaf or target, in which
      // the emit names the round's chunks
      if (chunk_write) begin
        window_q        <= 1'b1;
        window_target_q <= target_i;
      end else if (leaf_capture_i || pop_start || (target_i != window_target_q) ||
                   window_reclaim) begin
        window_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Contract
  // ===========================================================================

  // One pop at a time and only while the pool has a chunk, only chunks
  // handed out go back and never one whose record was written or that an op
  // linked, records are written only of chunks handed out, and the ops carry
  // the command's number, FRESH to chunk arrays once the first emit has
  // started and the link LIVE to an entry, and the leaf level is that of the
  // last leaf
  logic pop_req_ok;
  logic return_ok;
  logic unlinked_ok;
  logic write_ok;
  logic op_ok;

  always_comb begin
    pop_req_ok  = 1'b1;
    return_ok   = 1'b1;
    unlinked_ok = 1'b1;
    write_ok    = 1'b1;
    for (int level = 1; level < NUM_LEVELS; level++) begin
      logic [POOL_W-1:0] slot;
      logic              owned;
      slot  = new_id[level][POOL_W-1:0];
      owned = in_pool(new_id[level]) && (chunk_q[level][slot] == CHUNK_OWNED);
      if (pop_req[level]) begin
        pop_req_ok &= !pop_pend_q[level] && (free_chunks[level] != '0);
      end
      if (alloc_push[level]) begin
        return_ok &= owned && !written_q[level][slot];
        unlinked_ok &= owned && !linked_q[level][slot];
      end
      if (meta_wr[level]) begin
        write_ok &= owned;
      end
    end
  end

  logic fresh_array;
  logic link_array;

  assign fresh_array = chunk_array(split_op.array);
  assign link_array = entry_array(link_op.array);
  assign op_ok = (split_op.seq == seq_i) && (split_op.cls == WQ_FRESH) &&
      (!emitted_q || fresh_array) && (link_op.seq == seq_i) && (link_op.cls == WQ_LIVE) &&
      link_array && (leaf_level == leaf_q);

  // Within the span, each FRESH op writes the header or the word of the
  // chunk handed out to the round at its level, a pivot in that word names
  // the round's chunk one level down, and the link names the round's first
  // chunk in one lane. A reclaim of a round's chunk ends the span, which only
  // the model allows, because a later command can reclaim the chunk only
  // after this link.
  logic                               fresh_ok;
  logic                               link_ok;
  logic [NUM_LEVELS-1:0]              round_level;
  logic [NUM_LEVELS-1:0]              round_owned;
  logic [NUM_LEVELS-1:0][CHUNK_W-1:0] below_pop;

  assign in_window = window_q && (target_i == window_target_q);

  always_comb begin
    below_pop = '0;
    for (int level = 0; level + 1 < NUM_LEVELS; level++) begin
      below_pop[level] = last_pop_q[level+1];
    end
  end

  always_comb begin
    window_reclaim = 1'b0;
    fresh_ok       = 1'b0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic header_ok;
      logic word_ok;
      round_level[level] = (level > 0) && (32'(leaf_q) < level) && (32'(window_target_q) >= level);
      round_owned[level] = round_level[level] && in_pool(last_pop_q[level]) &&
          (chunk_q[level][last_pop_q[level][POOL_W-1:0]] == CHUNK_OWNED);
      window_reclaim |= reclaim_now[level] && (reclaim_id_i[level] == last_pop_q[level]);
      word_ok = same_word(split_op, entry_addr(LEVEL_W'(level), tbl_i, last_pop_q[level], '0));
      for (int lane = 0; lane < LANES; lane++) begin
        if (split_word[lane].child) begin
          word_ok &= (32'(window_target_q) > level) &&
              (split_word[lane].payload == PAYLOAD_W'(below_pop[level]));
        end
      end
      header_ok = same_word(split_op, header_addr(LEVEL_W'(level), last_pop_q[level]));
      fresh_ok |= round_owned[level] && (header_ok || word_ok);
    end
    fresh_ok |= !(in_window && !emit_done);
  end

  always_comb begin
    link_ok = (link_op.lanes != '0) && ((link_op.lanes & (link_op.lanes - 1'b1)) == '0);
    for (int level = 1; level < NUM_LEVELS; level++) begin
      if (32'(leaf_q) + 1 == level) begin
        link_ok &= round_owned[level];
        for (int lane = 0; lane < LANES; lane++) begin
          if (link_op.lanes[lane]) begin
            link_ok &= link_word[lane].child &&
                (link_word[lane].payload == PAYLOAD_W'(last_pop_q[level]));
          end
        end
      end
    end
    link_ok |= !(in_window && emit_done);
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
    if (rst_ni) begin
      assume (pop_ok == '1);
      if (pop_start || round_q || emit_advance_i) begin
        assume (32'(target_i) < NUM_LEVELS);
      end
      if (leaf_capture_i) begin
        assume (32'(walk_level_i) < NUM_LEVELS);
      end
      if (emit_advance_i) begin
        assume (emitted_q && !round_q && !emit_done);
      end
      if (round_q) begin
        assume (target_i == round_target_q);
        assume (!leaf_capture_i);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_pop_req : assert (pop_req_ok);
      p_return : assert (return_ok);
      p_return_unlinked : assert (unlinked_ok);
      p_split_write : assert (write_ok);
      p_split_ops : assert (op_ok);
      p_split_fresh : assert (fresh_ok);
      p_split_link : assert (link_ok);

      c_return : cover (alloc_push != '0);
      c_write : cover (meta_wr != '0);
      c_write_two : cover ((meta_wr & (meta_wr - 1'b1)) != '0);
      c_reclaim : cover (reclaim_now != '0);
      c_link : cover (in_window && emit_done);
    end
  end
`endif

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

`ifndef FORMAL
  `HF_ASSERT(s_pop_req, pop_req_ok)
  `HF_ASSERT(s_return, return_ok)
  `HF_ASSERT(s_return_unlinked, unlinked_ok)
  `HF_ASSERT(s_split_write, write_ok)
  `HF_ASSERT(s_split_ops, op_ok)
  `HF_ASSERT(s_split_fresh, fresh_ok)
  `HF_ASSERT(s_split_link, link_ok)
`endif

endmodule
