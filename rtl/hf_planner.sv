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

    // Array reads
    output logic                        rd_valid_o,
    output hf_rd_req_t                  rd_req_o,
    input  logic                        rd_gnt_i,
    input  logic       [ NUM_SCHED-1:0] rd_rsp_valid_i,
    input  hf_rd_rsp_t                  rd_rsp_i      [NUM_SCHED],
    input  hf_header_t [NUM_TABLES-1:0] root_hdr_i,
    output hf_rd_req_t                  hz_req_o,
    input  logic                        hz_hit_i,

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
    input  logic      [       2:0] inflight_i,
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

    output hf_err_rpt_t err_o
);

  // ===========================================================================
  // Constants and helpers
  // ===========================================================================

  localparam int unsigned SEQ_SLOTS = 4;
  localparam int unsigned WQ_IDX_W = $clog2(NUM_WQ);
  localparam int unsigned IDX_W = ROOT_BITS;
  localparam int unsigned WORDS_W = ROOT_BITS - LANE_W + 1;
  localparam int unsigned WORD_IDX_W = $clog2(CHUNK_WORDS);

  // Absolute length below the first entry of a level
  function automatic logic [PLEN_W-1:0] level_base(logic [LEVEL_W-1:0] level);
    return (level == '0) ? '0 : PLEN_W'(ROOT_BITS - STRIDE) + PLEN_W'(STRIDE) * PLEN_W'(level);
  endfunction

  // Entry index of the key at a level: 16 bits at level 16, one byte below
  function automatic logic [IDX_W-1:0] key_index(logic [63:0] prefix, logic [LEVEL_W-1:0] level);
    if (level == '0) begin
      return prefix[63-:IDX_W];
    end
    return IDX_W'(8'(prefix >> (7'd64 - 7'(ROOT_BITS) - 7'(STRIDE) * 7'(level))));
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic hf_rd_req_t entry_addr(logic [LEVEL_W-1:0] level, logic [TABLE_W-1:0] tbl,
                                            logic [CHUNK_W-1:0] chunk, logic [IDX_W-1:0] index);
    hf_rd_req_t addr;
    addr.array = entry_array(int'(level));
    addr.bank  = index[LANE_W+:BANK_W];
    if (level == '0) begin
      addr.row = ROW_W'({tbl, index[IDX_W-1:LANE_W+BANK_W]});
    end else begin
      addr.row = ROW_W'({chunk, index[STRIDE-1:LANE_W+BANK_W]});
    end
    return addr;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  function automatic hf_rd_req_t header_addr(logic [LEVEL_W-1:0] level, logic [CHUNK_W-1:0] chunk);
    hf_rd_req_t addr;
    addr.array = header_array(int'(level));
    addr.bank  = chunk[BANK_W-1:0];
    addr.row   = ROW_W'(chunk >> BANK_W);
    return addr;
  endfunction

  function automatic hf_wq_op_t make_op(logic [SEQ_W-1:0] seq, hf_wq_class_e cls, hf_rd_req_t addr,
                                        logic [LANES-1:0] lanes, logic [WORD_DATA_W-1:0] data);
    hf_wq_op_t op;
    op.seq   = seq;
    op.cls   = cls;
    op.array = addr.array;
    op.bank  = addr.bank;
    op.row   = addr.row;
    op.lanes = lanes;
    op.data  = data;
    return op;
  endfunction

  // ===========================================================================
  // Command intake
  // ===========================================================================

  typedef enum logic [4:0] {
    S_IDLE,
    S_DECODE,
    S_WALK,
    S_RANGE_ONE,
    S_CHECK,
    S_WRITE,
    S_ROOT,
    S_SPLIT_HDR,
    S_POOL,
    S_POP,
    S_SPLIT_EMIT,
    S_READBACK,
    S_BARRIER,
    S_META_WB,
    S_COLLAPSE,
    S_RECLAIM,
    S_COL_META,
    S_END
  } state_e;

  state_e              state_q;
  state_e              state_d;
  hf_cmd_t             cmd_q;
  logic    [SEQ_W-1:0] seq_next_q;
  logic    [SEQ_W-1:0] seq_q;
  logic                take;
  logic                end_fire;
  logic                cmd_end_q;
  logic    [      3:0] reserved;

  // Commands still unseen by the sequencer count against its slots and the
  // completion FIFO; the one that ended in this cycle may be among them.
  assign reserved = 4'(inflight_i) + 4'(cmd_end_q);
  assign take        = (state_q == S_IDLE) && init_done_i && cmd_valid_i &&
      (reserved < 4'(SEQ_SLOTS)) && (cpl_free_i > 9'(reserved));
  assign cmd_ready_o = take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q      <= '0;
      seq_q      <= '0;
      seq_next_q <= '0;
    end else if (take) begin
      cmd_q      <= cmd_i;
      seq_q      <= seq_next_q;
      seq_next_q <= seq_next_q + 1'b1;
    end
  end

  // ===========================================================================
  // Decode and validation
  // ===========================================================================

  hf_opcode_e               opcode;
  logic                     is_add;
  logic                     is_delete;
  logic                     is_modify;
  logic                     ipv6;
  logic       [ PLEN_W-1:0] max_length;
  logic       [ PLEN_W-1:0] length;
  logic       [LEVEL_W-1:0] target;
  logic       [ ELEN_W-1:0] level_length;
  logic       [       63:0] prefix_masked;
  logic                     bad_opcode;
  logic                     bad_arg;
  hf_header_t               new_header;
  logic                     repl_own;
  logic       [ ELEN_W-1:0] repl_level_length;
  logic       [  IDX_W-1:0] range_base;
  logic       [WORDS_W-1:0] range_words;
  logic       [  LANES-1:0] range_lanes;
  logic                     rb_valid;
  hf_rd_req_t               rb_addr;
  logic       [ LANE_W-1:0] rb_lane;
  hf_wq_op_t                shared_op;

  assign opcode     = hf_opcode_e'(cmd_q.opcode);
  assign is_add     = (cmd_q.opcode == 8'(OP_ADD));
  assign is_delete  = (cmd_q.opcode == 8'(OP_DELETE));
  assign is_modify  = (cmd_q.opcode == 8'(OP_MODIFY));
  assign ipv6       = table_cfg_i[cmd_q.tbl].ipv6;
  assign max_length = ipv6 ? PLEN_W'(IPV6_DEPTH) : PLEN_W'(IPV4_DEPTH);
  assign length     = cmd_q.length;

  always_comb begin
    logic [PLEN_W-1:0] span;
    logic [PLEN_W-1:0] words_log;
    logic [ IDX_W-1:0] index;

    // Target level and length within it
    if (length <= PLEN_W'(ROOT_BITS)) begin
      target = '0;
    end else begin
      target = LEVEL_W'((length - PLEN_W'(ROOT_BITS) + PLEN_W'(STRIDE - 1)) >> $clog2(STRIDE));
    end
    level_length = ELEN_W'(length - level_base(target));
    prefix_masked = cmd_q.prefix & ~(64'hffff_ffff_ffff_ffff >> length);

    // Entry range of the prefix at its level
    index = key_index(prefix_masked, target);
    if (target == '0) begin
      span = PLEN_W'(ROOT_BITS) - length;
    end else begin
      span = PLEN_W'(STRIDE) - PLEN_W'(level_length);
    end
    range_base  = index;
    words_log   = (span > PLEN_W'(LANE_W)) ? span - PLEN_W'(LANE_W) : '0;
    range_words = WORDS_W'(1) << words_log;
    case (span)
      7'd0:    range_lanes = LANES'(1) << index[LANE_W-1:0];
      7'd1:    range_lanes = 4'b0011 << {index[1], 1'b0};
      default: range_lanes = '1;
    endcase

    // Replacement route of a delete
    repl_own          = cmd_q.repl_valid && (cmd_q.repl_length > level_base(target));
    repl_level_length = ELEN_W'(cmd_q.repl_length - level_base(target));

    // Header value that children and the root receive
    new_header.valid  = 1'b1;
    new_header.length = length;
    new_header.nh     = cmd_q.nh;
    if (is_delete) begin
      new_header.valid  = cmd_q.repl_valid;
      new_header.length = cmd_q.repl_valid ? cmd_q.repl_length : '0;
      new_header.nh     = cmd_q.repl_valid ? cmd_q.nh : '0;
    end
  end

  // Readback address
  always_comb begin
    logic [5:0] array;
    logic [2:0] level;
    array    = cmd_q.array;
    level    = array[2:0];
    rb_valid = 1'b0;
    rb_addr  = '0;
    rb_lane  = '0;
    if (array == 6'(ARR_ENT_L16)) begin
      rb_valid = (cmd_q.index < 24'(1 << ROOT_BITS));
      rb_addr  = entry_addr('0, cmd_q.tbl, '0, cmd_q.index[IDX_W-1:0]);
      rb_lane  = cmd_q.index[LANE_W-1:0];
    end else if (array < 6'(NUM_LEVELS)) begin
      rb_valid = (cmd_q.index[23:STRIDE] < 16'(pool_chunks(int'(level))));
      rb_addr = entry_addr(level, cmd_q.tbl, cmd_q.index[STRIDE+:CHUNK_W],
                           IDX_W'(cmd_q.index[STRIDE-1:0]));
      rb_lane = cmd_q.index[LANE_W-1:0];
    end else if (array == 6'(ARR_HDR_ROOT)) begin
      rb_valid      = 1'b1;
      rb_addr.array = ARR_HDR_ROOT;
      rb_addr.row   = ROW_W'(cmd_q.tbl);
    end else if (array > 6'(ARR_HDR_ROOT) && array < 6'(8 + NUM_LEVELS)) begin
      rb_valid = (cmd_q.index < 24'(pool_chunks(int'(level))));
      rb_addr  = header_addr(level, cmd_q.index[CHUNK_W-1:0]);
    end else if (array == 6'(ARR_NH)) begin
      rb_valid = (cmd_q.index < 24'(NUM_NH));
    end else if (array == 6'(ARR_GROUP)) begin
      rb_valid = (cmd_q.index < 24'(NUM_GROUPS));
    end else if (array == 6'(ARR_BUCKET)) begin
      rb_valid = (cmd_q.index < 24'(NUM_BUCKETS));
    end
    if (array >= 6'(ARR_NH)) begin
      rb_addr.array = hf_array_e'(array);
      rb_addr.bank  = cmd_q.index[BANK_W-1:0];
      rb_addr.row   = ROW_W'(cmd_q.index >> BANK_W);
    end
  end

  // Argument checks
  always_comb begin
    logic [10:0] count;
    logic [17:0] base;
    count = cmd_q.data[28:18];
    base = cmd_q.data[17:0];
    bad_opcode = !(cmd_q.opcode inside {8'(OP_ADD), 8'(OP_DELETE), 8'(OP_MODIFY),
                                        8'(OP_NH_WRITE), 8'(OP_GROUP_WRITE),
                                        8'(OP_BUCKET_WRITE), 8'(OP_READBACK), 8'(OP_BARRIER)});
    bad_arg = 1'b0;
    unique case (cmd_q.opcode)
      8'(OP_ADD), 8'(OP_MODIFY): begin
        bad_arg = (length > max_length) || (32'(cmd_q.nh) >= NUM_NH);
      end
      8'(OP_DELETE): begin
        bad_arg = (length > max_length) ||
            (cmd_q.repl_valid && ((cmd_q.repl_length >= length) || (32'(cmd_q.nh) >= NUM_NH)));
      end
      8'(OP_NH_WRITE): begin
        bad_arg = (32'(cmd_q.index) >= NUM_NH) ||
            ((cmd_q.data[19:18] == 2'(NH_ECMP)) && (32'(cmd_q.data[17:0]) >= NUM_GROUPS));
      end
      8'(OP_GROUP_WRITE): begin
        bad_arg = (32'(cmd_q.index) >= NUM_GROUPS) ||
            ((count != '0) && ((count < 11'd16) || (count > 11'd1024))) ||
            ((32'(base) + 32'(count)) > NUM_BUCKETS);
      end
      8'(OP_BUCKET_WRITE): begin
        bad_arg = (32'(cmd_q.index) >= NUM_BUCKETS);
      end
      8'(OP_READBACK): begin
        bad_arg = !rb_valid;
      end
      default: bad_arg = 1'b0;
    endcase
  end

  // Next hop, group and bucket writes
  always_comb begin
    hf_rd_req_t addr;
    logic [WORD_DATA_W-1:0] data;
    addr.bank = cmd_q.index[BANK_W-1:0];
    addr.row  = ROW_W'(cmd_q.index >> BANK_W);
    data      = '0;
    unique case (cmd_q.opcode)
      8'(OP_NH_WRITE): begin
        addr.array = ARR_NH;
        data       = WORD_DATA_W'(cmd_q.data[NH_DATA_W-1:0]);
      end
      8'(OP_GROUP_WRITE): begin
        addr.array = ARR_GROUP;
        data       = WORD_DATA_W'(cmd_q.data[GROUPE_DATA_W-1:0]);
      end
      default: begin
        addr.array = ARR_BUCKET;
        data       = WORD_DATA_W'(cmd_q.data[BUCKETE_DATA_W-1:0]);
      end
    endcase
    shared_op = make_op(seq_q, WQ_LIVE, addr, '1, data);
  end

  // ===========================================================================
  // Read port
  // ===========================================================================

  // The push engine has priority on the shared port. Responses return in
  // order, and the owner bit of the tag routes each to its consumer.
  localparam int unsigned PUSH_TAG_W = 1 + LEVEL_W + WORD_IDX_W;
  localparam int unsigned RD_TAG_W = 1 + PUSH_TAG_W;

  logic                        read_valid;
  hf_rd_req_t                  read_req;
  logic                        read_ready;
  logic                        main_read_valid;
  hf_rd_req_t                  main_read_req;
  logic                        main_ready;
  logic                        rsp_any;
  logic                        rsp_valid;
  hf_rd_rsp_t                  rsp;
  logic       [  RD_TAG_W-1:0] rsp_tag;
  logic                        rsp_pop;
  logic                        read_idle;
  logic                        push_rd_valid;
  hf_rd_req_t                  push_rd_req;
  logic       [PUSH_TAG_W-1:0] push_rd_tag;
  logic                        push_rsp_pop;

  assign read_valid = push_rd_valid || main_read_valid;
  assign read_req   = push_rd_valid ? push_rd_req : main_read_req;
  assign main_ready = read_ready && !push_rd_valid;
  assign rsp_valid  = rsp_any && !rsp_tag[RD_TAG_W-1];

  hf_planner_read #(
      .DEPTH(8),
      .RD_TAG_W(RD_TAG_W)
  ) u_read (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (read_valid),
      .req_i         (read_req),
      .req_tag_i     ({push_rd_valid, push_rd_valid ? push_rd_tag : PUSH_TAG_W'(0)}),
      .req_ready_o   (read_ready),
      .rsp_valid_o   (rsp_any),
      .rsp_o         (rsp),
      .rsp_tag_o     (rsp_tag),
      .rsp_pop_i     (rsp_pop || push_rsp_pop),
      .idle_o        (read_idle),
      .rd_valid_o    (rd_valid_o),
      .rd_req_o      (rd_req_o),
      .rd_gnt_i      (rd_gnt_i),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .root_hdr_i    (root_hdr_i),
      .hz_req_o      (hz_req_o),
      .hz_hit_i      (hz_hit_i)
  );

  // ===========================================================================
  // Walk and range state
  // ===========================================================================

  logic       [LEVEL_W-1:0] target_q;
  logic       [ ELEN_W-1:0] level_length_q;
  logic       [       63:0] prefix_q;
  hf_header_t               new_header_q;
  logic                     repl_own_q;
  logic       [ ELEN_W-1:0] repl_length_q;
  logic                     scan_q;
  logic       [LEVEL_W-1:0] walk_level_q;
  logic       [CHUNK_W-1:0] chunk_q;
  logic       [  IDX_W-1:0] range_base_q;
  logic       [WORDS_W-1:0] range_words_q;
  logic       [  LANES-1:0] range_lanes_q;
  logic       [WORDS_W-1:0] issue_count_q;
  logic       [WORDS_W-1:0] eval_count_q;
  logic                     seed_room;
  logic                     issue_stop_q;
  logic                     held_q;
  logic                     shorter_q;
  logic                     change_q;
  logic                     ecc_q;
  hf_status_e               status_q;
  logic       [       31:0] data_q;

  // Single reads of the walk, root, split header and readback
  logic                     one_valid_q;
  hf_rd_req_t               one_req_q;
  logic                     one_now;
  hf_rd_req_t               one_now_req;

  // Range reads, one per cycle
  logic                     range_issue;
  hf_rd_req_t               range_req;
  logic       [  IDX_W-1:0] issue_index;
  logic       [  IDX_W-1:0] eval_index;
  hf_rd_req_t               eval_addr;

  assign issue_index = range_base_q + IDX_W'(issue_count_q << LANE_W);
  assign eval_index = range_base_q + IDX_W'(eval_count_q << LANE_W);
  assign range_req = entry_addr(target_q, cmd_q.tbl, chunk_q, issue_index);
  assign eval_addr = entry_addr(target_q, cmd_q.tbl, chunk_q, eval_index);
  assign range_issue = (state_q inside {S_RANGE_ONE, S_CHECK, S_WRITE}) && !issue_stop_q &&
      (issue_count_q < range_words_q) && seed_room;
  assign main_read_valid = one_valid_q || one_now || range_issue;
  assign main_read_req = one_valid_q ? one_req_q : one_now ? one_now_req : range_req;

  // Entry rules on the word at the head of the response stream
  hf_word_t             rsp_word;
  hf_word_t             eval_word;
  logic     [LANES-1:0] eval_write_lanes;
  logic     [LANES-1:0] eval_header_lanes;
  logic                 eval_held;
  logic                 eval_shorter;

  assign rsp_word = hf_word_t'(rsp.data);

  hf_planner_eval u_eval (
      .word_i        (rsp_word),
      .lanes_i       (range_lanes_q),
      .add_i         (is_add && !scan_q),
      .delete_i      (is_delete && !scan_q),
      .modify_i      (is_modify && !scan_q),
      .scan_i        (scan_q),
      .length_i      (level_length_q),
      .nh_i          (cmd_q.nh),
      .repl_own_i    (repl_own_q),
      .repl_length_i (repl_length_q),
      .word_o        (eval_word),
      .write_lanes_o (eval_write_lanes),
      .header_lanes_o(eval_header_lanes),
      .held_o        (eval_held),
      .shorter_o     (eval_shorter)
  );

  // ===========================================================================
  // Operation emitter
  // ===========================================================================

  // One entry or single op plus up to four child header rewrites, pushed one
  // per cycle in that order.
  logic                                  emit_op_valid_q;
  hf_wq_op_t                             emit_op_q;
  logic      [WQ_IDX_W-1:0]              emit_op_queue_q;
  logic      [   LANES-1:0]              emit_hdr_pend_q;
  logic      [   LANES-1:0][CHUNK_W-1:0] emit_hdr_chunk_q;
  logic      [ LEVEL_W-1:0]              emit_hdr_level_q;
  logic                                  emit_load;
  logic                                  emit_load_op;
  hf_wq_op_t                             emit_load_op_data;
  logic      [WQ_IDX_W-1:0]              emit_load_queue;
  logic      [   LANES-1:0]              emit_load_hdr;
  logic      [   LANES-1:0][CHUNK_W-1:0] emit_load_chunk;
  logic      [ LEVEL_W-1:0]              emit_load_level;
  logic                                  push_valid;
  hf_wq_op_t                             push_op;
  logic      [WQ_IDX_W-1:0]              push_queue;
  logic                                  push_fire;
  logic      [   LANES-1:0]              hdr_first;
  logic                                  emit_free;
  logic                                  emit_idle;

  assign hdr_first = emit_hdr_pend_q & ~(emit_hdr_pend_q - 1'b1);

  hf_rd_req_t                hdr_addr;
  logic       [  LANE_W-1:0] hdr_lane;
  logic       [   IDX_W-1:0] emit_hdr_index_q;
  logic       [   IDX_W-1:0] emit_load_index;
  logic                      seed_push;
  logic       [   IDX_W-1:0] seed_index;
  logic       [ CHUNK_W-1:0] seed_chunk;
  logic       [         5:0] seed_free;
  logic                      engine_op_valid;
  hf_wq_op_t                 engine_op;
  logic       [WQ_IDX_W-1:0] engine_op_queue;
  logic                      engine_op_ready;

  always_comb begin
    hdr_addr = header_addr(emit_hdr_level_q, emit_hdr_chunk_q[0]);
    hdr_lane = '0;
    for (int lane = LANES - 1; lane > 0; lane--) begin
      if (hdr_first[lane]) begin
        hdr_addr = header_addr(emit_hdr_level_q, emit_hdr_chunk_q[lane]);
        hdr_lane = LANE_W'(lane);
      end
    end
  end

  assign seed_chunk = emit_hdr_chunk_q[hdr_lane];

  always_comb begin
    push_valid = emit_op_valid_q || (emit_hdr_pend_q != '0);
    push_op    = emit_op_q;
    push_queue = emit_op_queue_q;
    if (!emit_op_valid_q) begin
      push_op    = make_op(seq_q, WQ_LIVE, hdr_addr, '1, WORD_DATA_W'(new_header_q));
      push_queue = WQ_IDX_W'(emit_hdr_level_q);
    end
  end

  // A child header write also hands its chunk to the push engine
  assign push_fire = push_valid && !wq_full_i[push_queue] && (emit_op_valid_q || (seed_free != '0));
  assign seed_push = push_fire && !emit_op_valid_q;
  assign seed_index = emit_hdr_index_q | IDX_W'(hdr_lane);
  assign engine_op_ready = !push_fire && !wq_full_i[engine_op_queue];
  assign wq_op_o = push_fire ? push_op : engine_op;

  always_comb begin
    wq_push_o = '0;
    if (push_fire) begin
      wq_push_o[push_queue] = 1'b1;
    end else if (engine_op_valid && engine_op_ready) begin
      wq_push_o[engine_op_queue] = 1'b1;
    end
  end

  // The emitter takes a new load once its last pending op leaves
  assign emit_idle = !push_valid;
  assign emit_free = !push_valid ||
      (push_fire && (emit_op_valid_q ? (emit_hdr_pend_q == '0) : (hdr_first == emit_hdr_pend_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_op_valid_q  <= 1'b0;
      emit_op_q        <= '0;
      emit_op_queue_q  <= '0;
      emit_hdr_pend_q  <= '0;
      emit_hdr_chunk_q <= '0;
      emit_hdr_level_q <= '0;
      emit_hdr_index_q <= '0;
    end else if (emit_load) begin
      emit_hdr_index_q <= emit_load_index;
      emit_op_valid_q  <= emit_load_op;
      emit_op_q        <= emit_load_op_data;
      emit_op_queue_q  <= emit_load_queue;
      emit_hdr_pend_q  <= emit_load_hdr;
      emit_hdr_chunk_q <= emit_load_chunk;
      emit_hdr_level_q <= emit_load_level;
    end else if (push_fire) begin
      if (emit_op_valid_q) begin
        emit_op_valid_q <= 1'b0;
      end else begin
        emit_hdr_pend_q <= emit_hdr_pend_q & ~hdr_first;
      end
    end
  end

  // ===========================================================================
  // Split state
  // ===========================================================================

  logic       [   LEVEL_W-1:0]              leaf_level_q;
  hf_entry_t                                leaf_entry_q;
  hf_rd_req_t                               leaf_addr_q;
  logic       [    LANE_W-1:0]              leaf_lane_q;
  hf_header_t                               split_header_q;
  logic       [NUM_LEVELS-1:0]              split_need;
  logic       [NUM_LEVELS-1:0]              pop_pend_q;
  logic       [NUM_LEVELS-1:0]              pop_err_q;
  logic       [NUM_LEVELS-1:0][CHUNK_W-1:0] new_id_q;
  logic       [   LEVEL_W-1:0]              emit_level_q;
  logic       [   WORDS_W-1:0]              emit_step_q;
  logic                                     pool_short;
  hf_meta_t                                 split_data     [NUM_LEVELS];
  logic                                     pool_dead;

  always_comb begin
    split_need = '0;
    pool_short = 1'b0;
    pool_dead  = 1'b0;
    for (int level = 1; level < NUM_LEVELS; level++) begin
      if ((LEVEL_W'(level) > leaf_level_q) && (LEVEL_W'(level) <= target_q)) begin
        split_need[level] = 1'b1;
        if (pool_free_i[level] == '0) begin
          pool_short = 1'b1;
          if (pool_reclaiming_i[level] == '0) begin
            pool_dead = 1'b1;
          end
        end
      end
    end
  end

  // New chunk words: one pivot above the target, the prefix's entries at it
  hf_wq_op_t                split_op;
  logic      [WQ_IDX_W-1:0] split_queue;
  logic                     split_last;

  always_comb begin
    hf_word_t                word;
    hf_entry_t               own;
    logic      [  IDX_W-1:0] index;
    logic      [LEVEL_W-1:0] next_level;
    own.child     = 1'b0;
    own.inherited = 1'b0;
    own.length    = level_length_q;
    own.payload   = cmd_q.nh;
    word          = CLEAN_WORD;
    index         = '0;
    next_level    = emit_level_q + 1'b1;
    split_queue   = WQ_IDX_W'(emit_level_q);
    split_last    = 1'b0;
    if (emit_step_q == '0) begin
      split_op = make_op(
        seq_q,
        WQ_FRESH,
        header_addr(
          emit_level_q, new_id_q[emit_level_q]
        ),
        '1,
        WORD_DATA_W'(split_header_q)
      );
    end else if (emit_level_q != target_q) begin
      index = key_index(prefix_q, emit_level_q);
      word[index[LANE_W-1:0]] = '{
          child: 1'b1,
          inherited: 1'b1,
          length: '0,
          payload: new_id_q[next_level]
      };
      split_op = make_op(
        seq_q,
        WQ_FRESH,
        entry_addr(
          emit_level_q, cmd_q.tbl, new_id_q[emit_level_q], index
        ),
        '1,
        WORD_DATA_W'(word)
      );
    end else begin
      index = range_base_q + IDX_W'((emit_step_q - 1'b1) << LANE_W);
      for (int lane = 0; lane < LANES; lane++) begin
        if (range_lanes_q[lane]) begin
          word[lane] = own;
        end
      end
      split_op = make_op(
        seq_q,
        WQ_FRESH,
        entry_addr(
          emit_level_q, cmd_q.tbl, new_id_q[emit_level_q], index
        ),
        '1,
        WORD_DATA_W'(word)
      );
      split_last = (emit_step_q == range_words_q);
    end
  end

  // Leaf rewritten as a pivot to the first new chunk
  hf_wq_op_t link_op;

  always_comb begin
    hf_word_t  word;
    hf_entry_t pivot;
    pivot.child = 1'b1;
    pivot.inherited = leaf_entry_q.inherited;
    pivot.length = leaf_entry_q.length;
    pivot.payload = new_id_q[leaf_level_q+1'b1];
    word = '0;
    word[leaf_lane_q] = pivot;
    link_op = make_op(seq_q, WQ_LIVE, leaf_addr_q, LANES'(1) << leaf_lane_q, WORD_DATA_W'(word));
  end

  // Metadata of the new chunks
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic     [     IDX_W-1:0] index;
      logic     [WORD_IDX_W-1:0] word_index;
      logic     [          63:0] path;
      hf_meta_t                  meta;
      index          = key_index(prefix_q, LEVEL_W'(level));
      word_index     = index[LANE_W+:WORD_IDX_W];
      path           = prefix_q & ~(64'hffff_ffff_ffff_ffff >> level_base(LEVEL_W'(level)));
      meta           = '0;
      meta.allocated = 1'b1;
      meta.tbl       = cmd_q.tbl;
      meta.path      = path[63-:PATH_W];
      meta.header    = split_header_q;
      if (LEVEL_W'(level) == target_q) begin
        meta.owns = CNT_W'(1) << (STRIDE - int'(level_length_q));
        for (int word = 0; word < CHUNK_WORDS; word++) begin
          meta.dirty_mask[word] = (WORDS_W'(word) >= WORDS_W'(range_base_q >> LANE_W)) &&
              (WORDS_W'(word) < WORDS_W'(range_base_q >> LANE_W) + range_words_q);
        end
      end else begin
        meta.pivots                   = CNT_W'(1);
        meta.inherit_mask[word_index] = 1'b1;
        meta.dirty_mask[word_index]   = 1'b1;
      end
      split_data[level] = meta;
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Walk record
  // ===========================================================================

  // Words and chunks met on the walk, for the split link and collapse
  hf_word_t [NUM_LEVELS-1:0]              walk_word_q;
  logic     [NUM_LEVELS-1:0][CHUNK_W-1:0] walk_chunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_word_q  <= '0;
      walk_chunk_q <= '0;
    end else if (state_q == S_WALK && rsp_valid) begin
      walk_word_q[walk_level_q]  <= rsp_word;
      walk_chunk_q[walk_level_q] <= chunk_q;
    end
  end

  function automatic logic [CNT_W-1:0] count_owns(hf_word_t word);
    logic [CNT_W-1:0] count;
    count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count = count + CNT_W'(!word[lane].child && !word[lane].inherited);
    end
    return count;
  endfunction

  function automatic logic inherit_word(hf_word_t word);
    logic any;
    any = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      any = any | (word[lane].child && word[lane].inherited);
    end
    return any;
  endfunction

  function automatic logic [63:0] chunk_path(logic [63:0] prefix, logic [LEVEL_W-1:0] level);
    return prefix & ~(64'hffff_ffff_ffff_ffff >> level_base(level));
  endfunction

  // ===========================================================================
  // Metadata read-modify-write
  // ===========================================================================

  // One record read at a time; the answer comes two cycles after the read
  logic     [NUM_LEVELS-1:0] main_mrd;
  logic     [   CHUNK_W-1:0] main_mrd_id;
  logic     [   LEVEL_W-1:0] mrd_level_d;
  logic     [   LEVEL_W-1:0] mrd_level_q;
  logic     [           1:0] mrd_stage_q;
  hf_meta_t                  rec_q;
  logic                      rec_bad_q;
  logic                      rec_ready_q;
  logic                      rec_want_q;
  logic                      rec_want_d;
  hf_meta_t                  rec_d;

  // Record writes of the planner itself
  logic                      mwr_d;
  logic     [   LEVEL_W-1:0] mwr_level_d;
  logic     [   CHUNK_W-1:0] mwr_id_d;
  hf_meta_t                  mwr_data_d;
  logic                      mwr_q;
  logic     [   LEVEL_W-1:0] mwr_level_q;
  logic     [   CHUNK_W-1:0] mwr_id_q;
  hf_meta_t                  mwr_data_q;
  logic     [NUM_LEVELS-1:0] split_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrd_level_q <= '0;
      mrd_stage_q <= '0;
      rec_q       <= '0;
      rec_bad_q   <= 1'b0;
      rec_ready_q <= 1'b0;
      rec_want_q  <= 1'b0;
      mwr_q       <= 1'b0;
      mwr_level_q <= '0;
      mwr_id_q    <= '0;
      mwr_data_q  <= '0;
    end else begin
      mrd_stage_q <= {mrd_stage_q[0], (main_mrd != '0)};
      rec_want_q  <= rec_want_d;
      rec_q       <= rec_d;
      if (main_mrd != '0) begin
        mrd_level_q <= mrd_level_d;
        rec_ready_q <= 1'b0;
      end else if (mrd_stage_q[1]) begin
        rec_q       <= meta_rd_data_i[mrd_level_q];
        rec_bad_q   <= meta_rd_double_i[mrd_level_q];
        rec_ready_q <= 1'b1;
      end
      mwr_q       <= mwr_d;
      mwr_level_q <= mwr_level_d;
      mwr_id_q    <= mwr_id_d;
      mwr_data_q  <= mwr_data_d;
    end
  end

  // Record of the range chunk after one evaluated word
  hf_meta_t range_rec;

  always_comb begin
    logic [WORD_IDX_W-1:0] word;
    word                         = eval_index[LANE_W+:WORD_IDX_W];
    range_rec                    = rec_q;
    range_rec.owns               = rec_q.owns + count_owns(eval_word) - count_owns(rsp_word);
    range_rec.inherit_mask[word] = inherit_word(eval_word);
    range_rec.dirty_mask[word]   = 1'b1;
  end

  // Record of the split leaf's chunk once the leaf is a pivot
  hf_meta_t leaf_rec;

  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    logic [WORD_IDX_W-1:0] word;
    logic [IDX_W-1:0] index;
    hf_word_t linked;
    index                       = key_index(prefix_q, leaf_level_q);
    word                        = index[LANE_W+:WORD_IDX_W];
    linked                      = walk_word_q[leaf_level_q];
    linked[leaf_lane_q].child   = 1'b1;
    leaf_rec                    = rec_q;
    leaf_rec.pivots             = rec_q.pivots + 1'b1;
    leaf_rec.owns               = rec_q.owns - CNT_W'(!leaf_entry_q.inherited);
    leaf_rec.inherit_mask[word] = inherit_word(linked);
    leaf_rec.dirty_mask[word]   = 1'b1;
  end
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Collapse
  // ===========================================================================

  localparam int unsigned RECLAIM_SLOTS = 8;

  logic       [   LEVEL_W-1:0] col_level_q;
  logic       [   LEVEL_W-1:0] col_level_d;
  logic       [   CHUNK_W-1:0] col_chunk_q;
  logic       [   CHUNK_W-1:0] col_chunk_d;
  hf_header_t                  col_header_q;
  hf_header_t                  col_header_d;
  logic       [   LEVEL_W-1:0] parent_level;
  logic                        col_own;
  hf_entry_t                   col_leaf;
  hf_wq_op_t                   unlink_op;
  hf_meta_t                    parent_rec;
  logic       [NUM_LEVELS-1:0] reclaim_d;
  logic       [NUM_LEVELS-1:0] reclaim_q;

  // The parent entry takes the chunk's header route: its own when the route
  // lies within the parent's level, else the parent's inherited header.
  always_comb begin
    logic [IDX_W-1:0] index;
    logic [WORD_IDX_W-1:0] word;
    hf_word_t data;
    hf_word_t after;
    parent_level = col_level_q - 1'b1;
    index = key_index(prefix_q, parent_level);
    word = index[LANE_W+:WORD_IDX_W];
    col_own = col_header_q.valid && (col_header_q.length > level_base(parent_level));
    col_leaf.child = 1'b0;
    col_leaf.inherited = !col_own;
    col_leaf.length = col_own ? ELEN_W'(col_header_q.length - level_base(parent_level)) : '0;
    col_leaf.payload = col_own ? col_header_q.nh : '0;
    data = '0;
    data[index[LANE_W-1:0]] = col_leaf;
    unlink_op = make_op(
      seq_q,
      WQ_LIVE,
      entry_addr(
        parent_level, cmd_q.tbl, walk_chunk_q[parent_level], index
      ),
      LANES'(1) << index[LANE_W-1:0],
      WORD_DATA_W'(data)
    );
    after = walk_word_q[parent_level];
    after[index[LANE_W-1:0]] = col_leaf;
    parent_rec = rec_q;
    parent_rec.pivots = rec_q.pivots - 1'b1;
    parent_rec.owns = rec_q.owns + CNT_W'(col_own);
    parent_rec.inherit_mask[word] = inherit_word(after);
    parent_rec.dirty_mask[word] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_level_q  <= '0;
      col_chunk_q  <= '0;
      col_header_q <= '0;
      reclaim_q    <= '0;
    end else begin
      col_level_q  <= col_level_d;
      col_chunk_q  <= col_chunk_d;
      col_header_q <= col_header_d;
      reclaim_q    <= reclaim_d;
    end
  end

  assign reclaim_o = reclaim_q;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      reclaim_id_o[level]  = col_chunk_q;
      reclaim_seq_o[level] = seq_q;
    end
  end

  // ===========================================================================
  // Header push engine
  // ===========================================================================

  logic                         rebuild_pend_q;
  logic                         rebuild_pend_d;
  logic        [   LEVEL_W-1:0] rebuild_level_q;
  logic        [   LEVEL_W-1:0] rebuild_level_d;
  logic        [   CHUNK_W-1:0] rebuild_chunk_q;
  logic        [   CHUNK_W-1:0] rebuild_chunk_d;
  logic                         rebuild_fire;
  logic        [NUM_LEVELS-1:0] engine_mrd;
  logic        [   CHUNK_W-1:0] engine_mrd_id    [NUM_LEVELS];
  logic        [NUM_LEVELS-1:0] engine_mwr;
  logic        [   CHUNK_W-1:0] engine_mwr_id    [NUM_LEVELS];
  hf_meta_t                     engine_mwr_data  [NUM_LEVELS];
  hf_err_rpt_t                  engine_err;
  logic                         engine_err_ready;
  logic                         engine_idle;
  logic                         engine_rsp_valid;

  assign engine_rsp_valid = rsp_any && rsp_tag[RD_TAG_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_pend_q  <= 1'b0;
      rebuild_level_q <= '0;
      rebuild_chunk_q <= '0;
    end else begin
      rebuild_pend_q  <= rebuild_pend_d;
      rebuild_level_q <= rebuild_level_d;
      rebuild_chunk_q <= rebuild_chunk_d;
    end
  end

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
      .rebuild_valid_i (rebuild_fire),
      .rebuild_level_i (rebuild_level_q),
      .rebuild_chunk_i (rebuild_chunk_q),
      .rebuild_path_i  (chunk_path(prefix_q, rebuild_level_q)),
      .rd_valid_o      (push_rd_valid),
      .rd_req_o        (push_rd_req),
      .rd_tag_o        (push_rd_tag),
      .rd_ready_i      (read_ready),
      .rsp_valid_i     (engine_rsp_valid),
      .rsp_i           (rsp),
      .rsp_tag_i       (rsp_tag[PUSH_TAG_W-1:0]),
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

  // Within one command the engine works below the range level and the
  // planner at or above it, so their record ports never meet on a level.
  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      meta_rd_req_o[level] = main_mrd[level] || engine_mrd[level];
      meta_rd_id_o[level] = main_mrd[level] ? main_mrd_id : engine_mrd_id[level];
      meta_wr_o[level]      = split_wr_q[level] || engine_mwr[level] ||
          (mwr_q && (mwr_level_q == LEVEL_W'(level)));
      meta_wr_id_o[level] = new_id_q[level];
      meta_wr_data_o[level] = split_data[level];
      if (engine_mwr[level]) begin
        meta_wr_id_o[level]   = engine_mwr_id[level];
        meta_wr_data_o[level] = engine_mwr_data[level];
      end else if (mwr_q && (mwr_level_q == LEVEL_W'(level))) begin
        meta_wr_id_o[level]   = mwr_id_q;
        meta_wr_data_o[level] = mwr_data_q;
      end
      alloc_push_id_o[level] = new_id_q[level];
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  logic                         commit_d;
  logic                         abort_d;
  logic                         seq_commit_q;
  logic                         seq_abort_q;
  logic        [NUM_LEVELS-1:0] pop_req_d;
  logic        [NUM_LEVELS-1:0] push_back_d;
  logic        [NUM_LEVELS-1:0] meta_wr_d;
  logic                         err_d;
  hf_err_rpt_t                  err_q;
  logic        [           1:0] barrier_wait_q;

  // Working registers
  logic                         one_valid_d;
  hf_rd_req_t                   one_req_d;
  logic        [   LEVEL_W-1:0] walk_level_d;
  logic        [   CHUNK_W-1:0] chunk_d;
  logic        [   WORDS_W-1:0] issue_count_d;
  logic        [   WORDS_W-1:0] eval_count_d;
  logic                         issue_stop_d;
  logic                         held_d;
  logic                         shorter_d;
  logic                         change_d;
  logic                         ecc_d;
  hf_status_e                   status_d;
  logic        [          31:0] data_d;
  logic                         scan_d;
  logic        [   LEVEL_W-1:0] leaf_level_d;
  hf_entry_t                    leaf_entry_d;
  hf_rd_req_t                   leaf_addr_d;
  logic        [    LANE_W-1:0] leaf_lane_d;
  hf_header_t                   split_header_d;
  logic        [   LEVEL_W-1:0] emit_level_d;
  logic        [   WORDS_W-1:0] emit_step_d;

  state_e                       meta_after;
  assign meta_after = rec_want_q ? S_META_WB : S_END;
  assign seed_room = !(state_q inside {S_RANGE_ONE, S_WRITE}) ||
      (32'(seed_free) >= LANES * (32'(issue_count_q - eval_count_q) + 2));

  // Range finished when every issued read has been answered
  logic range_drained;
  assign range_drained = (eval_count_q == issue_count_q) && !range_issue && !one_valid_q;

  // Failure and range start requests from the state machine
  logic                     fail_req;
  hf_status_e               fail_status;
  logic                     start_req;
  logic       [CHUNK_W-1:0] start_chunk;
  logic                     start_single;

  always_comb begin
    hf_entry_t walk_entry;
    logic [IDX_W-1:0] walk_index;
    hf_header_t rsp_header;

    state_d           = state_q;
    one_valid_d       = one_valid_q && !main_ready;
    one_req_d         = one_req_q;
    walk_level_d      = walk_level_q;
    chunk_d           = chunk_q;
    issue_count_d     = issue_count_q;
    eval_count_d      = eval_count_q;
    issue_stop_d      = issue_stop_q;
    held_d            = held_q;
    shorter_d         = shorter_q;
    change_d          = change_q;
    ecc_d             = ecc_q;
    status_d          = status_q;
    data_d            = data_q;
    scan_d            = scan_q;
    leaf_level_d      = leaf_level_q;
    leaf_entry_d      = leaf_entry_q;
    leaf_addr_d       = leaf_addr_q;
    leaf_lane_d       = leaf_lane_q;
    split_header_d    = split_header_q;
    emit_level_d      = emit_level_q;
    emit_step_d       = emit_step_q;
    commit_d          = 1'b0;
    abort_d           = 1'b0;
    pop_req_d         = '0;
    push_back_d       = '0;
    meta_wr_d         = '0;
    err_d             = 1'b0;
    rsp_pop           = 1'b0;
    end_fire          = 1'b0;
    emit_load         = 1'b0;
    emit_load_op      = 1'b0;
    emit_load_op_data = '0;
    emit_load_queue   = '0;
    emit_load_hdr     = '0;
    emit_load_chunk   = '0;
    emit_load_level   = '0;
    emit_load_index   = '0;
    one_now           = 1'b0;
    one_now_req       = '0;
    fail_req          = 1'b0;
    fail_status       = ST_OK;
    start_req         = 1'b0;
    start_chunk       = '0;
    start_single      = 1'b0;
    main_mrd          = '0;
    main_mrd_id       = '0;
    mrd_level_d       = mrd_level_q;
    rec_want_d        = rec_want_q;
    rec_d             = rec_q;
    mwr_d             = 1'b0;
    mwr_level_d       = '0;
    mwr_id_d          = '0;
    mwr_data_d        = '0;
    col_level_d       = col_level_q;
    col_chunk_d       = col_chunk_q;
    col_header_d      = col_header_q;
    reclaim_d         = '0;
    rebuild_pend_d    = rebuild_pend_q;
    rebuild_level_d   = rebuild_level_q;
    rebuild_chunk_d   = rebuild_chunk_q;
    rebuild_fire      = 1'b0;

    walk_index        = key_index(prefix_q, walk_level_q);
    walk_entry        = rsp_word[walk_index[LANE_W-1:0]];
    rsp_header        = hf_header_t'(rsp.data[HDR_DATA_W-1:0]);

    unique case (state_q)
      S_IDLE: begin
        if (take) begin
          state_d    = S_DECODE;
          rec_want_d = 1'b0;
          status_d   = ST_OK;
          data_d   = '0;
          scan_d   = 1'b0;
        end
      end

      S_DECODE: begin
        walk_level_d = '0;
        if (bad_opcode) begin
          fail_req = 1'b1;
          fail_status = ST_BAD_OPCODE;
        end else if (bad_arg) begin
          fail_req = 1'b1;
          fail_status = ST_BAD_ARG;
        end else if (opcode inside {OP_NH_WRITE, OP_GROUP_WRITE, OP_BUCKET_WRITE}) begin
          commit_d          = 1'b1;
          emit_load         = 1'b1;
          emit_load_op      = 1'b1;
          emit_load_op_data = shared_op;
          emit_load_queue   = WQ_IDX_W'(WQ_SHARED);
          state_d           = S_END;
        end else if (opcode == OP_READBACK) begin
          one_now     = 1'b1;
          one_now_req = rb_addr;
          state_d     = S_READBACK;
        end else if (opcode == OP_BARRIER) begin
          state_d = S_BARRIER;
        end else if (length == '0) begin
          one_now           = 1'b1;
          one_now_req       = '0;
          one_now_req.array = ARR_HDR_ROOT;
          one_now_req.row   = ROW_W'(cmd_q.tbl);
          state_d           = S_ROOT;
        end else if (target == '0) begin
          start_req    = 1'b1;
          start_chunk  = '0;
          start_single = (range_words == WORDS_W'(1));
        end else begin
          one_now     = 1'b1;
          one_now_req = entry_addr('0, cmd_q.tbl, '0, key_index(prefix_masked, '0));
          state_d     = S_WALK;
        end
      end

      // Follow pivots down to the target level
      S_WALK: begin
        if (rsp_valid) begin
          rsp_pop = 1'b1;
          if (rsp.double) begin
            fail_req = 1'b1;
            fail_status = ST_ECC_ERROR;
          end else if (walk_entry.child) begin
            if (walk_level_q + 1'b1 == target_q) begin
              start_req    = 1'b1;
              start_chunk  = walk_entry.payload;
              start_single = (range_words_q == WORDS_W'(1));
              if (is_add || is_delete) begin
                main_mrd[target_q] = 1'b1;
                main_mrd_id        = walk_entry.payload;
                mrd_level_d        = target_q;
                rec_want_d         = 1'b1;
              end
            end else begin
              walk_level_d = walk_level_q + 1'b1;
              chunk_d = walk_entry.payload;
              one_now = 1'b1;
              one_now_req = entry_addr(
                walk_level_q + 1'b1,
                cmd_q.tbl,
                walk_entry.payload,
                key_index(
                  prefix_q, walk_level_q + 1'b1)
              );
            end
          end else if (is_add) begin
            leaf_level_d          = walk_level_q;
            leaf_entry_d          = walk_entry;
            leaf_addr_d           = entry_addr(walk_level_q, cmd_q.tbl, chunk_q, walk_index);
            leaf_lane_d           = walk_index[LANE_W-1:0];
            split_header_d.valid  = 1'b1;
            split_header_d.length = level_base(walk_level_q) + PLEN_W'(walk_entry.length);
            split_header_d.nh     = walk_entry.payload;
            if (walk_level_q != '0) begin
              main_mrd[walk_level_q] = 1'b1;
              main_mrd_id            = chunk_q;
              mrd_level_d            = walk_level_q;
            end
            if (walk_entry.inherited) begin
              one_now = 1'b1;
              if (walk_level_q == '0) begin
                one_now_req       = '0;
                one_now_req.array = ARR_HDR_ROOT;
                one_now_req.row   = ROW_W'(cmd_q.tbl);
              end else begin
                one_now_req = header_addr(walk_level_q, chunk_q);
              end
              state_d = S_SPLIT_HDR;
            end else begin
              state_d = S_POOL;
            end
          end else begin
            fail_req = 1'b1;
            fail_status = ST_NOT_FOUND;
          end
        end
      end

      // Single-word range: decide and emit from the same read
      S_RANGE_ONE: begin
        if (rsp_valid) begin
          rsp_pop      = 1'b1;
          eval_count_d = eval_count_q + 1'b1;
          if (rsp.double) begin
            fail_req = 1'b1;
            fail_status = ST_ECC_ERROR;
          end else if (is_add && eval_held) begin
            fail_req = 1'b1;
            fail_status = ST_EXISTS;
          end else if (!is_add && !eval_held && eval_shorter) begin
            fail_req = 1'b1;
            fail_status = ST_NOT_FOUND;
          end else begin
            commit_d = 1'b1;
            emit_load = 1'b1;
            emit_load_op = (eval_write_lanes != '0);
            emit_load_op_data =
                make_op(seq_q, WQ_LIVE, eval_addr, eval_write_lanes, WORD_DATA_W'(eval_word));
            emit_load_queue = WQ_IDX_W'(target_q);
            emit_load_hdr = eval_header_lanes;
            for (int lane = 0; lane < LANES; lane++) begin
              emit_load_chunk[lane] = eval_word[lane].payload;
            end
            emit_load_level = target_q + 1'b1;
            emit_load_index = eval_index;
            state_d         = meta_after;
            if (eval_write_lanes != '0) begin
              rec_d = range_rec;
            end
          end
        end
      end

      // Check pass over a multi-word range
      S_CHECK: begin
        if (rsp_valid) begin
          rsp_pop      = 1'b1;
          eval_count_d = eval_count_q + 1'b1;
          if (rsp.double) begin
            ecc_d        = 1'b1;
            issue_stop_d = 1'b1;
          end
          held_d    = held_q | eval_held;
          shorter_d = shorter_q | eval_shorter;
          change_d  = change_q | (eval_write_lanes != '0) | (eval_header_lanes != '0);
        end else if (range_drained && (issue_stop_q || (issue_count_q == range_words_q))) begin
          if (ecc_q) begin
            fail_req = 1'b1;
            fail_status = ST_ECC_ERROR;
          end else if (is_add && held_q) begin
            fail_req = 1'b1;
            fail_status = ST_EXISTS;
          end else if (!is_add && !held_q && shorter_q) begin
            fail_req = 1'b1;
            fail_status = ST_NOT_FOUND;
          end else begin
            commit_d = 1'b1;
            if (change_q) begin
              issue_count_d = '0;
              eval_count_d  = '0;
              state_d       = S_WRITE;
            end else begin
              state_d = S_END;
            end
          end
        end
      end

      // Write pass, also the default-route scan; runs after commit
      S_WRITE: begin
        if (rsp_valid && emit_free) begin
          rsp_pop      = 1'b1;
          eval_count_d = eval_count_q + 1'b1;
          if (rsp.double) begin
            err_d = 1'b1;
          end else begin
            emit_load = 1'b1;
            emit_load_op = (eval_write_lanes != '0);
            emit_load_op_data =
                make_op(seq_q, WQ_LIVE, eval_addr, eval_write_lanes, WORD_DATA_W'(eval_word));
            emit_load_queue = WQ_IDX_W'(target_q);
            emit_load_hdr = eval_header_lanes;
            for (int lane = 0; lane < LANES; lane++) begin
              emit_load_chunk[lane] = eval_word[lane].payload;
            end
            emit_load_level = target_q + 1'b1;
            emit_load_index = eval_index;
            if (eval_write_lanes != '0) begin
              rec_d = range_rec;
            end
          end
          if (eval_count_q + 1'b1 == range_words_q) begin
            state_d = meta_after;
          end
        end
      end

      // Default route: the root header alone decides the status
      S_ROOT: begin
        if (rsp_valid && emit_free) begin
          rsp_pop = 1'b1;
          if (is_add && rsp_header.valid) begin
            fail_req = 1'b1;
            fail_status = ST_EXISTS;
          end else if (!is_add && !rsp_header.valid) begin
            fail_req = 1'b1;
            fail_status = ST_NOT_FOUND;
          end else begin
            commit_d = 1'b1;
            emit_load = 1'b1;
            emit_load_op = 1'b1;
            emit_load_op_data = make_op(
              seq_q,
              WQ_LIVE,
              '{array: ARR_HDR_ROOT, bank: '0, row: ROW_W'(cmd_q.tbl)},
              '1,
              WORD_DATA_W'(new_header_q)
            );
            emit_load_queue = '0;
            scan_d = 1'b1;
            chunk_d = '0;
            issue_count_d = '0;
            eval_count_d = '0;
            issue_stop_d = 1'b0;
            state_d = S_WRITE;
          end
        end
      end

      // Split: the inherited route of the leaf becomes the new headers
      S_SPLIT_HDR: begin
        if (rsp_valid) begin
          rsp_pop = 1'b1;
          if (rsp.double) begin
            fail_req = 1'b1;
            fail_status = ST_ECC_ERROR;
          end else begin
            split_header_d = rsp_header;
            state_d        = S_POOL;
          end
        end
      end

      // Hold while reclaiming chunks can still cover the split
      S_POOL: begin
        if (pool_dead) begin
          fail_req = 1'b1;
          fail_status = ST_NO_SPACE;
        end else if (!pool_short) begin
          pop_req_d = split_need;
          state_d   = S_POP;
        end
      end

      S_POP: begin
        if (pop_pend_q == '0) begin
          if (pop_err_q != '0) begin
            push_back_d = split_need & ~pop_err_q;
            fail_req = 1'b1;
            fail_status = ST_ECC_ERROR;
          end else begin
            commit_d  = 1'b1;
            meta_wr_d = split_need;
            if (leaf_level_q != '0) begin
              if (rec_bad_q) begin
                rebuild_pend_d  = 1'b1;
                rebuild_level_d = leaf_level_q;
                rebuild_chunk_d = walk_chunk_q[leaf_level_q];
              end else begin
                mwr_d       = 1'b1;
                mwr_level_d = leaf_level_q;
                mwr_id_d    = walk_chunk_q[leaf_level_q];
                mwr_data_d  = leaf_rec;
              end
            end
            emit_level_d = leaf_level_q + 1'b1;
            emit_step_d  = '0;
            state_d      = S_SPLIT_EMIT;
          end
        end
      end

      // Fresh chunks top down, then the link
      S_SPLIT_EMIT: begin
        if (emit_free) begin
          emit_load    = 1'b1;
          emit_load_op = 1'b1;
          if (emit_level_q > target_q) begin
            emit_load_op_data = link_op;
            emit_load_queue   = WQ_IDX_W'(leaf_level_q);
            state_d           = S_END;
          end else begin
            emit_load_op_data = split_op;
            emit_load_queue   = split_queue;
            if ((emit_level_q != target_q && emit_step_q == WORDS_W'(1)) || split_last) begin
              emit_level_d = emit_level_q + 1'b1;
              emit_step_d  = '0;
            end else begin
              emit_step_d = emit_step_q + 1'b1;
            end
          end
        end
      end

      S_READBACK: begin
        if (rsp_valid) begin
          rsp_pop = 1'b1;
          if (rsp.double) begin
            fail_req = 1'b1;
            fail_status = ST_ECC_ERROR;
          end else begin
            commit_d = 1'b1;
            state_d  = S_END;
            if (cmd_q.array < 6'(NUM_LEVELS)) begin
              data_d = 32'(rsp_word[rb_lane]);
            end else if (cmd_q.array < 6'(ARR_NH)) begin
              data_d = 32'(rsp.data[HDR_DATA_W-1:0]);
            end else if (cmd_q.array == 6'(ARR_NH)) begin
              data_d = 32'(rsp.data[NH_DATA_W-1:0]);
            end else if (cmd_q.array == 6'(ARR_GROUP)) begin
              data_d = 32'(rsp.data[GROUPE_DATA_W-1:0]);
            end else begin
              data_d = 32'(rsp.data[BUCKETE_DATA_W-1:0]);
            end
          end
        end
      end

      // Every earlier command completed, lookups drained, no reclaim pending
      S_BARRIER: begin
        if ((barrier_wait_q == '1) && (inflight_i == '0) && drained_i &&
            (pool_reclaiming_i == '0)) begin
          commit_d = 1'b1;
          state_d  = S_END;
        end
      end

      // Range chunk record; a delete that empties the chunk collapses it
      S_META_WB: begin
        if (rec_ready_q) begin
          state_d = S_END;
          if (rec_bad_q) begin
            rebuild_pend_d  = 1'b1;
            rebuild_level_d = target_q;
            rebuild_chunk_d = chunk_q;
          end else begin
            mwr_d       = 1'b1;
            mwr_level_d = target_q;
            mwr_id_d    = chunk_q;
            mwr_data_d  = rec_q;
            if (is_delete && (rec_q.owns == '0) && (rec_q.pivots == '0)) begin
              col_level_d  = target_q;
              col_chunk_d  = chunk_q;
              col_header_d = rec_q.header;
              state_d      = S_COLLAPSE;
            end
          end
        end
      end

      // Unlink once the allocator has a wait slot for the chunk
      S_COLLAPSE: begin
        if (emit_free && (pool_reclaiming_i[col_level_q] < 16'(RECLAIM_SLOTS - 1))) begin
          emit_load         = 1'b1;
          emit_load_op      = 1'b1;
          emit_load_op_data = unlink_op;
          emit_load_queue   = WQ_IDX_W'(parent_level);
          state_d           = S_RECLAIM;
        end
      end

      // The chunk goes to the allocator only after its unlink is queued
      S_RECLAIM: begin
        if (emit_idle) begin
          reclaim_d[col_level_q] = 1'b1;
          state_d = S_END;
          if (parent_level != '0) begin
            main_mrd[parent_level] = 1'b1;
            main_mrd_id            = walk_chunk_q[parent_level];
            mrd_level_d            = parent_level;
            state_d                = S_COL_META;
          end
        end
      end

      // Parent record, and the parent in turn when it is left empty
      S_COL_META: begin
        if (rec_ready_q && !reclaim_q[col_level_q]) begin
          state_d = S_END;
          if (rec_bad_q) begin
            rebuild_pend_d  = 1'b1;
            rebuild_level_d = parent_level;
            rebuild_chunk_d = walk_chunk_q[parent_level];
          end else begin
            mwr_d       = 1'b1;
            mwr_level_d = parent_level;
            mwr_id_d    = walk_chunk_q[parent_level];
            mwr_data_d  = parent_rec;
            if ((parent_rec.owns == '0) && (parent_rec.pivots == '0)) begin
              col_level_d  = parent_level;
              col_chunk_d  = walk_chunk_q[parent_level];
              col_header_d = parent_rec.header;
              state_d      = S_COLLAPSE;
            end
          end
        end
      end

      // Wait for the last push and the last response of the command
      S_END: begin
        if (rsp_valid) begin
          rsp_pop = 1'b1;
        end
        if (rebuild_pend_q && emit_idle) begin
          rebuild_fire   = 1'b1;
          rebuild_pend_d = 1'b0;
        end
        if (emit_free && !emit_load && !seed_push && read_idle && !one_valid_q && engine_idle &&
            !rebuild_pend_q && !mwr_q) begin
          end_fire = 1'b1;
          state_d  = S_IDLE;
        end
      end

      default: state_d = S_IDLE;
    endcase

    // Range reads taken by the port
    if (range_issue && main_ready && !one_valid_q && !one_now) begin
      issue_count_d = issue_count_d + 1'b1;
    end

    // A single read not taken at once is held until the port accepts it
    if (one_now && !main_ready) begin
      one_valid_d = 1'b1;
      one_req_d   = one_now_req;
    end

    // Fail the command: nothing of it was pushed, or the queues drop it
    if (fail_req) begin
      status_d = fail_status;
      abort_d  = 1'b1;
      state_d  = S_END;
    end

    // Start the range at the target level
    if (start_req) begin
      chunk_d       = start_chunk;
      issue_count_d = '0;
      eval_count_d  = '0;
      issue_stop_d  = 1'b0;
      held_d        = 1'b0;
      shorter_d     = 1'b0;
      change_d      = 1'b0;
      ecc_d         = 1'b0;
      state_d       = start_single ? S_RANGE_ONE : S_CHECK;
    end

  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= S_IDLE;
      one_valid_q    <= 1'b0;
      one_req_q      <= '0;
      walk_level_q   <= '0;
      chunk_q        <= '0;
      issue_count_q  <= '0;
      eval_count_q   <= '0;
      issue_stop_q   <= 1'b0;
      held_q         <= 1'b0;
      shorter_q      <= 1'b0;
      change_q       <= 1'b0;
      ecc_q          <= 1'b0;
      status_q       <= ST_OK;
      data_q         <= '0;
      scan_q         <= 1'b0;
      leaf_level_q   <= '0;
      leaf_entry_q   <= '0;
      leaf_addr_q    <= '0;
      leaf_lane_q    <= '0;
      split_header_q <= '0;
      emit_level_q   <= '0;
      emit_step_q    <= '0;
      seq_commit_q   <= 1'b0;
      seq_abort_q    <= 1'b0;
      cmd_end_q      <= 1'b0;
      barrier_wait_q <= '0;
    end else begin
      state_q        <= state_d;
      one_valid_q    <= one_valid_d;
      one_req_q      <= one_req_d;
      walk_level_q   <= walk_level_d;
      chunk_q        <= chunk_d;
      issue_count_q  <= issue_count_d;
      eval_count_q   <= eval_count_d;
      issue_stop_q   <= issue_stop_d;
      held_q         <= held_d;
      shorter_q      <= shorter_d;
      change_q       <= change_d;
      ecc_q          <= ecc_d;
      status_q       <= status_d;
      data_q         <= data_d;
      scan_q         <= scan_d;
      leaf_level_q   <= leaf_level_d;
      leaf_entry_q   <= leaf_entry_d;
      leaf_addr_q    <= leaf_addr_d;
      leaf_lane_q    <= leaf_lane_d;
      split_header_q <= split_header_d;
      emit_level_q   <= emit_level_d;
      emit_step_q    <= emit_step_d;
      seq_commit_q   <= commit_d;
      seq_abort_q    <= abort_d;
      cmd_end_q      <= end_fire;
      if (state_q != S_BARRIER) begin
        barrier_wait_q <= '0;
      end else if (barrier_wait_q != '1) begin
        barrier_wait_q <= barrier_wait_q + 1'b1;
      end
    end
  end

  // Decoded command fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q       <= '0;
      level_length_q <= '0;
      prefix_q       <= '0;
      new_header_q   <= '0;
      repl_own_q     <= 1'b0;
      repl_length_q  <= '0;
      range_base_q   <= '0;
      range_words_q  <= '0;
      range_lanes_q  <= '0;
    end else if (state_q == S_DECODE) begin
      target_q       <= target;
      level_length_q <= level_length;
      prefix_q       <= prefix_masked;
      new_header_q   <= new_header;
      repl_own_q     <= repl_own;
      repl_length_q  <= repl_level_length;
      range_base_q   <= range_base & ~IDX_W'(range_words * WORDS_W'(LANES) - 1'b1);
      range_words_q  <= range_words;
      range_lanes_q  <= range_lanes;
    end
  end

  // ===========================================================================
  // Allocator ports
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_pop_req_o <= '0;
      alloc_push_o    <= '0;
      split_wr_q      <= '0;
      pop_pend_q      <= '0;
      pop_err_q       <= '0;
      new_id_q        <= '0;
    end else begin
      alloc_pop_req_o <= pop_req_d;
      alloc_push_o    <= push_back_d;
      split_wr_q      <= meta_wr_d;
      if (pop_req_d != '0) begin
        pop_err_q <= '0;
      end
      for (int level = 0; level < NUM_LEVELS; level++) begin
        if (alloc_pop_valid_i[level] && pop_pend_q[level]) begin
          new_id_q[level]  <= alloc_pop_id_i[level];
          pop_err_q[level] <= alloc_pop_err_i[level];
        end
      end
      pop_pend_q <= (pop_pend_q & ~alloc_pop_valid_i) | pop_req_d;
    end
  end

  // ===========================================================================
  // Lifecycle and error report
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q       <= '0;
      err_q.valid <= err_d;
      if (err_d) begin
        err_q.source <= SRC_PLANNER;
        err_q.double <= 1'b1;
        err_q.array  <= eval_addr.array;
        err_q.bank   <= eval_addr.bank;
        err_q.row    <= eval_addr.row;
      end
    end
  end

  assign err_o            = err_q.valid ? err_q : engine_err;
  assign engine_err_ready = !err_q.valid;
  assign seq_commit_o     = seq_commit_q;
  assign seq_abort_o      = seq_abort_q;
  assign seq_id_o         = seq_q;
  assign cmd_end_o        = cmd_end_q;
  assign cmd_end_seq_o    = seq_q;

  always_comb begin
    cmd_end_cpl_o        = '0;
    cmd_end_cpl_o.tag    = cmd_q.tag;
    cmd_end_cpl_o.opcode = cmd_q.opcode;
    cmd_end_cpl_o.status = status_q;
    cmd_end_cpl_o.data   = (status_q == ST_OK) ? data_q : '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT(a_push_not_full, (wq_push_o & wq_full_i) == '0)
  `HF_ASSERT(a_push_onehot, $onehot0(wq_push_o))
  `HF_ASSERT(a_commit_xor_abort, !(seq_commit_o && seq_abort_o))
  `HF_ASSERT(a_pop_one_outstanding, (pop_req_d & pop_pend_q) == '0)
  `HF_ASSERT(a_pop_answered, (alloc_pop_valid_i & ~pop_pend_q) == '0)
  `HF_ASSERT(a_take_when_idle, cmd_ready_o |-> (state_q == S_IDLE))
  `HF_ASSERT(a_seq_in_push, (wq_push_o != '0) |-> (wq_op_o.seq == seq_q))
  `HF_ASSERT(
      a_fresh_before_link,
      (state_q == S_SPLIT_EMIT) |-> (wq_op_o.cls == WQ_FRESH || wq_push_o == '0 || emit_level_q > target_q))
  `HF_ASSERT_KNOWN(a_known_push, wq_push_o)
  `HF_ASSERT_KNOWN(a_known_end, cmd_end_o)

  // Completions and metadata reads serve collapse, which is not built here.
  // Reserved command fields and the unused bits of addresses are dropped.
  logic unused;
  assign unused = ^{done_valid_i, done_seq_i,
                    cmd_q.rsvd3, cmd_q.rsvd2, cmd_q.rsvd0_hi, cmd_q.rsvd0_mid, cmd_q.rsvd0_lo,
                    cmd_q.data[31:29], cmd_q.index[23], rsp.single};

endmodule
