// =============================================================================
// hf_reclaim_wait_formal.sv : drain wait against per-chunk drain ages
// =============================================================================

`include "hf_assert.svh"

module hf_reclaim_wait_formal
  import hf_pkg::*;
#(
    parameter int unsigned ID_W  = 2,
    parameter int unsigned SLOTS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             reclaim_i,
    input logic [ ID_W-1:0] reclaim_id_i,
    input logic [SEQ_W-1:0] reclaim_seq_i,
    input logic             done_valid_i,
    input logic             take_i,

    output logic             ready_o,
    output logic [ID_W-1:0]  ready_id_o,
    output logic             full_o,
    output logic [SEQ_W-1:0] done_seq_o,
    output logic [(1<<ID_W)-1:0] waiting_o
);

  localparam int unsigned CHUNKS = 1 << ID_W;
  localparam int unsigned WINDOW = 4;
  localparam int unsigned AGE_W = 6;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] DRAIN = AGE_W'(LOOKUP_LATENCY);

  // ===========================================================================
  // Unit
  // ===========================================================================

  // Completions arrive in sequence order
  logic [SEQ_W-1:0] next_done_q;

  hf_reclaim_wait #(
      .ID_W (ID_W),
      .SLOTS(SLOTS)
  ) u_wait (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reclaim_i   (reclaim_i),
      .reclaim_id_i(reclaim_id_i),
      .seq_i       (reclaim_seq_i),
      .done_valid_i(done_valid_i),
      .done_seq_i  (next_done_q),
      .ready_o     (ready_o),
      .ready_id_o  (ready_id_o),
      .take_i      (take_i),
      .full_o      (full_o)
  );

  // ===========================================================================
  // Drain age of every chunk
  // ===========================================================================

  // A chunk's age counts from the completion of its command, or from its
  // reclaim when the command had already completed
  logic [CHUNKS-1:0]            waiting_q;
  logic [CHUNKS-1:0]            done_seen_q;
  logic [CHUNKS-1:0][AGE_W-1:0] age_q;
  logic [ SEQ_W-1:0]            seq_q       [CHUNKS];
  logic [CHUNKS-1:0]            drained;
  logic                         reclaim_done;
  logic                         reclaim_window;

  // Completions since reset, up to the window
  logic [2:0] done_count_q;

  assign reclaim_done = (SEQ_W'(next_done_q - 1'b1 - reclaim_seq_i) < SEQ_W'(done_count_q)) ||
      (done_valid_i && (reclaim_seq_i == next_done_q));
  assign reclaim_window = (SEQ_W'(reclaim_seq_i - next_done_q) < SEQ_W'(WINDOW)) ||
      (SEQ_W'(next_done_q - 1'b1 - reclaim_seq_i) < SEQ_W'(done_count_q));

  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      drained[c] = waiting_q[c] && done_seen_q[c] && (age_q[c] >= DRAIN);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_done_q  <= '0;
      done_count_q <= '0;
      waiting_q    <= '0;
      done_seen_q  <= '0;
      age_q        <= '0;
      for (int c = 0; c < CHUNKS; c++) begin
        seq_q[c] <= '0;
      end
    end else begin
      if (done_valid_i) begin
        next_done_q <= next_done_q + 1'b1;
        if (done_count_q != 3'(WINDOW)) begin
          done_count_q <= done_count_q + 1'b1;
        end
      end
      for (int c = 0; c < CHUNKS; c++) begin
        if (waiting_q[c] && !done_seen_q[c] && done_valid_i && (seq_q[c] == next_done_q)) begin
          done_seen_q[c] <= 1'b1;
          age_q[c]       <= AGE_W'(1);
        end else if (done_seen_q[c] && (age_q[c] != AGE_MAX)) begin
          age_q[c] <= age_q[c] + 1'b1;
        end
      end
      if (take_i) begin
        waiting_q[ready_id_o] <= 1'b0;
      end
      if (reclaim_i) begin
        waiting_q[reclaim_id_i]   <= 1'b1;
        done_seen_q[reclaim_id_i] <= reclaim_done;
        age_q[reclaim_id_i]       <= AGE_W'(reclaim_done);
        seq_q[reclaim_id_i]       <= reclaim_seq_i;
      end
    end
  end

  assign done_seq_o = next_done_q;
  assign waiting_o  = waiting_q;

  // Slot contents as the drain ages predict them
  logic [CHUNKS-1:0][3:0] slot_count;
  logic [ SLOTS-1:0]      slot_ok;

  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      slot_count[c] = '0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_count[c] += 4'(u_wait.valid_q[i] && (u_wait.id_q[i] == ID_W'(c)));
      end
    end
    for (int i = 0; i < SLOTS; i++) begin
      logic [ID_W-1:0] id;
      logic [AGE_W-1:0] age;
      id = u_wait.id_q[i];
      age = age_q[id];
      slot_ok[i] = waiting_q[id] && (u_wait.seq_q[i] == seq_q[id]) &&
          (u_wait.done_q[i] == done_seen_q[id]) &&
          (u_wait.done_q[i] ? ((age >= DRAIN) ? (u_wait.timer_q[i] == '0) :
                               (AGE_W'(u_wait.timer_q[i]) == DRAIN - age)) :
                              (u_wait.timer_q[i] == '1));
    end
  end

  // ===========================================================================
  // Environment rules
  // ===========================================================================

  // A chunk is reclaimed once until it leaves, by a command within the
  // window, and only a ready chunk is taken
  logic env_ok;

  assign env_ok = (!reclaim_i || (!waiting_q[reclaim_id_i] && reclaim_window && !full_o)) &&
      (!take_i || ready_o) && !(reclaim_i && take_i && (reclaim_id_i == ready_id_o));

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
    assume (env_ok);
  end

  always_comb begin
    if (rst_ni) begin
      p_take_drained : assert (!take_i || drained[ready_id_o]);
      p_ready_drained : assert (!ready_o || drained[ready_id_o]);
      p_ready_exact : assert (ready_o == (|drained));
      p_slots : assert ($countones(u_wait.valid_q) == $countones(waiting_q));

      // Slots hold exactly the waiting chunks, with their drain state
      p_done_count : assert (done_count_q <= 3'(WINDOW));
      p_done_seen : assert (u_wait.done_seen_q == (done_count_q != '0));
      p_last_done : assert (!u_wait.done_seen_q || (u_wait.last_done_q == next_done_q - 1'b1));
      for (int c = 0; c < CHUNKS; c++) begin
        assert (!waiting_q[c] || done_seen_q[c] || (SEQ_W'(seq_q[c] - next_done_q) < SEQ_W'(WINDOW)));
        assert (slot_count[c] == (waiting_q[c] ? 4'd1 : 4'd0));
      end
      for (int i = 0; i < SLOTS; i++) begin
        assert (!u_wait.valid_q[i] || slot_ok[i]);
        assert (u_wait.ready_q[i] == (u_wait.valid_q[i] && u_wait.done_q[i] &&
                                      (u_wait.timer_q[i] == '0)));
      end

      c_take_first : cover (take_i && (age_q[ready_id_o] == DRAIN));
      c_take_late : cover (take_i && (seq_q[ready_id_o] == 8'd2) && (age_q[ready_id_o] == DRAIN));
      c_all_waiting : cover (waiting_q == '1);
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_env : assume property (@(posedge clk_i) disable iff (!rst_ni) env_ok);

  `HF_ASSERT(s_take_drained, take_i |-> drained[ready_id_o])
  `HF_ASSERT(s_ready_drained, ready_o |-> drained[ready_id_o])
  `HF_ASSERT(s_ready_exact, ready_o == (|drained))
  `HF_ASSERT(s_slots, $countones(u_wait.valid_q) == $countones(waiting_q))

  for (genvar i = 0; i < SLOTS; i++) begin : g_slot
    `HF_ASSERT(s_slot, u_wait.valid_q[i] |-> slot_ok[i])
  end

  c_take_first : cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && (age_q[ready_id_o] == DRAIN));
  c_all_waiting : cover property (@(posedge clk_i) disable iff (!rst_ni) waiting_q == '1);
`endif

endmodule
