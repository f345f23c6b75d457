// =============================================================================
// hf_sequencer.sv : command ordering and in-order completion
// =============================================================================

`include "hf_assert.svh"

// Sequence numbers start at zero after reset and step by one per command, and
// at most SLOTS commands are in flight. A command counts as started from the
// first push, commit, abort or end that carries its number, so the planner
// adds any command it has taken but not yet started to inflight_o. Every
// FRESH op of a command is pushed before its first LIVE op, and LIVE ops
// enter each queue in command order, because a LIVE head waits for every
// earlier command to end and perform its LIVE ops.

module hf_sequencer
  import hf_pkg::*;
#(
    parameter int unsigned SLOTS      = 8,
    parameter int unsigned INFLIGHT_W = $clog2(SLOTS + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    // Pushes and queue heads
    input  logic      [NUM_WQ-1:0] wq_push_i,
    // Only the sequence number, class and array of a push are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  hf_wq_op_t              wq_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [NUM_WQ-1:0] head_valid_i,
    input  hf_wq_op_t              head_i         [NUM_WQ],
    output logic      [NUM_WQ-1:0] head_eligible_o,
    input  logic      [NUM_WQ-1:0] head_pop_i,

    // Command lifecycle
    input logic                commit_i,
    input logic                abort_i,
    input logic    [SEQ_W-1:0] seq_i,
    input logic                cmd_end_i,
    input logic    [SEQ_W-1:0] cmd_end_seq_i,
    input hf_cpl_t             cmd_end_cpl_i,

    // Telemetry
    input  logic                    take_i,
    input  logic        [SEQ_W-1:0] take_seq_i,
    input  hf_cmd_sum_t             cmd_end_sum_i,
    input  logic        [TEL_W-1:0] cycle_i,
    output hf_tel_rec_t             tel_rec_o,

    // Completions and status
    output logic                     cpl_push_o,
    output hf_cpl_t                  cpl_o,
    output logic    [INFLIGHT_W-1:0] inflight_o,
    output logic                     done_valid_o,
    output logic    [     SEQ_W-1:0] done_seq_o,
    output logic                     drained_o
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned OPS_W = $clog2(NUM_WQ * WQ_DEPTH + 1);
  localparam int unsigned AGE_W = $clog2(LOOKUP_LATENCY + 1);
  localparam int unsigned RANKS = 4;
  localparam int unsigned RANK_W = 2;

  localparam logic [AGE_W-1:0] AGE_DRAINED = AGE_W'(LOOKUP_LATENCY);

  // Lookups read the levels first, then next hop, group and bucket
  localparam logic [RANK_W-1:0] RANK_LEVEL = 2'd0;
  localparam logic [RANK_W-1:0] RANK_NH = 2'd1;
  localparam logic [RANK_W-1:0] RANK_GROUP = 2'd2;
  localparam logic [RANK_W-1:0] RANK_BUCKET = 2'd3;

  function automatic logic [RANK_W-1:0] rank_of(hf_array_e array);
    case (array)
      ARR_NH:     return RANK_NH;
      ARR_GROUP:  return RANK_GROUP;
      ARR_BUCKET: return RANK_BUCKET;
      default:    return RANK_LEVEL;
    endcase
  endfunction

  // ===========================================================================
  // Per-command state
  // ===========================================================================

  logic    [ SLOTS-1:0]             active_q;
  logic    [ SLOTS-1:0]             active_d;
  logic    [ SLOTS-1:0]             committed_q;
  logic    [ SLOTS-1:0]             committed_d;
  logic    [ SLOTS-1:0]             aborted_q;
  logic    [ SLOTS-1:0]             aborted_d;
  logic    [ SLOTS-1:0]             ended_q;
  logic    [ SLOTS-1:0]             ended_d;
  logic    [ OPS_W-1:0]             fresh_q      [SLOTS];
  logic    [ OPS_W-1:0]             fresh_d      [SLOTS];
  logic    [ OPS_W-1:0]             live_q       [SLOTS];
  logic    [ OPS_W-1:0]             live_d       [SLOTS];
  logic    [ OPS_W-1:0]             fresh_pops_q [SLOTS];
  logic    [ OPS_W-1:0]             live_pops_q  [SLOTS];
  logic    [ SLOTS-1:0]             fresh_push_q;
  logic    [ SLOTS-1:0]             live_push_q;
  logic    [ OPS_W-1:0]             fresh_left   [SLOTS];
  logic    [ OPS_W-1:0]             live_left    [SLOTS];
  logic    [ SLOTS-1:0]             fresh_zero;
  logic    [ SLOTS-1:0]             live_zero;
  hf_cpl_t                          cpl_q        [SLOTS];
  logic    [ SEQ_W-1:0]             next_q;
  logic    [ SEQ_W-1:0]             next_d;
  logic    [ SLOTS-1:0]             started;

  logic    [SLOT_W-1:0]             push_slot;
  logic    [SLOT_W-1:0]             seq_slot;
  logic    [SLOT_W-1:0]             end_slot;
  logic    [SLOT_W-1:0]             next_slot;
  logic                             any_push;
  logic                             cpl_ready;

  logic    [ SLOTS-1:0][NUM_WQ-1:0] fresh_pop;
  logic    [ SLOTS-1:0][NUM_WQ-1:0] live_pop;

  assign push_slot = wq_op_i.seq[SLOT_W-1:0];
  assign seq_slot  = seq_i[SLOT_W-1:0];
  assign end_slot  = cmd_end_seq_i[SLOT_W-1:0];
  assign next_slot = next_q[SLOT_W-1:0];
  assign any_push  = |wq_push_i;

  // Pops by slot and class
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int q = 0; q < NUM_WQ; q++) begin
        fresh_pop[s][q] = head_pop_i[q] && (head_i[q].seq[SLOT_W-1:0] == SLOT_W'(s)) &&
            (head_i[q].cls == WQ_FRESH);
        live_pop[s][q] = head_pop_i[q] && (head_i[q].seq[SLOT_W-1:0] == SLOT_W'(s)) &&
            (head_i[q].cls == WQ_LIVE);
      end
    end
  end

  // Pushes and pops reach the counts a cycle late, so a count is empty when
  // no push is pending and it equals the pops still to be taken off it
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      fresh_left[s] = fresh_q[s] - fresh_pops_q[s] + OPS_W'(fresh_push_q[s]);
      live_left[s]  = live_q[s] - live_pops_q[s] + OPS_W'(live_push_q[s]);
      fresh_zero[s] = !fresh_push_q[s] && (fresh_q[s] == fresh_pops_q[s]);
      live_zero[s]  = !live_push_q[s] && (live_q[s] == live_pops_q[s]);
    end
  end

  // The oldest command completes once it has ended and every op is performed
  assign cpl_ready = active_q[next_slot] && ended_q[next_slot] && fresh_zero[next_slot] &&
      live_zero[next_slot];

  // A push, commit, abort or end starts its command's slot
  always_comb begin
    started = active_q;
    for (int s = 0; s < SLOTS; s++) begin
      if (any_push && (push_slot == SLOT_W'(s))) begin
        started[s] = 1'b1;
      end
      if ((commit_i || abort_i) && (seq_slot == SLOT_W'(s))) begin
        started[s] = 1'b1;
      end
      if (cmd_end_i && (end_slot == SLOT_W'(s))) begin
        started[s] = 1'b1;
      end
    end
  end

  always_comb begin
    active_d    = started;
    committed_d = committed_q;
    aborted_d   = aborted_q;
    ended_d     = ended_q;
    next_d      = next_q;

    for (int s = 0; s < SLOTS; s++) begin
      fresh_d[s] = fresh_left[s];
      live_d[s]  = live_left[s];

      // Commit and abort; the queues drop an aborted command's ops
      if (commit_i && (seq_slot == SLOT_W'(s))) begin
        committed_d[s] = 1'b1;
      end
      if (abort_i && (seq_slot == SLOT_W'(s))) begin
        aborted_d[s] = 1'b1;
        fresh_d[s]   = '0;
        live_d[s]    = '0;
      end

      if (cmd_end_i && (end_slot == SLOT_W'(s))) begin
        ended_d[s] = 1'b1;
      end
    end

    // Completion frees the slot
    if (cpl_ready) begin
      active_d[next_slot]    = 1'b0;
      committed_d[next_slot] = 1'b0;
      aborted_d[next_slot]   = 1'b0;
      ended_d[next_slot]     = 1'b0;
      next_d                 = next_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= '0;
      committed_q <= '0;
      aborted_q   <= '0;
      ended_q     <= '0;
      next_q      <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        fresh_q[s]      <= '0;
        live_q[s]       <= '0;
        fresh_pops_q[s] <= '0;
        live_pops_q[s]  <= '0;
      end
      fresh_push_q <= '0;
      live_push_q  <= '0;
    end else begin
      active_q    <= active_d;
      committed_q <= committed_d;
      aborted_q   <= aborted_d;
      ended_q     <= ended_d;
      next_q      <= next_d;
      for (int s = 0; s < SLOTS; s++) begin
        fresh_q[s]      <= fresh_d[s];
        live_q[s]       <= live_d[s];
        fresh_pops_q[s] <= OPS_W'($countones(fresh_pop[s]));
        live_pops_q[s]  <= OPS_W'($countones(live_pop[s]));
        fresh_push_q[s] <= any_push && (push_slot == SLOT_W'(s)) && (wq_op_i.cls != WQ_LIVE);
        live_push_q[s]  <= any_push && (push_slot == SLOT_W'(s)) && (wq_op_i.cls == WQ_LIVE);
      end
    end
  end

  // Completion records are datapath
  always_ff @(posedge clk_i) begin
    if (cmd_end_i) begin
      cpl_q[end_slot] <= cmd_end_cpl_i;
    end
  end

  // ===========================================================================
  // Completion port
  // ===========================================================================

  logic                cpl_push_q;
  hf_cpl_t             cpl_out_q;
  logic    [SEQ_W-1:0] done_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_push_q <= 1'b0;
      done_seq_q <= '0;
    end else begin
      cpl_push_q <= cpl_ready;
      if (cpl_ready) begin
        done_seq_q <= next_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_ready) begin
      cpl_out_q <= cpl_q[next_slot];
    end
  end

  assign cpl_push_o   = cpl_push_q;
  assign cpl_o        = cpl_out_q;
  assign done_valid_o = cpl_push_q;
  assign done_seq_o   = done_seq_q;
  // A completion on its way into the FIFO still holds its room there, so a
  // completing slot counts once either way and the count is taken from the
  // slots before the completion clears one. That keeps the oldest slot's
  // select on the next pointer out of the count, which the planner reads
  // from a register.
  logic [INFLIGHT_W-1:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= INFLIGHT_W'($countones(started));
    end
  end

  assign inflight_o = inflight_q;

  // ===========================================================================
  // Telemetry
  // ===========================================================================

  // The over flag is set OVER_LEAD cycles before the stamp comes round, so a
  // completion posted 2^TEL_W - 2 or more cycles after its take carries it.
  // The telemetry measures the latency up to two cycles after the completion,
  // and a later flag would let that latency wrap to a small value.
  localparam int unsigned OVER_LEAD = 4;

  logic        [       SLOTS-1:0] held_q;
  logic        [       SLOTS-1:0] held_d;
  logic        [       TEL_W-1:0] stamp_q        [SLOTS];
  logic        [       SLOTS-1:0] over_q;
  logic        [       SLOTS-1:0] over_d;
  hf_cmd_sum_t                    sum_q          [SLOTS];
  logic        [TEL_WRITES_W-1:0] entry_writes_q [SLOTS];
  logic        [TEL_WRITES_W-1:0] header_writes_q[SLOTS];
  logic        [       SLOTS-1:0] entry_push_q;
  logic        [       SLOTS-1:0] header_push_q;
  logic        [       SLOTS-1:0] writes_abort;
  logic        [       SLOTS-1:0] writes_done_q;
  logic        [       TEL_W-1:0] cycle_ahead_q;
  logic        [       SLOTS-1:0] take_hit;
  logic        [      SLOT_W-1:0] take_slot;
  logic                           push_entry;
  logic                           push_header;
  hf_tel_rec_t                    tel_out_q;

  assign take_slot = take_seq_i[SLOT_W-1:0];

  assign push_entry = wq_op_i.array inside {ARR_ENT_L16, ARR_ENT_L24, ARR_ENT_L32, ARR_ENT_L40,
                                            ARR_ENT_L48, ARR_ENT_L56, ARR_ENT_L64};
  assign push_header = wq_op_i.array inside {ARR_HDR_ROOT, ARR_HDR_L24, ARR_HDR_L32, ARR_HDR_L40,
                                             ARR_HDR_L48, ARR_HDR_L56, ARR_HDR_L64};

  // Slot hold from take to completion
  always_comb begin
    held_d = held_q;
    over_d = over_q;
    for (int s = 0; s < SLOTS; s++) begin
      take_hit[s]     = take_i && (take_slot == SLOT_W'(s));
      writes_abort[s] = abort_i && (seq_slot == SLOT_W'(s));
      if (held_q[s] && (cycle_ahead_q == stamp_q[s])) begin
        over_d[s] = 1'b1;
      end
    end
    if (cpl_ready) begin
      held_d[next_slot] = 1'b0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (take_hit[s]) begin
        held_d[s] = 1'b1;
        over_d[s] = 1'b0;
      end
    end
  end

  // Pushes are registered before they reach the write counts, as for the op
  // counts. A completion waits for the op counts, so it never meets a write
  // of its own command still on its way.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      over_q        <= '0;
      entry_push_q  <= '0;
      header_push_q <= '0;
      writes_done_q <= '0;
      cycle_ahead_q <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        stamp_q[s]         <= '0;
        entry_writes_q[s]  <= '0;
        header_writes_q[s] <= '0;
      end
    end else begin
      held_q        <= held_d;
      over_q        <= over_d;
      cycle_ahead_q <= cycle_i + TEL_W'(OVER_LEAD + 1);
      for (int s = 0; s < SLOTS; s++) begin
        writes_done_q[s] <= cpl_ready && (next_slot == SLOT_W'(s));
        entry_push_q[s]  <= any_push && (push_slot == SLOT_W'(s)) && push_entry;
        header_push_q[s] <= any_push && (push_slot == SLOT_W'(s)) && push_header;
        if (take_hit[s]) begin
          stamp_q[s] <= cycle_i;
        end
        // The counts restart in the cycle after the slot's completion, with
        // a push of the next command already on its way counted after the
        // restart. An abort drops the pending push with the ops.
        if (writes_abort[s]) begin
          entry_writes_q[s]  <= '0;
          header_writes_q[s] <= '0;
        end else if (writes_done_q[s]) begin
          entry_writes_q[s]  <= TEL_WRITES_W'(entry_push_q[s]);
          header_writes_q[s] <= TEL_WRITES_W'(header_push_q[s]);
        end else begin
          entry_writes_q[s]  <= entry_writes_q[s] + TEL_WRITES_W'(entry_push_q[s]);
          header_writes_q[s] <= header_writes_q[s] + TEL_WRITES_W'(header_push_q[s]);
        end
      end
    end
  end

  // Summaries are datapath
  always_ff @(posedge clk_i) begin
    if (cmd_end_i) begin
      sum_q[end_slot] <= cmd_end_sum_i;
    end
  end

  // The record register follows the oldest slot in every cycle, so it holds
  // the completing command in the cycle of cpl_push_o without adding to the
  // load of cpl_ready. A take into the completing slot writes the slot at the
  // same edge, so the record keeps the old command.
  always_ff @(posedge clk_i) begin
    tel_out_q <= '{
        sum_q[next_slot],
        entry_writes_q[next_slot],
        header_writes_q[next_slot],
        stamp_q[next_slot],
        over_q[next_slot]
    };
  end

  assign tel_rec_o = tel_out_q;

  // ===========================================================================
  // LIVE write ages
  // ===========================================================================

  // Per rank, the age of the newest LIVE write and the age of the newest one
  // by a command older than its writer. LIVE writes are performed in command
  // order, so these two ages cover every earlier command.
  logic [ RANKS-1:0][AGE_W-1:0] age_q;
  logic [ RANKS-1:0][AGE_W-1:0] age_d;
  logic [ RANKS-1:0][AGE_W-1:0] older_age_q;
  logic [ RANKS-1:0][AGE_W-1:0] older_age_d;
  logic [ SEQ_W-1:0]            writer_q     [RANKS];
  logic [ SEQ_W-1:0]            writer_d     [RANKS];
  logic [ AGE_W-1:0]            live_age_q;
  logic [ AGE_W-1:0]            live_age_d;

  logic [ RANKS-1:0]            rank_written;
  logic [ RANKS-1:0]            rank_newer;
  logic [ SEQ_W-1:0]            rank_seq     [RANKS];
  logic                         live_written;
  logic [NUM_WQ-1:0][RANKS-1:0] head_rank;
  logic [NUM_WQ-1:0][RANKS-1:0] head_newer;

  function automatic logic [AGE_W-1:0] age_step(logic [AGE_W-1:0] age);
    return (age >= AGE_DRAINED) ? AGE_DRAINED : age + 1'b1;
  endfunction

  // Rank and writer compare of each LIVE head
  always_comb begin
    for (int q = 0; q < NUM_WQ; q++) begin
      for (int r = 0; r < RANKS; r++) begin
        head_rank[q][r]  = (head_i[q].cls == WQ_LIVE) && (rank_of(head_i[q].array) == RANK_W'(r));
        head_newer[q][r] = head_rank[q][r] && (head_i[q].seq != writer_q[r]);
      end
    end
  end

  // The pops arrive late in the cycle, so they only select among the
  // compares above. Every LIVE pop of a cycle is of one command, so any one
  // of them gives the writer.
  always_comb begin
    rank_written = '0;
    rank_newer   = '0;
    for (int r = 0; r < RANKS; r++) begin
      rank_seq[r] = '0;
    end
    for (int q = 0; q < NUM_WQ; q++) begin
      for (int r = 0; r < RANKS; r++) begin
        if (head_pop_i[q] && head_rank[q][r]) begin
          rank_written[r] = 1'b1;
          rank_newer[r]   = rank_newer[r] | head_newer[q][r];
          rank_seq[r]     = rank_seq[r] | head_i[q].seq;
        end
      end
    end
    live_written = |rank_written;
  end

  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      age_d[r]       = age_step(age_q[r]);
      older_age_d[r] = age_step(older_age_q[r]);
      writer_d[r]    = writer_q[r];
      if (rank_written[r]) begin
        age_d[r]    = AGE_W'(1);
        writer_d[r] = rank_seq[r];
        if (rank_newer[r]) begin
          older_age_d[r] = age_step(age_q[r]);
        end
      end
    end
    live_age_d = live_written ? AGE_W'(1) : age_step(live_age_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q       <= {RANKS{AGE_DRAINED}};
      older_age_q <= {RANKS{AGE_DRAINED}};
      live_age_q  <= AGE_DRAINED;
      for (int r = 0; r < RANKS; r++) begin
        writer_q[r] <= '0;
      end
    end else begin
      age_q       <= age_d;
      older_age_q <= older_age_d;
      live_age_q  <= live_age_d;
      for (int r = 0; r < RANKS; r++) begin
        writer_q[r] <= writer_d[r];
      end
    end
  end

  assign drained_o = (live_age_q >= AGE_DRAINED) && !(|head_valid_i);

  // ===========================================================================
  // Head eligibility
  // ===========================================================================

  // older_done[d]: every command closer than d to the oldest has ended and
  // has no LIVE op left. A slot not yet started counts as not done.
  logic [SLOTS-1:0] older_done;

  always_comb begin
    logic done_so_far;
    done_so_far = 1'b1;
    for (int d = 0; d < SLOTS; d++) begin
      logic [SLOT_W-1:0] slot;
      slot          = next_slot + SLOT_W'(d);
      older_done[d] = done_so_far;
      done_so_far   = done_so_far && active_q[slot] && ended_q[slot] && live_zero[slot];
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_WQ; q++) begin
      logic [SLOT_W-1:0] slot;
      logic [SLOT_W-1:0] distance;
      logic [RANK_W-1:0] rank;
      logic              rank_clear;
      slot       = head_i[q].seq[SLOT_W-1:0];
      distance   = slot - next_slot;
      rank       = rank_of(head_i[q].array);

      // R1: wait out lookups that read an earlier-ranked array first
      rank_clear = 1'b1;
      for (int r = 0; r < RANKS; r++) begin
        if (RANK_W'(r) < rank) begin
          if (writer_q[r] != head_i[q].seq) begin
            rank_clear &= (age_q[r] >= AGE_DRAINED);
          end else begin
            rank_clear &= (older_age_q[r] >= AGE_DRAINED);
          end
        end
      end

      head_eligible_o[q] = head_valid_i[q] && committed_q[slot] && !aborted_q[slot] &&
          ((head_i[q].cls == WQ_FRESH) ||
           (fresh_zero[slot] && older_done[distance] && rank_clear));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [INFLIGHT_W-1:0] inflight_now;
  assign inflight_now = INFLIGHT_W'($countones(active_q)) + INFLIGHT_W'(cpl_push_q);

  logic [SLOTS-1:0] live_pushed_q;
  logic [SEQ_W-1:0] expect_done_q;
  logic             live_multi_seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_pushed_q <= '0;
      expect_done_q <= '0;
    end else begin
      if (any_push && (wq_op_i.cls == WQ_LIVE)) begin
        live_pushed_q[push_slot] <= 1'b1;
      end
      if (cpl_ready) begin
        live_pushed_q[next_slot] <= 1'b0;
      end
      if (done_valid_o) begin
        expect_done_q <= done_seq_o + 1'b1;
      end
    end
  end

  always_comb begin
    logic             seen;
    logic [SEQ_W-1:0] seq;
    seen           = 1'b0;
    seq            = '0;
    live_multi_seq = 1'b0;
    for (int q = 0; q < NUM_WQ; q++) begin
      if (head_pop_i[q] && (head_i[q].cls == WQ_LIVE)) begin
        if (seen && (head_i[q].seq != seq)) begin
          live_multi_seq = 1'b1;
        end
        seen = 1'b1;
        seq  = head_i[q].seq;
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_checks
    `HF_ASSERT(a_fresh_no_underflow, OPS_W'($countones(fresh_pop[s])) <= fresh_left[s])
    `HF_ASSERT(a_live_no_underflow, OPS_W'($countones(live_pop[s])) <= live_left[s])
    `HF_ASSERT(a_fresh_pops_held, fresh_pops_q[s] <= fresh_q[s])
    `HF_ASSERT(a_live_pops_held, live_pops_q[s] <= live_q[s])
    `HF_ASSERT(a_popped_committed, (|(fresh_pop[s] | live_pop[s])) |-> committed_q[s])
  end

  for (genvar q = 0; q < NUM_WQ; q++) begin : g_queue_checks
    logic [SLOT_W-1:0] pop_distance;
    assign pop_distance = head_i[q].seq[SLOT_W-1:0] - next_slot;

    `HF_ASSERT(a_live_in_order,
               (head_pop_i[q] && head_i[q].cls == WQ_LIVE) |-> older_done[pop_distance])
    `HF_ASSERT(a_pop_valid_head, head_pop_i[q] |-> head_valid_i[q])
  end

  `HF_ASSERT(a_push_window, any_push |-> ((wq_op_i.seq - next_q) < SEQ_W'(SLOTS)))
  `HF_ASSERT(a_seq_window, (commit_i || abort_i) |-> ((seq_i - next_q) < SEQ_W'(SLOTS)))
  `HF_ASSERT(a_end_window, cmd_end_i |-> ((cmd_end_seq_i - next_q) < SEQ_W'(SLOTS)))
  `HF_ASSERT(a_one_push, $onehot0(wq_push_i))
  `HF_ASSERT(a_commit_or_abort, !(commit_i && abort_i))
  `HF_ASSERT(a_abort_uncommitted, abort_i |-> !committed_q[seq_slot])
  `HF_ASSERT(a_no_push_after_abort, any_push |-> !aborted_q[push_slot])
  `HF_ASSERT(a_no_push_after_end, any_push |-> !ended_q[push_slot])
  `HF_ASSERT(a_fresh_before_live,
             (any_push && wq_op_i.cls == WQ_FRESH) |-> !live_pushed_q[push_slot])
  `HF_ASSERT(a_end_once, cmd_end_i |-> !ended_q[end_slot])
  `HF_ASSERT(a_live_one_command, !live_multi_seq)
  `HF_ASSERT(a_done_in_order, done_valid_o |-> (done_seq_o == expect_done_q))
  `HF_ASSERT_STATIC(a_slots_pow2, (SLOTS & (SLOTS - 1)) == 0)
  `HF_ASSERT(a_inflight_range, inflight_o <= INFLIGHT_W'(SLOTS + 1))
  `HF_ASSERT(a_inflight_count, inflight_q == inflight_now)
  `HF_ASSERT_KNOWN(a_eligible_known, head_eligible_o)
  `HF_ASSERT_KNOWN(a_done_known, done_valid_o)

  // Telemetry
  logic [SEQ_W-1:0] take_next_q;
  logic [TEL_W-1:0] cycle_last_q;
  logic             cycle_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_next_q  <= '0;
      cycle_last_q <= '0;
      cycle_seen_q <= 1'b0;
    end else begin
      if (take_i) begin
        take_next_q <= take_seq_i + 1'b1;
      end
      cycle_last_q <= cycle_i;
      cycle_seen_q <= 1'b1;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_tel_checks
    `HF_ASSERT(a_started_held, active_q[s] |-> held_q[s])
    `HF_ASSERT(a_entry_writes_fit, entry_push_q[s] |-> entry_writes_q[s] != '1)
    `HF_ASSERT(a_header_writes_fit, header_push_q[s] |-> header_writes_q[s] != '1)
    `HF_ASSERT(
        a_free_no_writes,
        !held_q[s] && !writes_done_q[s] |-> entry_writes_q[s] == '0 && header_writes_q[s] == '0)
    `HF_ASSERT(a_aborted_no_writes,
               aborted_q[s] |-> entry_writes_q[s] == '0 && header_writes_q[s] == '0)
  end

  `HF_ASSERT(a_take_in_order, take_i |-> take_seq_i == take_next_q)
  `HF_ASSERT(a_take_window, take_i |-> ((take_seq_i - next_q) < SEQ_W'(SLOTS)))
  `HF_ASSERT(a_take_free, take_i |-> !held_q[take_slot] || (cpl_ready && take_slot == next_slot))
  `HF_ASSERT(a_push_taken, any_push |-> held_q[push_slot] || take_hit[push_slot])
  `HF_ASSERT(a_lifecycle_taken, (commit_i || abort_i) |-> held_q[seq_slot] || take_hit[seq_slot])
  `HF_ASSERT(a_end_taken, cmd_end_i |-> held_q[end_slot] || take_hit[end_slot])
  `HF_ASSERT(a_no_push_at_abort, !(any_push && abort_i && push_slot == seq_slot))
  `HF_ASSERT(a_cycle_steps, cycle_seen_q |-> cycle_i == cycle_last_q + 1'b1)
  `HF_ASSERT(a_record_known, cpl_push_o |-> !$isunknown(tel_rec_o))
`endif

endmodule
