// =============================================================================
// hf_push_level.sv : push engine records and word reads of one level
// =============================================================================

`include "hf_assert.svh"

module hf_push_level
  import hf_pkg::*;
#(
    parameter int unsigned LEVEL       = 1,
    parameter int unsigned CHILD_DEPTH = 8,
    parameter int unsigned CHUNK_DEPTH = 4,
    parameter int unsigned CHILD_CNT_W = $clog2(CHILD_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [TABLE_W-1:0] tbl_i,

    // Chunk taken from the seeds or from the parent level
    output logic               take_ready_o,
    input  logic               take_i,
    input  logic [CHUNK_W-1:0] take_chunk_i,
    input  logic [       63:0] take_path_i,

    // Record rebuild requested by the planner
    input logic               rebuild_i,
    input logic [CHUNK_W-1:0] rebuild_chunk_i,
    input logic [       63:0] rebuild_path_i,

    // Record port of this level's allocator
    output logic                   meta_rd_o,
    output logic     [CHUNK_W-1:0] meta_rd_id_o,
    input  logic                   meta_rd_valid_i,
    input  hf_meta_t               meta_rd_data_i,
    input  logic                   meta_rd_double_i,
    output logic                   meta_wr_o,
    output logic     [CHUNK_W-1:0] meta_wr_id_o,
    output hf_meta_t               meta_wr_data_o,

    // Word reads
    output logic                          rd_valid_o,
    output logic       [     CHUNK_W-1:0] rd_chunk_o,
    output logic       [WORD_INDEX_W-1:0] rd_word_o,
    input  logic                          rd_gnt_i,
    input  logic                          rsp_i,
    input  logic       [WORD_INDEX_W-1:0] rsp_word_i,
    input  hf_rd_rsp_t                    rsp_data_i,
    output logic       [     CHUNK_W-1:0] rsp_chunk_o,

    // Children for the next level
    output logic               child_valid_o,
    output logic [CHUNK_W-1:0] child_chunk_o,
    output logic [       63:0] child_path_o,
    input  logic               child_take_i,

    // Rebuilt record write, which also takes the error report
    output logic record_req_o,
    input  logic record_gnt_i,

    output logic idle_o
);

  localparam int unsigned WORD_IDX_W = WORD_INDEX_W;
  localparam int unsigned PATH_BITS = ROOT_BITS + STRIDE * (LEVEL - 1);
  localparam bit HAS_CHILDREN = (LEVEL < NUM_LEVELS - 1);
  localparam int unsigned QUEUE_CNT_W = $clog2(CHUNK_DEPTH + 1);
  localparam int unsigned GROUP_WORDS = (CHUNK_WORDS < 8) ? CHUNK_WORDS : 8;
  localparam int unsigned GROUPS = CHUNK_WORDS / GROUP_WORDS;
  localparam logic [CHUNK_WORDS-1:0] REBUILD_REST = CHUNK_WORDS'('1) & ~CHUNK_WORDS'(1);
  localparam int unsigned RECORD_W = CHUNK_W + PATH_BITS + CHUNK_WORDS + 1;
  localparam int unsigned QUEUE_W = CHUNK_W + PATH_BITS + CHUNK_WORDS + GROUPS + WORD_IDX_W + 2;

  function automatic logic [CNT_W-1:0] count_pivots(hf_word_t word);
    logic [CNT_W-1:0] count;
    count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count = count + CNT_W'(word[lane].child);
    end
    return count;
  endfunction

  // One bit per word of a chunk; a word index can pass the last word when a
  // chunk has a single word, and then selects none
  function automatic logic [CHUNK_WORDS-1:0] word_bit(logic [WORD_INDEX_W-1:0] word);
    word_bit = '0;
    for (int index = 0; index < CHUNK_WORDS; index++) begin
      word_bit[index] = (word == WORD_INDEX_W'(index));
    end
  endfunction

  // Groups of eight words that hold a set word
  function automatic logic [GROUPS-1:0] group_any(logic [CHUNK_WORDS-1:0] mask);
    logic [GROUPS-1:0] any;
    for (int group = 0; group < GROUPS; group++) begin
      any[group] = |mask[group*GROUP_WORDS+:GROUP_WORDS];
    end
    return any;
  endfunction

  // Lowest set word of a mask, one-hot, from the mask and its group flags.
  // The flags must come from a register. Worked out from the mask itself,
  // the search was built as one chain through the 64 words, which does not
  // fit in the cycle.
  function automatic logic [CHUNK_WORDS-1:0] lowest_word(logic [CHUNK_WORDS-1:0] mask,
                                                         logic [GROUPS-1:0] any);
    logic [     GROUPS-1:0] first_group;
    logic [GROUP_WORDS-1:0] words;
    logic [GROUP_WORDS-1:0] first_word;
    logic [CHUNK_WORDS-1:0] lowest;
    logic                   seen;
    seen = 1'b0;
    for (int group = 0; group < GROUPS; group++) begin
      first_group[group] = any[group] && !seen;
      seen = seen || any[group];
    end
    words = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (first_group[group]) begin
        words = words | mask[group*GROUP_WORDS+:GROUP_WORDS];
      end
    end
    seen = 1'b0;
    for (int word = 0; word < GROUP_WORDS; word++) begin
      first_word[word] = words[word] && !seen;
      seen = seen || words[word];
    end
    for (int word = 0; word < CHUNK_WORDS; word++) begin
      lowest[word] = first_group[word/GROUP_WORDS] && first_word[word%GROUP_WORDS];
    end
    return lowest;
  endfunction

  // Index of a one-hot word; each bit is an OR of the one-hot bits
  function automatic logic [WORD_INDEX_W-1:0] word_index(logic [CHUNK_WORDS-1:0] onehot);
    logic [WORD_INDEX_W-1:0] index;
    index = '0;
    for (int word = 0; word < CHUNK_WORDS; word++) begin
      if (onehot[word]) begin
        index = index | WORD_INDEX_W'(word);
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Record reads
  logic                       stage1_valid_q;
  logic                       stage2_valid_q;
  logic                       stage3_valid_q;
  logic     [    CHUNK_W-1:0] stage1_chunk_q;
  logic     [    CHUNK_W-1:0] stage2_chunk_q;
  logic     [    CHUNK_W-1:0] stage3_chunk_q;
  logic     [  PATH_BITS-1:0] stage1_path_q;
  logic     [  PATH_BITS-1:0] stage2_path_q;
  logic     [  PATH_BITS-1:0] stage3_path_q;
  logic                       stage4_valid_q;
  logic     [   RECORD_W-1:0] stage4_data_q;
  logic                       record_push;
  logic     [   RECORD_W-1:0] record_push_data;
  logic     [     GROUPS-1:0] record_push_any;
  logic     [    CHUNK_W-1:0] stage4_chunk;
  logic     [  PATH_BITS-1:0] stage4_path;
  logic     [CHUNK_WORDS-1:0] stage4_mask;
  logic     [     GROUPS-1:0] stage4_any_q;
  logic     [CHUNK_WORDS-1:0] stage4_first;
  logic     [CHUNK_WORDS-1:0] stage4_rest;
  logic     [     GROUPS-1:0] stage4_rest_any;
  logic                       stage4_bad;
  logic     [            2:0] in_flight;
  logic                       record_hold;
  logic                       record_write;
  logic                       record_write_q;
  hf_meta_t                   record_data;

  // Chunk queue
  logic                       queue_push;
  logic     [    QUEUE_W-1:0] queue_push_data;
  logic                       queue_pop;
  logic                       queue_valid;
  logic     [    QUEUE_W-1:0] queue_data;
  logic     [QUEUE_CNT_W-1:0] queue_free;

  // Word reads
  logic                       frame_valid_q;
  logic     [    CHUNK_W-1:0] frame_chunk_q;
  logic     [  PATH_BITS-1:0] frame_path_q;
  logic     [CHUNK_WORDS-1:0] frame_rest_q;
  logic     [ WORD_IDX_W-1:0] frame_word_q;
  logic                       frame_left_q;
  logic                       frame_last_q;
  logic                       frame_push_q;
  logic                       frame_solo_q;
  logic                       solo_go_q;
  logic                       solo_go;
  logic     [CHILD_CNT_W-1:0] out_q;
  logic     [     GROUPS-1:0] frame_any_q;
  logic     [CHUNK_WORDS-1:0] frame_first;
  logic     [CHUNK_WORDS-1:0] next_rest;
  logic     [     GROUPS-1:0] next_any;
  logic     [     GROUPS-1:0] queue_any;
  logic                       last_issue;
  logic                       solo_done;
  logic                       frame_load;
  logic     [    CHUNK_W-1:0] queue_chunk;
  logic     [  PATH_BITS-1:0] queue_path;
  logic     [CHUNK_WORDS-1:0] queue_rest;
  logic     [ WORD_IDX_W-1:0] queue_word;
  logic                       queue_last;
  logic                       queue_bad;
  logic                       child_room;
  logic                       child_alloc;
  logic                       child_fill;
  logic     [    CHUNK_W-1:0] fill_chunk;
  logic                       frontier_idle;

  // Record rebuild
  logic     [      CNT_W-1:0] rebuilt_owns_q;
  logic     [      CNT_W-1:0] rebuilt_pivots_q;
  logic     [CHUNK_WORDS-1:0] rebuilt_inherit_q;
  hf_word_t                   rsp_word;

  // ===========================================================================
  // Record reads
  // ===========================================================================

  assign in_flight = 3'(stage1_valid_q) + 3'(stage2_valid_q) + 3'(stage3_valid_q) +
      3'(stage4_valid_q);

  // Each read in flight keeps a place in the chunk queue
  assign take_ready_o = !record_hold && (32'(queue_free) >= 32'(in_flight) + 1);

  // The record read leaves from the first stage's register, one cycle after
  // the take, so that no path from the take decision reaches the allocator
  assign meta_rd_o = stage1_valid_q;
  assign meta_rd_id_o = stage1_chunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage3_valid_q <= 1'b0;
      stage1_chunk_q <= '0;
      stage2_chunk_q <= '0;
      stage3_chunk_q <= '0;
      stage1_path_q  <= '0;
      stage2_path_q  <= '0;
      stage3_path_q  <= '0;
    end else begin
      stage1_valid_q <= take_i;
      stage2_valid_q <= stage1_valid_q;
      stage3_valid_q <= stage2_valid_q;
      stage1_chunk_q <= take_chunk_i;
      stage2_chunk_q <= stage1_chunk_q;
      stage3_chunk_q <= stage2_chunk_q;
      stage1_path_q  <= take_path_i[63-:PATH_BITS];
      stage2_path_q  <= stage1_path_q;
      stage3_path_q  <= stage2_path_q;
    end
  end

  // Chunks with words to read. The record is registered as it arrives, so
  // that the allocator's read data reaches no further than this stage.
  always_comb begin
    logic [CHUNK_WORDS-1:0] mask;
    mask = HAS_CHILDREN ? meta_rd_data_i.inherit_mask : '0;
    record_push = stage3_valid_q && (meta_rd_double_i || (mask != '0));
    if (meta_rd_double_i) begin
      mask = '1;
    end
    record_push_data = {stage3_chunk_q, stage3_path_q, mask, meta_rd_double_i};
    record_push_any  = group_any(mask);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage4_valid_q <= 1'b0;
      stage4_data_q  <= '0;
      stage4_any_q   <= '0;
    end else begin
      stage4_valid_q <= record_push;
      if (record_push) begin
        stage4_data_q <= record_push_data;
        stage4_any_q  <= record_push_any;
      end
    end
  end

  // The first word of each chunk is found before it enters the queue, so a
  // frame load only copies the queue head
  assign {stage4_chunk, stage4_path, stage4_mask, stage4_bad} = stage4_data_q;
  assign stage4_first = lowest_word(stage4_mask, stage4_any_q);
  assign stage4_rest = stage4_mask & ~stage4_first;
  assign stage4_rest_any = group_any(stage4_rest);

  assign queue_push = stage4_valid_q;
  assign queue_push_data = {
    stage4_chunk,
    stage4_path,
    stage4_rest,
    stage4_rest_any,
    word_index(stage4_first),
    (stage4_rest_any == '0),
    stage4_bad
  };

  hf_push_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(CHUNK_DEPTH)
  ) u_chunks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (queue_push),
      .push_data_i(queue_push_data),
      .pop_i      (queue_pop),
      .valid_o    (queue_valid),
      .data_o     (queue_data),
      .free_o     (queue_free)
  );

  // ===========================================================================
  // Word reads
  // ===========================================================================

  // A chunk with an uncorrectable record is rebuilt alone: it starts once
  // every earlier read of the level has returned, so the answers it counts
  // are its own, and the next chunk waits for its record write.
  assign {queue_chunk, queue_path, queue_rest, queue_any, queue_word, queue_last, queue_bad} =
      queue_data;

  // The frame keeps the mask of the words left after its next read, the
  // index of that read and two flags, all worked out before the frame is
  // loaded or a read is granted. The grant then only selects the next set,
  // and no compare over the mask lies between the grant and the record port.
  assign frame_first = lowest_word(frame_rest_q, frame_any_q);
  assign next_rest = frame_rest_q & ~frame_first;
  assign next_any = group_any(next_rest);

  assign solo_go = frame_solo_q && (solo_go_q || (out_q == '0));

  assign rd_valid_o = frame_valid_q && frame_left_q && (out_q < CHILD_CNT_W'(CHILD_DEPTH)) &&
      (!frame_push_q || child_room) && (!frame_solo_q || solo_go);
  assign rd_chunk_o = frame_chunk_q;
  assign rd_word_o = frame_word_q;

  assign last_issue = rd_gnt_i && frame_last_q;
  assign child_alloc = rd_gnt_i && frame_push_q;

  // The chunk queue feeds the frame behind the last read of a plain chunk
  assign solo_done = frame_valid_q && frame_solo_q && !frame_left_q && (out_q == '0);
  assign frame_load = queue_valid && (!frame_valid_q || (last_issue && !frame_solo_q));
  assign queue_pop = frame_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_valid_q <= 1'b0;
      frame_chunk_q <= '0;
      frame_path_q  <= '0;
      frame_rest_q  <= '0;
      frame_any_q   <= '0;
      frame_word_q  <= '0;
      frame_left_q  <= 1'b0;
      frame_last_q  <= 1'b1;
      frame_push_q  <= 1'b0;
      frame_solo_q  <= 1'b0;
      solo_go_q     <= 1'b0;
      out_q         <= '0;
    end else begin
      out_q <= out_q + CHILD_CNT_W'(rd_gnt_i) - CHILD_CNT_W'(rsp_i);
      solo_go_q <= solo_go;

      if (rd_gnt_i) begin
        frame_rest_q <= next_rest;
        frame_any_q  <= next_any;
        frame_word_q <= word_index(frame_first);
        frame_left_q <= !frame_last_q;
        frame_last_q <= (next_any == '0);
      end

      if (last_issue && !frame_solo_q) begin
        frame_valid_q <= 1'b0;
      end
      if (record_write) begin
        frame_valid_q <= 1'b0;
        frame_solo_q  <= 1'b0;
        solo_go_q     <= 1'b0;
      end

      if (frame_load) begin
        frame_valid_q <= 1'b1;
        frame_chunk_q <= queue_chunk;
        frame_path_q  <= queue_path;
        frame_rest_q  <= queue_rest;
        frame_any_q   <= queue_any;
        frame_word_q  <= queue_word;
        frame_left_q  <= 1'b1;
        frame_last_q  <= queue_last;
        frame_push_q  <= HAS_CHILDREN;
        frame_solo_q  <= queue_bad;
        solo_go_q     <= 1'b0;
      end else if (rebuild_i) begin
        frame_valid_q <= 1'b1;
        frame_chunk_q <= rebuild_chunk_i;
        frame_path_q  <= rebuild_path_i[63-:PATH_BITS];
        frame_rest_q  <= REBUILD_REST;
        frame_any_q   <= group_any(REBUILD_REST);
        frame_word_q  <= '0;
        frame_left_q  <= 1'b1;
        frame_last_q  <= (CHUNK_WORDS == 1);
        frame_push_q  <= 1'b0;
        frame_solo_q  <= 1'b1;
        solo_go_q     <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Record rebuild
  // ===========================================================================

  assign rsp_word = hf_word_t'(rsp_data_i.data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuilt_owns_q    <= '0;
      rebuilt_pivots_q  <= '0;
      rebuilt_inherit_q <= '0;
    end else if (frame_load || rebuild_i) begin
      rebuilt_owns_q    <= '0;
      rebuilt_pivots_q  <= '0;
      rebuilt_inherit_q <= '0;
    end else if (rsp_i && solo_go_q && !rsp_data_i.double) begin
      rebuilt_owns_q <= rebuilt_owns_q + count_owns(rsp_word);
      rebuilt_pivots_q <= rebuilt_pivots_q + count_pivots(rsp_word);
      rebuilt_inherit_q <= (rebuilt_inherit_q & ~word_bit(
          rsp_word_i
      )) | (inherit_word(
          rsp_word
      ) ? word_bit(
          rsp_word_i
      ) : '0);
    end
  end

  always_comb begin
    record_data              = '0;
    record_data.allocated    = 1'b1;
    record_data.tbl          = tbl_i;
    record_data.path         = PATH_W'({frame_path_q, (64 - PATH_BITS)'(0)} >> (64 - PATH_W));
    record_data.pivots       = rebuilt_pivots_q;
    record_data.owns         = rebuilt_owns_q;
    record_data.inherit_mask = rebuilt_inherit_q;
    record_data.dirty_mask   = '1;
  end

  // New record reads stop once the rebuilt record is due, and it is written
  // in a cycle without a write-back
  assign record_hold  = solo_done;
  assign record_req_o = solo_done && !stage1_valid_q && !stage2_valid_q && !stage3_valid_q;
  assign record_write = record_req_o && record_gnt_i;

  // The write leaves in the next cycle from a register. The frame and the
  // rebuilt counts still hold the record then, because the frame is empty
  // and no response or rebuild can arrive until the write has left.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_write_q <= 1'b0;
    end else begin
      record_write_q <= record_write;
    end
  end

  assign meta_wr_o      = record_write_q;
  assign meta_wr_id_o   = frame_chunk_q;
  assign meta_wr_data_o = record_data;

  // ===========================================================================
  // Children
  // ===========================================================================

  assign child_fill     = rsp_i && (!solo_go_q || frame_push_q);

  if (HAS_CHILDREN) begin : g_children
    logic [CHILD_CNT_W-1:0] child_used;

    hf_push_frontier #(
        .LEVEL(LEVEL),
        .DEPTH(CHILD_DEPTH)
    ) u_frontier (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .alloc_i      (child_alloc),
        .alloc_chunk_i(frame_chunk_q),
        .alloc_path_i (64'({frame_path_q, frame_word_q}) << (64 - PATH_BITS - WORD_IDX_W)),
        .room_o       (child_room),
        .used_o       (child_used),
        .fill_i       (child_fill),
        .fill_rsp_i   (rsp_data_i),
        .fill_chunk_o (fill_chunk),
        .child_valid_o(child_valid_o),
        .child_chunk_o(child_chunk_o),
        .child_path_o (child_path_o),
        .child_take_i (child_take_i)
    );

    assign frontier_idle = (child_used == '0);
  end else begin : g_no_children
    assign child_room    = 1'b0;
    assign fill_chunk    = '0;
    assign child_valid_o = 1'b0;
    assign child_chunk_o = '0;
    assign child_path_o  = '0;
    assign frontier_idle = 1'b1;

    logic unused_children;
    assign unused_children = ^{child_alloc, child_fill, child_take_i, rsp_data_i.single};
  end

  assign rsp_chunk_o = solo_go_q ? frame_chunk_q : fill_chunk;

  assign idle_o = !stage1_valid_q && !stage2_valid_q && !stage3_valid_q && !stage4_valid_q &&
      !record_write_q && !queue_valid && !frame_valid_q && (out_q == '0) && frontier_idle;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT_STATIC(a_level_range, (LEVEL >= 1) && (LEVEL < NUM_LEVELS))
  `HF_ASSERT(a_meta_answered, stage3_valid_q |-> meta_rd_valid_i)
  `HF_ASSERT(a_take_ready, take_i |-> take_ready_o)
  `HF_ASSERT(a_meta_rd_not_wr, !(meta_rd_o && meta_wr_o))
  `HF_ASSERT(a_queue_word_set, queue_push |-> (stage4_mask != '0))
  `HF_ASSERT(a_queue_reserved, queue_push |-> (queue_free != '0) || queue_pop)
  `HF_ASSERT(a_record_alone, record_write |-> !meta_rd_o && !stage3_valid_q)
  `HF_ASSERT(a_record_held, record_write |=> $stable(frame_chunk_q) && $stable(record_data))
  `HF_ASSERT(a_record_no_read, record_write |=> !meta_rd_o)
  `HF_ASSERT(a_rebuild_idle, rebuild_i |-> (idle_o && !take_i))
  `HF_ASSERT(a_gnt_valid, rd_gnt_i |-> rd_valid_o)
  `HF_ASSERT(a_gnt_word_range, rd_gnt_i |-> (32'(frame_word_q) < CHUNK_WORDS))
  `HF_ASSERT(a_frame_last, frame_last_q == (frame_rest_q == '0))
  `HF_ASSERT(a_frame_groups, frame_any_q == group_any(frame_rest_q))
  `HF_ASSERT(a_frame_left_rest, !frame_left_q |-> frame_last_q)
  `HF_ASSERT(a_rsp_word_range, rsp_i |-> (32'(rsp_word_i) < CHUNK_WORDS))
  `HF_ASSERT(a_rsp_outstanding, rsp_i |-> (out_q != '0))
  `HF_ASSERT(a_out_bound, out_q <= CHILD_CNT_W'(CHILD_DEPTH))
  `HF_ASSERT(a_child_take_valid, child_take_i |-> child_valid_o)
  `HF_ASSERT_KNOWN(a_known_rd, rd_valid_o)
  `HF_ASSERT_KNOWN(a_known_meta, {meta_rd_o, meta_wr_o})

  // Path bits below the level carry nothing, and of a record only the mask
  // is needed
  logic unused;
  assign unused = ^{take_path_i[63-PATH_BITS:0], rebuild_path_i[63-PATH_BITS:0], meta_rd_data_i};

endmodule
