// =============================================================================
// hf_ag_planner_meta_formal.sv : record upkeep, unlink and reclaim
// =============================================================================

`include "hf_assert.svh"

module hf_ag_planner_meta_formal
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Command fields
    input logic [  SEQ_W-1:0] seq_i,
    input logic [TABLE_W-1:0] tbl_i,
    input logic [       63:0] prefix_i,
    input logic [LEVEL_W-1:0] target_i,
    input logic               delete_i,

    // Walk, range and split state
    input hf_word_t [  NUM_LEVELS-1:0]              walk_word_i,
    input logic     [  NUM_LEVELS-1:0][CHUNK_W-1:0] walk_chunk_i,
    input logic     [     CHUNK_W-1:0]              chunk_i,
    input hf_word_t                                 rsp_word_i,
    input hf_word_t                                 eval_word_i,
    input logic     [WORD_INDEX_W-1:0]              eval_word_index_i,
    input logic     [     LEVEL_W-1:0]              leaf_level_i,
    input logic                                     leaf_inherited_i,
    input logic     [      LANE_W-1:0]              leaf_lane_i,

    // Back
    input logic                              read_i,
    input logic       [   LEVEL_W-1:0]       read_level_i,
    input logic       [   CHUNK_W-1:0]       read_id_i,
    input logic                              want_set_i,
    input logic                              take_i,
    input logic                              range_update_i,
    input logic                              range_close_pick_i,
    input logic                              leaf_close_pick_i,
    input logic                              parent_close_pick_i,
    input logic                              rebuilt_close_pick_i,
    input logic                              col_header_load_i,
    input hf_header_t                        col_header_i,
    input logic                              reclaim_fire_pick_i,
    input logic                              rebuild_fire_pick_i,
    input logic       [NUM_LEVELS-1:0][15:0] pool_reclaiming_i,

    // Push engine and split record ports
    input logic     [NUM_LEVELS-1:0]              engine_rd_i,
    input logic     [   CHUNK_W-1:0]              engine_rd_id_i  [NUM_LEVELS],
    input logic     [NUM_LEVELS-1:0]              engine_wr_i,
    input logic     [   CHUNK_W-1:0]              engine_wr_id_i  [NUM_LEVELS],
    input hf_meta_t                               engine_wr_data_i[NUM_LEVELS],
    input logic     [NUM_LEVELS-1:0]              split_wr_i,
    input logic     [NUM_LEVELS-1:0][CHUNK_W-1:0] split_id_i,
    input hf_meta_t                               split_data_i    [NUM_LEVELS],

    // Allocator record port
    input hf_meta_t                  meta_rd_data_i  [NUM_LEVELS],
    input logic     [NUM_LEVELS-1:0] meta_rd_double_i
);

  function automatic logic entry_array(hf_array_e array);
    return 6'(array) <= 6'(ARR_ENT_L64);
  endfunction

  // ===========================================================================
  // Records
  // ===========================================================================

  logic                        want;
  logic                        ready;
  logic                        bad;
  logic                        range_close;
  logic                        leaf_close;
  logic                        parent_close;
  logic                        rebuilt_close;
  logic                        range_collapse;
  logic                        parent_collapse;
  logic                        rebuilt_collapse;
  logic                        write_busy;
  hf_rd_req_t                  col_addr;
  logic                        reclaim_fire;
  logic       [   LEVEL_W-1:0] parent_level;
  hf_wq_op_t                   unlink_op;
  logic                        reclaim_busy;
  logic                        reclaim_room;
  logic                        rebuild_fire;
  logic                        rebuild_pend;
  logic                        rebuild_busy;
  logic                        rebuild_valid;
  logic       [   LEVEL_W-1:0] rebuild_level;
  logic       [   CHUNK_W-1:0] rebuild_chunk;
  logic       [NUM_LEVELS-1:0] meta_rd_req;
  logic       [   CHUNK_W-1:0] meta_rd_id       [NUM_LEVELS];
  logic       [NUM_LEVELS-1:0] meta_rd_valid;
  logic       [NUM_LEVELS-1:0] meta_wr;
  logic       [   CHUNK_W-1:0] meta_wr_id       [NUM_LEVELS];
  hf_meta_t                    meta_wr_data     [NUM_LEVELS];
  logic       [NUM_LEVELS-1:0] reclaim;
  logic       [   CHUNK_W-1:0] reclaim_id       [NUM_LEVELS];
  logic       [     SEQ_W-1:0] reclaim_seq      [NUM_LEVELS];
  logic       [           1:0] read_stage_q;

  // The allocator answers a record read two cycles later
  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      meta_rd_valid[level] = read_stage_q[1];
    end
  end

  hf_planner_meta u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .seq_i             (seq_i),
      .tbl_i             (tbl_i),
      .prefix_i          (prefix_i),
      .target_i          (target_i),
      .delete_i          (delete_i),
      .walk_word_i       (walk_word_i),
      .walk_chunk_i      (walk_chunk_i),
      .chunk_i           (chunk_i),
      .rsp_word_i        (rsp_word_i),
      .eval_word_i       (eval_word_i),
      .eval_word_index_i (eval_word_index_i),
      .leaf_level_i      (leaf_level_i),
      .leaf_inherited_i  (leaf_inherited_i),
      .leaf_lane_i       (leaf_lane_i),
      .read_i            (read_i),
      .read_level_i      (read_level_i),
      .read_id_i         (read_id_i),
      .want_set_i        (want_set_i),
      .want_clear_i      (take_i),
      .want_o            (want),
      .ready_o           (ready),
      .bad_o             (bad),
      .range_update_i    (range_update_i),
      .range_close_i     (range_close),
      .leaf_close_i      (leaf_close),
      .parent_close_i    (parent_close),
      .rebuilt_close_i   (rebuilt_close),
      .range_collapse_o  (range_collapse),
      .parent_collapse_o (parent_collapse),
      .rebuilt_collapse_o(rebuilt_collapse),
      .write_busy_o      (write_busy),
      .col_addr_o        (col_addr),
      .col_header_load_i (col_header_load_i),
      .col_header_i      (col_header_i),
      .reclaim_fire_i    (reclaim_fire),
      .parent_level_o    (parent_level),
      .unlink_op_o       (unlink_op),
      .reclaim_busy_o    (reclaim_busy),
      .reclaim_room_o    (reclaim_room),
      .pool_reclaiming_i (pool_reclaiming_i),
      .rebuild_fire_i    (rebuild_fire),
      .rebuild_pend_o    (rebuild_pend),
      .rebuild_busy_o    (rebuild_busy),
      .rebuild_valid_o   (rebuild_valid),
      .rebuild_level_o   (rebuild_level),
      .rebuild_chunk_o   (rebuild_chunk),
      .engine_rd_i       (engine_rd_i),
      .engine_rd_id_i    (engine_rd_id_i),
      .engine_wr_i       (engine_wr_i),
      .engine_wr_id_i    (engine_wr_id_i),
      .engine_wr_data_i  (engine_wr_data_i),
      .split_wr_i        (split_wr_i),
      .split_id_i        (split_id_i),
      .split_data_i      (split_data_i),
      .meta_rd_req_o     (meta_rd_req),
      .meta_rd_id_o      (meta_rd_id),
      .meta_rd_valid_i   (meta_rd_valid),
      .meta_rd_data_i    (meta_rd_data_i),
      .meta_rd_double_i  (meta_rd_double_i),
      .meta_wr_o         (meta_wr),
      .meta_wr_id_o      (meta_wr_id),
      .meta_wr_data_o    (meta_wr_data),
      .reclaim_o         (reclaim),
      .reclaim_id_o      (reclaim_id),
      .reclaim_seq_o     (reclaim_seq)
  );

  // ===========================================================================
  // Back model
  // ===========================================================================

  // Closes come one at a time: the range on a ready record after the wish
  // and below level 16, the leaf below level 16, the parent on a ready
  // record after a collapse of the command and below level 16, and the
  // rebuilt record once ready, its rebuild fired and done. A reclaim is
  // fired only after a collapse of the command and a rebuild only while one
  // waits. The plan's proof shows each of these (p_meta_close,
  // p_reclaim_fire).
  logic want_q;
  logic collapsed_q;
  logic rebuild_fired_q;
  logic pend_q;
  logic close_q;
  logic close_bad_q;
  logic rebuild_fire_q;
  logic any_close_q;
  logic [LEVEL_W-1:0] parent_prev_q;
  logic reclaim_fire_q;
  logic [SEQ_W-1:0] fire_seq_q;

  assign range_close = range_close_pick_i && ready && want_q && (target_i != '0) &&
      (32'(target_i) < NUM_LEVELS);
  assign leaf_close = leaf_close_pick_i && !range_close && (leaf_level_i != '0) &&
      (32'(leaf_level_i) < NUM_LEVELS);
  assign parent_close = parent_close_pick_i && ready && !range_close && !leaf_close &&
      collapsed_q && (parent_level != '0);
  assign rebuilt_close = rebuilt_close_pick_i && ready && !rebuild_busy && rebuild_fired_q &&
      !range_close && !leaf_close && !parent_close;
  assign reclaim_fire = reclaim_fire_pick_i && collapsed_q;
  assign rebuild_fire = rebuild_fire_pick_i && rebuild_pend;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_stage_q    <= '0;
      want_q          <= 1'b0;
      collapsed_q     <= 1'b0;
      rebuild_fired_q <= 1'b0;
      pend_q          <= 1'b0;
      close_q         <= 1'b0;
      close_bad_q     <= 1'b0;
      rebuild_fire_q  <= 1'b0;
      any_close_q     <= 1'b1;
      parent_prev_q   <= '0;
      reclaim_fire_q  <= 1'b0;
      fire_seq_q      <= '0;
    end else begin
      read_stage_q <= {read_stage_q[0], read_i};
      if (take_i) begin
        want_q      <= 1'b0;
        collapsed_q <= 1'b0;
      end else begin
        want_q <= want_q || want_set_i;
        collapsed_q <= collapsed_q || (range_close && range_collapse) ||
            (parent_close && parent_collapse) || (rebuilt_close && rebuilt_collapse);
      end
      rebuild_fired_q <= !take_i && (rebuild_fired_q || rebuild_fire);
      pend_q          <= rebuild_pend;
      close_q         <= range_close || leaf_close || parent_close;
      close_bad_q     <= (range_close || leaf_close || parent_close) && bad;
      rebuild_fire_q  <= rebuild_fire;
      any_close_q     <= range_close || parent_close || rebuilt_close;
      parent_prev_q   <= parent_level;
      reclaim_fire_q  <= reclaim_fire;
      fire_seq_q      <= seq_i;
    end
  end

  // ===========================================================================
  // Contract
  // ===========================================================================

  // The record wish follows its set and clear, and a rebuild waits from the
  // cycle after a close of a bad record to the cycle after its fire. The unlink is a LIVE
  // entry write of the command. The parent level changes only in the cycle
  // after a range, parent or rebuilt close (or after reset). A reclaim
  // leaves exactly in the cycle after its fire, at one level, with the
  // number the command had at the fire, and the push engine receives the
  // rebuild of a chunk level in the cycle of its fire.
  logic want_ok;
  logic pend_ok;
  logic unlink_array;
  logic unlink_ok;
  logic reclaim_ok;
  logic parent_ok;
  logic rebuild_ok;

  assign want_ok = (want == want_q);
  assign pend_ok = (!rebuild_pend || pend_q || close_q) && (!close_bad_q || rebuild_pend) &&
      (!pend_q || rebuild_pend || rebuild_fire_q);
  assign unlink_array = entry_array(unlink_op.array);
  assign unlink_ok = (unlink_op.seq == seq_i) && (unlink_op.cls == WQ_LIVE) &&
      (!collapsed_q || unlink_array);
  assign reclaim_ok = ((reclaim != '0) == reclaim_fire_q) &&
      ((reclaim & (reclaim - 1'b1)) == '0) && (!reclaim_fire_q || (reclaim_seq[0] == fire_seq_q));
  assign parent_ok = any_close_q || (parent_level == parent_prev_q);
  assign rebuild_ok = (rebuild_valid == rebuild_fire) && (!rebuild_valid ||
      ((rebuild_level != '0) && (32'(rebuild_level) < NUM_LEVELS)));

  // ===========================================================================
  // Proof properties
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The command in the back keeps its number in the cycle after a reclaim
  // fire, and no rebuild waits at a take
  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      if (reclaim_fire_q) begin
        assume (seq_i == fire_seq_q);
      end
      if (take_i) begin
        assume (!rebuild_pend);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_meta_want : assert (want_ok);
      p_meta_pend : assert (pend_ok);
      p_meta_unlink : assert (unlink_ok);
      p_meta_reclaim : assert (reclaim_ok);
      p_meta_rebuild : assert (rebuild_ok);
      p_meta_parent : assert (parent_ok);

      c_reclaim : cover (reclaim != '0);
      c_rebuild : cover (rebuild_fire);
    end
  end
`endif

endmodule
