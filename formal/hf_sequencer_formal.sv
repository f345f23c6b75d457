// =============================================================================
// hf_sequencer_formal.sv : sequencer with its queues and a planner model
// =============================================================================

`include "hf_assert.svh"

module hf_sequencer_formal
  import hf_pkg::*;
#(
    parameter int unsigned DEPTH     = 4,
    parameter int unsigned FAIR_WAIT = 2,
    parameter int unsigned BOUND     = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Planner moves for the command it is working on
    input logic                     push_i,
    input logic    [           1:0] push_queue_i,
    input hf_wq_class_e             push_cls_i,
    input logic    [           1:0] push_kind_i,
    input logic                     commit_i,
    input logic                     abort_i,
    input logic                     end_i,
    input hf_cpl_t                  end_cpl_i,

    // Scheduler choice to perform an eligible head
    input logic [NUM_WQ-1:0] perform_i,

    output logic [NUM_WQ-1:0] head_eligible_o,
    output logic [NUM_WQ-1:0] pop_o,
    output logic [NUM_WQ-1:0] full_o,
    output logic              done_valid_o,
    output logic [ SEQ_W-1:0] cur_seq_o,
    output logic              env_room_o,
    output logic              cur_settled_o,
    output logic              cur_ended_o,
    output logic              cur_live_o
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned PEND_W = 5;
  localparam int unsigned FAIR_W = 4;
  localparam int unsigned WAIT_W = 8;
  localparam int unsigned LAT_W = $clog2(LOOKUP_LATENCY + 1);

  // ===========================================================================
  // Units
  // ===========================================================================

  logic      [NUM_WQ-1:0] wq_push;
  hf_wq_op_t              push_op;
  logic      [NUM_WQ-1:0] head_valid;
  hf_wq_op_t              head         [NUM_WQ];
  logic      [NUM_WQ-1:0] head_eligible;
  logic      [NUM_WQ-1:0] head_pop;
  logic      [NUM_WQ-1:0] queue_full;
  logic      [NUM_WQ-1:0] hz_hit;
  logic                   root_done;
  logic                   cpl_push;
  hf_cpl_t                cpl;
  logic      [       3:0] inflight;
  logic                   done_valid;
  logic      [ SEQ_W-1:0] done_seq;
  logic                   drained;
  logic      [ SEQ_W-1:0] cur_seq_q;
  logic                   take;
  hf_cmd_sum_t            end_sum;
  logic      [ TEL_W-1:0] cycle_q;
  hf_tel_rec_t            tel_rec;

  localparam int unsigned QPTR_W = $clog2(DEPTH);
  localparam int unsigned QCNT_W = QPTR_W + 1;

  logic      [NUM_WQ-1:0][DEPTH-1:0] view_valid;
  hf_wq_op_t                         view_op     [NUM_WQ][DEPTH];
  logic      [NUM_WQ-1:0]            view_ptr_ok;

  for (genvar q = 0; q < NUM_WQ; q++) begin : g_queue
    hf_write_queue #(
        .DEPTH(DEPTH)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (wq_push[q]),
        .push_op_i   (push_op),
        .full_o      (queue_full[q]),
        .abort_i     (abort_i),
        .abort_seq_i (cur_seq_q),
        .head_valid_o(head_valid[q]),
        .head_o      (head[q]),
        .pop_i       (head_pop[q]),
        .hz_req_i    ('0),
        .hz_hit_o    (hz_hit[q])
    );

    // Queue contents from the head, for the proof
    for (genvar i = 0; i < DEPTH; i++) begin : g_view
      assign view_valid[q][i] = (QCNT_W'(i) < u_queue.count_q);
      assign view_op[q][i]    = u_queue.entry_q[u_queue.rd_ptr_q + QPTR_W'(i)];
    end

    // Slot i is occupied exactly when it lies within count of the read pointer
    logic [DEPTH-1:0] view_occupied;

    for (genvar i = 0; i < DEPTH; i++) begin : g_occupied
      logic [QPTR_W-1:0] distance;
      assign distance         = QPTR_W'(i) - u_queue.rd_ptr_q;
      assign view_occupied[i] = (QCNT_W'(distance) < u_queue.count_q);
    end

    // Kind flag of each kept slot against the slot before it
    logic [DEPTH-1:0] view_same_ok;

    for (genvar i = 0; i < DEPTH; i++) begin : g_same
      logic [QPTR_W-1:0] distance;
      hf_wq_op_t         cur;
      hf_wq_op_t         prev;
      assign distance = QPTR_W'(i) - u_queue.rd_ptr_q;
      assign cur = u_queue.entry_q[i];
      assign prev = u_queue.entry_q[QPTR_W'(i+DEPTH-1)];
      assign view_same_ok[i] = (distance == '0) || (QCNT_W'(distance) >= u_queue.count_q) ||
          (u_queue.same_prev_q[i] == ((cur.seq == prev.seq) && (cur.cls == prev.cls) &&
          (cur.array == prev.array)));
    end

    assign view_ptr_ok[q] = (u_queue.count_q <= QCNT_W'(DEPTH)) &&
        (u_queue.wr_ptr_q == u_queue.rd_ptr_q + QPTR_W'(u_queue.count_q)) &&
        ((u_queue.count_q == '0) || (u_queue.head_q == u_queue.entry_q[u_queue.rd_ptr_q])) &&
        // Registered next op and flags
        ((u_queue.count_q < QCNT_W'(2)) ||
         (u_queue.next_q == u_queue.entry_q[u_queue.rd_ptr_q + QPTR_W'(1)])) &&
        (u_queue.valid_q == (u_queue.count_q != '0)) &&
        (u_queue.full_q == (u_queue.count_q == QCNT_W'(DEPTH))) &&
        (u_queue.next_valid_q == ((u_queue.count_q >= QCNT_W'(2)) &&
         (view_op[q][1].seq == view_op[q][0].seq) && (view_op[q][1].cls == view_op[q][0].cls) &&
         (view_op[q][1].array == view_op[q][0].array))) &&
        (&view_same_ok) &&
        (u_queue.occupied_q == view_occupied);
  end

  hf_sequencer u_sequencer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wq_push_i      (wq_push),
      .wq_op_i        (push_op),
      .head_valid_i   (head_valid),
      .head_i         (head),
      .head_eligible_o(head_eligible),
      .head_pop_i     (head_pop),
      .commit_i       (commit_i),
      .abort_i        (abort_i),
      .seq_i          (cur_seq_q),
      .cmd_end_i      (end_i),
      .cmd_end_seq_i  (cur_seq_q),
      .cmd_end_cpl_i  (end_cpl_i),
      .take_i         (take),
      .take_seq_i     (cur_seq_q),
      .cmd_end_sum_i  (end_sum),
      .cycle_i        (cycle_q),
      .tel_rec_o      (tel_rec),
      .cpl_push_o     (cpl_push),
      .cpl_o          (cpl),
      .inflight_o     (inflight),
      .done_valid_o   (done_valid),
      .done_seq_o     (done_seq),
      .drained_o      (drained)
  );

  hf_root_hdr u_root (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_valid_i   (head_valid[0]),
      .op_i         (head[0]),
      .op_eligible_i(head_eligible[0]),
      .op_done_o    (root_done),
      .root_hdr_o   ()
  );

  // ===========================================================================
  // Operations and performs
  // ===========================================================================

  // Only the sequence number, class and array reach the sequencer
  always_comb begin
    push_op       = '0;
    push_op.seq   = cur_seq_q;
    push_op.cls   = push_cls_i;
    push_op.row   = ROW_W'(push_kind_i);
    push_op.array = ARR_NH;
    unique case (push_queue_i)
      2'd0: push_op.array = push_kind_i[0] ? ARR_HDR_ROOT : ARR_ENT_L16;
      2'd1: push_op.array = push_kind_i[0] ? ARR_HDR_L24 : ARR_ENT_L24;
      default: begin
        if (push_kind_i == 2'd1) begin
          push_op.array = ARR_GROUP;
        end else if (push_kind_i[1]) begin
          push_op.array = ARR_BUCKET;
        end
      end
    endcase
    wq_push = '0;
    if (push_i) begin
      wq_push[push_queue_i] = 1'b1;
    end
  end

  // Queue 0 root header ops are performed by the root header unit, every
  // other head by its array scheduler
  logic [NUM_WQ-1:0] root_head;

  always_comb begin
    for (int q = 0; q < NUM_WQ; q++) begin
      root_head[q] = (q == 0) && (head[q].array == ARR_HDR_ROOT);
      head_pop[q]  = root_head[q] ? root_done : (head_eligible[q] && perform_i[q]);
    end
  end

  // ===========================================================================
  // Command bookkeeping
  // ===========================================================================

  // One entry per window slot, indexed by the low sequence bits
  logic [ SLOTS-1:0]             h_started_q;
  logic [ SLOTS-1:0]             h_committed_q;
  logic [ SLOTS-1:0]             h_aborted_q;
  logic [ SLOTS-1:0]             h_ended_q;
  logic [ SLOTS-1:0]             h_live_pushed_q;
  logic [ SLOTS-1:0][PEND_W-1:0] h_fresh_q;
  logic [ SLOTS-1:0][PEND_W-1:0] h_live_q;
  logic [ SEQ_W-1:0]             h_seq_q          [SLOTS];
  hf_cpl_t                       h_cpl_q          [SLOTS];
  logic [ SEQ_W-1:0]             expect_done_q;
  logic [SLOT_W-1:0]             cur_slot;
  logic [SLOT_W-1:0]             oldest_slot;
  logic                          env_room;

  assign cur_slot    = cur_seq_q[SLOT_W-1:0];
  assign oldest_slot = expect_done_q[SLOT_W-1:0];
  assign env_room    = (SEQ_W'(cur_seq_q - expect_done_q) < SEQ_W'(SLOTS));

  logic [SLOTS-1:0][PEND_W-1:0] h_fresh_d;
  logic [SLOTS-1:0][PEND_W-1:0] h_live_d;

  // Performed ops, then pushes and aborts of the current command
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      h_fresh_d[s] = h_fresh_q[s];
      h_live_d[s]  = h_live_q[s];
      for (int q = 0; q < NUM_WQ; q++) begin
        if (head_pop[q] && (head[q].seq[SLOT_W-1:0] == SLOT_W'(s))) begin
          if (head[q].cls == WQ_LIVE) begin
            h_live_d[s] = h_live_d[s] - 1'b1;
          end else begin
            h_fresh_d[s] = h_fresh_d[s] - 1'b1;
          end
        end
      end
    end
    if (push_i && (push_cls_i == WQ_LIVE)) begin
      h_live_d[cur_slot] = h_live_d[cur_slot] + 1'b1;
    end
    if (push_i && (push_cls_i == WQ_FRESH)) begin
      h_fresh_d[cur_slot] = h_fresh_d[cur_slot] + 1'b1;
    end
    if (abort_i) begin
      h_fresh_d[cur_slot] = '0;
      h_live_d[cur_slot]  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_seq_q       <= '0;
      expect_done_q   <= '0;
      h_started_q     <= '0;
      h_committed_q   <= '0;
      h_aborted_q     <= '0;
      h_ended_q       <= '0;
      h_live_pushed_q <= '0;
      h_fresh_q       <= '0;
      h_live_q        <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        h_seq_q[s] <= '0;
        h_cpl_q[s] <= '0;
      end
    end else begin
      h_fresh_q <= h_fresh_d;
      h_live_q  <= h_live_d;

      if (push_i || commit_i || abort_i || end_i) begin
        h_started_q[cur_slot] <= 1'b1;
        h_seq_q[cur_slot]     <= cur_seq_q;
      end
      if (push_i && (push_cls_i == WQ_LIVE)) begin
        h_live_pushed_q[cur_slot] <= 1'b1;
      end
      if (commit_i) begin
        h_committed_q[cur_slot] <= 1'b1;
      end
      if (abort_i) begin
        h_aborted_q[cur_slot] <= 1'b1;
      end
      if (end_i) begin
        h_ended_q[cur_slot] <= 1'b1;
        h_cpl_q[cur_slot]   <= end_cpl_i;
        cur_seq_q           <= cur_seq_q + 1'b1;
      end

      // Completion frees the slot
      if (done_valid) begin
        h_started_q[oldest_slot]     <= 1'b0;
        h_committed_q[oldest_slot]   <= 1'b0;
        h_aborted_q[oldest_slot]     <= 1'b0;
        h_ended_q[oldest_slot]       <= 1'b0;
        h_live_pushed_q[oldest_slot] <= 1'b0;
        expect_done_q                <= expect_done_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Telemetry reference
  // ===========================================================================

  // The planner model takes a command with its first move, and its summary
  // is drawn from the completion record
  assign take    = (push_i || commit_i || abort_i || end_i) && !h_started_q[cur_slot];
  assign end_sum = hf_cmd_sum_t'($bits(hf_cmd_sum_t)'(end_cpl_i.data));

  logic        [TEL_WRITES_W-1:0] h_entry_q [SLOTS];
  logic        [TEL_WRITES_W-1:0] h_header_q[SLOTS];
  logic        [       TEL_W-1:0] h_stamp_q [SLOTS];
  hf_cmd_sum_t                    h_sum_q   [SLOTS];
  logic                           push_entry;
  logic                           push_header;

  assign push_entry  = push_i && push_op.array inside {ARR_ENT_L16, ARR_ENT_L24};
  assign push_header = push_i && push_op.array inside {ARR_HDR_ROOT, ARR_HDR_L24};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        h_entry_q[s]  <= '0;
        h_header_q[s] <= '0;
        h_stamp_q[s]  <= '0;
        h_sum_q[s]    <= '0;
      end
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (take) begin
        h_stamp_q[cur_slot]  <= cycle_q;
        h_entry_q[cur_slot]  <= TEL_WRITES_W'(push_entry);
        h_header_q[cur_slot] <= TEL_WRITES_W'(push_header);
      end else if (abort_i) begin
        h_entry_q[cur_slot]  <= '0;
        h_header_q[cur_slot] <= '0;
      end else begin
        h_entry_q[cur_slot]  <= h_entry_q[cur_slot] + TEL_WRITES_W'(push_entry);
        h_header_q[cur_slot] <= h_header_q[cur_slot] + TEL_WRITES_W'(push_header);
      end
      if (end_i) begin
        h_sum_q[cur_slot] <= end_sum;
      end
    end
  end

  // ===========================================================================
  // Reference rules
  // ===========================================================================

  // Every command older than a head has ended and has no LIVE op left
  logic [NUM_WQ-1:0] older_clear;
  logic [NUM_WQ-1:0] own_fresh_clear;
  logic [NUM_WQ-1:0] head_committed;
  logic [NUM_WQ-1:0] live_clear;
  logic              done_ok;

  always_comb begin
    for (int q = 0; q < NUM_WQ; q++) begin
      logic [SEQ_W-1:0] ahead;
      logic [SLOT_W-1:0] slot;
      ahead              = head[q].seq - expect_done_q;
      slot               = head[q].seq[SLOT_W-1:0];
      older_clear[q]     = 1'b1;
      for (int d = 0; d < SLOTS; d++) begin
        logic [SLOT_W-1:0] older;
        older = oldest_slot + SLOT_W'(d);
        if (SEQ_W'(d) < ahead) begin
          older_clear[q] &= h_ended_q[older] && (h_live_q[older] == '0);
        end
      end
      own_fresh_clear[q] = (h_fresh_q[slot] == '0);
      head_committed[q]  = h_started_q[slot] && (h_seq_q[slot] == head[q].seq) &&
          h_committed_q[slot] && !h_aborted_q[slot];
      live_clear[q]      = (head[q].cls == WQ_FRESH) || (own_fresh_clear[q] && older_clear[q]);
    end
  end

  assign done_ok = (done_seq == expect_done_q) && h_ended_q[oldest_slot] &&
      (h_fresh_q[oldest_slot] == '0) && (h_live_q[oldest_slot] == '0) &&
      (cpl == h_cpl_q[oldest_slot]);

  // The oldest ended command with ops left has an eligible head, a root
  // header write in flight, or a next-hop write waiting out a lookup
  // latency, so it cannot stall
  logic oldest_busy;
  logic oldest_moving;

  assign oldest_busy = h_ended_q[oldest_slot] &&
      ((h_fresh_q[oldest_slot] != '0) || (h_live_q[oldest_slot] != '0));

  always_comb begin
    oldest_moving = u_root.take_q;
    for (int q = 0; q < NUM_WQ; q++) begin
      oldest_moving |= head_eligible[q] && (head[q].seq == expect_done_q);
    end
    for (int r = 0; r < 4; r++) begin
      oldest_moving |= (u_sequencer.age_q[r] < LAT_W'(LOOKUP_LATENCY)) ||
          (u_sequencer.older_age_q[r] < LAT_W'(LOOKUP_LATENCY));
    end
  end

  // Cycles that the oldest command has waited since it ended
  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (h_ended_q[oldest_slot] && !done_valid && (wait_q != '1)) begin
      wait_q <= wait_q + 1'b1;
    end else if (!h_ended_q[oldest_slot] || done_valid) begin
      wait_q <= '0;
    end
  end

  // Cycles that each eligible head has waited for its perform
  logic [NUM_WQ-1:0][FAIR_W-1:0] fair_q;
  logic             [NUM_WQ-1:0] root_eligible_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fair_q          <= '0;
      root_eligible_q <= '0;
    end else begin
      for (int q = 0; q < NUM_WQ; q++) begin
        fair_q[q] <= (head_eligible[q] && !head_pop[q]) ? fair_q[q] + 1'b1 : '0;
      end
      root_eligible_q <= head_eligible & root_head;
    end
  end

  // ===========================================================================
  // Rule 7 reference: LIVE write ages by command and array rank
  // ===========================================================================

  // Lookups read the level arrays first, then the next-hop, group and bucket
  // arrays. Ages count cycles since a command's last LIVE write to a rank and
  // stop at the lookup latency. A completed command's ages merge into one
  // age per rank for all completed commands.
  localparam int unsigned RANKS = 3;

  localparam logic [LAT_W-1:0] DRAINED = LAT_W'(LOOKUP_LATENCY);

  function automatic logic [1:0] ref_rank(hf_array_e array);
    case (array)
      ARR_NH:     return 2'd1;
      ARR_GROUP:  return 2'd2;
      ARR_BUCKET: return 2'd3;
      default:    return 2'd0;
    endcase
  endfunction

  function automatic logic [LAT_W-1:0] ref_step(logic [LAT_W-1:0] age);
    return (age >= DRAINED) ? DRAINED : age + 1'b1;
  endfunction

  logic [SLOTS-1:0][RANKS-1:0][LAT_W-1:0] r7_age_q;
  logic [SLOTS-1:0][RANKS-1:0][LAT_W-1:0] r7_age_d;
  logic [RANKS-1:0][LAT_W-1:0]            r7_done_age_q;
  logic [RANKS-1:0][LAT_W-1:0]            r7_done_age_d;

  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      r7_done_age_d[r] = ref_step(r7_done_age_q[r]);
      for (int s = 0; s < SLOTS; s++) begin
        r7_age_d[s][r] = ref_step(r7_age_q[s][r]);
      end
    end
    for (int q = 0; q < NUM_WQ; q++) begin
      if (head_pop[q] && (head[q].cls == WQ_LIVE) && (ref_rank(head[q].array) < 2'(RANKS))) begin
        r7_age_d[head[q].seq[SLOT_W-1:0]][ref_rank(head[q].array)] = LAT_W'(1);
      end
    end
    if (done_valid) begin
      for (int r = 0; r < RANKS; r++) begin
        if (r7_age_d[oldest_slot][r] < r7_done_age_d[r]) begin
          r7_done_age_d[r] = r7_age_d[oldest_slot][r];
        end
        r7_age_d[oldest_slot][r] = DRAINED;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r7_age_q      <= {(SLOTS * RANKS) {DRAINED}};
      r7_done_age_q <= {RANKS{DRAINED}};
    end else begin
      r7_age_q      <= r7_age_d;
      r7_done_age_q <= r7_done_age_d;
    end
  end

  // A LIVE write to a later rank may be performed only once every earlier
  // command's LIVE writes to the ranks before it are 32 cycles old
  logic [NUM_WQ-1:0] r7_clear;

  always_comb begin
    for (int q = 0; q < NUM_WQ; q++) begin
      logic [SEQ_W-1:0] ahead;
      logic [1:0] rank;
      ahead       = head[q].seq - expect_done_q;
      rank        = ref_rank(head[q].array);
      r7_clear[q] = 1'b1;
      for (int r = 0; r < RANKS; r++) begin
        if (2'(r) < rank) begin
          r7_clear[q] &= (r7_done_age_q[r] >= DRAINED);
          for (int d = 0; d < SLOTS; d++) begin
            if (SEQ_W'(d) < ahead) begin
              r7_clear[q] &= (r7_age_q[SLOT_W'(oldest_slot + SLOT_W'(d))][r] >= DRAINED);
            end
          end
        end
      end
      if (head[q].cls != WQ_LIVE) begin
        r7_clear[q] = 1'b1;
      end
    end
  end

  // The sequencer's ages agree with the reference. Its newest age per rank
  // is the least reference age, and it is the age of its last writer, kept
  // in that writer's slot while it is in flight and in the completed age
  // after. While its last writer is in flight, its older age is at most
  // every other command's age, and a writer that has completed lies no
  // further back than its age. The writer's age is named so that the
  // induction compares ages pairwise instead of through a minimum.
  logic [RANKS-1:0] r7_ages_ok;

  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      logic [SEQ_W-1:0] writer;
      logic [SEQ_W-1:0] behind;
      logic [SLOT_W-1:0] writer_slot;
      logic writer_in;
      logic [LAT_W-1:0] age;
      logic [LAT_W-1:0] older;
      age         = u_sequencer.age_q[r];
      older       = u_sequencer.older_age_q[r];
      writer      = u_sequencer.writer_q[r];
      writer_slot = writer[SLOT_W-1:0];
      behind      = expect_done_q - writer;
      writer_in   = (SEQ_W'(writer - expect_done_q) < SEQ_W'(SLOTS)) &&
          h_started_q[writer_slot] && (h_seq_q[writer_slot] == writer);
      r7_ages_ok[r] = (age >= LAT_W'(1)) && (older >= age) && (older <= DRAINED) &&
          (age <= r7_done_age_q[r]);
      for (int t = 0; t < SLOTS; t++) begin
        r7_ages_ok[r] &= (age <= r7_age_q[t][r]);
      end
      if (writer_in) begin
        r7_ages_ok[r] &= (r7_age_q[writer_slot][r] == age) && (older <= r7_done_age_q[r]);
        for (int t = 0; t < SLOTS; t++) begin
          if (SLOT_W'(t) != writer_slot) begin
            r7_ages_ok[r] &= (older <= r7_age_q[t][r]);
          end
        end
      end else begin
        r7_ages_ok[r] &= (r7_done_age_q[r] == age) &&
            ((age == DRAINED) || ((behind >= SEQ_W'(1)) && (behind <= SEQ_W'(age))));
      end
    end
  end

  // ===========================================================================
  // Inductive invariants
  // ===========================================================================

  // The sequencer's slots, the queue contents and the bookkeeping agree.
  // The slot of a command completes one cycle before its done pulse.
  localparam int unsigned OPS_W = $clog2(NUM_WQ * WQ_DEPTH + 1);

  logic [SEQ_W-1:0] cur_ahead;
  logic             just_done;
  logic [SLOTS-1:0] slot_ok;
  logic [NUM_WQ-1:0] queue_ok;
  logic             window_ok;
  logic             root_ok;

  assign cur_ahead = cur_seq_q - expect_done_q;
  assign just_done = u_sequencer.cpl_push_q;
  assign window_ok = (cur_ahead <= SEQ_W'(SLOTS)) &&
      (u_sequencer.next_q == expect_done_q + SEQ_W'(just_done)) &&
      (!just_done || ((done_seq == expect_done_q) && (cpl == h_cpl_q[oldest_slot])));
  assign root_ok = !u_root.take_q || (head_valid[0] && root_head[0] && head_eligible[0]);

  always_comb begin
    logic [SLOTS-1:0][PEND_W-1:0] fresh_seen;
    logic [SLOTS-1:0][PEND_W-1:0] live_seen;
    fresh_seen = '0;
    live_seen  = '0;
    for (int q = 0; q < NUM_WQ; q++) begin
      queue_ok[q] = view_ptr_ok[q];
      for (int i = 0; i < DEPTH; i++) begin
        logic [SEQ_W-1:0] ahead;
        logic [SLOT_W-1:0] slot;
        ahead = view_op[q][i].seq - expect_done_q;
        slot  = view_op[q][i].seq[SLOT_W-1:0];
        if (view_valid[q][i]) begin
          queue_ok[q] &= (ahead <= cur_ahead) && (ahead < SEQ_W'(SLOTS)) &&
              h_started_q[slot] && !h_aborted_q[slot];
          if (view_op[q][i].cls == WQ_LIVE) begin
            live_seen[slot] = live_seen[slot] + 1'b1;
          end else begin
            fresh_seen[slot] = fresh_seen[slot] + 1'b1;
          end
          if ((i > 0) && (ahead < SEQ_W'(view_op[q][i-1].seq - expect_done_q))) begin
            queue_ok[q] = 1'b0;
          end
          if ((i > 0) && (view_op[q][i].seq == view_op[q][i-1].seq) &&
              (view_op[q][i].cls == WQ_FRESH) && (view_op[q][i-1].cls == WQ_LIVE)) begin
            queue_ok[q] = 1'b0;
          end
        end
      end
    end

    for (int s = 0; s < SLOTS; s++) begin
      logic [SEQ_W-1:0] ahead;
      logic             done_now;
      ahead    = SEQ_W'(SLOT_W'(SLOT_W'(s) - oldest_slot));
      done_now = just_done && (SLOT_W'(s) == oldest_slot);
      slot_ok[s] = (h_fresh_q[s] == fresh_seen[s]) && (h_live_q[s] == live_seen[s]) &&
          (!h_aborted_q[s] || ((h_fresh_q[s] == '0) && (h_live_q[s] == '0))) &&
          (h_live_pushed_q[s] || (h_live_q[s] == '0));
      if (ahead < cur_ahead) begin
        slot_ok[s] &= h_started_q[s] && h_ended_q[s] && (h_seq_q[s] == expect_done_q + ahead) &&
            (h_committed_q[s] || h_aborted_q[s]);
      end else if (ahead == cur_ahead) begin
        slot_ok[s] &= !h_ended_q[s] && (!h_started_q[s] || (h_seq_q[s] == cur_seq_q)) &&
            (h_started_q[s] || !(h_committed_q[s] || h_aborted_q[s] || h_live_pushed_q[s]));
      end else begin
        slot_ok[s] &= !h_started_q[s] && !h_ended_q[s] && !h_committed_q[s] &&
            !h_aborted_q[s] && !h_live_pushed_q[s];
      end
      if (done_now) begin
        slot_ok[s] &= !u_sequencer.active_q[s] && !u_sequencer.committed_q[s] &&
            !u_sequencer.aborted_q[s] && !u_sequencer.ended_q[s] &&
            (u_sequencer.fresh_q[s] == u_sequencer.fresh_pops_q[s]) &&
            (u_sequencer.live_q[s] == u_sequencer.live_pops_q[s]) &&
            !u_sequencer.fresh_push_q[s] && !u_sequencer.live_push_q[s] &&
            h_ended_q[s] && (h_fresh_q[s] == '0) && (h_live_q[s] == '0);
      end else begin
        slot_ok[s] &= (u_sequencer.active_q[s] == h_started_q[s]) &&
            (u_sequencer.committed_q[s] == h_committed_q[s]) &&
            (u_sequencer.aborted_q[s] == h_aborted_q[s]) &&
            (u_sequencer.ended_q[s] == h_ended_q[s]) &&
            (u_sequencer.fresh_pops_q[s] <= u_sequencer.fresh_q[s]) &&
            (u_sequencer.live_pops_q[s] <= u_sequencer.live_q[s]) &&
            (u_sequencer.fresh_left[s] == OPS_W'(h_fresh_q[s])) &&
            (u_sequencer.live_left[s] == OPS_W'(h_live_q[s])) &&
            (!h_ended_q[s] || (u_sequencer.cpl_q[s] == h_cpl_q[s]));
      end
    end
  end

  // ===========================================================================
  // Environment rules
  // ===========================================================================

  // The planner works on one command at a time, with at most SLOTS commands
  // in flight. It pushes FRESH before LIVE, never to a full queue, and
  // commits or aborts a command before its end.
  logic env_push_ok;
  logic env_life_ok;
  logic env_fair_ok;
  logic cur_settled;

  assign cur_settled = h_committed_q[cur_slot] || h_aborted_q[cur_slot];
  assign env_push_ok = !push_i || (env_room && (push_queue_i < 2'(NUM_WQ)) &&
      !queue_full[push_queue_i] && !h_aborted_q[cur_slot] && !h_ended_q[cur_slot] &&
      !abort_i && !((push_cls_i == WQ_FRESH) && h_live_pushed_q[cur_slot]));
  assign env_life_ok = !(commit_i && abort_i) &&
      (!(commit_i || abort_i) || (env_room && !cur_settled && !h_ended_q[cur_slot])) &&
      (!end_i || (env_room && cur_settled && !h_ended_q[cur_slot]));

  always_comb begin
    env_fair_ok = 1'b1;
    for (int q = 0; q < NUM_WQ; q++) begin
      if (head_eligible[q] && !root_head[q] && !perform_i[q] &&
          (fair_q[q] >= FAIR_W'(FAIR_WAIT - 1))) begin
        env_fair_ok = 1'b0;
      end
    end
  end

  assign head_eligible_o = head_eligible;
  assign pop_o           = head_pop;
  assign full_o          = queue_full;
  assign done_valid_o    = done_valid;
  assign cur_seq_o       = cur_seq_q;
  assign env_room_o      = env_room;
  assign cur_settled_o   = cur_settled;
  assign cur_ended_o     = h_ended_q[cur_slot];
  assign cur_live_o      = h_live_pushed_q[cur_slot];

  // ===========================================================================
  // Proof properties
  // ===========================================================================

`ifdef FORMAL
  // The progress run takes the safety properties, proved on their own, as
  // assumptions
