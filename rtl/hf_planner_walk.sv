// =============================================================================
// hf_planner_walk.sv : planner walk and range read passes
// =============================================================================

`include "hf_assert.svh"

module hf_planner_walk
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Command fields
    input logic [       TABLE_W-1:0] tbl_i,
    input logic [              63:0] prefix_i,
    input logic [       LEVEL_W-1:0] target_i,
    input logic [     ROOT_BITS-1:0] range_base_i,
    input logic [ROOT_BITS-LANE_W:0] range_words_i,
    input logic [         LANES-1:0] range_lanes_i,
    input logic [        ELEN_W-1:0] level_length_i,
    input logic [      NH_IDX_W-1:0] nh_i,
    input logic                      repl_own_i,
    input logic [        ELEN_W-1:0] repl_length_i,
    input logic                      add_i,
    input logic                      delete_i,
    input logic                      modify_i,

    // Phase controls
    input logic               clear_i,
    input logic               walk_reset_i,
    input logic               walk_step_i,
    input logic               walk_capture_i,
    input logic               range_start_i,
    input logic [CHUNK_W-1:0] range_chunk_i,
    input logic               scan_start_i,
    input logic               write_start_i,
    input logic               range_active_i,
    input logic               throttle_i,
    input logic               eval_pop_i,
    input logic               eval_capture_i,
    input logic               check_i,
    input logic [        5:0] seed_free_i,

    // Single reads of the walk, root, split header and readback
    input logic       one_now_i,
    input hf_rd_req_t one_req_i,

    // Read port
    output logic                       read_valid_o,
    output hf_rd_req_t                 read_req_o,
    input  logic                       read_ready_i,
    input  hf_rd_rsp_t                 rsp_i,
    input  logic                       sweep_i,
    input  logic       [ROOT_BITS-1:0] sweep_index_i,
    output logic                       one_valid_o,

    // Walk
    output logic       [   LEVEL_W-1:0]              walk_level_o,
    output logic       [   CHUNK_W-1:0]              chunk_o,
    output hf_entry_t                                walk_entry_o,
    output hf_rd_req_t                               walk_next_o,
    output logic       [ ROOT_BITS-1:0]              walk_index_o,
    output hf_word_t   [NUM_LEVELS-1:0]              walk_word_o,
    output logic       [NUM_LEVELS-1:0][CHUNK_W-1:0] walk_chunk_o,

    // Range
    output logic                   scan_o,
    output logic       [LANES-1:0] eval_write_lanes_o,
    output logic                   eval_held_o,
    output logic                   eval_shorter_o,
    output hf_rd_req_t             eval_addr_o,
    output logic                   eval_last_o,

    // Evaluated word as the emitter and the chunk record take it
    output hf_word_t                   word_o,
    output hf_word_t                   old_word_o,
    output logic       [    LANES-1:0] write_lanes_o,
    output logic       [    LANES-1:0] header_lanes_o,
    output hf_rd_req_t                 addr_o,
    output logic       [ROOT_BITS-1:0] index_o,
    output logic                       check_done_o,
    output logic                       held_o,
    output logic                       shorter_o,
    output logic                       change_o,
    output logic                       ecc_o
);

  localparam int unsigned IDX_W = ROOT_BITS;
  localparam int unsigned WORDS_W = ROOT_BITS - LANE_W + 1;
  localparam int unsigned NEED_W = 7;
  localparam int unsigned NEED_MAX = (1 << NEED_W) - 1;

  logic                     one_valid_q;
  hf_rd_req_t               one_req_q;
  logic                     scan_q;
  logic       [LEVEL_W-1:0] walk_level_q;
  logic       [CHUNK_W-1:0] chunk_q;
  logic       [WORDS_W-1:0] issue_count_q;
  logic       [WORDS_W-1:0] issue_count_inc;
  logic       [WORDS_W-1:0] eval_count_q;
  logic       [WORDS_W-1:0] words_out_q;
  logic       [WORDS_W-1:0] words_out_d;
  logic       [WORDS_W-1:0] words_out_inc;
  logic       [WORDS_W-1:0] words_out_dec;
  logic       [ NEED_W-1:0] room_need_q;
  logic       [ NEED_W-1:0] room_need_d;
  logic                     issue_stop_q;
  logic                     held_q;
  logic                     shorter_q;
  logic                     change_q;
  logic                     ecc_q;
  logic                     seed_room;
  logic                     range_issue;
  logic                     issue_taken;
  logic                     range_drained;
  hf_rd_req_t               range_req;
  logic       [  IDX_W-1:0] issue_index;
  logic       [  IDX_W-1:0] eval_index;
  hf_word_t                 rsp_word;
  hf_word_t                 eval_word;
  logic       [  LANES-1:0] eval_header_lanes;
  hf_word_t                 word_q;
  hf_word_t                 old_word_q;
  logic       [  LANES-1:0] write_lanes_q;
  logic       [  LANES-1:0] header_lanes_q;
  hf_rd_req_t               addr_q;
  logic       [  IDX_W-1:0] index_q;

  // ===========================================================================
  // Read requests
  // ===========================================================================

  // Range reads stop while the push engine could not take the child headers
  // that the words in flight may rewrite.
  assign seed_room = !throttle_i || (NEED_W'(seed_free_i) >= room_need_q);

  // Words in flight and the seed room they need, kept in registers so that
  // the throttle is a single compare
  function automatic logic [NEED_W-1:0] seed_need(logic [WORDS_W-1:0] words);
    logic [31:0] need;
    need = LANES * (32'(words) + 2);
    return (need > NEED_MAX) ? NEED_W'(NEED_MAX) : NEED_W'(need);
  endfunction

  // The counts and the room for one word more or less are worked out from
  // the registers, and the late issue and pop only select them.
  assign issue_count_inc = issue_count_q + 1'b1;
  assign words_out_inc   = words_out_q + 1'b1;
  assign words_out_dec   = words_out_q - 1'b1;

  always_comb begin
    words_out_d = words_out_q;
    room_need_d = seed_need(words_out_q);
    if (issue_taken && !eval_pop_i) begin
      words_out_d = words_out_inc;
      room_need_d = seed_need(words_out_inc);
    end else if (!issue_taken && eval_pop_i) begin
      words_out_d = words_out_dec;
      room_need_d = seed_need(words_out_dec);
    end
    if (range_start_i || scan_start_i || write_start_i) begin
      words_out_d = '0;
      room_need_d = seed_need('0);
    end
  end

  // The range base is aligned to the range, so a word's index is the base
  // with the word's offset filled in, and needs no adder
  assign issue_index = range_base_i | IDX_W'(32'(issue_count_q) << LANE_W);
  assign eval_index = sweep_i ? sweep_index_i : range_base_i | IDX_W'(32'(eval_count_q) << LANE_W);
  assign range_req = entry_addr(target_i, tbl_i, chunk_q, issue_index);
  assign range_issue = range_active_i && !issue_stop_q && (issue_count_q < range_words_i) &&
      seed_room;
  assign issue_taken = range_issue && read_ready_i && !one_valid_q && !one_now_i;

  assign read_valid_o = one_valid_q || one_now_i || range_issue;
  assign read_req_o = one_valid_q ? one_req_q : one_now_i ? one_req_i : range_req;
  assign one_valid_o = one_valid_q;

  // A stopped or finished pass issues nothing more
  assign range_drained = (eval_count_q == issue_count_q) && !one_valid_q;
  assign check_done_o = range_drained && (issue_stop_q || (issue_count_q == range_words_i));
  assign eval_last_o = (eval_count_q + 1'b1 == range_words_i);

  // ===========================================================================
  // Entry rules
  // ===========================================================================

  assign rsp_word = hf_word_t'(rsp_i.data);
  assign walk_index_o = key_index(prefix_i, walk_level_q);
  assign walk_entry_o = rsp_word[walk_index_o[LANE_W-1:0]];
  assign walk_next_o = entry_addr(
      walk_level_q + 1'b1, tbl_i, walk_entry_o.payload, key_index(prefix_i, walk_level_q + 1'b1)
  );
  assign eval_addr_o = entry_addr(target_i, tbl_i, chunk_q, eval_index);

  hf_planner_eval u_eval (
      .word_i        (rsp_word),
      .lanes_i       (range_lanes_i),
      .add_i         (add_i && !scan_q),
      .delete_i      (delete_i && !scan_q),
      .modify_i      (modify_i && !scan_q),
      .scan_i        (scan_q),
      .length_i      (level_length_i),
      .nh_i          (nh_i),
      .repl_own_i    (repl_own_i),
      .repl_length_i (repl_length_i),
      .word_o        (eval_word),
      .write_lanes_o (eval_write_lanes_o),
      .header_lanes_o(eval_header_lanes),
      .held_o        (eval_held_o),
      .shorter_o     (eval_shorter_o)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      one_valid_q   <= 1'b0;
      one_req_q     <= '0;
      scan_q        <= 1'b0;
      walk_level_q  <= '0;
      chunk_q       <= '0;
      issue_count_q <= '0;
      eval_count_q  <= '0;
      words_out_q   <= '0;
      room_need_q   <= NEED_W'(2 * LANES);
      issue_stop_q  <= 1'b0;
      held_q        <= 1'b0;
      shorter_q     <= 1'b0;
      change_q      <= 1'b0;
      ecc_q         <= 1'b0;
    end else begin
      // A single read not taken at once is held until the port accepts it
      one_valid_q <= (one_valid_q || one_now_i) && !read_ready_i;
      if (one_now_i && !read_ready_i) begin
        one_req_q <= one_req_i;
      end

      if (clear_i) begin
        scan_q <= 1'b0;
      end else if (scan_start_i) begin
        scan_q <= 1'b1;
      end

      if (walk_reset_i) begin
        walk_level_q <= '0;
      end else if (walk_step_i) begin
        walk_level_q <= walk_level_q + 1'b1;
      end

      if (range_start_i) begin
        chunk_q <= range_chunk_i;
      end else if (scan_start_i) begin
        chunk_q <= '0;
      end else if (walk_step_i) begin
        chunk_q <= walk_entry_o.payload;
      end

      words_out_q <= words_out_d;
      room_need_q <= room_need_d;

      // Counters restart at each pass
      if (range_start_i || scan_start_i || write_start_i) begin
        issue_count_q <= '0;
        eval_count_q  <= '0;
      end else begin
        issue_count_q <= issue_taken ? issue_count_inc : issue_count_q;
        eval_count_q  <= eval_count_q + WORDS_W'(eval_pop_i);
      end

      if (range_start_i || scan_start_i) begin
        issue_stop_q <= 1'b0;
      end else if (check_i && rsp_i.double) begin
        issue_stop_q <= 1'b1;
      end

      // Check pass results
      if (range_start_i) begin
        held_q    <= 1'b0;
        shorter_q <= 1'b0;
        change_q  <= 1'b0;
        ecc_q     <= 1'b0;
      end else if (check_i) begin
        held_q    <= held_q | eval_held_o;
        shorter_q <= shorter_q | eval_shorter_o;
        change_q  <= change_q | (eval_write_lanes_o != '0) | (eval_header_lanes != '0);
        ecc_q     <= ecc_q | rsp_i.double;
      end
    end
  end

  assign scan_o       = scan_q;
  assign walk_level_o = walk_level_q;
  assign chunk_o      = chunk_q;
  assign held_o       = held_q;
  assign shorter_o    = shorter_q;
  assign change_o     = change_q;
  assign ecc_o        = ecc_q;

  // The emitter and the chunk record take the word a cycle after its answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q         <= '0;
      old_word_q     <= '0;
      write_lanes_q  <= '0;
      header_lanes_q <= '0;
      addr_q         <= '0;
      index_q        <= '0;
    end else if (eval_capture_i) begin
      word_q         <= eval_word;
      old_word_q     <= rsp_word;
      write_lanes_q  <= eval_write_lanes_o;
      header_lanes_q <= eval_header_lanes;
      addr_q         <= eval_addr_o;
      index_q        <= eval_index;
    end
  end

  assign word_o         = word_q;
  assign old_word_o     = old_word_q;
  assign write_lanes_o  = write_lanes_q;
  assign header_lanes_o = header_lanes_q;
  assign addr_o         = addr_q;
  assign index_o        = index_q;

  // Words and chunks met on the walk, for the split link and collapse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_word_o  <= '0;
      walk_chunk_o <= '0;
    end else if (walk_capture_i) begin
      for (int level = 0; level < NUM_LEVELS; level++) begin
        if (walk_level_q == LEVEL_W'(level)) begin
          walk_word_o[level]  <= rsp_word;
          walk_chunk_o[level] <= chunk_q;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT(a_one_held, (one_valid_q && !read_ready_i) |=> (one_valid_q && $stable(one_req_q)))
  `HF_ASSERT(a_one_single, one_valid_q |-> !one_now_i)
  `HF_ASSERT(a_eval_behind_issue, eval_count_q <= issue_count_q)
  `HF_ASSERT(a_words_out, words_out_q == issue_count_q - eval_count_q)
  `HF_ASSERT(a_issue_bound, range_active_i |-> (issue_count_q <= range_words_i))
  `HF_ASSERT(a_range_aligned,
             range_active_i |-> ((32'(range_base_i) & (32'(range_words_i) * LANES - 1)) == 0))
  `HF_ASSERT(a_walk_above_target, walk_step_i |-> (walk_level_q + 1'b1 < target_i))
  `HF_ASSERT(a_capture_level_range, walk_capture_i |-> (32'(walk_level_q) < NUM_LEVELS))
  `HF_ASSERT(a_one_start, (range_start_i || scan_start_i) |-> !(check_i || eval_pop_i))

  // Single-bit flags need no action here
  logic unused;
  assign unused = rsp_i.single;

endmodule
