// =============================================================================
// hf_push.sv : chunk header push through inheriting pivots
// =============================================================================

`include "hf_assert.svh"

module hf_push
  import hf_pkg::*;
#(
    parameter int unsigned SEED_DEPTH  = 32,
    parameter int unsigned CHILD_DEPTH = 8,
    parameter int unsigned SEED_CNT_W  = $clog2(SEED_DEPTH + 1),
    parameter int unsigned WQ_IDX_W    = $clog2(NUM_WQ),
    parameter int unsigned RD_TAG_W    = 1 + LEVEL_W + $clog2(CHUNK_WORDS)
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

  localparam int unsigned WORD_IDX_W = $clog2(CHUNK_WORDS);
  localparam int unsigned CHILD_CNT_W = $clog2(CHILD_DEPTH + 1);
  localparam int unsigned SEED_W = CHUNK_W + ROOT_BITS;
  localparam int unsigned CHILD_W = CHUNK_W + STRIDE;
  localparam int unsigned OUT_W = 2;
  localparam int unsigned OUT_MAX = 2;

  // Path of a child from its parent's path and its entry index there
  function automatic logic [63:0] child_path(logic [63:0] parent, logic [LEVEL_W-1:0] level,
                                             logic [ROOT_BITS-1:0] index);
    return parent | (64'(index) << (7'd64 - 7'(level_base(level))));
  endfunction

  function automatic hf_array_e meta_array(logic [LEVEL_W-1:0] level);
    return hf_array_e'(6'(ARR_META_L24) + 6'(level) - 6'd1);
  endfunction

  function automatic logic [CNT_W-1:0] count_pivots(hf_word_t word);
    logic [CNT_W-1:0] count;
    count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count = count + CNT_W'(word[lane].child);
    end
    return count;
  endfunction

  function automatic logic [LANES-1:0] inheriting(hf_word_t word);
    logic [LANES-1:0] lanes;
    for (int lane = 0; lane < LANES; lane++) begin
      lanes[lane] = word[lane].child && word[lane].inherited;
    end
    return lanes;
  endfunction

  // ===========================================================================
  // Declarations
  // ===========================================================================

  typedef enum logic [1:0] {
    M_IDLE,
    M_WAIT,
    M_RESP,
    M_HOLD
  } meta_state_e;

  // Seed and child queues
  logic                                          seed_pop;
  logic                                          seed_valid;
  logic        [    SEED_W-1:0]                  seed_data;
  logic        [NUM_LEVELS-1:0]                  child_push;
  logic        [   CHILD_W-1:0]                  child_push_data;
  logic        [NUM_LEVELS-1:0]                  child_pop;
  logic        [NUM_LEVELS-1:0]                  child_valid;
  logic        [   CHILD_W-1:0]                  child_data       [NUM_LEVELS];
  logic        [NUM_LEVELS-1:0][CHILD_CNT_W-1:0] child_free;

  // Metadata units
  meta_state_e                                   meta_state_q     [NUM_LEVELS];
  logic        [   CHUNK_W-1:0]                  meta_chunk_q     [NUM_LEVELS];
  logic        [          63:0]                  meta_path_q      [NUM_LEVELS];
  logic        [NUM_LEVELS-1:0]                  meta_bad_q;
  logic        [NUM_LEVELS-1:0][CHUNK_WORDS-1:0] meta_mask_q;
  logic        [NUM_LEVELS-1:0]                  src_valid;
  logic        [   CHUNK_W-1:0]                  src_chunk        [NUM_LEVELS];
  logic        [ ROOT_BITS-1:0]                  src_index        [NUM_LEVELS];
  logic        [NUM_LEVELS-1:0]                  meta_take;
  logic        [NUM_LEVELS-1:0]                  meta_load_frame;

  // Frames, one chunk per level in depth-first order
  logic        [NUM_LEVELS-1:0]                  frame_valid_q;
  logic        [   CHUNK_W-1:0]                  frame_chunk_q    [NUM_LEVELS];
  logic        [          63:0]                  frame_path_q     [NUM_LEVELS];
  logic        [NUM_LEVELS-1:0][CHUNK_WORDS-1:0] frame_mask_q;
  logic        [NUM_LEVELS-1:0]                  frame_push_q;
  logic        [NUM_LEVELS-1:0]                  frame_rebuild_q;
  logic        [NUM_LEVELS-1:0]                  frame_need_hdr_q;
  hf_header_t  [NUM_LEVELS-1:0]                  frame_hdr_q;
  logic        [NUM_LEVELS-1:0][      CNT_W-1:0] frame_owns_q;
  logic        [NUM_LEVELS-1:0][      CNT_W-1:0] frame_pivots_q;
  logic        [NUM_LEVELS-1:0][CHUNK_WORDS-1:0] frame_inherit_q;
  logic        [NUM_LEVELS-1:0][      OUT_W-1:0] frame_out_q;
  logic        [NUM_LEVELS-1:0]                  frame_ready;
  logic        [NUM_LEVELS-1:0]                  frame_done;
  logic        [NUM_LEVELS-1:0]                  frame_wr;
  logic        [NUM_LEVELS-1:0]                  subtree_idle;
  logic        [NUM_LEVELS-1:0][ WORD_IDX_W-1:0] frame_word;

  // Read issue
  logic        [NUM_LEVELS-1:0]                  issue_sel;
  logic        [   LEVEL_W-1:0]                  issue_level;
  logic                                          issue_fire;

  // Response buffer
  logic                                          rb_valid_q;
  logic        [   LEVEL_W-1:0]                  rb_level_q;
  logic        [WORD_IDX_W-1:0]                  rb_word_q;
  logic        [     LANES-1:0]                  rb_pend_q;
  hf_word_t                                      rb_data_q;
  logic        [     LANES-1:0]                  rb_first;
  logic        [    LANE_W-1:0]                  rb_lane;
  logic                                          rb_last;
  logic                                          rsp_header;
  logic        [   LEVEL_W-1:0]                  rsp_level;
  logic        [WORD_IDX_W-1:0]                  rsp_word;
  hf_word_t                                      rsp_entries;
  logic        [NUM_LEVELS-1:0]                  out_dec;

  // Error report
  hf_err_rpt_t                                   err_q;
  logic                                          word_err;
  logic        [NUM_LEVELS-1:0]                  meta_err;

  // ===========================================================================
  // Queues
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

  // Level 16 has no chunks, so its queue stays empty
  assign child_valid[0] = 1'b0;
  assign child_data[0]  = '0;
  assign child_free[0]  = '0;

  for (genvar level = 1; level < NUM_LEVELS; level++) begin : g_child
    hf_push_fifo #(
        .WIDTH(CHILD_W),
        .DEPTH(CHILD_DEPTH)
    ) u_children (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .push_i     (child_push[level]),
        .push_data_i(child_push_data),
        .pop_i      (child_pop[level]),
        .valid_o    (child_valid[level]),
        .data_o     (child_data[level]),
        .free_o     (child_free[level])
    );
  end

  // ===========================================================================
  // Metadata units
  // ===========================================================================

  // The seed level takes the planner's seeds, deeper levels their parents'
  always_comb begin
    seed_pop  = 1'b0;
    child_pop = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (LEVEL_W'(level) == seed_level_i) begin
        src_valid[level] = seed_valid;
        src_chunk[level] = seed_data[ROOT_BITS+:CHUNK_W];
        src_index[level] = seed_data[ROOT_BITS-1:0];
      end else begin
        src_valid[level] = child_valid[level];
        src_chunk[level] = child_data[level][STRIDE+:CHUNK_W];
        src_index[level] = ROOT_BITS'(child_data[level][STRIDE-1:0]);
      end
      // A record rebuild writes in this cycle, so the read waits
      meta_take[level] = (level != 0) && (meta_state_q[level] == M_IDLE) && src_valid[level] &&
          !frame_wr[level];
      if (meta_take[level]) begin
        if (LEVEL_W'(level) == seed_level_i) begin
          seed_pop = 1'b1;
        end else begin
          child_pop[level] = 1'b1;
        end
      end
      meta_load_frame[level] = (meta_state_q[level] == M_HOLD) && !frame_valid_q[level];
    end
  end

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      hf_meta_t record;
      record = meta_rd_data_i[level];
      record.header = header_i;
      meta_rd_o[level] = meta_take[level];
      meta_rd_id_o[level] = src_chunk[level];
      meta_wr_o[level] = frame_wr[level] ||
          ((meta_state_q[level] == M_RESP) && !meta_rd_double_i[level]);
      meta_wr_id_o[level] = frame_wr[level] ? frame_chunk_q[level] : meta_chunk_q[level];
      meta_wr_data_o[level] = record;
      if (frame_wr[level]) begin
        meta_wr_data_o[level]              = '0;
        meta_wr_data_o[level].allocated    = 1'b1;
        meta_wr_data_o[level].tbl          = tbl_i;
        meta_wr_data_o[level].path         = frame_path_q[level][63-:PATH_W];
        meta_wr_data_o[level].header       = frame_hdr_q[level];
        meta_wr_data_o[level].pivots       = frame_pivots_q[level];
        meta_wr_data_o[level].owns         = frame_owns_q[level];
        meta_wr_data_o[level].inherit_mask = frame_inherit_q[level];
        meta_wr_data_o[level].dirty_mask   = '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int level = 0; level < NUM_LEVELS; level++) begin
        meta_state_q[level] <= M_IDLE;
        meta_chunk_q[level] <= '0;
        meta_path_q[level]  <= '0;
      end
      meta_bad_q  <= '0;
      meta_mask_q <= '0;
    end else begin
      for (int level = 1; level < NUM_LEVELS; level++) begin
        unique case (meta_state_q[level])
          M_IDLE: begin
            if (meta_take[level]) begin
              meta_chunk_q[level] <= src_chunk[level];
              meta_path_q[level] <= child_path(
                  (LEVEL_W'(level) == seed_level_i) ? seed_path_i : frame_path_q[level-1],
                  LEVEL_W'(level),
                  src_index[level]
              );
              meta_state_q[level] <= M_WAIT;
            end
          end
          M_WAIT: begin
            meta_state_q[level] <= M_RESP;
          end
          M_RESP: begin
            meta_bad_q[level]  <= meta_rd_double_i[level];
            meta_mask_q[level] <= meta_rd_data_i[level].inherit_mask;
            if (meta_rd_double_i[level] || (meta_rd_data_i[level].inherit_mask != '0)) begin
              meta_state_q[level] <= M_HOLD;
            end else begin
              meta_state_q[level] <= M_IDLE;
            end
          end
          M_HOLD: begin
            if (meta_load_frame[level]) begin
              meta_state_q[level] <= M_IDLE;
            end
          end
          default: meta_state_q[level] <= M_IDLE;
        endcase
      end
    end
  end

  // ===========================================================================
  // Frames
  // ===========================================================================

  // A frame ends only after its whole subtree, so its path stays valid for
  // the children that derive theirs from it.
  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic room;
      frame_word[level] = '0;
      for (int word = CHUNK_WORDS - 1; word >= 0; word--) begin
        if (frame_mask_q[level][word]) begin
          frame_word[level] = WORD_IDX_W'(word);
        end
      end
      if (level == NUM_LEVELS - 1) begin
        subtree_idle[level] = 1'b1;
        room = 1'b1;
      end else begin
        subtree_idle[level] = !child_valid[level+1] && (meta_state_q[level+1] == M_IDLE) &&
            !frame_valid_q[level+1];
        room = !frame_push_q[level] || (32'(child_free[level+1]) >=
            LANES * (32'(frame_out_q[level]) + 1));
      end
      frame_ready[level] = frame_valid_q[level] && (frame_out_q[level] < OUT_W'(OUT_MAX)) &&
          (frame_need_hdr_q[level] || ((frame_mask_q[level] != '0) && room));
      frame_done[level] = frame_valid_q[level] && !frame_need_hdr_q[level] &&
          (frame_mask_q[level] == '0) && (frame_out_q[level] == '0) && subtree_idle[level];
      frame_wr[level] = frame_done[level] && frame_rebuild_q[level] &&
          (meta_state_q[level] != M_RESP) && !err_q.valid && !word_err;
    end
  end

  // Deepest ready frame first
  always_comb begin
    issue_sel   = '0;
    issue_level = '0;
    for (int level = 1; level < NUM_LEVELS; level++) begin
      if (frame_ready[level]) begin
        issue_sel = '0;
        issue_sel[level] = 1'b1;
        issue_level = LEVEL_W'(level);
      end
    end
  end

  always_comb begin
    logic [CHUNK_W-1:0] chunk;
    logic [WORD_IDX_W-1:0] word;
    chunk = frame_chunk_q[issue_level];
    word = frame_word[issue_level];
    rd_valid_o = (issue_sel != '0);
    rd_tag_o = {frame_need_hdr_q[issue_level], issue_level, word};
    rd_req_o.array = header_array(int'(issue_level));
    rd_req_o.bank = chunk[BANK_W-1:0];
    rd_req_o.row = ROW_W'(chunk >> BANK_W);
    if (!frame_need_hdr_q[issue_level]) begin
      rd_req_o.array = entry_array(int'(issue_level));
      rd_req_o.bank  = word[BANK_W-1:0];
      rd_req_o.row   = ROW_W'({chunk, word[WORD_IDX_W-1:BANK_W]});
    end
  end

  assign issue_fire = rd_valid_o && rd_ready_i;

  // ===========================================================================
  // Response buffer
  // ===========================================================================

  assign {rsp_header, rsp_level, rsp_word} = rsp_tag_i;
  assign rsp_entries = hf_word_t'(rsp_i.data);
  assign rsp_pop_o = rsp_valid_i && !rb_valid_q && !(err_q.valid && !rsp_header && rsp_i.double);
  assign word_err = rsp_pop_o && !rsp_header && rsp_i.double;

  assign rb_first = rb_pend_q & ~(rb_pend_q - 1'b1);
  assign rb_last = (rb_first == rb_pend_q);

  always_comb begin
    rb_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (rb_first[lane]) begin
        rb_lane = LANE_W'(lane);
      end
    end
  end

  always_comb begin
    hf_rd_req_t addr;
    addr = '0;
    addr.array = header_array(int'(LEVEL_W'(rb_level_q + 1'b1)));
    addr.bank = rb_data_q[rb_lane].payload[BANK_W-1:0];
    addr.row = ROW_W'(rb_data_q[rb_lane].payload >> BANK_W);
    op_valid_o = rb_valid_q;
    op_queue_o = WQ_IDX_W'(rb_level_q + 1'b1);
    op_o.seq = seq_i;
    op_o.cls = WQ_LIVE;
    op_o.array = addr.array;
    op_o.bank = addr.bank;
    op_o.row = addr.row;
    op_o.lanes = '1;
    op_o.data = WORD_DATA_W'(header_i);
    child_push = '0;
    child_push_data = {rb_data_q[rb_lane].payload, rb_word_q, rb_lane};
    if (rb_valid_q && op_ready_i) begin
      child_push[rb_level_q+1'b1] = 1'b1;
    end
  end

  always_comb begin
    out_dec = '0;
    if (rsp_pop_o && (rsp_header || rsp_i.double || !frame_push_q[rsp_level] || (inheriting(
            rsp_entries
        ) == '0))) begin
      out_dec[rsp_level] = 1'b1;
    end
    if (rb_valid_q && op_ready_i && rb_last) begin
      out_dec[rb_level_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_valid_q <= 1'b0;
      rb_level_q <= '0;
      rb_word_q  <= '0;
      rb_pend_q  <= '0;
      rb_data_q  <= '0;
    end else begin
      if (rsp_pop_o && !rsp_header && !rsp_i.double && frame_push_q[rsp_level] && (inheriting(
              rsp_entries
          ) != '0)) begin
        rb_valid_q <= 1'b1;
        rb_level_q <= rsp_level;
        rb_word_q  <= rsp_word;
        rb_pend_q  <= inheriting(rsp_entries);
        rb_data_q  <= rsp_entries;
      end else if (rb_valid_q && op_ready_i) begin
        rb_pend_q <= rb_pend_q & ~rb_first;
        if (rb_last) begin
          rb_valid_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Frame registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_valid_q    <= '0;
      frame_mask_q     <= '0;
      frame_push_q     <= '0;
      frame_rebuild_q  <= '0;
      frame_need_hdr_q <= '0;
      frame_hdr_q      <= '0;
      frame_owns_q     <= '0;
      frame_pivots_q   <= '0;
      frame_inherit_q  <= '0;
      frame_out_q      <= '0;
      for (int level = 0; level < NUM_LEVELS; level++) begin
        frame_chunk_q[level] <= '0;
        frame_path_q[level]  <= '0;
      end
    end else begin
      for (int level = 1; level < NUM_LEVELS; level++) begin
        frame_out_q[level] <= frame_out_q[level] + OUT_W'(issue_sel[level] && issue_fire) -
            OUT_W'(out_dec[level]);

        // Issue
        if (issue_sel[level] && issue_fire) begin
          if (frame_need_hdr_q[level]) begin
            frame_need_hdr_q[level] <= 1'b0;
          end else begin
            frame_mask_q[level][frame_word[level]] <= 1'b0;
          end
        end

        // Responses
        if (rsp_pop_o && (rsp_level == LEVEL_W'(level))) begin
          if (rsp_header) begin
            frame_hdr_q[level] <= hf_header_t'(rsp_i.data[HDR_DATA_W-1:0]);
          end else if (!rsp_i.double) begin
            frame_owns_q[level] <= frame_owns_q[level] + count_owns(rsp_entries);
            frame_pivots_q[level] <= frame_pivots_q[level] + count_pivots(rsp_entries);
            frame_inherit_q[level][rsp_word] <= (inheriting(rsp_entries) != '0);
          end
        end

        // End, after the rebuilt record is written
        if (frame_done[level] && (!frame_rebuild_q[level] || frame_wr[level])) begin
          frame_valid_q[level] <= 1'b0;
        end

        // Load from the metadata unit or from a rebuild request
        if (meta_load_frame[level] || (rebuild_valid_i && rebuild_level_i == LEVEL_W'(level))) begin
          frame_valid_q[level]    <= 1'b1;
          frame_owns_q[level]     <= '0;
          frame_pivots_q[level]   <= '0;
          frame_inherit_q[level]  <= '0;
          frame_hdr_q[level]      <= header_i;
          frame_need_hdr_q[level] <= 1'b0;
          frame_push_q[level]     <= 1'b1;
          frame_rebuild_q[level]  <= meta_bad_q[level];
          frame_chunk_q[level]    <= meta_chunk_q[level];
          frame_path_q[level]     <= meta_path_q[level];
          frame_mask_q[level]     <= meta_bad_q[level] ? '1 : meta_mask_q[level];
          if (!meta_load_frame[level]) begin
            frame_need_hdr_q[level] <= 1'b1;
            frame_push_q[level]     <= 1'b0;
            frame_rebuild_q[level]  <= 1'b1;
            frame_chunk_q[level]    <= rebuild_chunk_i;
            frame_path_q[level]     <= rebuild_path_i;
            frame_mask_q[level]     <= '1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Error report
  // ===========================================================================

  // Uncorrectable words are skipped, and a rebuilt record logs its chunk
  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      meta_err[level] = frame_wr[level];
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
      err_q.bank   <= rsp_word[BANK_W-1:0];
      err_q.row    <= ROW_W'({frame_chunk_q[rsp_level], rsp_word[WORD_IDX_W-1:BANK_W]});
    end else begin
      for (int level = 1; level < NUM_LEVELS; level++) begin
        if (meta_err[level]) begin
          err_q.valid  <= 1'b1;
          err_q.source <= SRC_PLANNER;
          err_q.double <= 1'b1;
          err_q.array  <= meta_array(LEVEL_W'(level));
          err_q.bank   <= '0;
          err_q.row    <= ROW_W'(frame_chunk_q[level]);
        end
      end
    end
  end

  assign err_o = err_q;

  always_comb begin
    idle_o = !seed_valid && (child_valid == '0) && (frame_valid_q == '0) && !rb_valid_q &&
        !err_q.valid;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (meta_state_q[level] != M_IDLE) begin
        idle_o = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  logic [NUM_LEVELS-1:0] meta_in_resp;
  logic [NUM_LEVELS-1:0] rebuild_sel;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      meta_in_resp[level] = (meta_state_q[level] == M_RESP);
      rebuild_sel[level]  = rebuild_valid_i && (rebuild_level_i == LEVEL_W'(level));
    end
  end

  `HF_ASSERT(a_meta_answered, (meta_in_resp & ~meta_rd_valid_i) == '0)
  `HF_ASSERT(a_meta_rd_not_wr, (meta_rd_o & meta_wr_o) == '0)
  `HF_ASSERT(a_rebuild_free, (rebuild_sel & (frame_valid_q | meta_load_frame)) == '0)
  `HF_ASSERT(a_rsp_level, rsp_valid_i |-> frame_valid_q[rsp_level])
  `HF_ASSERT(a_seed_room, seed_valid_i |-> (seed_free_o != '0))
  `HF_ASSERT(a_out_bound, rsp_pop_o |-> (frame_out_q[rsp_level] != '0))

  // Level 16 has no queue, and single-bit flags need no action here
  logic unused;
  assign unused = ^{rsp_i.single, child_push[0], child_pop[0]};

endmodule
