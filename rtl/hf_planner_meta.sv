// =============================================================================
// hf_planner_meta.sv : chunk record upkeep, rebuild and collapse
// =============================================================================

`include "hf_assert.svh"

module hf_planner_meta
  import hf_pkg::*;
#(
    parameter int unsigned RECLAIM_SLOTS = 8
) (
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

    // Record read: range chunk, split leaf chunk or collapse parent
    input  logic               read_i,
    input  logic [LEVEL_W-1:0] read_level_i,
    input  logic [CHUNK_W-1:0] read_id_i,
    input  logic               want_set_i,
    input  logic               want_clear_i,
    output logic               want_o,
    output logic               ready_o,
    output logic               bad_o,

    // Record updates at the decision points
    input  logic range_update_i,
    input  logic range_close_i,
    input  logic leaf_close_i,
    input  logic parent_close_i,
    input  logic rebuilt_close_i,
    output logic range_collapse_o,
    output logic parent_collapse_o,
    output logic rebuilt_collapse_o,
    output logic write_busy_o,

    // Collapse; the chunk's header route comes from the header array
    output hf_rd_req_t                        col_addr_o,
    input  logic                              col_header_load_i,
    input  hf_header_t                        col_header_i,
    input  logic                              reclaim_fire_i,
    output logic       [   LEVEL_W-1:0]       parent_level_o,
    output hf_wq_op_t                         unlink_op_o,
    output logic                              reclaim_busy_o,
    output logic                              reclaim_room_o,
    input  logic       [NUM_LEVELS-1:0][15:0] pool_reclaiming_i,

    // Rebuild requests to the push engine
    input  logic               rebuild_fire_i,
    output logic               rebuild_pend_o,
    output logic               rebuild_busy_o,
    output logic               rebuild_valid_o,
    output logic [LEVEL_W-1:0] rebuild_level_o,
    output logic [CHUNK_W-1:0] rebuild_chunk_o,

    // Record ports of the push engine and the split
    input logic     [NUM_LEVELS-1:0]              engine_rd_i,
    input logic     [   CHUNK_W-1:0]              engine_rd_id_i  [NUM_LEVELS],
    input logic     [NUM_LEVELS-1:0]              engine_wr_i,
    input logic     [   CHUNK_W-1:0]              engine_wr_id_i  [NUM_LEVELS],
    input hf_meta_t                               engine_wr_data_i[NUM_LEVELS],
    input logic     [NUM_LEVELS-1:0]              split_wr_i,
    input logic     [NUM_LEVELS-1:0][CHUNK_W-1:0] split_id_i,
    input hf_meta_t                               split_data_i    [NUM_LEVELS],

    // Allocators
    output logic     [NUM_LEVELS-1:0] meta_rd_req_o,
    output logic     [   CHUNK_W-1:0] meta_rd_id_o    [NUM_LEVELS],
    input  logic     [NUM_LEVELS-1:0] meta_rd_valid_i,
    input  hf_meta_t                  meta_rd_data_i  [NUM_LEVELS],
    input  logic     [NUM_LEVELS-1:0] meta_rd_double_i,
    output logic     [NUM_LEVELS-1:0] meta_wr_o,
    output logic     [   CHUNK_W-1:0] meta_wr_id_o    [NUM_LEVELS],
    output hf_meta_t                  meta_wr_data_o  [NUM_LEVELS],
    output logic     [NUM_LEVELS-1:0] reclaim_o,
    output logic     [   CHUNK_W-1:0] reclaim_id_o    [NUM_LEVELS],
    output logic     [     SEQ_W-1:0] reclaim_seq_o   [NUM_LEVELS]
);

  localparam int unsigned IDX_W = ROOT_BITS;
  localparam int unsigned WORD_IDX_W = WORD_INDEX_W;
  localparam int unsigned LEVEL_SLOTS = 1 << LEVEL_W;

  // ===========================================================================
  // Level-indexed inputs
  // ===========================================================================

  // Level indices are 3 bits wide, so every level-indexed array is widened to
  // eight entries; the entries past the last level read as zero.
  hf_word_t [LEVEL_SLOTS-1:0]              walk_word;
  logic     [LEVEL_SLOTS-1:0][CHUNK_W-1:0] walk_chunk;
  logic     [LEVEL_SLOTS-1:0][       15:0] reclaiming;
  logic     [LEVEL_SLOTS-1:0]              engine_wr;
  logic     [    CHUNK_W-1:0]              engine_wr_id   [LEVEL_SLOTS];
  hf_meta_t                                engine_wr_data [LEVEL_SLOTS];
  hf_meta_t                                meta_rd_data   [LEVEL_SLOTS];
  logic     [LEVEL_SLOTS-1:0]              meta_rd_double;

  assign walk_word      = (LEVEL_SLOTS * $bits(hf_word_t))'(walk_word_i);
  assign walk_chunk     = (LEVEL_SLOTS * CHUNK_W)'(walk_chunk_i);
  assign reclaiming     = (LEVEL_SLOTS * 16)'(pool_reclaiming_i);
  assign engine_wr      = LEVEL_SLOTS'(engine_wr_i);
  assign meta_rd_double = LEVEL_SLOTS'(meta_rd_double_i);

  always_comb begin
    for (int level = 0; level < LEVEL_SLOTS; level++) begin
      engine_wr_id[level]   = '0;
      engine_wr_data[level] = '0;
      meta_rd_data[level]   = '0;
    end
    for (int level = 0; level < NUM_LEVELS; level++) begin
      engine_wr_id[level]   = engine_wr_id_i[level];
      engine_wr_data[level] = engine_wr_data_i[level];
      meta_rd_data[level]   = meta_rd_data_i[level];
    end
  end

  // ===========================================================================
  // Record read
  // ===========================================================================

  // One record read at a time; the answer comes two cycles after the read
  logic     [LEVEL_W-1:0] read_level_q;
  logic     [        1:0] read_stage_q;
  hf_meta_t               rec_q;
  logic                   rec_bad_q;
  logic                   rec_ready_q;
  logic                   rec_want_q;
  hf_meta_t               range_rec;
  hf_meta_t               leaf_rec;
  hf_meta_t               parent_rec;
  logic                   close;
  logic                   rebuild_pend_q;
  logic                   rebuild_busy_q;
  logic     [LEVEL_W-1:0] rebuild_level_q;
  logic     [CHUNK_W-1:0] rebuild_chunk_q;
  logic                   rebuilt;

  // The rebuilt record comes back on the engine's own record write
  assign rebuilt = rebuild_busy_q && engine_wr[rebuild_level_q] &&
      (engine_wr_id[rebuild_level_q] == rebuild_chunk_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_level_q <= '0;
      read_stage_q <= '0;
      rec_q        <= '0;
      rec_bad_q    <= 1'b0;
      rec_ready_q  <= 1'b0;
      rec_want_q   <= 1'b0;
    end else begin
      read_stage_q <= {read_stage_q[0], read_i};
      if (want_clear_i) begin
        rec_want_q <= 1'b0;
      end else if (want_set_i) begin
        rec_want_q <= 1'b1;
      end
      if (range_update_i) begin
        rec_q <= range_rec;
      end
      if (read_i) begin
        read_level_q <= read_level_i;
        rec_ready_q  <= 1'b0;
      end else if (read_stage_q[1]) begin
        rec_q       <= meta_rd_data[read_level_q];
        rec_bad_q   <= meta_rd_double[read_level_q];
        rec_ready_q <= 1'b1;
      end else if (close && rec_bad_q) begin
        rec_ready_q <= 1'b0;
      end else if (rebuilt) begin
        rec_q       <= engine_wr_data[rebuild_level_q];
        rec_bad_q   <= 1'b0;
        rec_ready_q <= 1'b1;
      end
    end
  end

  assign want_o  = rec_want_q;
  assign ready_o = rec_ready_q;
  assign bad_o   = rec_bad_q;

  // ===========================================================================
  // Record updates
  // ===========================================================================

  // Range chunk after one evaluated word
  always_comb begin
    logic [WORD_IDX_W-1:0] word;
    word                         = eval_word_index_i;
    range_rec                    = rec_q;
    range_rec.owns               = rec_q.owns + count_owns(eval_word_i) - count_owns(rsp_word_i);
    range_rec.inherit_mask[word] = inherit_word(eval_word_i);
    range_rec.dirty_mask[word]   = 1'b1;
  end

  // Split leaf's chunk once the leaf is a pivot
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    logic     [WORD_IDX_W-1:0] word;
    logic     [     IDX_W-1:0] index;
    hf_word_t                  linked;
    index                       = key_index(prefix_i, leaf_level_i);
    word                        = index_word(index);
    linked                      = walk_word[leaf_level_i];
    linked[leaf_lane_i].child   = 1'b1;
    leaf_rec                    = rec_q;
    leaf_rec.pivots             = rec_q.pivots + 1'b1;
    leaf_rec.owns               = rec_q.owns - CNT_W'(!leaf_inherited_i);
    leaf_rec.inherit_mask[word] = inherit_word(linked);
    leaf_rec.dirty_mask[word]   = 1'b1;
  end
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Collapse
  // ===========================================================================

  logic       [    LEVEL_W-1:0] col_level_q;
  logic       [    CHUNK_W-1:0] col_chunk_q;
  hf_header_t                   col_header_q;
  logic       [LEVEL_SLOTS-1:0] reclaim_q;
  logic       [    LEVEL_W-1:0] parent_level;
  logic                         parent_own;
  logic       [ WORD_IDX_W-1:0] parent_word;
  logic                         parent_inherit;
  logic                         parent_own_q;
  logic       [ WORD_IDX_W-1:0] parent_word_q;
  logic                         parent_inherit_q;

  // The parent entry takes the chunk's header route: its own when the route
  // lies within the parent's level, else the parent's inherited header.
  always_comb begin
    logic      [IDX_W-1:0] index;
    hf_entry_t             leaf;
    hf_word_t              data;
    hf_word_t              after;
    parent_level = col_level_q - 1'b1;
    index = key_index(prefix_i, parent_level);
    parent_word = index_word(index);
    parent_own = col_header_q.valid && (col_header_q.length > level_base(parent_level));
    leaf.child = 1'b0;
    leaf.inherited = !parent_own;
    leaf.length = parent_own ? ELEN_W'(col_header_q.length - level_base(parent_level)) : '0;
    leaf.payload = parent_own ? col_header_q.nh : '0;
    data = '0;
    data[index[LANE_W-1:0]] = leaf;
    unlink_op_o = make_op(
      seq_i,
      WQ_LIVE,
      entry_addr(
        parent_level, tbl_i, walk_chunk[parent_level], index
      ),
      LANES'(1) << index[LANE_W-1:0],
      WORD_DATA_W'(data)
    );
    after = walk_word[parent_level];
    after[index[LANE_W-1:0]] = leaf;
    parent_inherit = inherit_word(after);
  end

  // The parent's record is closed several cycles after the collapse level
  // and header settle, so its word and inherit bit are taken from flops to
  // keep the walk word select off the record write path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parent_own_q     <= 1'b0;
      parent_word_q    <= '0;
      parent_inherit_q <= 1'b0;
    end else begin
      parent_own_q     <= parent_own;
      parent_word_q    <= parent_word;
      parent_inherit_q <= parent_inherit;
    end
  end

  always_comb begin
    parent_rec                             = rec_q;
    parent_rec.pivots                      = rec_q.pivots - 1'b1;
    parent_rec.owns                        = rec_q.owns + CNT_W'(parent_own_q);
    parent_rec.inherit_mask[parent_word_q] = parent_inherit_q;
    parent_rec.dirty_mask[parent_word_q]   = 1'b1;
  end

  assign range_collapse_o = !rec_bad_q && delete_i && (rec_q.owns == '0) && (rec_q.pivots == '0);
  assign parent_collapse_o = !rec_bad_q && (parent_rec.owns == '0) && (parent_rec.pivots == '0);
  assign rebuilt_collapse_o = !rec_bad_q && (rec_q.owns == '0) && (rec_q.pivots == '0);
  assign parent_level_o = parent_level;
  assign col_addr_o = header_addr(col_level_q, col_chunk_q);
  assign reclaim_busy_o = reclaim_q[col_level_q];
  assign reclaim_room_o = (reclaiming[col_level_q] < 16'(RECLAIM_SLOTS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_level_q  <= '0;
      col_chunk_q  <= '0;
      col_header_q <= '0;
      reclaim_q    <= '0;
    end else begin
      reclaim_q <= '0;
      if (reclaim_fire_i) begin
        reclaim_q[col_level_q] <= 1'b1;
      end
      if (col_header_load_i) begin
        col_header_q <= col_header_i;
      end
      if (range_close_i && range_collapse_o) begin
        col_level_q <= target_i;
        col_chunk_q <= chunk_i;
      end else if (parent_close_i && parent_collapse_o) begin
        col_level_q <= parent_level;
        col_chunk_q <= walk_chunk[parent_level];
      end else if (rebuilt_close_i && rebuilt_collapse_o) begin
        col_level_q <= rebuild_level_q;
        col_chunk_q <= rebuild_chunk_q;
      end
    end
  end

  assign reclaim_o = reclaim_q[NUM_LEVELS-1:0];

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      reclaim_id_o[level]  = col_chunk_q;
      reclaim_seq_o[level] = seq_i;
    end
  end

  // ===========================================================================
  // Record writes and rebuild requests
  // ===========================================================================

  // An uncorrectable record is rebuilt by the push engine from the chunk's
  // words once the command has queued its writes.
  logic                   mwr_q;
  logic     [LEVEL_W-1:0] mwr_level_q;
  logic     [CHUNK_W-1:0] mwr_id_q;
  hf_meta_t               mwr_data_q;
  logic     [LEVEL_W-1:0] close_level;
  logic     [CHUNK_W-1:0] close_id;
  hf_meta_t               close_data;

  always_comb begin
    close       = range_close_i || leaf_close_i || parent_close_i;
    close_level = target_i;
    close_id    = chunk_i;
    close_data  = rec_q;
    if (leaf_close_i) begin
      close_level = leaf_level_i;
      close_id    = walk_chunk[leaf_level_i];
      close_data  = leaf_rec;
    end else if (parent_close_i) begin
      close_level = parent_level;
      close_id    = walk_chunk[parent_level];
      close_data  = parent_rec;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mwr_q           <= 1'b0;
      mwr_level_q     <= '0;
      mwr_id_q        <= '0;
      mwr_data_q      <= '0;
      rebuild_pend_q  <= 1'b0;
      rebuild_busy_q  <= 1'b0;
      rebuild_level_q <= '0;
      rebuild_chunk_q <= '0;
    end else begin
      mwr_q       <= close && !rec_bad_q;
      mwr_level_q <= close ? close_level : '0;
      mwr_id_q    <= close ? close_id : '0;
      mwr_data_q  <= close ? close_data : '0;
      if (close && rec_bad_q) begin
        rebuild_pend_q  <= 1'b1;
        rebuild_level_q <= close_level;
        rebuild_chunk_q <= close_id;
      end else if (rebuild_fire_i) begin
        rebuild_pend_q <= 1'b0;
      end
      if (rebuild_fire_i) begin
        rebuild_busy_q <= 1'b1;
      end else if (rebuilt) begin
        rebuild_busy_q <= 1'b0;
      end
    end
  end

  assign write_busy_o    = mwr_q;
  assign rebuild_pend_o  = rebuild_pend_q;
  assign rebuild_busy_o  = rebuild_busy_q;
  assign rebuild_valid_o = rebuild_fire_i;
  assign rebuild_level_o = rebuild_level_q;
  assign rebuild_chunk_o = rebuild_chunk_q;

  // ===========================================================================
  // Record ports
  // ===========================================================================

  logic [NUM_LEVELS-1:0] planner_rd;
  logic [NUM_LEVELS-1:0] planner_wr;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      planner_rd[level] = read_i && (read_level_i == LEVEL_W'(level));
      planner_wr[level] = (mwr_q && (mwr_level_q == LEVEL_W'(level))) || split_wr_i[level];
    end
  end

  // Within one command the engine works below the range level and the
  // planner at or above it, so their record ports never meet on a level.
  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic own_wr;
      own_wr = mwr_q && (mwr_level_q == LEVEL_W'(level));
      meta_rd_req_o[level] = planner_rd[level] || engine_rd_i[level];
      meta_rd_id_o[level] = planner_rd[level] ? read_id_i : engine_rd_id_i[level];
      meta_wr_o[level] = split_wr_i[level] || engine_wr[level] || own_wr;
      meta_wr_id_o[level] = split_id_i[level];
      meta_wr_data_o[level] = split_data_i[level];
      if (engine_wr[level]) begin
        meta_wr_id_o[level]   = engine_wr_id[level];
        meta_wr_data_o[level] = engine_wr_data[level];
      end else if (own_wr) begin
        meta_wr_id_o[level]   = mwr_id_q;
        meta_wr_data_o[level] = mwr_data_q;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT(a_read_one, read_i |-> (read_stage_q == '0))
  `HF_ASSERT(a_read_level_range, read_i |-> (read_level_i < LEVEL_W'(NUM_LEVELS)))
  `HF_ASSERT(a_leaf_level_range, leaf_close_i |-> (leaf_level_i < LEVEL_W'(NUM_LEVELS)))
  `HF_ASSERT(a_col_level_range, col_level_q < LEVEL_W'(NUM_LEVELS))
  `HF_ASSERT(a_rebuild_level_range, rebuild_level_q < LEVEL_W'(NUM_LEVELS))
  `HF_ASSERT(a_read_chunk_level, read_i |-> (read_level_i != '0))
  `HF_ASSERT(a_read_answered, read_stage_q[1] |-> meta_rd_valid_i[read_level_q])
  `HF_ASSERT(a_ports_apart, ((planner_rd | planner_wr) & (engine_rd_i | engine_wr_i)) == '0)
  `HF_ASSERT(a_close_on_record, (range_close_i || leaf_close_i || parent_close_i) |-> rec_ready_q)
  `HF_ASSERT(a_close_one, $onehot0({range_close_i, leaf_close_i, parent_close_i}))
  `HF_ASSERT(a_rebuild_pending, rebuild_fire_i |-> (rebuild_pend_q && !rebuild_busy_q))
  `HF_ASSERT(a_rebuilt_ready, rebuilt_close_i |-> (rec_ready_q && !rebuild_busy_q))
  `HF_ASSERT(a_rebuilt_once, rebuilt |-> !(read_i || read_stage_q != '0))
  `HF_ASSERT(a_reclaim_one, $onehot0(reclaim_o))
  `HF_ASSERT(a_parent_settled, parent_close_i |-> ($past(col_level_q) == col_level_q) && ($past
                               (col_header_q) == col_header_q))

endmodule
