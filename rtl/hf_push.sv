// =============================================================================
// hf_push.sv : chunk header push through inheriting pivots
// =============================================================================

`include "hf_assert.svh"

module hf_push
  import hf_pkg::*;
#(
    parameter int unsigned SEED_DEPTH  = 32,
    parameter int unsigned CHILD_DEPTH = 8,
    parameter int unsigned CHUNK_DEPTH = 4,
    parameter int unsigned SEED_CNT_W  = $clog2(SEED_DEPTH + 1),
    parameter int unsigned WQ_IDX_W    = $clog2(NUM_WQ),
    parameter int unsigned RD_TAG_W    = LEVEL_W + WORD_INDEX_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Command context, stable while the engine is busy
    input logic       [  SEQ_W-1:0] seq_i,
    input logic       [TABLE_W-1:0] tbl_i,
    input hf_header_t               header_i,
    input logic       [LEVEL_W-1:0] seed_level_i,
    input logic       [       63:0] seed_path_i,

    // Chunks whose header the planner rewrote
    input  logic                  seed_valid_i,
    input  logic [   CHUNK_W-1:0] seed_chunk_i,
    input  logic [ ROOT_BITS-1:0] seed_index_i,
    output logic [SEED_CNT_W-1:0] seed_free_o,

    // Record rebuild of a chunk whose metadata was uncorrectable
    input logic               rebuild_valid_i,
    input logic [LEVEL_W-1:0] rebuild_level_i,
    input logic [CHUNK_W-1:0] rebuild_chunk_i,
    input logic [       63:0] rebuild_path_i,

    // Reads, tagged, answered in order on the shared stream
    output logic                      rd_valid_o,
    output hf_rd_req_t                rd_req_o,
    output logic       [RD_TAG_W-1:0] rd_tag_o,
    input  logic                      rd_ready_i,
    input  logic                      rsp_valid_i,
    input  hf_rd_rsp_t                rsp_i,
    input  logic       [RD_TAG_W-1:0] rsp_tag_i,
    output logic                      rsp_pop_o,

    // Header writes
    output logic                     op_valid_o,
    output hf_wq_op_t                op_o,
    output logic      [WQ_IDX_W-1:0] op_queue_o,
    input  logic                     op_ready_i,

    // Metadata
    output logic     [NUM_LEVELS-1:0] meta_rd_o,
    output logic     [   CHUNK_W-1:0] meta_rd_id_o    [NUM_LEVELS],
    input  logic     [NUM_LEVELS-1:0] meta_rd_valid_i,
    input  hf_meta_t                  meta_rd_data_i  [NUM_LEVELS],
    input  logic     [NUM_LEVELS-1:0] meta_rd_double_i,
    output logic     [NUM_LEVELS-1:0] meta_wr_o,
    output logic     [   CHUNK_W-1:0] meta_wr_id_o    [NUM_LEVELS],
    output hf_meta_t                  meta_wr_data_o  [NUM_LEVELS],

    output hf_err_rpt_t err_o,
    input  logic        err_ready_i,
    output logic        idle_o
);

  // ===========================================================================
  // Constants and helpers
  // ===========================================================================

  localparam int unsigned WORD_IDX_W = WORD_INDEX_W;
  localparam int unsigned TAG_USED_W = LEVEL_W + WORD_IDX_W;
  localparam int unsigned SEED_W = CHUNK_W + ROOT_BITS;
  localparam int unsigned OP_DEPTH = 2;
  localparam int unsigned OP_W = LEVEL_W + CHUNK_W;
  localparam int unsigned OP_CNT_W = $clog2(OP_DEPTH + 1);

  // Path of a child from its parent's path and its entry index there
  function automatic logic [63:0] child_path(logic [63:0] parent, logic [LEVEL_W-1:0] level,
                                             logic [ROOT_BITS-1:0] index);
    return parent | (64'(index) << (7'd64 - 7'(level_base(level))));
  endfunction

  function automatic hf_array_e meta_array(logic [LEVEL_W-1:0] level);
    return hf_array_e'(6'(ARR_META_L24) + 6'(level) - 6'd1);
  endfunction

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Seeds
  logic                          seed_pop;
  logic                          seed_valid;
  logic        [     SEED_W-1:0] seed_data;
  logic        [    CHUNK_W-1:0] seed_chunk;
  logic        [           63:0] seed_path;

  // Chunks offered to each level
  logic        [ NUM_LEVELS-1:0] src_valid;
  logic        [ NUM_LEVELS-1:0] src_header;
  logic        [    CHUNK_W-1:0] src_chunk        [NUM_LEVELS];
  logic        [           63:0] src_path         [NUM_LEVELS];
  logic        [ NUM_LEVELS-1:0] take_ready;
  logic        [ NUM_LEVELS-1:0] take;
  logic        [ NUM_LEVELS-1:0] op_gnt;

  // Level units
  logic        [ NUM_LEVELS-1:0] rebuild_sel;
  logic        [ NUM_LEVELS-1:0] unit_rd_valid;
  logic        [    CHUNK_W-1:0] unit_rd_chunk    [NUM_LEVELS];
  logic        [ WORD_IDX_W-1:0] unit_rd_word     [NUM_LEVELS];
  logic        [ NUM_LEVELS-1:0] unit_rd_gnt;
  logic        [ NUM_LEVELS-1:0] unit_rsp;
  logic        [    CHUNK_W-1:0] unit_rsp_chunk   [NUM_LEVELS];
  logic        [ NUM_LEVELS-1:0] unit_child_valid;
  logic        [    CHUNK_W-1:0] unit_child_chunk [NUM_LEVELS];
  logic        [           63:0] unit_child_path  [NUM_LEVELS];
  logic        [ NUM_LEVELS-1:0] unit_child_take;
  logic        [ NUM_LEVELS-1:0] record_req;
  logic        [ NUM_LEVELS-1:0] record_gnt;
  logic        [ NUM_LEVELS-1:0] unit_idle;

  // Header writes
  logic                          op_push;
  logic        [       OP_W-1:0] op_push_data;
  logic                          op_pop;
  logic        [       OP_W-1:0] op_data;
  logic        [   OP_CNT_W-1:0] op_free;

  // Response stage and registered rebuild request
  logic                          stage_valid_q;
  hf_rd_rsp_t                    stage_rsp_q;
  logic        [ TAG_USED_W-1:0] stage_tag_q;
  logic                          stage_go;
  logic                          rebuild_q;
  logic        [    LEVEL_W-1:0] rebuild_level_q;
  logic        [    CHUNK_W-1:0] rebuild_chunk_q;
  logic        [           63:0] rebuild_path_q;

  // Reads and responses
  logic        [ NUM_LEVELS-1:0] rd_sel;
  logic        [    LEVEL_W-1:0] rsp_level;
  logic        [ WORD_IDX_W-1:0] rsp_word;
  logic        [    CHUNK_W-1:0] rsp_chunk;
  logic        [WORD_ADDR_W-1:0] rd_word          [NUM_LEVELS];
  logic        [WORD_ADDR_W-1:0] rsp_addr;
  logic                          rd_load;
  logic                          rd_valid_q;
  hf_rd_req_t                    rd_req_q;
  hf_rd_req_t                    rd_req_d;
  logic        [   RD_TAG_W-1:0] rd_tag_q;
  logic        [   RD_TAG_W-1:0] rd_tag_d;

  // Error report
  hf_err_rpt_t                   err_q;
  logic                          word_err;

  // ===========================================================================
  // Seeds
  // ===========================================================================

  hf_push_fifo #(
      .WIDTH(SEED_W),
      .DEPTH(SEED_DEPTH)
  ) u_seeds (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (seed_valid_i),
      .push_data_i({seed_chunk_i, seed_index_i}),
      .pop_i      (seed_pop),
      .valid_o    (seed_valid),
      .data_o     (seed_data),
      .free_o     (seed_free_o)
  );

  assign seed_chunk = seed_data[ROOT_BITS+:CHUNK_W];
  assign seed_path  = child_path(seed_path_i, seed_level_i, seed_data[ROOT_BITS-1:0]);

  // ===========================================================================
  // Chunk intake
  // ===========================================================================

  // The seed level takes the planner's seeds and every deeper level the
  // children of the level above, each with its header write
  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      src_valid[level]  = 1'b0;
      src_header[level] = 1'b0;
      src_chunk[level]  = '0;
      src_path[level]   = '0;
      if (LEVEL_W'(level) == seed_level_i) begin
        src_valid[level] = seed_valid;
        src_chunk[level] = seed_chunk;
        src_path[level]  = seed_path;
      end else if (level > 0) begin
        src_valid[level]  = unit_child_valid[level-1];
        src_header[level] = 1'b1;
        src_chunk[level]  = unit_child_chunk[level-1];
        src_path[level]   = unit_child_path[level-1];
      end
    end
  end

  // One header write a cycle, deepest level first
  always_comb begin
    op_gnt = '0;
    for (int level = 1; level < NUM_LEVELS; level++) begin
      if (src_valid[level] && src_header[level] && take_ready[level] && (op_free != '0)) begin
        op_gnt = '0;
        op_gnt[level] = 1'b1;
      end
    end
  end

  always_comb begin
    seed_pop        = 1'b0;
    unit_child_take = '0;
    op_push         = (op_gnt != '0);
    op_push_data    = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      take[level] = (level > 0) && src_valid[level] && take_ready[level] &&
          (!src_header[level] || op_gnt[level]);
      if (take[level] && !src_header[level]) begin
        seed_pop = 1'b1;
      end
      if (op_gnt[level]) begin
        op_push_data = {LEVEL_W'(level), src_chunk[level]};
      end
    end
    for (int level = 0; level < NUM_LEVELS - 1; level++) begin
      unit_child_take[level] = take[level+1] && src_header[level+1];
    end
  end

  // ===========================================================================
  // Level units
  // ===========================================================================

  // Level 16 has no chunks
  assign take_ready[0]       = 1'b0;
  assign unit_rd_valid[0]    = 1'b0;
  assign unit_rd_chunk[0]    = '0;
  assign unit_rd_word[0]     = '0;
  assign unit_rsp_chunk[0]   = '0;
  assign unit_child_valid[0] = 1'b0;
  assign unit_child_chunk[0] = '0;
  assign unit_child_path[0]  = '0;
  assign record_req[0]       = 1'b0;
  assign unit_idle[0]        = 1'b1;
  assign meta_rd_o[0]        = 1'b0;
  assign meta_rd_id_o[0]     = '0;
  assign meta_wr_o[0]        = 1'b0;
  assign meta_wr_id_o[0]     = '0;
  assign meta_wr_data_o[0]   = '0;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      rebuild_sel[level] = rebuild_q && (rebuild_level_q == LEVEL_W'(level));
      unit_rsp[level]    = stage_go && (rsp_level == LEVEL_W'(level));
    end
  end

  for (genvar level = 1; level < NUM_LEVELS; level++) begin : g_level
    hf_push_level #(
        .LEVEL      (level),
        .CHILD_DEPTH(CHILD_DEPTH),
        .CHUNK_DEPTH(CHUNK_DEPTH)
    ) u_level (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .tbl_i           (tbl_i),
        .take_ready_o    (take_ready[level]),
        .take_i          (take[level]),
        .take_chunk_i    (src_chunk[level]),
        .take_path_i     (src_path[level]),
        .rebuild_i       (rebuild_sel[level]),
        .rebuild_chunk_i (rebuild_chunk_q),
        .rebuild_path_i  (rebuild_path_q),
        .meta_rd_o       (meta_rd_o[level]),
        .meta_rd_id_o    (meta_rd_id_o[level]),
        .meta_rd_valid_i (meta_rd_valid_i[level]),
        .meta_rd_data_i  (meta_rd_data_i[level]),
        .meta_rd_double_i(meta_rd_double_i[level]),
        .meta_wr_o       (meta_wr_o[level]),
        .meta_wr_id_o    (meta_wr_id_o[level]),
        .meta_wr_data_o  (meta_wr_data_o[level]),
        .rd_valid_o      (unit_rd_valid[level]),
        .rd_chunk_o      (unit_rd_chunk[level]),
        .rd_word_o       (unit_rd_word[level]),
        .rd_gnt_i        (unit_rd_gnt[level]),
        .rsp_i           (unit_rsp[level]),
        .rsp_word_i      (rsp_word),
        .rsp_data_i      (stage_rsp_q),
        .rsp_chunk_o     (unit_rsp_chunk[level]),
        .child_valid_o   (unit_child_valid[level]),
        .child_chunk_o   (unit_child_chunk[level]),
        .child_path_o    (unit_child_path[level]),
        .child_take_i    (unit_child_take[level]),
        .record_req_o    (record_req[level]),
        .record_gnt_i    (record_gnt[level]),
        .idle_o          (unit_idle[level])
    );
  end

  // ===========================================================================
  // Header writes
  // ===========================================================================

  hf_push_fifo #(
      .WIDTH(OP_W),
      .DEPTH(OP_DEPTH)
  ) u_ops (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (op_push),
      .push_data_i(op_push_data),
      .pop_i      (op_pop),
      .valid_o    (op_valid_o),
      .data_o     (op_data),
      .free_o     (op_free)
  );

  assign op_pop = op_valid_o && op_ready_i;

  always_comb begin
    logic [LEVEL_W-1:0] level;
    logic [CHUNK_W-1:0] chunk;
    {level, chunk} = op_data;
    op_queue_o = WQ_IDX_W'(level);
    op_o = make_op(seq_i, WQ_LIVE, header_addr(level, chunk), '1, WORD_DATA_W'(header_i));
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  // Deepest level first
  always_comb begin
    rd_sel = '0;
    for (int level = 1; level < NUM_LEVELS; level++) begin
      if (unit_rd_valid[level]) begin
        rd_sel = '0;
        rd_sel[level] = 1'b1;
      end
    end
  end

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_rd_word
    assign rd_word[level] = chunk_word(unit_rd_chunk[level], WORD_ADDR_W'(unit_rd_word[level]));
  end

  // The read leaves from a register, which takes the next read whenever it
  // is empty or the port takes its read, so a level still issues one read
  // per cycle
  assign rd_load     = !rd_valid_q || rd_ready_i;
  assign unit_rd_gnt = rd_load ? rd_sel : '0;

  always_comb begin
    rd_req_d = '0;
    rd_tag_d = '0;
    for (int level = 1; level < NUM_LEVELS; level++) begin
      if (rd_sel[level]) begin
        rd_tag_d       = RD_TAG_W'({LEVEL_W'(level), unit_rd_word[level]});
        rd_req_d.array = entry_array(level);
        rd_req_d.bank  = word_bank(rd_word[level]);
        rd_req_d.row   = word_row(rd_word[level]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_req_q   <= '0;
      rd_tag_q   <= '0;
    end else if (rd_load) begin
      rd_valid_q <= (rd_sel != '0);
      rd_req_q   <= rd_req_d;
      rd_tag_q   <= rd_tag_d;
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_req_o   = rd_req_q;
  assign rd_tag_o   = rd_tag_q;

  // ===========================================================================
  // Responses
  // ===========================================================================

  // Responses and rebuild requests are registered on entry, so that no
  // path from the read port or the planner reaches the level units in the
  // cycle it leaves them. Every response has its place reserved, so only a
  // pending error report holds the stage.
  assign stage_go   = stage_valid_q && !(err_q.valid && stage_rsp_q.double);
  assign rsp_pop_o  = rsp_valid_i && (!stage_valid_q || stage_go);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q   <= 1'b0;
      stage_rsp_q     <= '0;
      stage_tag_q     <= '0;
      rebuild_q       <= 1'b0;
      rebuild_level_q <= '0;
      rebuild_chunk_q <= '0;
      rebuild_path_q  <= '0;
    end else begin
      if (rsp_pop_o) begin
        stage_valid_q <= 1'b1;
        stage_rsp_q   <= rsp_i;
        stage_tag_q   <= rsp_tag_i[TAG_USED_W-1:0];
      end else if (stage_go) begin
        stage_valid_q <= 1'b0;
      end
      rebuild_q <= rebuild_valid_i;
      if (rebuild_valid_i) begin
        rebuild_level_q <= rebuild_level_i;
        rebuild_chunk_q <= rebuild_chunk_i;
        rebuild_path_q  <= rebuild_path_i;
      end
    end
  end

  assign {rsp_level, rsp_word} = stage_tag_q;
  assign word_err = stage_go && stage_rsp_q.double;

  assign rsp_addr = chunk_word(rsp_chunk, WORD_ADDR_W'(rsp_word));

  always_comb begin
    rsp_chunk = '0;
    for (int level = 1; level < NUM_LEVELS; level++) begin
      if (rsp_level == LEVEL_W'(level)) begin
        rsp_chunk = unit_rsp_chunk[level];
      end
    end
  end

  // ===========================================================================
  // Error report
  // ===========================================================================

  // Uncorrectable words are skipped, and a rebuilt record logs its chunk
  always_comb begin
    record_gnt = '0;
    for (int level = 1; level < NUM_LEVELS; level++) begin
      if (record_req[level] && !err_q.valid && !word_err) begin
        record_gnt = '0;
        record_gnt[level] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (err_q.valid) begin
      if (err_ready_i) begin
        err_q <= '0;
      end
    end else if (word_err) begin
      err_q.valid  <= 1'b1;
      err_q.source <= SRC_PLANNER;
      err_q.double <= 1'b1;
      err_q.array  <= entry_array(int'(rsp_level));
      err_q.bank   <= word_bank(rsp_addr);
      err_q.row    <= word_row(rsp_addr);
    end else begin
      for (int level = 1; level < NUM_LEVELS; level++) begin
        if (record_gnt[level]) begin
          err_q.valid  <= 1'b1;
          err_q.source <= SRC_PLANNER;
          err_q.double <= 1'b1;
          err_q.array  <= meta_array(LEVEL_W'(level));
          err_q.bank   <= '0;
          err_q.row    <= ROW_W'(meta_wr_id_o[level]);
        end
      end
    end
  end

  assign err_o = err_q;

  assign idle_o = !seed_valid && !op_valid_o && (unit_idle == '1) && !err_q.valid &&
      !stage_valid_q && !rebuild_q && !rd_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT_STATIC(a_tag_width, RD_TAG_W >= TAG_USED_W)
  `HF_ASSERT(a_rsp_tag_spare, rsp_valid_i |-> ((rsp_tag_i >> TAG_USED_W) == '0))
  `HF_ASSERT(a_seed_room, seed_valid_i |-> (seed_free_o != '0))
  `HF_ASSERT(a_seed_level, seed_valid |-> (seed_level_i != '0) && (32'(seed_level_i) < NUM_LEVELS))
  `HF_ASSERT(a_rsp_level, stage_valid_q |-> (rsp_level != '0) && (32'(rsp_level) < NUM_LEVELS))
  `HF_ASSERT(a_rebuild_level,
             rebuild_valid_i |-> (rebuild_level_i != '0) && (32'(rebuild_level_i) < NUM_LEVELS))
  `HF_ASSERT(a_stage_held, (stage_valid_q && !stage_go) |=> (stage_valid_q && $stable(stage_rsp_q)))
  `HF_ASSERT(a_take_onehot_op, $onehot0(op_gnt))
  `HF_ASSERT(a_op_room, op_push |-> (op_free != '0))
  `HF_ASSERT(a_op_held, (op_valid_o && !op_ready_i) |=> (op_valid_o && $stable(op_o)))
  `HF_ASSERT(a_meta_rd_not_wr, (meta_rd_o & meta_wr_o) == '0)
  `HF_ASSERT(a_rd_onehot, $onehot0(rd_sel))
  `HF_ASSERT(a_rd_held, (rd_valid_o && !rd_ready_i) |=> (rd_valid_o && $stable(rd_req_o)))
  `HF_ASSERT(a_record_onehot, $onehot0(record_gnt))
  `HF_ASSERT(a_err_held, (err_q.valid && !err_ready_i) |=> (err_q.valid && $stable(err_q)))
  `HF_ASSERT(a_idle_quiet,
             idle_o |-> !rd_valid_o && !op_valid_o && (meta_rd_o == '0) && (meta_wr_o == '0))
  `HF_ASSERT_KNOWN(a_known_rd, rd_valid_o)
  `HF_ASSERT_KNOWN(a_known_op, op_valid_o)
  `HF_ASSERT_KNOWN(a_known_pop, rsp_pop_o)

  // Level 16 has no unit, and single-bit flags need no action here
  logic unused;
  assign unused = ^{
      stage_rsp_q.single,
      rsp_tag_i >> TAG_USED_W,
      meta_rd_valid_i[0],
      meta_rd_double_i[0],
      rebuild_sel[0],
      unit_rd_gnt[0],
      unit_rsp[0],
      unit_child_take[0]
  };

endmodule
