// =============================================================================
// hf_planner_front.sv : planner command intake and walks read ahead
// =============================================================================

`include "hf_assert.svh"

module hf_planner_front
  import hf_pkg::*;
#(
    parameter int unsigned WALKS  = 3,
    parameter int unsigned SLOTS  = 4,
    parameter int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           init_done_i,
    input hf_table_cfg_t [NUM_TABLES-1:0] table_cfg_i,

    // Commands
    input  logic          cmd_valid_i,
    input  hf_cmd_t       cmd_i,
    output logic          cmd_ready_o,
    input  logic    [8:0] cpl_free_i,
    input  logic    [3:0] inflight_i,

    // Take and occupancy
    output logic             take_o,
    output logic [SEQ_W-1:0] take_seq_o,
    output logic             empty_o,

    // Plan back
    output logic                     next_valid_o,
    output hf_cmd_t                  next_cmd_o,
    output logic       [  SEQ_W-1:0] next_seq_o,
    output logic                     next_replay_o,
    output logic       [  LEVEL_W:0] next_words_o,
    output logic                     next_stale_o,
    input  logic                     back_take_i,
    output logic                     back_stale_o,
    input  logic       [LEVEL_W-1:0] replay_index_i,
    output hf_rd_rsp_t               replay_rsp_o,
    input  logic                     seq_start_i,
    input  logic       [  SEQ_W-1:0] seq_id_i,
    input  logic                     cmd_end_i,
    input  logic       [  SEQ_W-1:0] cmd_end_seq_i,

    // Read port
    output logic                  rd_valid_o,
    output hf_rd_req_t            rd_req_o,
    output logic       [SLOT_W:0] rd_tag_o,
    input  logic                  rd_ready_i,
    input  logic                  rsp_valid_i,
    input  hf_rd_rsp_t            rsp_i,
    input  logic       [SLOT_W:0] rsp_tag_i,
    input  logic                  pass_i,
    input  hf_rd_req_t            pass_req_i,
    input  logic       [SLOT_W:0] pass_tag_i,

    // Write-queue pushes
    input logic      [NUM_WQ-1:0] wq_push_i,
    // Only the sequence number and address of a push are compared
    // verilator lint_off UNUSEDSIGNAL
    input hf_wq_op_t              wq_op_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned OCC_W = $clog2(SLOTS + 1);
  localparam int unsigned RESERVED_W = $clog2(2 * SLOTS + 2);

  // Words and records are indexed by 3-bit levels, so each slot has eight
  localparam int unsigned WORDS = 1 << LEVEL_W;

  typedef enum logic [2:0] {
    W_NONE,
    W_PEND,
    W_ISSUE,
    W_WAIT,
    W_DONE
  } walk_e;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  logic       [         SLOTS-1:0]                           valid_q;
  logic       [         SLOTS-1:0]                           seen_q;
  logic       [         SLOTS-1:0]                           gen_q;
  logic       [         SLOTS-1:0]                           stale_q;
  logic       [         SLOTS-1:0]                           stale_set;
  logic       [         SLOTS-1:0]                           stale_rec;
  logic       [         SLOTS-1:0]                           younger;
  walk_e                                                     walk_q           [SLOTS];
  hf_cmd_t                                                   cmd_q            [SLOTS];
  logic       [         SEQ_W-1:0]                           seq_q            [SLOTS];
  logic       [         SLOTS-1:0]                           readback_q;
  logic       [         SLOTS-1:0][  LEVEL_W-1:0]            target_q;
  logic       [         SLOTS-1:0][         63:0]            prefix_q;
  logic       [         SLOTS-1:0][ROOT_BITS-1:0]            range_base_q;
  logic       [         SLOTS-1:0][  LEVEL_W-1:0]            level_q;
  logic       [         SLOTS-1:0][    LEVEL_W:0]            words_q;
  hf_rd_req_t                                                req_q            [SLOTS];
  hf_rd_rsp_t                                                word_q           [SLOTS] [WORDS];
  hf_rd_req_t                                                rec_q            [SLOTS] [WORDS];
  logic       [         SLOTS-1:0][    WORDS-1:0]            rec_valid_q;
  logic       [         SLOTS-1:0][    WORDS-1:0][LANES-1:0] rec_lanes_q;
  logic       [         SLOTS-1:0]                           lanes_only_q;
  logic       [         SLOTS-1:0][    LANES-1:0]            range_lanes_q;
  logic       [         SLOTS-1:0][    LANES-1:0]            read_lanes;
  logic       [         LANES-1:0]                           push_lanes;

  logic       [         SEQ_W-1:0]                           tail_q;
  logic       [         SEQ_W-1:0]                           head_q;
  logic       [        SLOT_W-1:0]                           tail_slot;
  logic       [        SLOT_W-1:0]                           head_slot;
  logic       [         SLOTS-1:0]                           head_hot_q;
  logic       [         SLOTS-1:0]                           back_hot;
  logic                                                      take;
  logic                                                      take_q;
  logic       [        SLOT_W-1:0]                           take_slot_q;
  logic       [         OCC_W-1:0]                           unseen;
  logic       [         OCC_W-1:0]                           unseen_q;
  logic       [         OCC_W-1:0]                           unseen_kept;
  logic       [         OCC_W-1:0]                           unseen_count;
  logic                                                      tail_ended;
  logic       [    RESERVED_W-1:0]                           reserved;
  logic                                                      walkable;
  hf_rd_req_t                                                first_req;

  logic                                                      bad_opcode;
  logic                                                      bad_arg;
  logic                                                      root_route;
  logic                                                      single_word;
  hf_rd_req_t                                                walk_req;
  hf_rd_req_t                                                rb_req;
  logic       [       LEVEL_W-1:0]                           dec_target;
  logic       [              63:0]                           dec_prefix;
  logic       [     ROOT_BITS-1:0]                           dec_range_base;

  // Fields the back decodes again for itself
  logic                                                      dec_root_level;
  logic       [        LANE_W-1:0]                           dec_rb_lane;
  hf_wq_op_t                                                 dec_shared_op;
  logic       [        ELEN_W-1:0]                           dec_level_length;
  hf_header_t                                                dec_new_header;
  logic                                                      dec_repl_own;
  logic       [        ELEN_W-1:0]                           dec_repl_length;
  logic       [ROOT_BITS-LANE_W:0]                           dec_range_words;
  logic       [         LANES-1:0]                           dec_range_lanes;

  logic       [         OCC_W-1:0]                           walking;
  logic                                                      issue_any;
  logic       [        SLOT_W-1:0]                           issue_slot;
  logic                                                      issue_fire;
  logic                                                      issue_match;
  logic       [        SLOT_W-1:0]                           read_slot;
  logic       [        SLOT_W-1:0]                           match_slot;
  logic       [         SLOTS-1:0]                           from_head_q;
  logic       [         SLOTS-1:0]                           start_want;
  logic       [         SLOTS-1:0]                           start_hot;
  logic       [         SLOTS-1:0]                           start_stay;
  logic       [         SLOTS-1:0]                           start_taken;
  logic       [         SLOTS-1:0]                           issue_want;
  logic       [         SLOTS-1:0]                           match_want;
  logic       [         SLOTS-1:0]                           issue_hot;
  logic       [         SLOTS-1:0]                           match_hot;
  logic       [         SLOTS-1:0]                           read_hot;
  logic                                                      follow;
  logic                                                      follow_want;
  logic       [         SLOTS-1:0][   LANE_W-1:0]            step_lane;
  logic       [         SLOTS-1:0]                           step_last;
  logic       [         SLOTS-1:0]                           step_stop;
  logic       [         SLOTS-1:0][  LEVEL_W-1:0]            step_level;
  logic       [         SLOTS-1:0][ROOT_BITS-1:0]            step_index;
  hf_array_e                                                 last_array_q;
  logic                                                      rsp_take;
  logic       [        SLOT_W-1:0]                           rsp_slot;
  logic                                                      pass_take;
  logic       [       LEVEL_W-1:0]                           rsp_level;
  logic                                                      rsp_next;
  hf_rd_req_t                                                rsp_req;
  logic       [        SLOT_W-1:0]                           pass_slot;
  hf_rd_req_t                                                pass_req;
  logic                                                      push_any;
  hf_rd_req_t                                                push_addr;
  logic       [         WORDS-1:0]                           head_rec_hit;
  logic                                                      head_valid;
  logic                                                      head_busy;
  logic                                                      head_done;
  logic                                                      head_stale;
  logic       [         SEQ_W-1:0]                           head_seq;
  hf_rd_req_t                                                head_rec         [WORDS];
  logic       [         WORDS-1:0]                           head_rec_valid;
  logic       [         WORDS-1:0][    LANES-1:0]            head_rec_lanes;
  logic                                                      head_younger;
  logic                                                      head_push_stale;

  // ===========================================================================
  // Intake and sequence numbers
  // ===========================================================================

  // A command counts against the sequencer's slots and the completion FIFO
  // until its first commit or abort makes the sequencer see it. The count is
  // a register, formed for the next cycle from the slots that stay unseen, so
  // that the take only adds one and the count is off the take's path.
  always_comb begin
    unseen_kept  = '0;
    unseen_count = '0;
    for (int s = 0; s < SLOTS; s++) begin
      logic started;
      logic ended;
      started      = seq_start_i && (seq_id_i == seq_q[s]) && valid_q[s];
      ended        = cmd_end_i && (cmd_end_seq_i[SLOT_W-1:0] == SLOT_W'(s));
      unseen_kept  = unseen_kept + OCC_W'(valid_q[s] && !seen_q[s] && !started && !ended);
      unseen_count = unseen_count + OCC_W'(valid_q[s] && !seen_q[s]);
    end
  end

  assign tail_ended = cmd_end_i && (cmd_end_seq_i[SLOT_W-1:0] == tail_slot);
  assign unseen = unseen_q;

  assign tail_slot = tail_q[SLOT_W-1:0];
  assign head_slot = head_q[SLOT_W-1:0];
  assign reserved = RESERVED_W'(inflight_i) + RESERVED_W'(unseen);
  assign take        = init_done_i && cmd_valid_i && !valid_q[tail_slot] &&
      (reserved < RESERVED_W'(SLOTS)) && (cpl_free_i > 9'(reserved));
  assign cmd_ready_o = take;
  assign take_o = take;
  assign take_seq_o = tail_q;

  // A slot stays valid from the take until the cycle after its end
  assign empty_o = (valid_q == '0);

  hf_planner_decode u_decode (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .table_cfg_i   (table_cfg_i),
      .cmd_i         (cmd_i),
      .seq_i         (tail_q),
      .load_i        (take),
      .bad_opcode_o  (bad_opcode),
      .bad_arg_o     (bad_arg),
      .root_route_o  (root_route),
      .root_level_o  (dec_root_level),
      .single_word_o (single_word),
      .walk_req_o    (walk_req),
      .rb_req_o      (rb_req),
      .rb_lane_o     (dec_rb_lane),
      .shared_op_o   (dec_shared_op),
      .target_o      (dec_target),
      .level_length_o(dec_level_length),
      .prefix_o      (dec_prefix),
      .new_header_o  (dec_new_header),
      .repl_own_o    (dec_repl_own),
      .repl_length_o (dec_repl_length),
      .range_base_o  (dec_range_base),
      .range_words_o (dec_range_words),
      .range_lanes_o (dec_range_lanes)
  );

  // Single-entry route commands with a one-word range and readbacks of
  // array words are walked ahead. The root header is a register that no
  // hazard check or record covers, so its readback is left to the back.
  always_comb begin
    walkable  = 1'b0;
    first_req = walk_req;
    if (!bad_opcode && !bad_arg) begin
      if (cmd_i.opcode inside {8'(OP_ADD), 8'(OP_DELETE), 8'(OP_MODIFY)}) begin
        walkable = !root_route && single_word;
      end else if (cmd_i.opcode == 8'(OP_READBACK)) begin
        walkable  = (cmd_i.array != 6'(ARR_HDR_ROOT));
        first_req = rb_req;
      end
    end
  end

  // ===========================================================================
  // Walk selection
  // ===========================================================================

  // Walks start and issue oldest first. The slots from the head on are held
  // as a mask, so each choice is a circular priority over single bits rather
  // than a walk from the head's index.
  function automatic logic [SLOTS-1:0] oldest(logic [SLOTS-1:0] want, logic [SLOTS-1:0] from_head);
    logic [SLOTS-1:0] late;
    logic [SLOTS-1:0] pool;
    late = want & from_head;
    pool = (late != '0) ? late : want;
    return pool & ~(pool - 1'b1);
  endfunction

  function automatic logic [SLOT_W-1:0] slot_of(logic [SLOTS-1:0] hot);
    logic [SLOT_W-1:0] slot;
    slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slot = slot | (hot[s] ? SLOT_W'(s) : '0);
    end
    return slot;
  endfunction

  always_comb begin
    walking = '0;
    for (int s = 0; s < SLOTS; s++) begin
      walking = walking + OCC_W'(walk_q[s] inside {W_ISSUE, W_WAIT});
      start_want[s] = valid_q[s] && (walk_q[s] == W_PEND) &&
          !(take_q && (take_slot_q == SLOT_W'(s)));
      issue_want[s] = valid_q[s] && (walk_q[s] == W_ISSUE) && !stale_q[s];
      match_want[s] = issue_want[s] && (req_q[s].array == last_array_q);
    end
  end

  // A walk at the head does not start in the cycle the back takes it. Both
  // picks are formed ahead of the take, which then only chooses between
  // them, so that it arrives late at the walk state.
  assign start_stay  = oldest(start_want, from_head_q);
  assign start_taken = oldest(start_want & ~head_hot_q, from_head_q);
  assign start_hot   = back_take_i ? start_taken : start_stay;

  assign issue_hot   = oldest(issue_want, from_head_q);
  assign match_hot   = oldest(match_want, from_head_q);
  assign issue_any   = (issue_want != '0);
  assign issue_match = (match_want != '0);
  assign issue_slot  = slot_of(issue_hot);
  assign match_slot  = slot_of(match_hot);
  assign read_hot    = issue_match ? match_hot : issue_hot;

  // The next read of a walk is offered in the cycle its word leaves the read
  // port's head register, one cycle after the word arrives. Reads of one
  // array in a row are granted on consecutive cycles, so a waiting walk read
  // of the last read's array goes ahead of the new one.
  assign read_slot   = issue_match ? match_slot : issue_slot;
  assign follow_want = rsp_take && rsp_next;
  assign follow      = follow_want && (!issue_match || (rsp_req.array == last_array_q));
  assign rd_valid_o  = follow_want || issue_any;
  assign rd_tag_o    = follow ? {rsp_slot, gen_q[rsp_slot]} : {read_slot, gen_q[read_slot]};
  assign issue_fire  = issue_any && !follow && rd_ready_i;

  always_comb begin
    rd_req_o = '0;
    for (int s = 0; s < SLOTS; s++) begin
      rd_req_o = rd_req_o | (read_hot[s] ? req_q[s] : '0);
    end
    if (follow) begin
      rd_req_o = rsp_req;
    end
  end

  // Responses and hazard passes of a walk that was left are dropped
  assign rsp_slot = rsp_tag_i[SLOT_W:1];
  assign rsp_take  = rsp_valid_i && valid_q[rsp_slot] && (walk_q[rsp_slot] == W_WAIT) &&
      (gen_q[rsp_slot] == rsp_tag_i[0]);
  assign pass_slot = pass_tag_i[SLOT_W:1];
  assign pass_take = pass_i && valid_q[pass_slot] && (walk_q[pass_slot] == W_WAIT) &&
      (gen_q[pass_slot] == pass_tag_i[0]);

  // A walk has one read in flight, and its request stays in the slot until
  // the word returns, so the slot names the read that passes. The port's
  // check has moved on to the next read by then.
  assign pass_req = req_q[pass_slot];

  // Step of each slot's walk from its own registers, ahead of the response,
  // so that the response tag only selects among slots
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [ROOT_BITS-1:0] index;
      logic [  LEVEL_W-1:0] next_level;
      index = key_index(prefix_q[s], level_q[s]);
      next_level = level_q[s] + 1'b1;
      step_lane[s] = index[LANE_W-1:0];
      step_last[s] = (level_q[s] == target_q[s]);
      step_level[s] = next_level;
      step_index[s] = (next_level == target_q[s]) ? range_base_q[s] :
          key_index(prefix_q[s], next_level);
      step_stop[s] = stale_q[s] || readback_q[s] || step_last[s];
    end
  end

  always_comb begin
    hf_word_t  word;
    hf_entry_t entry;
    word = hf_word_t'(rsp_i.data);
    entry = word[step_lane[rsp_slot]];
    rsp_level = level_q[rsp_slot];
    rsp_next = !step_stop[rsp_slot] && !rsp_i.double && entry.child;
    rsp_req =
        entry_addr(step_level[rsp_slot], cmd_q[rsp_slot].tbl, entry.payload, step_index[rsp_slot]);
  end
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Read records
  // ===========================================================================

  // A push hits a younger command that has read its word, or whose read of
  // that word passes the hazard check in the same cycle
  assign push_any        = (wq_push_i != '0);
  assign push_addr.array = wq_op_i.array;
  assign push_addr.bank  = wq_op_i.bank;
  assign push_addr.row   = wq_op_i.row;

  // A modify decides from the pivot lane of each walk word and from its range
  // lanes alone, and its write merges lanes at the bank, so its records keep
  // those lanes. Adds and deletes update chunk records from whole words.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      read_lanes[s] = '1;
      if (lanes_only_q[s]) begin
        read_lanes[s] = step_last[s] ? range_lanes_q[s] : LANES'(1) << step_lane[s];
      end
    end
  end

  assign push_lanes = (6'(wq_op_i.array) < 6'(NUM_LEVELS)) ? wq_op_i.lanes : '1;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [SEQ_W-1:0] distance;
      logic             pass_hit;
      logic             rec_hit;
      distance = seq_q[s] - wq_op_i.seq;
      younger[s] = valid_q[s] && (distance != '0) && (distance < SEQ_W'(SLOTS));
      pass_hit   = pass_take && (pass_slot == SLOT_W'(s)) && (pass_req == push_addr) &&
          ((read_lanes[s] & push_lanes) != '0);
      rec_hit = 1'b0;
      for (int w = 0; w < WORDS; w++) begin
        rec_hit = rec_hit || (rec_valid_q[s][w] && (rec_q[s][w] == push_addr) &&
                              ((rec_lanes_q[s][w] & push_lanes) != '0));
      end
      stale_rec[s] = push_any && younger[s] && rec_hit;
      stale_set[s] = stale_rec[s] || (push_any && younger[s] && pass_hit);
    end
  end

  // ===========================================================================
  // Read records and walk words
  // ===========================================================================

  // Data only, qualified by rec_valid_q and words_q. Kept out of the reset
  // block, because an unreset register written there takes the reset into
  // its enable, and the reset net has no buffer tree before layout. One
  // register per slot and level, so that synthesis keeps them as flops.
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_data
    for (genvar w = 0; w < WORDS; w++) begin : g_level_data
      logic       rec_write;
      logic       word_write;
      hf_rd_req_t rec_data_q;
      hf_rd_rsp_t word_data_q;

      assign rec_write  = pass_take && (pass_slot == SLOT_W'(s)) && (level_q[s] == LEVEL_W'(w));
      assign word_write = rsp_take && (rsp_slot == SLOT_W'(s)) && (rsp_level == LEVEL_W'(w));

      always_ff @(posedge clk_i) begin
        if (rec_write) begin
          rec_data_q <= pass_req;
        end
        if (word_write) begin
          word_data_q <= rsp_i;
        end
      end

      assign rec_q[s][w]  = rec_data_q;
      assign word_q[s][w] = word_data_q;
    end
  end

  // ===========================================================================
  // Slot state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      seen_q        <= '0;
      gen_q         <= '0;
      stale_q       <= '0;
      readback_q    <= '0;
      target_q      <= '0;
      prefix_q      <= '0;
      range_base_q  <= '0;
      level_q       <= '0;
      words_q       <= '0;
      rec_valid_q   <= '0;
      rec_lanes_q   <= '0;
      lanes_only_q  <= '0;
      range_lanes_q <= '0;
      tail_q        <= '0;
      head_q        <= '0;
      head_hot_q    <= SLOTS'(1);
      take_q        <= 1'b0;
      take_slot_q   <= '0;
      unseen_q      <= '0;
      from_head_q   <= '1;
      last_array_q  <= ARR_ENT_L16;
      for (int s = 0; s < SLOTS; s++) begin
        walk_q[s] <= W_NONE;
        cmd_q[s]  <= '0;
        seq_q[s]  <= '0;
        req_q[s]  <= '0;
      end
    end else begin
      take_q      <= take;
      take_slot_q <= tail_slot;
      unseen_q    <= unseen_kept + OCC_W'(take && !tail_ended);
      if (rd_valid_o && rd_ready_i) begin
        last_array_q <= rd_req_o.array;
      end
      stale_q <= stale_q | stale_set;

      // Intake
      if (take) begin
        valid_q[tail_slot]      <= 1'b1;
        seen_q[tail_slot]       <= 1'b0;
        gen_q[tail_slot]        <= !gen_q[tail_slot];
        stale_q[tail_slot]      <= 1'b0;
        cmd_q[tail_slot]        <= cmd_i;
        seq_q[tail_slot]        <= tail_q;
        req_q[tail_slot]        <= first_req;
        readback_q[tail_slot]   <= (cmd_i.opcode == 8'(OP_READBACK));
        lanes_only_q[tail_slot] <= (cmd_i.opcode == 8'(OP_MODIFY));
        level_q[tail_slot]      <= '0;
        words_q[tail_slot]      <= '0;
        rec_valid_q[tail_slot]  <= '0;
        walk_q[tail_slot]       <= walkable ? W_PEND : W_NONE;
        tail_q                  <= tail_q + 1'b1;
      end

      // Fields held by the decoder from the cycle after intake
      if (take_q) begin
        target_q[take_slot_q]      <= dec_target;
        prefix_q[take_slot_q]      <= dec_prefix;
        range_base_q[take_slot_q]  <= dec_range_base;
        range_lanes_q[take_slot_q] <= dec_range_lanes;
      end

      for (int s = 0; s < SLOTS; s++) begin
        if (start_hot[s] && (walking < OCC_W'(WALKS))) begin
          walk_q[s] <= W_ISSUE;
        end
      end

      if (issue_fire) begin
        walk_q[read_slot] <= W_WAIT;
      end

      // A stale walk that has no read in flight stops
      for (int s = 0; s < SLOTS; s++) begin
        if (stale_q[s] && (walk_q[s] == W_ISSUE) &&
            !(issue_fire && (read_slot == SLOT_W'(s)))) begin
          walk_q[s] <= W_DONE;
        end
      end

      // Record of each read, written when it passes the hazard check
      if (pass_take) begin
        rec_valid_q[pass_slot][level_q[pass_slot]] <= 1'b1;
        rec_lanes_q[pass_slot][level_q[pass_slot]] <= read_lanes[pass_slot];
      end

      // Next read of the walk from the word just read
      if (rsp_take) begin
        words_q[rsp_slot] <= words_q[rsp_slot] + 1'b1;
        walk_q[rsp_slot]  <= W_DONE;
        if (rsp_next) begin
          walk_q[rsp_slot]  <= (follow && rd_ready_i) ? W_WAIT : W_ISSUE;
          level_q[rsp_slot] <= step_level[rsp_slot];
          req_q[rsp_slot]   <= rsp_req;
        end
      end

      // The back takes the oldest command and frees its slot at the end
      if (back_take_i) begin
        head_q      <= head_q + 1'b1;
        head_hot_q  <= {head_hot_q[SLOTS-2:0], head_hot_q[SLOTS-1]};
        from_head_q <= ~((SLOTS'(1) << SLOT_W'(head_q + 1'b1)) - 1'b1);
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (back_take_i && head_hot_q[s] && (walk_q[s] == W_PEND)) begin
          walk_q[s] <= W_NONE;
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (seq_start_i && (seq_id_i == seq_q[s]) && valid_q[s]) begin
          seen_q[s] <= 1'b1;
        end
      end
      if (cmd_end_i) begin
        valid_q[cmd_end_seq_i[SLOT_W-1:0]] <= 1'b0;
        walk_q[cmd_end_seq_i[SLOT_W-1:0]]  <= W_NONE;
      end
    end
  end

  // ===========================================================================
  // Plan back
  // ===========================================================================

  // Every read at the head is an AND-OR select on the one-hot copy of the
  // head slot, because a decode of head_q came ahead of the back's take and
  // of the walk state it updates
  always_comb begin
    head_valid     = 1'b0;
    head_busy      = 1'b0;
    head_done      = 1'b0;
    head_stale     = 1'b0;
    head_seq       = '0;
    head_rec_valid = '0;
    head_rec_lanes = '0;
    next_cmd_o     = '0;
    next_words_o   = '0;
    for (int w = 0; w < WORDS; w++) begin
      head_rec[w] = '0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      head_valid     = head_valid || (head_hot_q[s] && valid_q[s]);
      head_busy      = head_busy || (head_hot_q[s] && (walk_q[s] inside {W_ISSUE, W_WAIT}));
      head_done      = head_done || (head_hot_q[s] && (walk_q[s] == W_DONE));
      head_stale     = head_stale || (head_hot_q[s] && stale_q[s]);
      head_seq       = head_seq | (head_hot_q[s] ? seq_q[s] : '0);
      head_rec_valid = head_rec_valid | (head_hot_q[s] ? rec_valid_q[s] : '0);
      head_rec_lanes = head_rec_lanes | (head_hot_q[s] ? rec_lanes_q[s] : '0);
      next_cmd_o     = next_cmd_o | (head_hot_q[s] ? cmd_q[s] : '0);
      next_words_o   = next_words_o | (head_hot_q[s] ? words_q[s] : '0);
      for (int w = 0; w < WORDS; w++) begin
        head_rec[w] = head_rec[w] | (head_hot_q[s] ? rec_q[s][w] : '0);
      end
    end
  end

  // The back takes a command once no read of its walk is in flight
  assign next_valid_o = head_valid && (head_q != tail_q) && !head_busy;
  assign next_seq_o   = head_q;

  // The head's records and the sequence numbers older than the head are
  // selected from registers, so that the push of the cycle only compares with
  // them. A finished walk has no read that can pass, so only its records can
  // be hit.
  always_comb begin
    head_younger = 1'b0;
    for (int k = 1; k < SLOTS; k++) begin
      head_younger = head_younger || (wq_op_i.seq == SEQ_W'(head_seq - SEQ_W'(k)));
    end
    head_younger = head_younger && head_valid;
    for (int w = 0; w < WORDS; w++) begin
      head_rec_hit[w] = head_rec_valid[w] && (head_rec[w] == push_addr) &&
          ((head_rec_lanes[w] & push_lanes) != '0);
    end
  end

  assign head_push_stale = push_any && head_younger && (head_rec_hit != '0);
  assign next_stale_o    = head_done && (head_stale || head_push_stale);
  assign next_replay_o   = head_done && !head_stale && !head_push_stale;

  // Words of the command in the back, which holds the slot before the head
  assign back_hot = {head_hot_q[0], head_hot_q[SLOTS-1:1]};

  always_comb begin
    replay_rsp_o = '0;
    for (int s = 0; s < SLOTS; s++) begin
      replay_rsp_o = replay_rsp_o | (back_hot[s] ? word_q[s][replay_index_i] : '0);
    end
  end

  assign back_stale_o = ((stale_q & back_hot) != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT_STATIC(a_slots_pow2, (SLOTS & (SLOTS - 1)) == 0)
  `HF_ASSERT(a_walks_bound, walking <= OCC_W'(WALKS))
  `HF_ASSERT(a_done_no_pass,
             (walk_q[head_slot] == W_DONE) |-> (stale_set[head_slot] == stale_rec[head_slot]))
  `HF_ASSERT(a_from_head, from_head_q == ~((SLOTS'(1) << head_slot) - 1'b1))
  `HF_ASSERT(a_head_hot, head_hot_q == (SLOTS'(1) << head_slot))
  `HF_ASSERT(a_read_onehot, $onehot0(read_hot) && (issue_any == (read_hot != '0)))
  `HF_ASSERT(a_in_flight_bound, ({1'b0, tail_q - head_q}) <= (SEQ_W + 1)'(SLOTS))
  logic               pass_take_q;
  logic [ SLOT_W-1:0] pass_slot_q;
  logic [LEVEL_W-1:0] pass_level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_take_q  <= 1'b0;
      pass_slot_q  <= '0;
      pass_level_q <= '0;
    end else begin
      pass_take_q  <= pass_take;
      pass_slot_q  <= pass_slot;
      pass_level_q <= level_q[pass_slot];
    end
  end

  `HF_ASSERT(a_record_written, pass_take_q |-> rec_valid_q[pass_slot_q][pass_level_q])
  `HF_ASSERT(
      a_rsp_for_walk,
      (rsp_valid_i && valid_q[rsp_slot] && (gen_q[rsp_slot] == rsp_tag_i[0])) |-> (walk_q[rsp_slot] == W_WAIT))
  `HF_ASSERT(a_take_free, take |-> !valid_q[tail_slot])
  `HF_ASSERT(a_empty_all_taken, empty_o |-> (head_q == tail_q))
  `HF_ASSERT(a_unseen_count, unseen_q == unseen_count)
  `HF_ASSERT(a_head_push_stale, head_push_stale == stale_rec[head_slot])
  `HF_ASSERT(a_level_range, valid_q[rsp_slot] |-> (level_q[rsp_slot] < LEVEL_W'(NUM_LEVELS)))
  logic unused;
  assign unused = ^{pass_req_i, cmd_end_seq_i[SEQ_W-1:SLOT_W], dec_root_level, dec_rb_lane, dec_shared_op, dec_level_length, dec_new_header,
                    dec_repl_own, dec_repl_length, dec_range_words};


endmodule
