// =============================================================================
// hf_scrubber_walk.sv : scrub walk and scrub requests
// =============================================================================

`include "hf_assert.svh"

module hf_scrubber_walk
  import hf_pkg::*;
  import hf_scrubber_pkg::*;
#(
    parameter int unsigned REPAIR_DEPTH = 4
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            init_done_i,
    input  logic         [            15:0] scrub_rate_i,
    // The holds of the entries are the repair queue's own
    /* verilator lint_off UNUSEDSIGNAL */
    input  repair_t                         repair_i    [REPAIR_DEPTH],
    /* verilator lint_on UNUSEDSIGNAL */
    output hf_bank_acc_t                    scrub_o     [   NUM_SCHED],
    input  logic         [   NUM_SCHED-1:0] scrub_gnt_i,
    output logic         [REPAIR_DEPTH-1:0] loaded_o,
    output logic         [REPAIR_DEPTH-1:0] granted_o
);

  localparam int unsigned REPAIR_W = (REPAIR_DEPTH > 1) ? $clog2(REPAIR_DEPTH) : 1;

  // ===========================================================================
  // Walk rate
  // ===========================================================================

  logic [15:0] tick_count_q;
  logic        tick;

  assign tick = init_done_i && (scrub_rate_i != '0) && (tick_count_q >= scrub_rate_i - 16'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
    end else if (tick || !init_done_i || (scrub_rate_i == '0)) begin
      tick_count_q <= '0;
    end else begin
      tick_count_q <= tick_count_q + 16'd1;
    end
  end

  logic [NUM_SCHED-1:0] walk_due_q;
  logic [   BANK_W-1:0] walk_bank_q[NUM_SCHED];
  logic [    ROW_W-1:0] walk_row_q [NUM_SCHED];

  // ===========================================================================
  // Scrub requests, one held request per array
  // ===========================================================================

  typedef struct packed {
    logic              valid;
    logic              repair;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } request_t;

  request_t                 request_q    [NUM_SCHED];
  request_t                 request_d    [NUM_SCHED];
  logic     [NUM_SCHED-1:0] walk_granted;

  // Only the request of its own array can load an entry, and that request
  // is held until granted, so a loaded entry always belongs to the pending
  // request of its array. The grant then issues it from registered state
  // alone. An entry that a rewrite has moved to the hold leaves its request
  // to run as a plain scrub read.
  always_comb begin
    for (int unsigned e = 0; e < REPAIR_DEPTH; e++) begin
      granted_o[e] = 1'b0;
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        if (repair_i[e].sched == SCHED_W'(s)) begin
          granted_o[e] = scrub_gnt_i[s];
        end
      end
      granted_o[e] = granted_o[e] && (repair_i[e].state == ENTRY_LOADED);
    end
  end

  always_comb begin
    loaded_o     = '0;
    walk_granted = '0;
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      logic                found;
      logic [REPAIR_W-1:0] entry;
      logic                idle;

      request_d[s] = request_q[s];
      idle = !request_q[s].valid || scrub_gnt_i[s];
      if (request_q[s].valid && scrub_gnt_i[s]) begin
        request_d[s].valid = 1'b0;
        walk_granted[s]    = !request_q[s].repair;
      end

      // Oldest-index pending repair of this array first, then the walk
      found = 1'b0;
      entry = '0;
      for (int e = REPAIR_DEPTH - 1; e >= 0; e--) begin
        if (repair_i[e].state == ENTRY_PENDING && repair_i[e].sched == SCHED_W'(s)) begin
          found = 1'b1;
          entry = REPAIR_W'(e);
        end
      end
      if (idle && init_done_i && found) begin
        request_d[s] = '{
            valid: 1'b1,
            repair: 1'b1,
            bank: repair_i[entry].bank,
            row: repair_i[entry].row
        };
        loaded_o[entry] = 1'b1;
      end else if (idle && init_done_i && walk_due_q[s] && !walk_granted[s]) begin
        request_d[s] = '{valid: 1'b1, repair: 1'b0, bank: walk_bank_q[s], row: walk_row_q[s]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        request_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        request_q[s] <= request_d[s];
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      scrub_o[s] = '{req: request_q[s].valid, bank: request_q[s].bank, row: request_q[s].row};
    end
  end

  // ===========================================================================
  // Walk position per array: bank first, then row
  // ===========================================================================

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_walk
    localparam int unsigned ROWS = sched_rows(s);
    localparam int unsigned BANKS = sched_banks(s);
    logic walk_loaded;
    logic walk_last_bank;

    assign walk_last_bank = (walk_bank_q[s] == BANK_W'(BANKS - 1));

    assign walk_loaded = request_d[s].valid && !request_d[s].repair &&
        !(request_q[s].valid && !request_q[s].repair);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walk_due_q[s]  <= 1'b0;
        walk_bank_q[s] <= '0;
        walk_row_q[s]  <= '0;
      end else begin
        walk_due_q[s] <= (ROWS != 0) && (tick || (walk_due_q[s] && !walk_loaded));
        if (walk_granted[s]) begin
          walk_bank_q[s] <= walk_last_bank ? '0 : walk_bank_q[s] + BANK_W'(1);
          if (walk_last_bank) begin
            walk_row_q[s] <= (32'(walk_row_q[s]) >= ROWS - 1) ? '0 : walk_row_q[s] + ROW_W'(1);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */

  // The grant issues a loaded entry without looking at the request
  for (genvar e = 0; e < REPAIR_DEPTH; e++) begin : g_entry_sva
    for (genvar s = 0; s < NUM_SCHED; s++) begin : g_owner
      `HF_ASSERT(a_loaded_owner,
                 repair_i[e].state == ENTRY_LOADED && repair_i[e].sched == SCHED_W'(s) |->
                     request_q[s].valid && request_q[s].repair &&
                     request_q[s].bank == repair_i[e].bank && request_q[s].row == repair_i[e].row)
    end
  end

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_sva
    `HF_ASSERT(a_gnt_has_req, scrub_gnt_i[s] |-> scrub_o[s].req)
    // Checked on the next-state value rather than with $stable, which the
    // two-state simulator evaluates wrongly inside a generate loop. The
    // output is a copy of the request register.
    `HF_ASSERT(a_req_held, request_q[s].valid && !scrub_gnt_i[s] |-> request_d[s] == request_q[s])
    `HF_ASSERT(a_row_range, scrub_o[s].req |-> 32'(scrub_o[s].row) < sched_rows(s))
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
