// =============================================================================
// hf_ag_planner_plan_formal.sv : planner back lifecycle and pushes
// =============================================================================

`include "hf_assert.svh"

module hf_ag_planner_plan_formal
  import hf_pkg::*;
#(
    parameter int unsigned WQ_IDX_W = $clog2(NUM_WQ),
    parameter int unsigned WORDS_W  = ROOT_BITS - LANE_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input hf_table_cfg_t [NUM_TABLES-1:0] table_cfg_i,

    // Front
    input logic                next_valid_i,
    input hf_cmd_t             next_cmd_i,
    input logic    [SEQ_W-1:0] next_seq_i,
    input logic                next_stale_i,

    // Read port and sweep
    input logic                       read_ready_i,
    input logic                       rsp_valid_i,
    input hf_rd_rsp_t                 rsp_i,
    input logic                       reads_idle_i,
    input logic                       sw_busy_i,
    input logic                       sw_valid_i,
    input hf_rd_rsp_t                 sw_rsp_i,
    input logic       [ROOT_BITS-1:0] sw_index_i,

    // Write queues and push engine
    input logic        [  NUM_WQ-1:0] wq_full_i,
    input logic        [         5:0] seed_free_i,
    input logic                       engine_op_valid_i,
    input hf_wq_op_t                  engine_op_i,
    input logic        [WQ_IDX_W-1:0] engine_op_queue_i,
    input logic                       engine_idle_i,
    input hf_err_rpt_t                engine_err_i,

    // Split
    input logic                     pool_short_i,
    input logic                     pool_dead_i,
    input logic                     pop_busy_i,
    input logic                     pop_failed_i,
    input logic                     emit_done_i,
    input hf_wq_op_t                split_op_i,
    input logic      [WQ_IDX_W-1:0] split_queue_i,
    input hf_wq_op_t                link_op_i,
    input logic      [ LEVEL_W-1:0] leaf_level_i,

    // Chunk records
    input logic                     rec_want_i,
    input logic                     rec_ready_i,
    input logic                     rec_bad_i,
    input logic                     range_collapse_i,
    input logic                     parent_collapse_i,
    input logic                     rebuilt_collapse_i,
    input logic       [LEVEL_W-1:0] parent_level_i,
    input hf_wq_op_t                unlink_op_i,
    input hf_rd_req_t               col_addr_i,
    input logic                     reclaim_busy_i,
    input logic                     reclaim_room_i,
    input logic                     reclaiming_i,
    input logic                     rebuild_pend_i,
    input logic                     rebuild_busy_i,
    input logic                     meta_write_busy_i,

    // Sequencer
    input logic [3:0] inflight_i,
    input logic       drained_i
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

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

  // Entry arrays of every level, and entry and header arrays of the chunks
  function automatic logic entry_array(hf_array_e array);
    return 6'(array) <= 6'(ARR_ENT_L64);
  endfunction

  function automatic logic header_array(hf_array_e array);
    return (6'(array) >= 6'(ARR_HDR_L24)) && (6'(array) <= 6'(ARR_HDR_L64));
  endfunction

  function automatic logic chunk_array(hf_array_e array);
    return ((6'(array) >= 6'(ARR_ENT_L24)) && (6'(array) <= 6'(ARR_ENT_L64))) ||
        header_array(array);
  endfunction

  // ===========================================================================
  // Plan
  // ===========================================================================

  logic                                      take;
  hf_cmd_t                                   cmd;
  logic        [     SEQ_W-1:0]              seq;
  logic                                      restart;
  logic        [   LEVEL_W-1:0]              target;
  logic        [    ELEN_W-1:0]              level_length;
  logic        [          63:0]              prefix;
  hf_header_t                                new_header;
  logic        [ ROOT_BITS-1:0]              range_base;
  logic        [   WORDS_W-1:0]              range_words;
  logic        [     LANES-1:0]              range_lanes;
  logic                                      read_valid;
  hf_rd_req_t                                read_req;
  logic                                      rsp_pop;
  logic                                      sw_start;
  logic        [   TABLE_W-1:0]              sw_tbl;
  logic                                      sw_pop;
  logic        [   LEVEL_W-1:0]              walk_level;
  logic        [   CHUNK_W-1:0]              chunk;
  hf_entry_t                                 walk_entry;
  logic        [ ROOT_BITS-1:0]              walk_index;
  hf_word_t    [NUM_LEVELS-1:0]              walk_word;
  logic        [NUM_LEVELS-1:0][CHUNK_W-1:0] walk_chunk;
  hf_word_t                                  eval_word;
  hf_word_t                                  eval_old_word;
  logic        [ ROOT_BITS-1:0]              eval_index;
  logic        [    NUM_WQ-1:0]              wq_push;
  hf_wq_op_t                                 wq_op;
  logic                                      seed_push;
  logic        [   CHUNK_W-1:0]              seed_chunk;
  logic        [ ROOT_BITS-1:0]              seed_index;
  logic                                      engine_op_ready;
  logic                                      engine_err_ready;
  logic                                      leaf_capture;
  logic                                      header_load;
  logic                                      pop_start;
  logic                                      pop_return;
  logic                                      chunk_write;
  logic                                      emit_start;
  logic                                      emit_advance;
  logic                                      rec_read;
  logic        [   LEVEL_W-1:0]              rec_read_level;
  logic        [   CHUNK_W-1:0]              rec_read_id;
  logic                                      rec_want_set;
  logic                                      range_update;
  logic                                      range_close;
  logic                                      leaf_close;
  logic                                      parent_close;
  logic                                      rebuilt_close;
  logic                                      reclaim_fire;
  logic                                      col_header_load;
  hf_header_t                                col_header;
  logic                                      rebuild_fire;
  logic                                      seq_commit;
  logic                                      seq_abort;
  logic                                      cmd_end;
  logic        [     SEQ_W-1:0]              cmd_end_seq;
  hf_cpl_t                                   cmd_end_cpl;
  hf_err_rpt_t                               err;

  hf_planner_plan #(
      .WQ_IDX_W(WQ_IDX_W),
      .WORDS_W (WORDS_W)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .table_cfg_i       (table_cfg_i),
      .next_valid_i      (next_valid_i),
      .next_cmd_i        (next_cmd_i),
      .next_seq_i        (next_seq_i),
      .next_stale_i      (next_stale_i),
      .take_o            (take),
      .cmd_o             (cmd),
      .seq_o             (seq),
      .restart_o         (restart),
      .target_o          (target),
      .level_length_o    (level_length),
      .prefix_o          (prefix),
      .new_header_o      (new_header),
      .range_base_o      (range_base),
      .range_words_o     (range_words),
      .range_lanes_o     (range_lanes),
      .read_valid_o      (read_valid),
      .read_req_o        (read_req),
      .read_ready_i      (read_ready_i),
      .rsp_valid_i       (rsp_valid_i),
      .rsp_i             (rsp_i),
      .rsp_pop_o         (rsp_pop),
      .reads_idle_i      (reads_idle_i),
      .sw_start_o        (sw_start),
      .sw_tbl_o          (sw_tbl),
      .sw_busy_i         (sw_busy_i),
      .sw_valid_i        (sw_valid_i),
      .sw_rsp_i          (sw_rsp_i),
      .sw_index_i        (sw_index_i),
      .sw_pop_o          (sw_pop),
      .walk_level_o      (walk_level),
      .chunk_o           (chunk),
      .walk_entry_o      (walk_entry),
      .walk_index_o      (walk_index),
      .walk_word_o       (walk_word),
      .walk_chunk_o      (walk_chunk),
      .eval_word_o       (eval_word),
      .eval_old_word_o   (eval_old_word),
      .eval_index_o      (eval_index),
      .wq_push_o         (wq_push),
      .wq_op_o           (wq_op),
      .wq_full_i         (wq_full_i),
      .seed_push_o       (seed_push),
      .seed_chunk_o      (seed_chunk),
      .seed_index_o      (seed_index),
      .seed_free_i       (seed_free_i),
      .engine_op_valid_i (engine_op_valid_i),
      .engine_op_i       (engine_op_i),
      .engine_op_queue_i (engine_op_queue_i),
      .engine_op_ready_o (engine_op_ready),
      .engine_idle_i     (engine_idle_i),
      .engine_err_i      (engine_err_i),
      .engine_err_ready_o(engine_err_ready),
      .leaf_capture_o    (leaf_capture),
      .header_load_o     (header_load),
      .pop_start_o       (pop_start),
      .pop_return_o      (pop_return),
      .chunk_write_o     (chunk_write),
      .emit_start_o      (emit_start),
      .emit_advance_o    (emit_advance),
      .pool_short_i      (pool_short_i),
      .pool_dead_i       (pool_dead_i),
      .pop_busy_i        (pop_busy_i),
      .pop_failed_i      (pop_failed_i),
      .emit_done_i       (emit_done_i),
      .split_op_i        (split_op_i),
      .split_queue_i     (split_queue_i),
      .link_op_i         (link_op_i),
      .leaf_level_i      (leaf_level_i),
      .rec_read_o        (rec_read),
      .rec_read_level_o  (rec_read_level),
      .rec_read_id_o     (rec_read_id),
      .rec_want_set_o    (rec_want_set),
      .rec_want_i        (rec_want_i),
      .rec_ready_i       (rec_ready_i),
      .rec_bad_i         (rec_bad_i),
      .range_update_o    (range_update),
      .range_close_o     (range_close),
      .leaf_close_o      (leaf_close),
      .parent_close_o    (parent_close),
      .rebuilt_close_o   (rebuilt_close),
      .range_collapse_i  (range_collapse_i),
      .parent_collapse_i (parent_collapse_i),
      .rebuilt_collapse_i(rebuilt_collapse_i),
      .reclaim_fire_o    (reclaim_fire),
      .parent_level_i    (parent_level_i),
      .unlink_op_i       (unlink_op_i),
      .col_addr_i        (col_addr_i),
      .col_header_load_o (col_header_load),
      .col_header_o      (col_header),
      .reclaim_busy_i    (reclaim_busy_i),
      .reclaim_room_i    (reclaim_room_i),
      .reclaiming_i      (reclaiming_i),
      .rebuild_fire_o    (rebuild_fire),
      .rebuild_pend_i    (rebuild_pend_i),
      .rebuild_busy_i    (rebuild_busy_i),
      .meta_write_busy_i (meta_write_busy_i),
      .seq_commit_o      (seq_commit),
      .seq_abort_o       (seq_abort),
      .cmd_end_o         (cmd_end),
      .cmd_end_seq_o     (cmd_end_seq),
      .cmd_end_cpl_o     (cmd_end_cpl),
      .inflight_i        (inflight_i),
      .drained_i         (drained_i),
      .err_o             (err)
  );

  // ===========================================================================
  // Command reference
  // ===========================================================================

  // Counts of commands taken by the back, started and ended, the record of
  // each slot, and the writes of the command in the back
  logic       [  SEQ_W-1:0] taken_q;
  logic       [  SEQ_W-1:0] started_q;
  logic       [  SEQ_W-1:0] ended_q;
  taken_t                   taken_rec_q      [SLOTS];
  logic       [  SLOTS-1:0] committed_q;
  logic       [  SLOTS-1:0] aborted_q;
  logic                     want_q;
  logic                     pend_q;
  logic                     close_q;
  logic                     close_bad_q;
  logic                     rebuild_fire_q;
  logic                     rebuild_fired_q;
  logic                     any_close_q;
  logic       [LEVEL_W-1:0] parent_prev_q;
  logic                     fired_q;
  logic                     round_q;
  logic       [LEVEL_W-1:0] round_target_q;
  logic                     emitted_q;
  logic       [LEVEL_W-1:0] leaf_q;
  logic                     collapsed_q;
  logic       [  SEQ_W-1:0] context_seq_q;
  logic       [TABLE_W-1:0] context_tbl_q;
  hf_header_t               context_header_q;
  logic       [LEVEL_W-1:0] context_target_q;
  logic       [       63:0] context_prefix_q;
  logic                     reclaim_fire_q;
  logic                     engine_busy_q;
  logic                     live_q;
  rank_e                    rank_q;
  logic                     root_q;
  logic                     entry_q;
  logic                     start;
  logic       [ SLOT_W-1:0] end_slot;
  logic                     end_committed;
  logic                     end_aborted;
  logic                     push_any;
  logic                     push_live;
  logic                     push_root;
  logic                     push_entry;

  assign start         = seq_commit || seq_abort;
  assign end_slot      = ended_q[SLOT_W-1:0];
  assign end_committed = committed_q[end_slot] || (seq_commit && (seq[SLOT_W-1:0] == end_slot));
  assign end_aborted   = aborted_q[end_slot] || (seq_abort && (seq[SLOT_W-1:0] == end_slot));
  assign push_any      = (wq_push != '0);
  assign push_live     = push_any && (wq_op.cls == WQ_LIVE);
  assign push_root     = push_any && (wq_op.array == ARR_HDR_ROOT);
  assign push_entry    = push_any && (wq_op.array == ARR_ENT_L16);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q          <= '0;
      started_q        <= '0;
      ended_q          <= '0;
      committed_q      <= '0;
      aborted_q        <= '0;
      want_q           <= 1'b0;
      pend_q           <= 1'b0;
      close_q          <= 1'b0;
      close_bad_q      <= 1'b0;
      rebuild_fire_q   <= 1'b0;
      rebuild_fired_q  <= 1'b0;
      any_close_q      <= 1'b1;
      parent_prev_q    <= '0;
      fired_q          <= 1'b0;
      round_q          <= 1'b0;
      round_target_q   <= '0;
      emitted_q        <= 1'b0;
      leaf_q           <= '0;
      collapsed_q      <= 1'b0;
      context_seq_q    <= '0;
      context_tbl_q    <= '0;
      context_header_q <= '0;
      context_target_q <= '0;
      context_prefix_q <= '0;
      reclaim_fire_q   <= 1'b0;
      engine_busy_q    <= 1'b0;
      live_q           <= 1'b0;
      rank_q           <= RANK_LEVEL;
      root_q           <= 1'b0;
      entry_q          <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        taken_rec_q[s] <= '0;
      end
    end else begin
      if (take) begin
        taken_rec_q[taken_q[SLOT_W-1:0]] <= '{tag: next_cmd_i.tag, opcode: next_cmd_i.opcode};
        committed_q[taken_q[SLOT_W-1:0]] <= 1'b0;
        aborted_q[taken_q[SLOT_W-1:0]]   <= 1'b0;
      end
      if (seq_commit) begin
        committed_q[seq[SLOT_W-1:0]] <= 1'b1;
      end
      if (seq_abort) begin
        aborted_q[seq[SLOT_W-1:0]] <= 1'b1;
      end
      taken_q   <= taken_q + SEQ_W'(take);
      started_q <= started_q + SEQ_W'(start);
      ended_q   <= ended_q + SEQ_W'(cmd_end);

      // Record wish, collapses and rebuilds of the command, and the record
      // part's outputs of the cycle before
      if (take) begin
        want_q      <= 1'b0;
        collapsed_q <= 1'b0;
      end else begin
        want_q <= want_q || rec_want_set;
        collapsed_q <= collapsed_q || (range_close && range_collapse_i) ||
            (parent_close && parent_collapse_i) || (rebuilt_close && rebuilt_collapse_i);
      end
      reclaim_fire_q  <= reclaim_fire;
      pend_q          <= rebuild_pend_i;
      close_q         <= range_close || leaf_close || parent_close;
      close_bad_q     <= (range_close || leaf_close || parent_close) && rec_bad_i;
      rebuild_fire_q  <= rebuild_fire;
      rebuild_fired_q <= !take && (rebuild_fired_q || rebuild_fire);
      any_close_q     <= range_close || parent_close || rebuilt_close;
      parent_prev_q   <= parent_level_i;
      fired_q         <= seed_push || rebuild_fire;

      // Pop rounds of the split
      if (pop_start) begin
        round_q        <= 1'b1;
        round_target_q <= target;
      end else if (pop_return || chunk_write) begin
        round_q <= 1'b0;
      end
      emitted_q <= emitted_q || chunk_write;
      if (leaf_capture) begin
        leaf_q <= walk_level;
      end

      // Push engine activity and the command fields it reads
      engine_busy_q    <= !engine_idle_i;
      context_seq_q    <= seq;
      context_tbl_q    <= cmd.tbl;
      context_header_q <= new_header;
      context_target_q <= target;
      context_prefix_q <= prefix;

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
  // Contract
  // ===========================================================================

  // The back takes a command only once the one before has started and ends
  // in the next cycle at the latest, which the front's proof takes as given
  logic take_ok;
  logic start_ok;
  logic end_ok;
  logic status_ok;
  logic push_ok;
  logic order_ok;
  logic reclaim_ok;

  assign take_ok = (SEQ_W'(taken_q - ended_q) <= SEQ_W'(2)) &&
      ((SEQ_W'(taken_q - ended_q) != SEQ_W'(2)) || cmd_end) &&
      (!take || ((SEQ_W'(taken_q - ended_q) <= SEQ_W'(1)) &&
      ((taken_q == started_q) || (taken_q == ended_q) || (start && (seq == started_q)))));
  assign start_ok = !start || (!(seq_commit && seq_abort) && (seq == started_q) &&
      (started_q != taken_q) && (started_q == ended_q));
  assign end_ok = !cmd_end || ((cmd_end_seq == ended_q) &&
      ((ended_q != started_q) || (start && (seq == ended_q))) &&
      (cmd_end_cpl.tag == taken_rec_q[end_slot].tag) &&
      (cmd_end_cpl.opcode == taken_rec_q[end_slot].opcode));
  assign status_ok = !cmd_end || ((cmd_end_cpl.status == ST_OK) ? end_committed : end_aborted);
  assign push_ok = !push_any || (((wq_push & (wq_push - 1'b1)) == '0) && (wq_op.seq == ended_q) &&
      (ended_q != taken_q) && !end_aborted && (!push_live || end_committed) &&
      (push_live || !live_q) && (!push_live || !live_q || (rank_of(
      wq_op.array
  ) == rank_q)));
  assign order_ok = !((root_q || push_root) && (entry_q || push_entry));

  // FRESH ops write chunk arrays only, never a level-16 entry or a root
  // header
  logic fresh_ok;

  assign fresh_ok = !push_any || (wq_op.cls == WQ_LIVE) || chunk_array(wq_op.array);

  // A pop round starts below the leaf and only while the pool check passes.
  // It ends in the first cycle without a pop in flight, by a return or by
  // the record write and emit start, and keeps its leaf and target. The
  // emit advances only between its start and its last word.
  logic round_ok;

  assign round_ok = (!leaf_capture || (32'(walk_level) < NUM_LEVELS)) &&
      (!(pop_start || round_q || emit_advance) || (32'(target) < NUM_LEVELS)) &&
      (!pop_start || (!round_q && !pool_short_i && !leaf_capture && (leaf_level_i < target))) &&
      (!pop_return || (round_q && !pop_busy_i && pop_failed_i)) &&
      (!chunk_write || (round_q && !pop_busy_i && !pop_failed_i)) &&
      (emit_start == chunk_write) && (!round_q || (target == round_target_q)) &&
      (!round_q || !leaf_capture) && (!emit_advance || (emitted_q && !round_q && !emit_done_i &&
      (target == round_target_q)));

  // A reclaim is fired only under a committed command after a collapse, and
  // the command neither ends nor changes before the reclaim leaves a cycle
  // later
  assign reclaim_ok = !(reclaim_fire || reclaim_fire_q) || ((seq == ended_q) &&
      (ended_q != taken_q) && end_committed && (reclaim_fire_q || collapsed_q));

  // Record closes come one at a time: a range on a ready record after the
  // wish and below level 16, a leaf below level 16, a parent on a ready
  // record after a collapse and below level 16, and a rebuilt record once
  // ready, its rebuild fired and done. A rebuild is fired only while one
  // waits, and none waits at a take.
  logic close_ok;

  assign close_ok = ($countones(
      {range_close, leaf_close, parent_close, rebuilt_close}
  ) <= 1) && (!range_close || (rec_ready_i && (32'(target) < NUM_LEVELS))) &&
      (!parent_close || rec_ready_i) &&
      (!rebuilt_close || (rec_ready_i && !rebuild_busy_i && rebuild_fired_q)) &&
      (!rebuild_fire || rebuild_pend_i) && (!range_close || (want_q && (target != '0))) &&
      (!leaf_close || (leaf_level_i != '0)) &&
      (!parent_close || (collapsed_q && (parent_level_i != '0))) && (!take || !rebuild_pend_i);

  // The command fields that the push engine reads stay in place while it is
  // busy, and a seed goes only to a free seed entry
  logic context_ok;

  assign context_ok = (!engine_busy_q || ((seq == context_seq_q) && (cmd.tbl == context_tbl_q) &&
      (new_header == context_header_q) && (target == context_target_q) &&
      (prefix == context_prefix_q))) && (!seed_push || (seed_free_i != '0));

  // ===========================================================================
  // Lemma that helps the proof
  // ===========================================================================

  // A command is in the back from its take to its end, and its end leaves a
  // cycle after the back returns to idle or takes the next one. The idle
  // state is the first of the back's states.
  logic back_ok;

  assign back_ok = (SEQ_W'(taken_q - ended_q) ==
      SEQ_W'(32'(u_dut.u_back.state_q != '0) + 32'(cmd_end)));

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

  // Contracts of the neighbours, each proved in the neighbour's own run.
  // The front numbers the commands in order. The split keeps the level of
  // the last leaf. The split, records and push engine build their ops from
  // the command in the back. The record wish follows its set and clear. A
  // rebuild waits from the cycle after a close of a bad record to the cycle
  // after its fire. The parent level changes only in the cycle after a
  // range, parent or rebuilt close, or after reset. The push engine leaves
  // its idle state only for a seed or a rebuild, stays busy in the cycle
  // after one, and pushes nothing while idle.
  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (table_cfg_i == table_cfg_q);
    end
    if (rst_ni) begin
      if (take) begin
        assume (next_seq_i == taken_q);
      end
      assume ((split_op_i.seq == seq) && (split_op_i.cls == WQ_FRESH) && (!emitted_q || chunk_array(
          split_op_i.array
      )));
      assume ((link_op_i.seq == seq) && (link_op_i.cls == WQ_LIVE) && entry_array(link_op_i.array));
      assume ((unlink_op_i.seq == seq) && (unlink_op_i.cls == WQ_LIVE) &&
              (!collapsed_q || entry_array(
          unlink_op_i.array
      )));
      if (engine_op_valid_i) begin
        assume ((engine_op_i.seq == seq) && (engine_op_i.cls == WQ_LIVE) &&
                header_array(engine_op_i.array));
      end
      assume (rec_want_i == want_q);
      assume (leaf_level_i == leaf_q);
      if (rebuild_pend_i) begin
        assume (pend_q || close_q);
      end
      if (close_bad_q) begin
        assume (rebuild_pend_i);
      end
      if (pend_q && !rebuild_fire_q) begin
        assume (rebuild_pend_i);
      end
      if (!any_close_q) begin
        assume (parent_level_i == parent_prev_q);
      end
      if (fired_q) begin
        assume (!engine_idle_i);
      end
      if (!engine_idle_i) begin
        assume (seed_push || rebuild_fire || fired_q || engine_busy_q);
      end
      if (engine_idle_i) begin
        assume (!engine_op_valid_i);
      end
    end
  end

  // The three groups can be proved in runs of their own. PDR leaves p_start
  // undecided, so the proof runs leave it out and a bounded run checks it.
  always_comb begin
    if (rst_ni) begin
`ifndef HF_PLAN_NO_LIFECYCLE
      p_take : assert (take_ok);
`ifndef HF_PLAN_NO_START
      p_start : assert (start_ok);
`endif
      p_end : assert (end_ok);
      p_status : assert (status_ok);
      p_back_count : assert (back_ok);
`endif
`ifndef HF_PLAN_NO_PUSHES
      p_push : assert (push_ok);
      p_root_entry : assert (order_ok);
      p_fresh_chunk : assert (fresh_ok);
`endif
`ifndef HF_PLAN_NO_CALLS
      p_reclaim_fire : assert (reclaim_ok);
      p_split_round : assert (round_ok);
      p_meta_close : assert (close_ok);
      p_engine_context : assert (context_ok);
`endif

      c_end_ok : cover (cmd_end && (cmd_end_cpl.status == ST_OK));
      c_end_failed : cover (cmd_end && (cmd_end_cpl.status != ST_OK));
      c_reclaim : cover (reclaim_fire);
      c_split_link : cover (push_live && live_q && emit_done_i);
    end
  end
`endif

endmodule
