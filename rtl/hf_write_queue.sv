// =============================================================================
// hf_write_queue.sv : ordered word-write queue with hazard CAM
// =============================================================================

`include "hf_assert.svh"

module hf_write_queue
  import hf_pkg::*;
#(
    parameter int unsigned DEPTH = WQ_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      push_i,
    input  hf_wq_op_t push_op_i,
    output logic      full_o,

    input logic             abort_i,
    input logic [SEQ_W-1:0] abort_seq_i,

    output logic      head_valid_o,
    output hf_wq_op_t head_o,
    input  logic      pop_i,

    // Entry behind the head, offered only when it shares the head's command,
    // class and array
    output logic      next_valid_o,
    output hf_wq_op_t next_o,

    // Head eligibility from the sequencer, registered for the schedulers
    input  logic eligible_i,
    output logic head_eligible_o,

    input  hf_rd_req_t hz_req_i,
    output logic       hz_hit_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = PTR_W + 1;

  // ===========================================================================
  // Storage and pointers
  // ===========================================================================

  hf_wq_op_t              entry_q     [DEPTH];
  logic      [ PTR_W-1:0] rd_ptr_q;
  logic      [ PTR_W-1:0] rd_ptr_d;
  logic      [ PTR_W-1:0] wr_ptr_q;
  logic      [ PTR_W-1:0] wr_ptr_d;
  logic      [FILL_W-1:0] count_q;
  logic      [FILL_W-1:0] count_d;
  logic      [FILL_W-1:0] count_stay;

  logic      [ DEPTH-1:0] occupied_q;
  logic      [ DEPTH-1:0] occupied_d;
  logic      [ DEPTH-1:0] abort_match;
  logic      [ DEPTH-1:0] abort_first;
  logic      [ DEPTH-1:0] kept;
  logic      [ PTR_W-1:0] first_ptr;
  logic      [ PTR_W-1:0] tail_ptr;
  logic      [ DEPTH-1:0] tail_slot;
  logic      [ PTR_W-1:0] kept_span;
  logic      [FILL_W-1:0] kept_count;
  logic                   do_push;

  // Aborted ops sit at the tail, so dropping them rewinds the write pointer to
  // the first aborted slot. That slot is found from the matches of each slot
  // and its neighbour, not by counting the matches, which keeps the compare
  // short of the pointers and of the write enables of every entry.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      abort_match[i] = abort_i && occupied_q[i] && (entry_q[i].seq == abort_seq_i);
    end
    for (int i = 0; i < DEPTH; i++) begin
      abort_first[i] = abort_match[i] && !abort_match[PTR_W'(i+DEPTH-1)];
    end
  end

  always_comb begin
    first_ptr = '0;
    for (int i = 0; i < DEPTH; i++) begin
      first_ptr = first_ptr | (abort_first[i] ? PTR_W'(i) : '0);
    end
  end

  // A full queue of one aborted command has no first slot, and empties
  assign kept       = occupied_q & ~abort_match;
  assign tail_ptr   = (|abort_first) ? first_ptr : wr_ptr_q;
  assign tail_slot  = (|abort_first) ? abort_first : (DEPTH'(1) << wr_ptr_q);
  assign kept_span  = tail_ptr - rd_ptr_q;
  assign kept_count = (|abort_match) ? FILL_W'(kept_span) : count_q;
  assign do_push    = push_i && !(abort_i && (push_op_i.seq == abort_seq_i));

  always_comb begin
    rd_ptr_d   = rd_ptr_q;
    wr_ptr_d   = tail_ptr;
    occupied_d = kept;

    if (pop_i) begin
      rd_ptr_d             = rd_ptr_q + 1'b1;
      occupied_d[rd_ptr_q] = 1'b0;
    end
    if (do_push) begin
      wr_ptr_d   = tail_ptr + 1'b1;
      occupied_d = occupied_d | tail_slot;
    end
    count_stay = kept_count + FILL_W'(do_push);
    count_d    = pop_i ? (count_stay - 1'b1) : count_stay;
  end

  // Each slot's occupancy is held in a flop of its own rather than decoded
  // from the pointers, because the hazard compare and the head load both
  // start from it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q   <= '0;
      wr_ptr_q   <= '0;
      count_q    <= '0;
      occupied_q <= '0;
    end else begin
      rd_ptr_q   <= rd_ptr_d;
      wr_ptr_q   <= wr_ptr_d;
      count_q    <= count_d;
      occupied_q <= occupied_d;
    end
  end

  // Op payloads are datapath and need no reset
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (do_push && tail_slot[i]) begin
        entry_q[i] <= push_op_i;
      end
    end
  end

  // Same command, class and array as the op in the slot before, worked out
  // as the op is written. The slot before is older and stays in place until
  // popped, so the flag holds for as long as both slots are kept.
  logic [DEPTH-1:0] same_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_prev_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (do_push && tail_slot[i]) begin
          same_prev_q[i] <= (push_op_i.seq == entry_q[PTR_W'(i+DEPTH-1)].seq) &&
              (push_op_i.cls == entry_q[PTR_W'(i+DEPTH-1)].cls) &&
              (push_op_i.array == entry_q[PTR_W'(i+DEPTH-1)].array);
        end
      end
    end
  end

  // The head op and the op behind it are held in registers of their own,
  // loaded ahead of each pop, so that the read muxes of the entries end at a
  // register instead of running into the bank schedulers.
  hf_wq_op_t             head_q;
  hf_wq_op_t             head_d;
  hf_wq_op_t             head_pop;
  hf_wq_op_t             head_hold;
  hf_wq_op_t             next_q;
  hf_wq_op_t             next_d;
  hf_wq_op_t             next_pop;
  hf_wq_op_t             next_hold;
  logic      [PTR_W-1:0] next_ptr;
  logic      [PTR_W-1:0] after_ptr;

  assign next_ptr  = rd_ptr_q + 1'b1;
  assign after_ptr = rd_ptr_q + PTR_W'(2);

  // The op behind the head already sits in its register whenever its slot
  // is kept, so a pop loads the head from there and only the next op reads
  // the entries. Kept slots run on from the read pointer, so a push lands at
  // the head or next slot exactly when that slot is the first one not kept.
  // The push op is taken there whether or not it is pushed, because a slot
  // past the count is never read, and the late push valid then stays out of
  // the load.
  assign head_pop  = kept[next_ptr] ? next_q : push_op_i;
  assign head_hold = kept[rd_ptr_q] ? head_q : push_op_i;
  assign next_pop  = kept[after_ptr] ? entry_q[after_ptr] : push_op_i;
  assign next_hold = kept[next_ptr] ? next_q : push_op_i;
  assign head_d    = pop_i ? head_pop : head_hold;
  assign next_d    = pop_i ? next_pop : next_hold;

  always_ff @(posedge clk_i) begin
    head_q <= head_d;
    next_q <= next_d;
  end

  assign head_o = head_q;
  assign next_o = next_q;

  // ===========================================================================
  // Full and head eligibility
  // ===========================================================================

  // All of them leave the queue from flops. The full and valid flags are the
  // count's own compares moved ahead of the register, so they are exact in
  // every cycle. The pop is the scheduler's late grant, so each flag is
  // formed for both outcomes and the pop drives only the final select.
  logic full_q;
  logic valid_q;
  logic eligible_q;
  logic next_valid_q;
  logic head_same;
  logic next_same_pop;
  logic next_same_hold;
  logic next_same_head;
  logic push_same_head;
  logic push_same_next;

  // The sequencer's eligibility of an op depends only on its command, class
  // and array, so a new head of the same kind keeps it across a pop. Any
  // other new head waits one cycle for its own. The kinds are compared
  // between registered ops and the push op, and the slot flags only select
  // among the results, so the read pointer stays off the compares.
  assign next_same_head = (next_q.seq == head_q.seq) && (next_q.cls == head_q.cls) &&
      (next_q.array == head_q.array);
  assign push_same_head = (push_op_i.seq == head_q.seq) && (push_op_i.cls == head_q.cls) &&
      (push_op_i.array == head_q.array);
  assign push_same_next = (push_op_i.seq == next_q.seq) && (push_op_i.cls == next_q.cls) &&
      (push_op_i.array == next_q.array);

  // New head after a pop against the old one
  assign head_same = kept[next_ptr] ? next_same_head : push_same_head;

  // On a pop the two ops behind the head become head and next. When both are
  // queued their flag is read, so no entry read reaches the compare.
  assign next_same_pop = kept[after_ptr] ? same_prev_q[after_ptr] :
      (!kept[next_ptr] || push_same_next);
  assign next_same_hold = kept[next_ptr] ? next_same_head : (!kept[rd_ptr_q] || push_same_head);

  // Flags after the cycle, without and with a pop
  logic [1:0] full_d;
  logic [1:0] valid_d;
  logic [1:0] eligible_d;
  logic [1:0] next_valid_d;

  assign full_d[0]       = (count_stay == FILL_W'(DEPTH));
  assign full_d[1]       = (count_stay == FILL_W'(DEPTH + 1));
  assign valid_d[0]      = (count_stay != '0);
  assign valid_d[1]      = (count_stay > FILL_W'(1));
  assign eligible_d[0]   = eligible_i && valid_d[0];
  assign eligible_d[1]   = eligible_i && head_same && valid_d[1];
  assign next_valid_d[0] = (count_stay > FILL_W'(1)) && next_same_hold;
  assign next_valid_d[1] = (count_stay > FILL_W'(2)) && next_same_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q       <= 1'b0;
      valid_q      <= 1'b0;
      eligible_q   <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      full_q       <= full_d[pop_i];
      valid_q      <= valid_d[pop_i];
      eligible_q   <= eligible_d[pop_i];
      next_valid_q <= next_valid_d[pop_i];
    end
  end

  assign full_o          = full_q;
  assign head_valid_o    = valid_q;
  assign head_eligible_o = eligible_q;
  assign next_valid_o    = next_valid_q;

  // ===========================================================================
  // Hazard CAM
  // ===========================================================================

  // The op pushed in this cycle counts as queued, because the planner read
  // registers the check and is offered only in the next cycle
  logic [DEPTH-1:0] hz_match;
  logic             hz_push;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      hz_match[i] = occupied_q[i] &&
          (entry_q[i].array == hz_req_i.array) &&
          (entry_q[i].bank == hz_req_i.bank) &&
          (entry_q[i].row == hz_req_i.row);
    end
  end

  assign hz_push = push_i && (push_op_i.array == hz_req_i.array) &&
      (push_op_i.bank == hz_req_i.bank) && (push_op_i.row == hz_req_i.row);
  assign hz_hit_o = (|hz_match) || hz_push;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Slot i holds an op when its distance from the read pointer is below count
  logic [DEPTH-1:0] occupied_span;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic [PTR_W-1:0] distance;
      distance         = PTR_W'(i) - rd_ptr_q;
      occupied_span[i] = (FILL_W'(distance) < count_q);
    end
  end

  // A request that found no hazard finds no op of its word in the next cycle,
  // the cycle in which the planner offers it
  hf_rd_req_t             hz_req_q;
  logic                   hz_clear_q;
  logic       [DEPTH-1:0] hz_late_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hz_req_q   <= '0;
      hz_clear_q <= 1'b0;
    end else begin
      hz_req_q   <= hz_req_i;
      hz_clear_q <= !hz_hit_o;
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      hz_late_match[i] = occupied_q[i] && (entry_q[i].array == hz_req_q.array) &&
          (entry_q[i].bank == hz_req_q.bank) && (entry_q[i].row == hz_req_q.row);
    end
  end

  // Every aborted op lies within the last abort_count slots before the tail
  logic [FILL_W-1:0] abort_count;
  logic              abort_is_tail;

  always_comb begin
    abort_count = '0;
    for (int i = 0; i < DEPTH; i++) begin
      abort_count = abort_count + FILL_W'(abort_match[i]);
    end
  end

  always_comb begin
    abort_is_tail = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      logic [PTR_W-1:0] from_tail;
      from_tail = wr_ptr_q - PTR_W'(i) - 1'b1;
      if (abort_match[i] && (FILL_W'(from_tail) >= abort_count)) begin
        abort_is_tail = 1'b0;
      end
    end
  end
`endif

  `HF_ASSERT_STATIC(a_depth_pow2, DEPTH == (1 << PTR_W))
  `HF_ASSERT_STATIC(a_depth_next, DEPTH >= 4)
  `HF_ASSERT(a_no_push_full, push_i |-> !full_o)
  `HF_ASSERT(a_no_pop_empty, pop_i |-> head_valid_o)
  `HF_ASSERT(a_abort_tail_only, abort_i |-> abort_is_tail)
  `HF_ASSERT(a_abort_keeps_popped, (abort_i && pop_i) |-> (head_o.seq != abort_seq_i))
  `HF_ASSERT(a_no_push_aborted, (abort_i && push_i) |-> (push_op_i.seq != abort_seq_i))
  `HF_ASSERT(a_count_range, count_q <= FILL_W'(DEPTH))
  `HF_ASSERT(a_tail_slot, tail_slot == (DEPTH'(1) << tail_ptr))
  `HF_ASSERT(a_tail_rewind, tail_ptr == (wr_ptr_q - PTR_W'(abort_count)))
  `HF_ASSERT(a_kept_count, kept_count == (count_q - abort_count))
  `HF_ASSERT(a_head_copy, head_valid_o |-> (head_q == entry_q[rd_ptr_q]))
  `HF_ASSERT(a_next_copy, next_valid_o |-> (next_q == entry_q[next_ptr]))
  `HF_ASSERT(a_next_queued, next_valid_o |-> (count_q > FILL_W'(1)))
  `HF_ASSERT(
      a_same_prev,
      occupied_q[next_ptr] && occupied_q[after_ptr] |-> same_prev_q[after_ptr] == ((entry_q[after_ptr].seq == entry_q[next_ptr].seq) && (entry_q[after_ptr].cls == entry_q[next_ptr].cls) && (entry_q[after_ptr].array == entry_q[next_ptr].array)))
  `HF_ASSERT(
      a_next_same,
      next_valid_o |-> (next_q.seq == head_q.seq) && (next_q.cls == head_q.cls) && (next_q.array == head_q.array))
  `HF_ASSERT(a_occupied_span, occupied_q == occupied_span)
  `HF_ASSERT(a_full_exact, full_o == (count_q == FILL_W'(DEPTH)))
  `HF_ASSERT(a_valid_exact, head_valid_o == (count_q != '0))
  `HF_ASSERT(a_hz_clear_holds, hz_clear_q |-> (hz_late_match == '0))
  `HF_ASSERT(a_eligible_valid, head_eligible_o |-> head_valid_o)
  `HF_ASSERT(a_eligible_kept, head_eligible_o |-> eligible_i)
  `HF_ASSERT_KNOWN(a_head_valid_known, head_valid_o)

endmodule