`ifdef HF_FORMAL_ASSUME_SAFE
`define HF_FV_SAFE(name, expr) name : assume (expr);
`else
`define HF_FV_SAFE(name, expr) name : assert (expr);
`endif

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (env_push_ok);
    assume (env_life_ok);
    assume (env_fair_ok);
  end

  always_comb begin
    if (rst_ni) begin
      `HF_FV_SAFE(p_done_in_order, !done_valid || done_ok)
      `HF_FV_SAFE(p_root_eligible, !root_done || root_eligible_q[0])
      `HF_FV_SAFE(p_committed, &(~head_eligible | head_committed))
      `HF_FV_SAFE(p_live_order, &(~head_eligible | live_clear))
      `HF_FV_SAFE(p_window, window_ok)
      `HF_FV_SAFE(p_root, root_ok)
      `HF_FV_SAFE(p_slots, &slot_ok)
      `HF_FV_SAFE(p_queues, &queue_ok)
      `HF_FV_SAFE(p_no_stall, !oldest_busy || oldest_moving)
`ifdef HF_FORMAL_PROGRESS
      p_progress : assert (wait_q < WAIT_W'(BOUND));
`endif
      // The age agreement is proved one rank at a time by the ages runs,
      // which take no rule 7 property, and the rule 7 run assumes it
