// =============================================================================
// hf_planner.sv : route command planner
// =============================================================================

`include "hf_assert.svh"

module hf_planner
  import hf_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           init_done_i,
    input hf_table_cfg_t [NUM_TABLES-1:0] table_cfg_i,

    // Commands
    input  logic          cmd_valid_i,
    input  hf_cmd_t       cmd_i,
    output logic          cmd_ready_o,
    input  logic    [8:0] cpl_free_i,

    // Telemetry
    output logic                    take_o,
    output logic        [SEQ_W-1:0] take_seq_o,
    output hf_cmd_sum_t             cmd_end_sum_o,
    output logic                    idle_o,

    // Array reads
    output logic                        rd_valid_o,
    output hf_rd_req_t                  rd_req_o,
    output logic                        rd_next_valid_o,
    output hf_rd_req_t                  rd_next_req_o,
    input  logic                        rd_gnt_i,
    input  logic       [ NUM_SCHED-1:0] rd_rsp_valid_i,
    input  hf_rd_rsp_t                  rd_rsp_i       [NUM_SCHED],
    input  hf_header_t [NUM_TABLES-1:0] root_hdr_i,
    output hf_rd_req_t                  hz_req_o,
    input  logic                        hz_hit_i,

    // Level-16 sweep
    output logic                       sw_start_o,
    output logic       [  TABLE_W-1:0] sw_tbl_o,
    input  logic                       sw_busy_i,
    input  logic                       sw_valid_i,
    input  hf_rd_rsp_t                 sw_rsp_i,
    input  logic       [ROOT_BITS-1:0] sw_index_i,
    output logic                       sw_pop_o,

    // Write queues and sequencer
    output logic      [NUM_WQ-1:0] wq_push_o,
    output hf_wq_op_t              wq_op_o,
    input  logic      [NUM_WQ-1:0] wq_full_i,
    output logic                   seq_commit_o,
    output logic                   seq_abort_o,
    output logic      [ SEQ_W-1:0] seq_id_o,
    output logic                   cmd_end_o,
    output logic      [ SEQ_W-1:0] cmd_end_seq_o,
    output hf_cpl_t                cmd_end_cpl_o,
    input  logic      [       3:0] inflight_i,
    input  logic                   done_valid_i,
    input  logic      [ SEQ_W-1:0] done_seq_i,
    input  logic                   drained_i,

    // Chunk allocators
    output logic     [NUM_LEVELS-1:0]       alloc_pop_req_o,
    input  logic     [NUM_LEVELS-1:0]       alloc_pop_valid_i,
    input  logic     [   CHUNK_W-1:0]       alloc_pop_id_i   [NUM_LEVELS],
    input  logic     [NUM_LEVELS-1:0]       alloc_pop_err_i,
    output logic     [NUM_LEVELS-1:0]       alloc_push_o,
    output logic     [   CHUNK_W-1:0]       alloc_push_id_o  [NUM_LEVELS],
    input  logic     [NUM_LEVELS-1:0][15:0] pool_free_i,
    input  logic     [NUM_LEVELS-1:0][15:0] pool_reclaiming_i,
    output logic     [NUM_LEVELS-1:0]       meta_rd_req_o,
    output logic     [   CHUNK_W-1:0]       meta_rd_id_o     [NUM_LEVELS],
    input  logic     [NUM_LEVELS-1:0]       meta_rd_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  hf_meta_t                        meta_rd_data_i   [NUM_LEVELS],
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [NUM_LEVELS-1:0]       meta_rd_double_i,
    output logic     [NUM_LEVELS-1:0]       meta_wr_o,
    output logic     [   CHUNK_W-1:0]       meta_wr_id_o     [NUM_LEVELS],
    output hf_meta_t                        meta_wr_data_o   [NUM_LEVELS],
    output logic     [NUM_LEVELS-1:0]       reclaim_o,
    output logic     [   CHUNK_W-1:0]       reclaim_id_o     [NUM_LEVELS],
    output logic     [     SEQ_W-1:0]       reclaim_seq_o    [NUM_LEVELS],

    output hf_err_rpt_t err_o,
    output logic        restart_o
);

  localparam int unsigned SEQ_SLOTS = 8;
  localparam int unsigned WQ_IDX_W = $clog2(NUM_WQ);
  localparam int unsigned IDX_W = ROOT_BITS;
  localparam int unsigned WORDS_W = ROOT_BITS - LANE_W + 1;
  localparam int unsigned WORD_IDX_W = WORD_INDEX_W;

  // The push engine has priority on the shared read port. Responses return
  // in order, and the owner bit of the tag routes each to its consumer.
  localparam int unsigned PUSH_TAG_W = 1 + LEVEL_W + WORD_IDX_W;

  // Walks read ahead by the front, and the tag of their reads: a front bit,
  // the slot and a generation bit that drops answers to a walk left stale
  localparam int unsigned WALKS = 6;
  localparam int unsigned SLOT_W = $clog2(SEQ_SLOTS);
  localparam int unsigned FRONT_TAG_W = SLOT_W + 1;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Command and lifecycle
  // Only the table, next hop and opcode are used here
  // verilator lint_off UNUSEDSIGNAL
  hf_cmd_t                                    cmd_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                       is_delete;
  logic        [      SEQ_W-1:0]              seq_q;
  logic                                       take;
  logic                                       next_valid;
  hf_cmd_t                                    next_cmd;
  logic        [      SEQ_W-1:0]              next_seq;
  logic                                       next_replay;
  logic        [      LEVEL_W:0]              next_words;
  logic                                       next_stale;
  logic                                       back_stale;
  logic                                       back_reads_idle;
  logic                                       replaying;
  logic        [    LEVEL_W-1:0]              replay_index;
  logic        [FRONT_TAG_W-1:0]              front_rsp_tag;
  logic                                       front_pass;
  logic        [FRONT_TAG_W-1:0]              front_pass_tag;
  logic        [ PUSH_TAG_W-1:0]              push_rsp_tag;
  hf_rd_rsp_t                                 replay_rsp;
  logic                                       front_rd_valid;
  hf_rd_req_t                                 front_rd_req;
  logic        [FRONT_TAG_W-1:0]              front_rd_tag;
  logic                                       front_ready;
  logic                                       front_rsp_valid;
  hf_rd_rsp_t                                 back_rsp;
  logic        [      SEQ_W-1:0]              start_seq_q;
  logic                                       front_empty;
  logic                                       back_idle;

  // Decoded fields
  logic        [    LEVEL_W-1:0]              target_q;
  logic        [     ELEN_W-1:0]              level_length_q;
  logic        [           63:0]              prefix_q;
  hf_header_t                                 new_header_q;
  logic        [      IDX_W-1:0]              range_base_q;
  logic        [    WORDS_W-1:0]              range_words_q;
  logic        [      LANES-1:0]              range_lanes_q;

  // Read port
  logic                                       read_ready;
  logic                                       main_read_valid;
  hf_rd_req_t                                 main_read_req;
  logic                                       main_ready;
  logic                                       rsp_valid;
  hf_rd_rsp_t                                 rsp;
  logic                                       rsp_pop;
  logic                                       push_rd_valid;
  hf_rd_req_t                                 push_rd_req;
  logic        [ PUSH_TAG_W-1:0]              push_rd_tag;
  logic                                       push_rsp_pop;
  hf_header_t                                 rsp_header;

  // Walk words
  logic        [    LEVEL_W-1:0]              walk_level;
  logic        [    CHUNK_W-1:0]              chunk;
  hf_entry_t                                  walk_entry;
  logic        [      IDX_W-1:0]              walk_index;
  hf_word_t    [ NUM_LEVELS-1:0]              walk_word;
  logic        [ NUM_LEVELS-1:0][CHUNK_W-1:0] walk_chunk;
  hf_word_t                                   eval_word;
  hf_word_t                                   eval_old_word;
  // verilator lint_off UNUSEDSIGNAL
  logic        [      IDX_W-1:0]              eval_index;
  // verilator lint_on UNUSEDSIGNAL

  // Push engine seeds and ops
  logic                                       seed_push;
  logic        [    CHUNK_W-1:0]              seed_chunk;
  logic        [      IDX_W-1:0]              seed_index;
  logic        [            5:0]              seed_free;
  logic                                       engine_op_valid;
  hf_wq_op_t                                  engine_op;
  logic        [   WQ_IDX_W-1:0]              engine_op_queue;
  logic                                       engine_op_ready;

  // Split
  logic                                       leaf_capture;
  logic                                       header_load;
  logic                                       pop_start;
  logic                                       pop_return;
  logic                                       chunk_write;
  logic                                       emit_start;
  logic                                       emit_advance;
  logic                                       pool_short;
  logic                                       pool_dead;
  logic                                       pop_busy;
  logic                                       pop_failed;
  logic                                       emit_done;
  hf_wq_op_t                                  split_op;
  logic        [   WQ_IDX_W-1:0]              split_queue;
  hf_wq_op_t                                  link_op;
  logic        [    LEVEL_W-1:0]              leaf_level;
  logic                                       leaf_inherited;
  logic        [     LANE_W-1:0]              leaf_lane;
  logic        [ NUM_LEVELS-1:0][CHUNK_W-1:0] new_id;
  logic        [ NUM_LEVELS-1:0]              split_wr;
  hf_meta_t                                   split_data       [NUM_LEVELS];

  // Records
  logic                                       rec_read;
  logic        [    LEVEL_W-1:0]              rec_read_level;
  logic        [    CHUNK_W-1:0]              rec_read_id;
  logic                                       rec_want_set;
  logic                                       rec_want;
  logic                                       rec_ready;
  logic                                       rec_bad;
  logic                                       range_update;
  logic                                       range_close;
  logic                                       leaf_close;
  logic                                       parent_close;
  logic                                       range_collapse;
  logic                                       parent_collapse;
  logic                                       meta_write_busy;
  logic                                       reclaim_fire;
  hf_rd_req_t                                 col_addr;
  logic                                       col_header_load;
  hf_header_t                                 col_header;
  logic        [    LEVEL_W-1:0]              parent_level;
  hf_wq_op_t                                  unlink_op;
  logic                                       reclaim_busy;
  logic                                       reclaim_room;
  logic                                       rebuild_fire;
  logic                                       rebuild_pend;
  logic                                       rebuild_busy;
  logic                                       rebuilt_close;
  logic                                       rebuilt_collapse;
  logic                                       rebuild_valid;
  logic        [    LEVEL_W-1:0]              rebuild_level;
  logic        [    CHUNK_W-1:0]              rebuild_chunk;

  // Push engine
  logic        [ NUM_LEVELS-1:0]              engine_mrd;
  logic        [    CHUNK_W-1:0]              engine_mrd_id    [NUM_LEVELS];
  logic        [ NUM_LEVELS-1:0]              engine_mwr;
  logic        [    CHUNK_W-1:0]              engine_mwr_id    [NUM_LEVELS];
  hf_meta_t                                   engine_mwr_data  [NUM_LEVELS];
  hf_err_rpt_t                                engine_err;
  logic                                       engine_err_ready;
  logic                                       engine_idle;
  logic                                       engine_rsp_valid;

  // ===========================================================================
  // Walk front
  // ===========================================================================

  hf_planner_front #(
      .WALKS (WALKS),
      .SLOTS (SEQ_SLOTS),
      .SLOT_W(SLOT_W)
  ) u_front (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .table_cfg_i   (table_cfg_i),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_i         (cmd_i),
      .cmd_ready_o   (cmd_ready_o),
      .cpl_free_i    (cpl_free_i),
      .inflight_i    (inflight_i),
      .take_o        (take_o),
      .take_seq_o    (take_seq_o),
      .empty_o       (front_empty),
      .next_valid_o  (next_valid),
      .next_cmd_o    (next_cmd),
      .next_seq_o    (next_seq),
      .next_replay_o (next_replay),
      .next_words_o  (next_words),
      .next_stale_o  (next_stale),
      .back_take_i   (take),
      .back_stale_o  (back_stale),
      .replay_index_i(replay_index),
      .replay_rsp_o  (replay_rsp),
      .seq_start_i   (seq_commit_o || seq_abort_o),
      .seq_id_i      (seq_id_o),
      .cmd_end_i     (cmd_end_o),
      .cmd_end_seq_i (cmd_end_seq_o),
      .rd_valid_o    (front_rd_valid),
      .rd_req_o      (front_rd_req),
      .rd_tag_o      (front_rd_tag),
      .rd_ready_i    (front_ready),
      .rsp_valid_i   (front_rsp_valid),
      .rsp_i         (rsp),
      .rsp_tag_i     (front_rsp_tag),
      .pass_i        (front_pass),
      .pass_req_i    (hz_req_o),
      .pass_tag_i    (front_pass_tag),
      .wq_push_i     (wq_push_o),
      .wq_op_i       (wq_op_o)
  );

  // ===========================================================================
  // Read port
  // ===========================================================================

  hf_planner_port #(
      .PUSH_TAG_W (PUSH_TAG_W),
      .FRONT_TAG_W(FRONT_TAG_W)
  ) u_port (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_valid_i     (push_rd_valid),
      .push_req_i       (push_rd_req),
      .push_tag_i       (push_rd_tag),
      .push_ready_o     (read_ready),
      .push_rsp_valid_o (engine_rsp_valid),
      .push_rsp_tag_o   (push_rsp_tag),
      .push_pop_i       (push_rsp_pop),
      .back_valid_i     (main_read_valid),
      .back_req_i       (main_read_req),
      .back_ready_o     (main_ready),
      .back_rsp_valid_o (rsp_valid),
      .back_rsp_o       (back_rsp),
      .back_pop_i       (rsp_pop),
      .back_idle_o      (back_reads_idle),
      .take_i           (take),
      .replay_i         (next_replay),
      .replay_words_i   (next_words),
      .replay_index_o   (replay_index),
      .replay_rsp_i     (replay_rsp),
      .replaying_o      (replaying),
      .front_valid_i    (front_rd_valid),
      .front_req_i      (front_rd_req),
      .front_tag_i      (front_rd_tag),
      .front_ready_o    (front_ready),
      .front_rsp_valid_o(front_rsp_valid),
      .front_rsp_tag_o  (front_rsp_tag),
      .front_pass_o     (front_pass),
      .front_pass_tag_o (front_pass_tag),
      .rsp_o            (rsp),
      .rd_valid_o       (rd_valid_o),
      .rd_req_o         (rd_req_o),
      .rd_next_valid_o  (rd_next_valid_o),
      .rd_next_req_o    (rd_next_req_o),
      .rd_gnt_i         (rd_gnt_i),
      .rd_rsp_valid_i   (rd_rsp_valid_i),
      .rd_rsp_i         (rd_rsp_i),
      .root_hdr_i       (root_hdr_i),
      .hz_req_o         (hz_req_o),
      .hz_hit_i         (hz_hit_i)
  );

  assign rsp_header = hf_header_t'(back_rsp.data[HDR_DATA_W-1:0]);

  // ===========================================================================
  // Plan back
  // ===========================================================================

  hf_planner_plan #(
      .WQ_IDX_W(WQ_IDX_W),
      .WORDS_W (WORDS_W)
  ) u_plan (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .table_cfg_i       (table_cfg_i),
      .next_valid_i      (next_valid),
      .next_cmd_i        (next_cmd),
      .next_seq_i        (next_seq),
      .next_stale_i      (next_stale),
      .take_o            (take),
      .cmd_o             (cmd_q),
      .seq_o             (seq_q),
      .restart_o         (restart_o),
      .target_o          (target_q),
      .level_length_o    (level_length_q),
      .prefix_o          (prefix_q),
      .new_header_o      (new_header_q),
      .range_base_o      (range_base_q),
      .range_words_o     (range_words_q),
      .range_lanes_o     (range_lanes_q),
      .read_valid_o      (main_read_valid),
      .read_req_o        (main_read_req),
      .read_ready_i      (main_ready),
      .rsp_valid_i       (rsp_valid),
      .rsp_i             (back_rsp),
      .rsp_pop_o         (rsp_pop),
      .reads_idle_i      (back_reads_idle),
      .sw_start_o        (sw_start_o),
      .sw_tbl_o          (sw_tbl_o),
      .sw_busy_i         (sw_busy_i),
      .sw_valid_i        (sw_valid_i),
      .sw_rsp_i          (sw_rsp_i),
      .sw_index_i        (sw_index_i),
      .sw_pop_o          (sw_pop_o),
      .walk_level_o      (walk_level),
      .chunk_o           (chunk),
      .walk_entry_o      (walk_entry),
      .walk_index_o      (walk_index),
      .walk_word_o       (walk_word),
      .walk_chunk_o      (walk_chunk),
      .eval_word_o       (eval_word),
      .eval_old_word_o   (eval_old_word),
      .eval_index_o      (eval_index),
      .wq_push_o         (wq_push_o),
      .wq_op_o           (wq_op_o),
      .wq_full_i         (wq_full_i),
      .seed_push_o       (seed_push),
      .seed_chunk_o      (seed_chunk),
      .seed_index_o      (seed_index),
      .seed_free_i       (seed_free),
      .engine_op_valid_i (engine_op_valid),
      .engine_op_i       (engine_op),
      .engine_op_queue_i (engine_op_queue),
      .engine_op_ready_o (engine_op_ready),
      .engine_idle_i     (engine_idle),
      .engine_err_i      (engine_err),
      .engine_err_ready_o(engine_err_ready),
      .leaf_capture_o    (leaf_capture),
      .header_load_o     (header_load),
      .pop_start_o       (pop_start),
      .pop_return_o      (pop_return),
      .chunk_write_o     (chunk_write),
      .emit_start_o      (emit_start),
      .emit_advance_o    (emit_advance),
      .pool_short_i      (pool_short),
      .pool_dead_i       (pool_dead),
      .pop_busy_i        (pop_busy),
      .pop_failed_i      (pop_failed),
      .emit_done_i       (emit_done),
      .split_op_i        (split_op),
      .split_queue_i     (split_queue),
      .link_op_i         (link_op),
      .leaf_level_i      (leaf_level),
      .rec_read_o        (rec_read),
      .rec_read_level_o  (rec_read_level),
      .rec_read_id_o     (rec_read_id),
      .rec_want_set_o    (rec_want_set),
      .rec_want_i        (rec_want),
      .rec_ready_i       (rec_ready),
      .rec_bad_i         (rec_bad),
      .range_update_o    (range_update),
      .range_close_o     (range_close),
      .leaf_close_o      (leaf_close),
      .parent_close_o    (parent_close),
      .rebuilt_close_o   (rebuilt_close),
      .range_collapse_i  (range_collapse),
      .parent_collapse_i (parent_collapse),
      .rebuilt_collapse_i(rebuilt_collapse),
      .reclaim_fire_o    (reclaim_fire),
      .parent_level_i    (parent_level),
      .unlink_op_i       (unlink_op),
      .col_addr_i        (col_addr),
      .col_header_load_o (col_header_load),
      .col_header_o      (col_header),
      .reclaim_busy_i    (reclaim_busy),
      .reclaim_room_i    (reclaim_room),
      .reclaiming_i      (pool_reclaiming_i != '0),
      .rebuild_fire_o    (rebuild_fire),
      .rebuild_pend_i    (rebuild_pend),
      .rebuild_busy_i    (rebuild_busy),
      .meta_write_busy_i (meta_write_busy),
      .seq_commit_o      (seq_commit_o),
      .seq_abort_o       (seq_abort_o),
      .cmd_end_o         (cmd_end_o),
      .cmd_end_seq_o     (cmd_end_seq_o),
      .cmd_end_cpl_o     (cmd_end_cpl_o),
      .cmd_end_sum_o     (cmd_end_sum_o),
      .idle_o            (back_idle),
      .inflight_i        (inflight_i),
      .drained_i         (drained_i),
      .err_o             (err_o)
  );

  assign seq_id_o  = seq_q;
  assign is_delete = (cmd_q.opcode == 8'(OP_DELETE));

  // ===========================================================================
  // Split
  // ===========================================================================

  hf_planner_split #(
      .WQ_IDX_W(WQ_IDX_W)
  ) u_split (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .seq_i            (seq_q),
      .tbl_i            (cmd_q.tbl),
      .prefix_i         (prefix_q),
      .target_i         (target_q),
      .level_length_i   (level_length_q),
      .nh_i             (cmd_q.nh),
      .range_base_i     (range_base_q),
      .range_words_i    (range_words_q),
      .range_lanes_i    (range_lanes_q),
      .leaf_capture_i   (leaf_capture),
      .walk_level_i     (walk_level),
      .walk_chunk_i     (chunk),
      .walk_entry_i     (walk_entry),
      .walk_index_i     (walk_index),
      .header_load_i    (header_load),
      .header_i         (rsp_header),
      .pop_start_i      (pop_start),
      .pop_return_i     (pop_return),
      .chunk_write_i    (chunk_write),
      .emit_start_i     (emit_start),
      .emit_advance_i   (emit_advance),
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
      .alloc_pop_req_o  (alloc_pop_req_o),
      .alloc_pop_valid_i(alloc_pop_valid_i),
      .alloc_pop_id_i   (alloc_pop_id_i),
      .alloc_pop_err_i  (alloc_pop_err_i),
      .alloc_push_o     (alloc_push_o),
      .pool_free_i      (pool_free_i),
      .pool_reclaiming_i(pool_reclaiming_i),
      .new_id_o         (new_id),
      .meta_wr_o        (split_wr),
      .meta_wr_data_o   (split_data)
  );

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      alloc_push_id_o[level] = new_id[level];
    end
  end

  // ===========================================================================
  // Chunk records
  // ===========================================================================

  hf_planner_meta u_meta (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .seq_i             (seq_q),
      .tbl_i             (cmd_q.tbl),
      .prefix_i          (prefix_q),
      .target_i          (target_q),
      .delete_i          (is_delete),
      .walk_word_i       (walk_word),
      .walk_chunk_i      (walk_chunk),
      .chunk_i           (chunk),
      .rsp_word_i        (eval_old_word),
      .eval_word_i       (eval_word),
      .eval_word_index_i (index_word(eval_index)),
      .leaf_level_i      (leaf_level),
      .leaf_inherited_i  (leaf_inherited),
      .leaf_lane_i       (leaf_lane),
      .read_i            (rec_read),
      .read_level_i      (rec_read_level),
      .read_id_i         (rec_read_id),
      .want_set_i        (rec_want_set),
      .want_clear_i      (take),
      .want_o            (rec_want),
      .ready_o           (rec_ready),
      .bad_o             (rec_bad),
      .range_update_i    (range_update),
      .range_close_i     (range_close),
      .leaf_close_i      (leaf_close),
      .parent_close_i    (parent_close),
      .rebuilt_close_i   (rebuilt_close),
      .range_collapse_o  (range_collapse),
      .parent_collapse_o (parent_collapse),
      .rebuilt_collapse_o(rebuilt_collapse),
      .write_busy_o      (meta_write_busy),
      .col_addr_o        (col_addr),
      .col_header_load_i (col_header_load),
      .col_header_i      (col_header),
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
      .engine_rd_i       (engine_mrd),
      .engine_rd_id_i    (engine_mrd_id),
      .engine_wr_i       (engine_mwr),
      .engine_wr_id_i    (engine_mwr_id),
      .engine_wr_data_i  (engine_mwr_data),
      .split_wr_i        (split_wr),
      .split_id_i        (new_id),
      .split_data_i      (split_data),
      .meta_rd_req_o     (meta_rd_req_o),
      .meta_rd_id_o      (meta_rd_id_o),
      .meta_rd_valid_i   (meta_rd_valid_i),
      .meta_rd_data_i    (meta_rd_data_i),
      .meta_rd_double_i  (meta_rd_double_i),
      .meta_wr_o         (meta_wr_o),
      .meta_wr_id_o      (meta_wr_id_o),
      .meta_wr_data_o    (meta_wr_data_o),
      .reclaim_o         (reclaim_o),
      .reclaim_id_o      (reclaim_id_o),
      .reclaim_seq_o     (reclaim_seq_o)
  );

  // ===========================================================================
  // Header push engine
  // ===========================================================================

  hf_push #(
      .SEED_DEPTH (32),
      .CHILD_DEPTH(8),
      .SEED_CNT_W (6),
      .WQ_IDX_W   (WQ_IDX_W),
      .RD_TAG_W   (PUSH_TAG_W)
  ) u_push (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .seq_i           (seq_q),
      .tbl_i           (cmd_q.tbl),
      .header_i        (new_header_q),
      .seed_level_i    (target_q + 1'b1),
      .seed_path_i     (chunk_path(prefix_q, target_q)),
      .seed_valid_i    (seed_push),
      .seed_chunk_i    (seed_chunk),
      .seed_index_i    (seed_index),
      .seed_free_o     (seed_free),
      .rebuild_valid_i (rebuild_valid),
      .rebuild_level_i (rebuild_level),
      .rebuild_chunk_i (rebuild_chunk),
      .rebuild_path_i  (chunk_path(prefix_q, rebuild_level)),
      .rd_valid_o      (push_rd_valid),
      .rd_req_o        (push_rd_req),
      .rd_tag_o        (push_rd_tag),
      .rd_ready_i      (read_ready),
      .rsp_valid_i     (engine_rsp_valid),
      .rsp_i           (rsp),
      .rsp_tag_i       (push_rsp_tag),
      .rsp_pop_o       (push_rsp_pop),
      .op_valid_o      (engine_op_valid),
      .op_o            (engine_op),
      .op_queue_o      (engine_op_queue),
      .op_ready_i      (engine_op_ready),
      .meta_rd_o       (engine_mrd),
      .meta_rd_id_o    (engine_mrd_id),
      .meta_rd_valid_i (meta_rd_valid_i),
      .meta_rd_data_i  (meta_rd_data_i),
      .meta_rd_double_i(meta_rd_double_i),
      .meta_wr_o       (engine_mwr),
      .meta_wr_id_o    (engine_mwr_id),
      .meta_wr_data_o  (engine_mwr_data),
      .err_o           (engine_err),
      .err_ready_i     (engine_err_ready),
      .idle_o          (engine_idle)
  );

  // ===========================================================================
  // Idle
  // ===========================================================================

  // Combinational, and low already in the cycle of a take. It feeds only
  // checks, so the take's path from the command FIFO ends there.
  assign idle_o = front_empty && !take_o && back_idle && engine_idle && !pop_busy &&
      (alloc_pop_req_o == '0) && (alloc_push_o == '0) && (reclaim_o == '0) && !sw_busy_i &&
      !rebuild_pend && !rebuild_busy && !meta_write_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // Takes, ends and pool events as seen at the ports
  logic [     SEQ_W-1:0] take_count_q;
  logic [     SEQ_W-1:0] end_count_q;
  logic [   TABLE_W-1:0] take_tbl_q   [SEQ_SLOTS];
  logic [NUM_LEVELS-1:0] pops_q;
  logic [NUM_LEVELS-1:0] returns_q;
  logic [NUM_LEVELS-1:0] reclaims_q;
  logic                  pool_event;
  logic                  end_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_count_q <= '0;
      end_count_q  <= '0;
      pops_q       <= '0;
      returns_q    <= '0;
      reclaims_q   <= '0;
      for (int slot = 0; slot < SEQ_SLOTS; slot++) begin
        take_tbl_q[slot] <= '0;
      end
    end else begin
      if (take_o) begin
        take_count_q                       <= take_count_q + 1'b1;
        take_tbl_q[take_seq_o[SLOT_W-1:0]] <= cmd_i.tbl;
      end
      if (cmd_end_o) begin
        end_count_q <= end_count_q + 1'b1;
        pops_q      <= '0;
        returns_q   <= '0;
        reclaims_q  <= '0;
      end else begin
        pops_q     <= pops_q | alloc_pop_req_o;
        returns_q  <= returns_q | alloc_push_o;
        reclaims_q <= reclaims_q | reclaim_o;
      end
    end
  end

  assign pool_event = (alloc_pop_req_o != '0) || (alloc_push_o != '0) || (reclaim_o != '0);
  assign end_ok     = cmd_end_o && (cmd_end_cpl_o.status == ST_OK);

  `HF_ASSERT(a_take_handshake, take_o == (cmd_valid_i && cmd_ready_o))
  `HF_ASSERT(a_take_seq, take_o |-> (take_seq_o == take_count_q))
  `HF_ASSERT(a_end_in_order, cmd_end_o |-> (cmd_end_seq_o == end_count_q))
  `HF_ASSERT(a_end_taken, cmd_end_o |-> (take_count_q != end_count_q))
  `HF_ASSERT(a_empty_exact, front_empty == (take_count_q == end_count_q))
  `HF_ASSERT(a_empty_back_idle, front_empty |-> back_idle)
  `HF_ASSERT(a_idle_quiet,
             idle_o |-> !(seq_commit_o || seq_abort_o || cmd_end_o || (wq_push_o != '0)))
  `HF_ASSERT(a_end_pools_settled, cmd_end_o |-> !pool_event)
  `HF_ASSERT(a_sum_tbl, cmd_end_o |-> (cmd_end_sum_o.tbl == take_tbl_q[cmd_end_seq_o[SLOT_W-1:0]]))
  `HF_ASSERT(a_sum_popped, end_ok |-> ((cmd_end_sum_o.popped == pops_q) && (returns_q == '0)))
  `HF_ASSERT(a_sum_unlinked, cmd_end_o |-> (cmd_end_sum_o.unlinked == reclaims_q))
  `HF_ASSERT(a_sum_failed,
             (cmd_end_o && !end_ok) |-> ((cmd_end_sum_o.popped | cmd_end_sum_o.unlinked) == '0))
  `HF_ASSERT(a_sum_level16, cmd_end_o |-> !(cmd_end_sum_o.popped[0] || cmd_end_sum_o.unlinked[0]))

  // Commands start at the sequencer in order, one each
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_seq_q <= '0;
    end else if (seq_commit_o || seq_abort_o) begin
      start_seq_q <= start_seq_q + 1'b1;
    end
  end

  `HF_ASSERT(a_commit_in_order, (seq_commit_o || seq_abort_o) |-> (seq_id_o == start_seq_q))
  `HF_ASSERT(a_replay_not_stale, replaying |-> !back_stale)
  `HF_ASSERT(a_seq_in_push, (wq_push_o != '0) |-> (wq_op_o.seq == seq_q))

  // Completions are not needed here
  logic unused;
  assign unused = ^{done_valid_i, done_seq_i};

endmodule
