// =============================================================================
// hf_reclaim_wait.sv : holds unlinked chunks until their drain
// =============================================================================

`include "hf_assert.svh"

module hf_reclaim_wait
  import hf_pkg::*;
#(
    parameter int unsigned ID_W  = 13,
    parameter int unsigned SLOTS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Unlinked chunk and the command that unlinked it
    input logic             reclaim_i,
    input logic [ ID_W-1:0] reclaim_id_i,
    input logic [SEQ_W-1:0] seq_i,

    // Command completions, in sequence order
    input logic             done_valid_i,
    input logic [SEQ_W-1:0] done_seq_i,

    // Oldest-slot-first drained chunk
    output logic            ready_o,
    output logic [ID_W-1:0] ready_id_o,
    input  logic            take_i,
    output logic            full_o
);

  localparam int unsigned IDX_W = $clog2(SLOTS);
  localparam int unsigned TIMER_W = $clog2(LOOKUP_LATENCY);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  logic               done_seen_q;
  logic [  SEQ_W-1:0] last_done_q;
  logic               done_seen_d;
  logic [  SEQ_W-1:0] last_done_d;
  logic               done_now;

  logic [  SLOTS-1:0] valid_q;
  logic [  SLOTS-1:0] done_q;
  logic [   ID_W-1:0] id_q        [SLOTS];
  logic [  SEQ_W-1:0] seq_q       [SLOTS];
  logic [TIMER_W-1:0] timer_q     [SLOTS];
  logic [  SLOTS-1:0] ready_q;
  logic [  SLOTS-1:0] ready_d;
  logic [  IDX_W-1:0] ready_idx;
  logic               free_any;
  logic [  IDX_W-1:0] free_idx;

  // Sequence order: a is b or later
  function automatic logic seq_reached(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return !diff[SEQ_W-1];
  endfunction

  // ===========================================================================
  // Last completed command
  // ===========================================================================

  assign done_seen_d = done_seen_q || done_valid_i;
  assign last_done_d = done_valid_i ? done_seq_i : last_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_seen_q <= 1'b0;
      last_done_q <= '0;
    end else begin
      done_seen_q <= done_seen_d;
      last_done_q <= last_done_d;
    end
  end

  // A reclaim can name a command that has already completed. Only a few
  // commands are in flight, so half the sequence space tells the two apart.
  assign done_now = done_seen_d && seq_reached(last_done_d, seq_i);

  // ===========================================================================
  // Slots
  // ===========================================================================

  // Ready flags are registers, so the pick and the list operation behind it
  // start from flops. A flag is set in the cycle before its timer runs out.
  always_comb begin
    ready_o   = 1'b0;
    ready_idx = '0;
    free_any  = 1'b0;
    free_idx  = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (ready_q[i]) begin
        ready_o   = 1'b1;
        ready_idx = IDX_W'(i);
      end
      if (!valid_q[i]) begin
        free_any = 1'b1;
        free_idx = IDX_W'(i);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      ready_d[i] = valid_q[i] && done_q[i] && (timer_q[i] <= TIMER_W'(1)) &&
          !(take_i && ready_idx == IDX_W'(i));
    end
  end

  assign ready_id_o = id_q[ready_idx];
  assign full_o     = !free_any;

  // The timer starts at completion, or at the reclaim when that comes later,
  // and runs out one lookup latency after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      done_q  <= '0;
      ready_q <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        id_q[i]    <= '0;
        seq_q[i]   <= '0;
        timer_q[i] <= '0;
      end
    end else begin
      ready_q <= ready_d;
      for (int i = 0; i < SLOTS; i++) begin
        if (valid_q[i] && !done_q[i]) begin
          if (done_valid_i && seq_reached(done_seq_i, seq_q[i])) begin
            done_q[i]  <= 1'b1;
            timer_q[i] <= TIMER_W'(LOOKUP_LATENCY - 1);
          end
        end else if (timer_q[i] != '0) begin
          timer_q[i] <= timer_q[i] - TIMER_W'(1);
        end
      end

      if (take_i) begin
        valid_q[ready_idx] <= 1'b0;
      end

      if (reclaim_i && free_any) begin
        valid_q[free_idx] <= 1'b1;
        done_q[free_idx]  <= done_now;
        id_q[free_idx]    <= reclaim_id_i;
        seq_q[free_idx]   <= seq_i;
        timer_q[free_idx] <= TIMER_W'(LOOKUP_LATENCY - 1);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_slots_power_of_two, SLOTS >= 2 && (SLOTS & (SLOTS - 1)) == 0)
  `HF_ASSERT_STATIC(a_timer_fits, (1 << TIMER_W) >= LOOKUP_LATENCY)

  logic             id_waiting;
  logic [SLOTS-1:0] ready_now;

  always_comb begin
    id_waiting = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      id_waiting   = id_waiting || (valid_q[i] && id_q[i] == reclaim_id_i);
      ready_now[i] = valid_q[i] && done_q[i] && (timer_q[i] == '0);
    end
  end

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_no_overflow, reclaim_i |-> free_any)
  `HF_ASSERT(a_take_ready, take_i |-> ready_o)
  `HF_ASSERT(a_no_duplicate, reclaim_i |-> !id_waiting)
  `HF_ASSERT(a_ready_timer, ready_q == ready_now)
  `HF_ASSERT_KNOWN(a_ready_known, ready_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
