// =============================================================================
// hf_write_queue_formal.sv : write queue against a reference queue
// =============================================================================

`include "hf_assert.svh"

module hf_write_queue_formal
  import hf_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Planner side
    input logic                  push_i,
    input hf_wq_op_t             push_op_i,
    input logic                  commit_i,
    input logic                  abort_i,
    input logic      [SEQ_W-1:0] abort_seq_i,

    // Scheduler side
    input logic       pop_i,
    input hf_rd_req_t hz_req_i,

    // Sequencer's eligibility of the head
    input logic eligible_i,

    output logic      full_o,
    output logic      head_valid_o,
    output hf_wq_op_t head_o,
    output logic      next_valid_o,
    output hf_wq_op_t next_o,
    output logic      hz_hit_o,
    output logic      head_eligible_o,

    // Planner state, for a testbench that drives legal stimulus
    output logic [SEQ_W-1:0] open_seq_o,
    output logic             open_committed_o,
    output logic             open_aborted_o,
    output logic             head_committed_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = PTR_W + 1;
  localparam int unsigned WINDOW = 4;

  // ===========================================================================
  // Unit
  // ===========================================================================

  hf_write_queue #(
      .DEPTH(DEPTH)
  ) u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push_i),
      .push_op_i      (push_op_i),
      .full_o         (full_o),
      .abort_i        (abort_i),
      .abort_seq_i    (abort_seq_i),
      .head_valid_o   (head_valid_o),
      .head_o         (head_o),
      .pop_i          (pop_i),
      .next_valid_o   (next_valid_o),
      .next_o         (next_o),
      .eligible_i     (eligible_i),
      .head_eligible_o(head_eligible_o),
      .hz_req_i       (hz_req_i),
      .hz_hit_o       (hz_hit_o)
  );

  // ===========================================================================
  // Planner model
  // ===========================================================================

  // The newest command is the only one that can be uncommitted. A push with
  // the next sequence number opens a new command once the newest is settled.
  logic [SEQ_W-1:0] open_seq_q;
  logic             open_committed_q;
  logic             open_aborted_q;
  logic             push_same;
  logic             push_next;

  assign push_same = push_i && (push_op_i.seq == open_seq_q);
  assign push_next = push_i && (push_op_i.seq == open_seq_q + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_seq_q       <= '0;
      open_committed_q <= 1'b0;
      open_aborted_q   <= 1'b0;
    end else if (push_next) begin
      open_seq_q       <= push_op_i.seq;
      open_committed_q <= commit_i;
      open_aborted_q   <= 1'b0;
    end else begin
      if (commit_i) begin
        open_committed_q <= 1'b1;
      end
      if (abort_i) begin
        open_aborted_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  // Slot 0 is the head. Aborted ops are the newest, so an abort shortens the
  // queue from the tail.
  hf_wq_op_t              ref_q              [DEPTH];
  hf_wq_op_t              ref_d              [DEPTH];
  logic      [FILL_W-1:0] ref_count_q;
  logic      [FILL_W-1:0] ref_count_d;
  logic      [ DEPTH-1:0] ref_valid;
  logic      [ DEPTH-1:0] ref_aborted;
  logic      [ DEPTH-1:0] ref_hazard;
  logic                   ref_hz_hit;
  logic                   ref_hz_push;
  logic                   ref_abort_tail;
  logic                   ref_head_committed;
  logic      [ SEQ_W-1:0] ref_oldest_seq;
  logic      [ SEQ_W-1:0] ref_age            [DEPTH];
  logic                   ref_ordered;

  always_comb begin
    logic [FILL_W-1:0] dropped;
    dropped = '0;
    ref_abort_tail = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      ref_valid[i] = (FILL_W'(i) < ref_count_q);
      ref_aborted[i] = ref_valid[i] && abort_i && (ref_q[i].seq == abort_seq_i);
      ref_hazard[i]  = ref_valid[i] && (ref_q[i].array == hz_req_i.array) &&
          (ref_q[i].bank == hz_req_i.bank) && (ref_q[i].row == hz_req_i.row);
      dropped = dropped + FILL_W'(ref_aborted[i]);
      if ((i > 0) && ref_aborted[i-1] && !ref_aborted[i] && ref_valid[i]) begin
        ref_abort_tail = 1'b0;
      end
    end
    ref_hz_push = push_i && (push_op_i.array == hz_req_i.array) &&
        (push_op_i.bank == hz_req_i.bank) && (push_op_i.row == hz_req_i.row);
    ref_hz_hit = (|ref_hazard) || ref_hz_push;

    // Queued ops sit in command order within the window
    ref_ordered = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      ref_age[i] = open_seq_q - ref_q[i].seq;
      if (ref_valid[i] && (ref_age[i] >= SEQ_W'(WINDOW))) begin
        ref_ordered = 1'b0;
      end
      if (ref_valid[i] && open_aborted_q && (ref_age[i] == '0)) begin
        ref_ordered = 1'b0;
      end
      if ((i > 0) && ref_valid[i] && (ref_age[i] > ref_age[i-1])) begin
        ref_ordered = 1'b0;
      end
    end

    // Pop, abort, then push
    ref_count_d = ref_count_q - dropped;
    for (int i = 0; i < DEPTH; i++) begin
      ref_d[i] = ref_q[i];
    end
    if (pop_i) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        ref_d[i] = ref_q[i+1];
      end
      ref_count_d = ref_count_d - 1'b1;
    end
    if (push_i) begin
      ref_d[ref_count_d[PTR_W-1:0]] = push_op_i;
      ref_count_d = ref_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
    end else begin
      ref_count_q <= ref_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DEPTH; i++) begin
      ref_q[i] <= ref_d[i];
    end
  end

  assign ref_oldest_seq     = ref_q[0].seq;
  assign ref_head_committed = (ref_oldest_seq != open_seq_q) || open_committed_q;

  // Head and eligibility one cycle back, for the registered eligibility
  logic      past_eligible_q;
  hf_wq_op_t past_head_q;
  logic      kind_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_eligible_q <= 1'b0;
    end else begin
      past_eligible_q <= eligible_i;
    end
  end

  always_ff @(posedge clk_i) begin
    past_head_q <= ref_q[0];
  end

  assign kind_kept = past_eligible_q && (ref_q[0].seq == past_head_q.seq) &&
      (ref_q[0].cls == past_head_q.cls) && (ref_q[0].array == past_head_q.array);

  // The entry behind the head is offered when it shares the head's kind
  logic ref_next_valid;

  assign ref_next_valid = (ref_count_q > FILL_W'(1)) && (ref_q[1].seq == ref_q[0].seq) &&
      (ref_q[1].cls == ref_q[0].cls) && (ref_q[1].array == ref_q[0].array);

  assign open_seq_o = open_seq_q;
  assign open_committed_o = open_committed_q;
  assign open_aborted_o = open_aborted_q;
  assign head_committed_o = ref_head_committed;

  // ===========================================================================
  // Environment rules
  // ===========================================================================

  // Pushes never meet a full queue, and a new command opens only while the
  // oldest queued op is within the sequencer window of four commands
  logic env_push_ok;
  logic env_abort_ok;
  logic env_commit_ok;
  logic env_pop_ok;
  logic env_window_ok;
  logic env_eligible_ok;

  assign env_window_ok = (ref_count_q == '0) ||
      ((SEQ_W'(open_seq_q + 1'b1) - ref_oldest_seq) < SEQ_W'(WINDOW));
  assign env_push_ok = !push_i || ((ref_count_q != FILL_W'(DEPTH)) && !abort_i &&
      ((push_same && !open_aborted_q) ||
       (push_next && (open_committed_q || open_aborted_q) && env_window_ok)));
  assign env_abort_ok = !abort_i ||
      ((abort_seq_i == open_seq_q) && !open_committed_q && !open_aborted_q && !commit_i);
  assign env_commit_ok = !commit_i || !open_aborted_q;
  assign env_pop_ok = !pop_i || ((ref_count_q != '0) && ref_head_committed);
  assign env_eligible_ok = !eligible_i || ((ref_count_q != '0) && ref_head_committed);

  // ===========================================================================
  // Proof properties
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (env_push_ok);
    assume (env_abort_ok);
    assume (env_commit_ok);
    assume (env_pop_ok);
    assume (env_eligible_ok);
  end

  always_comb begin
    if (rst_ni) begin
      // Ports
      p_head_valid : assert (head_valid_o == (ref_count_q != '0));
      p_head_op : assert (!head_valid_o || (head_o == ref_q[0]));
      p_full : assert (full_o == (ref_count_q == FILL_W'(DEPTH)));
      p_hazard : assert (hz_hit_o == ref_hz_hit);
      p_no_overflow : assert (ref_count_q <= FILL_W'(DEPTH));
      p_abort_tail : assert (ref_abort_tail);
      p_ordered : assert (ref_ordered);
      p_eligible_committed : assert (!head_eligible_o || (head_valid_o && ref_head_committed));
      p_eligible_kind : assert (!head_eligible_o || kind_kept);
      p_next_valid : assert (next_valid_o == ref_next_valid);
      p_next_op : assert (!next_valid_o || (next_o == ref_q[1]));

      // Internal state matches the reference
      p_count : assert (u_queue.count_q == ref_count_q);
      p_tail : assert (u_queue.wr_ptr_q == u_queue.rd_ptr_q + PTR_W'(ref_count_q));
      p_head_reg : assert (!ref_valid[0] || (u_queue.head_q == ref_q[0]));
      p_next_reg : assert (!ref_valid[1] || (u_queue.next_q == ref_q[1]));
      for (int i = 0; i < DEPTH; i++) begin
        assert (!ref_valid[i] || (u_queue.entry_q[u_queue.rd_ptr_q+PTR_W'(i)] == ref_q[i]));
        assert (u_queue.occupied_q[u_queue.rd_ptr_q+PTR_W'(i)] == ref_valid[i]);
      end

      // Kind flag of each queued op against the op before it
      for (int i = 1; i < DEPTH; i++) begin
        assert (!ref_valid[i] || (u_queue.same_prev_q[u_queue.rd_ptr_q+PTR_W'(i)] ==
                ((ref_q[i].seq == ref_q[i-1].seq) && (ref_q[i].cls == ref_q[i-1].cls) &&
                 (ref_q[i].array == ref_q[i-1].array))));
      end

      c_full : cover (full_o);
      c_hazard_head : cover (hz_hit_o && ref_hazard[0] && !ref_hazard[1]);
      c_hazard_tail : cover (hz_hit_o && ref_hazard[DEPTH-1] && !ref_hazard[0]);
      c_abort_two : cover (abort_i && (ref_aborted == DEPTH'(6)) && pop_i);
      c_push_pop : cover ((ref_count_q == FILL_W'(DEPTH - 1)) && pop_i && push_i);
      c_hazard_push : cover (hz_hit_o && ref_hz_push && (ref_hazard == '0));
      c_eligible_kept : cover (head_eligible_o && (ref_q[0] != past_head_q));
      c_next_pop : cover (next_valid_o && pop_i && push_i && (ref_count_q == FILL_W'(2)));
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_env_push :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_push_ok);
  a_env_abort :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_abort_ok);
  a_env_commit :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_commit_ok);
  a_env_pop :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_pop_ok);
  a_env_eligible :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_eligible_ok);

  `HF_ASSERT(s_head_valid, head_valid_o == (ref_count_q != '0))
  `HF_ASSERT(s_head_op, head_valid_o |-> (head_o == ref_q[0]))
  `HF_ASSERT(s_full, full_o == (ref_count_q == FILL_W'(DEPTH)))
  `HF_ASSERT(s_hazard, hz_hit_o == ref_hz_hit)
  `HF_ASSERT(s_no_overflow, ref_count_q <= FILL_W'(DEPTH))
  `HF_ASSERT(s_abort_tail, abort_i |-> ref_abort_tail)
  `HF_ASSERT(s_ordered, ref_ordered)
  `HF_ASSERT(s_eligible_committed, head_eligible_o |-> (head_valid_o && ref_head_committed))
  `HF_ASSERT(s_eligible_kind, head_eligible_o |-> kind_kept)
  `HF_ASSERT(s_next_valid, next_valid_o == ref_next_valid)
  `HF_ASSERT(s_next_op, next_valid_o |-> (next_o == ref_q[1]))
  `HF_ASSERT(s_count, u_queue.count_q == ref_count_q)
  `HF_ASSERT(s_tail, u_queue.wr_ptr_q == u_queue.rd_ptr_q + PTR_W'(ref_count_q))

  for (genvar i = 0; i < DEPTH; i++) begin : g_slot
    `HF_ASSERT(s_slot, ref_valid[i] |-> (u_queue.entry_q[u_queue.rd_ptr_q+PTR_W'(i)] == ref_q[i]))
    `HF_ASSERT(s_occupied, u_queue.occupied_q[u_queue.rd_ptr_q+PTR_W'(i)] == ref_valid[i])
  end

  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_o);
  c_hazard_tail :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      hz_hit_o && ref_hazard[DEPTH-1] && !ref_hazard[0]);
  c_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_i && (ref_aborted != '0));
  c_push_pop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (ref_count_q == FILL_W'(DEPTH - 1)) && pop_i && push_i);
  c_eligible_kept :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      head_eligible_o && (ref_q[0] != past_head_q));
`endif

endmodule
