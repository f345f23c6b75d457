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

    // Chunk allocator of the second level
    input logic               pop_valid_pick_i,
    input logic [CHUNK_W-1:0] pop_id_i,
    input logic               pop_err_i,
    input logic               release_pick_i,
    input logic [CHUNK_W-1:0] release_id_i,
    input logic               reclaim_pick_i,
    input logic [CHUNK_W-1:0] reclaim_id_i
);

  localparam int unsigned LEVEL = 1;
  localparam int unsigned POOL = pool_chunks(LEVEL);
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

  assign pop_start   = pop_start_pick_i && !round_q && !pool_short && !leaf_capture_i &&
      (leaf_level < target_i);
  assign round_end = pop_end_pick_i && round_q && !pop_busy;
  assign pop_return = round_end && pop_failed;
  assign chunk_write = round_end && !pop_failed;

  // ===========================================================================
  // Allocator model
  // ===========================================================================

  // One answer per request, at least a cycle later, with a free chunk, and a
  // reclaimed chunk comes back free when the allocator releases it
  chunk_state_e                               chunk_q         [      POOL];
  logic         [NUM_LEVELS-1:0]              pop_req;
  logic         [NUM_LEVELS-1:0]              alloc_push;
  logic         [NUM_LEVELS-1:0]              pop_valid;
  logic         [   CHUNK_W-1:0]              pop_id          [NUM_LEVELS];
  logic         [NUM_LEVELS-1:0]              pop_err;
  logic         [NUM_LEVELS-1:0][       15:0] pool_free;
  logic         [NUM_LEVELS-1:0][       15:0] pool_reclaiming;
  logic         [NUM_LEVELS-1:0][CHUNK_W-1:0] new_id;
  logic         [NUM_LEVELS-1:0]              meta_wr;
  hf_meta_t                                   meta_wr_data    [NUM_LEVELS];
  logic                                       pop_pend_q;
  logic                                       pop_answer;
  logic                                       pop_ok;
  logic                                       release_now;
  logic                                       reclaim_now;
  logic         [          15:0]              free_chunks;
  logic         [          15:0]              reclaim_chunks;
  logic         [      POOL-1:0]              written_q;
  logic         [   CHUNK_W-1:0]              last_pop_q;
  logic                                       window_q;
  logic         [   LEVEL_W-1:0]              window_target_q;
  logic         [   LEVEL_W-1:0]              leaf_q;

  assign pop_answer = pop_pend_q && pop_valid_pick_i;
  assign pop_ok = !pop_answer || pop_err_i ||
      ((32'(pop_id_i) < POOL) && (chunk_q[pop_id_i[POOL_W-1:0]] == CHUNK_FREE));
  assign release_now = release_pick_i && (32'(release_id_i) < POOL) &&
      (chunk_q[release_id_i[POOL_W-1:0]] == CHUNK_RECLAIM);

  // A chunk whose record was written may be reclaimed by a later command
  assign reclaim_now = reclaim_pick_i && (32'(reclaim_id_i) < POOL) && !round_q &&
      (chunk_q[reclaim_id_i[POOL_W-1:0]] == CHUNK_OWNED) && written_q[reclaim_id_i[POOL_W-1:0]];

  always_comb begin
    free_chunks    = '0;
    reclaim_chunks = '0;
    for (int c = 0; c < POOL; c++) begin
      free_chunks    = free_chunks + 16'(chunk_q[c] == CHUNK_FREE);
      reclaim_chunks = reclaim_chunks + 16'(chunk_q[c] == CHUNK_RECLAIM);
    end
    free_chunks = free_chunks - 16'(pop_pend_q && (free_chunks != '0));
  end

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      pop_valid[level]       = (level == LEVEL) && pop_answer;
      pop_id[level]          = (level == LEVEL) ? pop_id_i : '0;
      pop_err[level]         = (level == LEVEL) && pop_err_i;
      pool_free[level]       = (level == LEVEL) ? free_chunks : '0;
      pool_reclaiming[level] = (level == LEVEL) ? reclaim_chunks : '0;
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
      .alloc_pop_valid_i(pop_valid),
      .alloc_pop_id_i   (pop_id),
      .alloc_pop_err_i  (pop_err),
      .alloc_push_o     (alloc_push),
      .pool_free_i      (pool_free),
      .pool_reclaiming_i(pool_reclaiming),
      .new_id_o         (new_id),
      .meta_wr_o        (meta_wr),
      .meta_wr_data_o   (meta_wr_data)
  );

  // ===========================================================================
  // Chunk owners
  // ===========================================================================

  // A popped chunk is owned until returned or reclaimed. Its record is
  // written when the round commits, which is the step before its link.
  logic [POOL_W-1:0] push_slot;
  logic [POOL_W-1:0] write_slot;

  assign push_slot  = alloc_push[LEVEL] ? new_id[LEVEL][POOL_W-1:0] : '0;
  assign write_slot = new_id[LEVEL][POOL_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q         <= 1'b0;
      round_target_q  <= '0;
      emitted_q       <= 1'b0;
      pop_pend_q      <= 1'b0;
      written_q       <= '0;
      last_pop_q      <= '0;
      window_q        <= 1'b0;
      window_target_q <= '0;
      leaf_q          <= '0;
      for (int c = 0; c < POOL; c++) begin
        chunk_q[c] <= CHUNK_FREE;
      end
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
      if (pop_answer) begin
        pop_pend_q <= 1'b0;
      end else if (pop_req[LEVEL]) begin
        pop_pend_q <= 1'b1;
      end
      if (release_now) begin
        chunk_q[release_id_i[POOL_W-1:0]] <= CHUNK_FREE;
      end
      if (reclaim_now) begin
        chunk_q[reclaim_id_i[POOL_W-1:0]] <= CHUNK_RECLAIM;
      end
      if (pop_answer && !pop_err_i) begin
        chunk_q[pop_id_i[POOL_W-1:0]]   <= CHUNK_OWNED;
        written_q[pop_id_i[POOL_W-1:0]] <= 1'b0;
      end
      if (alloc_push[LEVEL]) begin
        chunk_q[push_slot] <= CHUNK_FREE;
      end
      if (meta_wr[LEVEL]) begin
        written_q[write_slot] <= 1'b1;
      end

      // The chunk of the last answer, and the span from its round's commit
      // to the next leaf or target, in which the emit names it
      if (pop_answer && !pop_err_i) begin
        last_pop_q <= pop_id_i;
      end
      if (chunk_write) begin
        window_q        <= 1'b1;
        window_target_q <= target_i;
      end else if (leaf_capture_i || pop_start || (target_i != window_target_q) ||
                   (reclaim_now && (reclaim_id_i == last_pop_q))) begin
        window_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Contract
  // ===========================================================================

  // One pop at a time and only while the pool has a chunk, only chunks
  // handed out go back and never one whose record was written, records are
  // written only of chunks handed out, and the ops carry the command's
  // number, FRESH to chunk arrays once the first emit has started and the
  // link LIVE to an entry, and the leaf level is that of the last leaf
  logic pop_req_ok;
  logic return_ok;
  logic write_ok;
  logic fresh_array;
  logic link_array;
  logic op_ok;

  assign pop_req_ok = !pop_req[LEVEL] || (!pop_pend_q && (free_chunks != '0));
  assign return_ok = !alloc_push[LEVEL] || ((32'(new_id[LEVEL]) < POOL) &&
      (chunk_q[push_slot] == CHUNK_OWNED) && !written_q[push_slot]);
  assign write_ok = !meta_wr[LEVEL] || ((32'(new_id[LEVEL]) < POOL) &&
      (chunk_q[write_slot] == CHUNK_OWNED));
  assign fresh_array = chunk_array(split_op.array);
  assign link_array = entry_array(link_op.array);
  assign op_ok = (split_op.seq == seq_i) && (split_op.cls == WQ_FRESH) &&
      (!emitted_q || fresh_array) && (link_op.seq == seq_i) && (link_op.cls == WQ_LIVE) &&
      link_array && (leaf_level == leaf_q);

  // Within the span, the FRESH ops write the header or the word of the
  // chunk handed out to the round, and the link names that chunk in one
  // lane. A reclaim of the chunk ends the span, which only the model allows,
  // because a later command can reclaim the chunk only after this link.
  logic       in_window;
  logic       fresh_ok;
  logic       link_ok;
  logic       last_owned;
  hf_rd_req_t header_expect;
  hf_rd_req_t entry_expect;
  hf_word_t   link_word;

  assign in_window = window_q && (target_i == window_target_q);
  assign last_owned = (32'(last_pop_q) < POOL) && (chunk_q[last_pop_q[POOL_W-1:0]] == CHUNK_OWNED);
  assign header_expect = header_addr(LEVEL_W'(LEVEL), last_pop_q);
  assign entry_expect = entry_addr(LEVEL_W'(LEVEL), tbl_i, last_pop_q, '0);
  assign link_word = hf_word_t'(link_op.data);

  assign fresh_ok = !(in_window && !emit_done) || (last_owned &&
      (((split_op.array == header_expect.array) && (split_op.bank == header_expect.bank) &&
      (split_op.row == header_expect.row)) || ((split_op.array == entry_expect.array) &&
      (split_op.bank == entry_expect.bank) && (split_op.row == entry_expect.row))));

  always_comb begin
    link_ok = !(in_window && emit_done) ||
        (last_owned && ((link_op.lanes & (link_op.lanes - 1'b1)) == '0) && (link_op.lanes != '0));
    for (int lane = 0; lane < LANES; lane++) begin
      if (in_window && emit_done && link_op.lanes[lane]) begin
        link_ok &= link_word[lane].child && (link_word[lane].payload == PAYLOAD_W'(last_pop_q));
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
    if (rst_ni) begin
      assume (pop_ok);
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
      p_split_write : assert (write_ok);
      p_split_ops : assert (op_ok);
      p_split_fresh : assert (fresh_ok);
      p_split_link : assert (link_ok);

      c_return : cover (alloc_push[LEVEL]);
      c_write : cover (meta_wr[LEVEL]);
      c_reclaim : cover (reclaim_now);
      c_link : cover (in_window && emit_done);
    end
  end
`endif

endmodule