`ifdef HF_FORMAL_RULE7
      p_rule7 : assert (&(~head_eligible | r7_clear));
      p_rule7_ages : assume (&r7_ages_ok);
`endif
`ifdef HF_FORMAL_AGE_RANK
      p_rule7_ages : assert (r7_ages_ok[`HF_FORMAL_AGE_RANK]);
`endif

      c_live_eligible : cover (head_eligible[2] && head[2].cls == WQ_LIVE && head[2].seq == 8'd1);
      c_done_two : cover (done_valid && (done_seq == 8'd1));
      c_live_behind : cover (head_eligible[1] && (head[1].cls == WQ_LIVE) &&
                             (head[1].seq == expect_done_q + 1'b1));
      c_root_done : cover (root_done);
    end
  end
`undef HF_FV_SAFE
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_env_push : assume property (@(posedge clk_i) disable iff (!rst_ni) env_push_ok);
  a_env_life : assume property (@(posedge clk_i) disable iff (!rst_ni) env_life_ok);
  a_env_fair : assume property (@(posedge clk_i) disable iff (!rst_ni) env_fair_ok);

  `HF_ASSERT(s_done_in_order, done_valid |-> done_ok)
  `HF_ASSERT(s_progress, h_ended_q[oldest_slot] |-> ##[0:BOUND-1] done_valid)
  `HF_ASSERT(s_root_eligible, root_done |-> $past(head_eligible[0] && root_head[0]))
  `HF_ASSERT(s_window, window_ok)
  `HF_ASSERT(s_root, root_ok)
  `HF_ASSERT(s_slots, &slot_ok)
  `HF_ASSERT(s_queues, &queue_ok)
  `HF_ASSERT(s_no_stall, oldest_busy |-> oldest_moving)
  `HF_ASSERT(s_rule7, &(~head_eligible | r7_clear))
  `HF_ASSERT(s_rule7_ages, &r7_ages_ok)
  `HF_ASSERT(s_record, done_valid |-> (tel_rec.summary == h_sum_q[oldest_slot]) &&
             (tel_rec.entry_writes == h_entry_q[oldest_slot]) &&
             (tel_rec.header_writes == h_header_q[oldest_slot]) &&
             (tel_rec.stamp == h_stamp_q[oldest_slot]) && !tel_rec.stamp_over)

  for (genvar q = 0; q < NUM_WQ; q++) begin : g_rules
    `HF_ASSERT(s_committed, head_eligible[q] |-> head_committed[q])
    `HF_ASSERT(s_live_order, (head_eligible[q] && head[q].cls == WQ_LIVE) |->
               (own_fresh_clear[q] && older_clear[q]))
  end

  c_live_eligible : cover property (@(posedge clk_i) disable iff (!rst_ni)
      head_eligible[2] && head[2].cls == WQ_LIVE);
  c_long_wait : cover property (@(posedge clk_i) disable iff (!rst_ni) wait_q >= WAIT_W'(32));
  c_root_done : cover property (@(posedge clk_i) disable iff (!rst_ni) root_done);
`endif

endmodule
