// =============================================================================
// hf_scrubber_repair.sv : repair queue and its holds
// =============================================================================

`include "hf_assert.svh"

module hf_scrubber_repair
  import hf_pkg::*;
  import hf_scrubber_pkg::*;
#(
    parameter int unsigned REPAIR_DEPTH = 4
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic        [     STAMP_W-1:0] stamp_i,
    input  watch_t                         watch_i      [   NUM_SCHED],
    input  logic                           queue_i,
    input  logic        [     SCHED_W-1:0] queue_sched_i,
    // Only the word of the candidate is queued
    /* verilator lint_off UNUSEDSIGNAL */
    input  hf_err_rpt_t                    cand_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [REPAIR_DEPTH-1:0] loaded_i,
    input  logic        [REPAIR_DEPTH-1:0] granted_i,
    output repair_t                        repair_o     [REPAIR_DEPTH]
);

  localparam int unsigned REPAIR_W = (REPAIR_DEPTH > 1) ? $clog2(REPAIR_DEPTH) : 1;

  // A repair, a clean read of its word by its own read-modify-write or by the
  // walk, or a command or cleaning write moves an entry to the hold, where it
  // filters only stale reports. A repair loaded into its scrub request still
  // runs. An issued repair whose read finds a live double-bit error ends.
  repair_t                    repair_q        [REPAIR_DEPTH];
  logic    [REPAIR_DEPTH-1:0] entry_rewritten;
  logic    [REPAIR_DEPTH-1:0] entry_end;
  logic    [REPAIR_DEPTH-1:0] repair_free;
  logic    [    REPAIR_W-1:0] free_slot;

  for (genvar e = 0; e < REPAIR_DEPTH; e++) begin : g_entry
    logic [NUM_SCHED-1:0] rewritten;
    logic [NUM_SCHED-1:0] ended;

    // Only the end and rewrite events of the entry's word are used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NUM_SCHED-1:0] repaired;
    logic [NUM_SCHED-1:0] kept;
    /* verilator lint_on UNUSEDSIGNAL */

    hf_scrubber_match u_match (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (1'b1),
        .sched_i    (repair_q[e].sched),
        .bank_i     (repair_q[e].bank),
        .row_i      (repair_q[e].row),
        .watch_i    (watch_i),
        .repaired_o (repaired),
        .rewritten_o(rewritten),
        .ended_o    (ended),
        .kept_o     (kept)
    );

    assign entry_rewritten[e] = |rewritten;
    assign entry_end[e]       = |ended;
    assign repair_free[e]     = (repair_q[e].state == ENTRY_FREE);
  end

  // Lowest free entry
  always_comb begin
    free_slot = '0;
    for (int e = REPAIR_DEPTH - 1; e >= 0; e--) begin
      if (repair_free[e]) begin
        free_slot = REPAIR_W'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < REPAIR_DEPTH; e++) begin
        repair_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < REPAIR_DEPTH; e++) begin
        if (repair_q[e].state inside {ENTRY_PENDING, ENTRY_LOADED, ENTRY_ISSUED} &&
            entry_rewritten[e]) begin
          repair_q[e].state <= ENTRY_HELD;
          repair_q[e].timer <= HOLD_W'(REPEAT_HOLD - 2);
        end else begin
          case (repair_q[e].state)
            ENTRY_PENDING: begin
              if (loaded_i[e]) begin
                repair_q[e].state <= ENTRY_LOADED;
              end
            end
            ENTRY_LOADED: begin
              if (granted_i[e]) begin
                repair_q[e].state <= ENTRY_ISSUED;
              end
            end
            ENTRY_ISSUED: begin
              if (entry_end[e]) begin
                repair_q[e].state <= ENTRY_FREE;
              end
            end
            ENTRY_HELD: begin
              if (repair_q[e].timer == '0) begin
                repair_q[e].state <= ENTRY_FREE;
              end else begin
                repair_q[e].timer <= repair_q[e].timer - HOLD_W'(1);
              end
            end
            default: begin
              if (queue_i && free_slot == REPAIR_W'(e)) begin
                repair_q[e].state <= ENTRY_PENDING;
                repair_q[e].array <= cand_i.array;
                repair_q[e].sched <= queue_sched_i;
                repair_q[e].bank  <= cand_i.bank;
                repair_q[e].row   <= cand_i.row;
                repair_q[e].timer <= '0;
              end
            end
          endcase
        end

        // The stamp is read only in the hold, and every hold starts at the
        // stamp of its first cycle, so outside the hold it follows the cycle
        // stamp and its load waits for no event
        if (repair_q[e].state != ENTRY_HELD) begin
          repair_q[e].event_stamp <= stamp_i;
        end
      end
    end
  end

  assign repair_o = repair_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_queue_room, queue_i |-> repair_free != '0)

  // One open repair per word, beside any held ones, and no command write of
  // an issued one's word, which the scheduler holds
  for (genvar e = 0; e < REPAIR_DEPTH; e++) begin : g_entry_sva
    `HF_ASSERT(a_issued_not_written,
               !(repair_q[e].state == ENTRY_ISSUED && entry_rewritten[e] && !entry_end[e]))
    for (genvar f = e + 1; f < REPAIR_DEPTH; f++) begin : g_pair
      `HF_ASSERT(a_repair_unique,
                 !(repair_q[e].state inside {ENTRY_PENDING, ENTRY_LOADED, ENTRY_ISSUED} &&
                   repair_q[f].state inside {ENTRY_PENDING, ENTRY_LOADED, ENTRY_ISSUED} &&
                   repair_q[e].array == repair_q[f].array && repair_q[e].bank == repair_q[f].bank &&
                   repair_q[e].row == repair_q[f].row))
      `HF_ASSERT(a_loaded_unique,
                 !(repair_q[e].state == ENTRY_LOADED && repair_q[f].state == ENTRY_LOADED &&
                   repair_q[e].sched == repair_q[f].sched))
    end
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
