// =============================================================================
// hf_fifo_head.sv : FIFO head slots and read error report
// =============================================================================

`include "hf_assert.svh"

module hf_fifo_head
  import hf_pkg::*;
#(
    parameter hf_array_e ARRAY = ARR_NONE,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned SLOTS = 2,
    parameter int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    pop_i,
    input  logic                    fill_i,
    input  logic [       WIDTH-1:0] fill_data_i,
    output logic                    head_valid_o,
    output logic [       WIDTH-1:0] head_o,
    output logic [SLOT_COUNT_W-1:0] count_o,

    input  logic                     read_i,
    input  logic                     read_single_i,
    input  logic                     read_double_i,
    input  logic        [BANK_W-1:0] read_bank_i,
    input  logic        [ ROW_W-1:0] read_row_i,
    input  logic        [SYND_W-1:0] read_syndrome_i,
    output hf_err_rpt_t              err_o
);

  // ===========================================================================
  // Head slots
  // ===========================================================================

  logic [SLOTS-1:0] slot_valid_q;
  logic [SLOTS-1:0] slot_valid_d;
  logic [SLOTS-1:0] slot_kept;
  logic [SLOTS-1:0] hold_valid;
  logic [SLOTS-1:0] hold_fill;
  logic [SLOTS-1:0] pop_valid;
  logic [SLOTS-1:0] pop_fill;
  logic [WIDTH-1:0] slot_q       [SLOTS];
  logic [WIDTH-1:0] slot_d       [SLOTS];
  logic [WIDTH-1:0] hold_d       [SLOTS];
  logic [WIDTH-1:0] pop_d        [SLOTS];

  assign count_o = SLOT_COUNT_W'($countones(slot_valid_q));

  // Slot 0 is the head. A pop shifts the slots down, and a fill takes the
  // lowest free slot after the shift. The next slots are formed for both
  // outcomes from the registers and the fill, and the pop only selects
  // between them, because it arrives late in the cycle.
  assign hold_valid = slot_valid_q;
  assign pop_valid = slot_valid_q >> 1;
  assign hold_fill = fill_i ? (((hold_valid << 1) | SLOTS'(1)) & ~hold_valid) : '0;
  assign pop_fill = fill_i ? (((pop_valid << 1) | SLOTS'(1)) & ~pop_valid) : '0;
  assign slot_kept = pop_i ? pop_valid : hold_valid;

  always_comb begin
    for (int unsigned i = 0; i < SLOTS; i++) begin
      hold_d[i] = hold_fill[i] ? fill_data_i : slot_q[i];
      if (pop_fill[i]) begin
        pop_d[i] = fill_data_i;
      end else if (i + 1 < SLOTS) begin
        pop_d[i] = slot_q[i+1];
      end else begin
        pop_d[i] = slot_q[i];
      end
      slot_d[i] = pop_i ? pop_d[i] : hold_d[i];
    end
    slot_valid_d = pop_i ? (pop_valid | pop_fill) : (hold_valid | hold_fill);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < SLOTS; i++) begin
      slot_q[i] <= slot_d[i];
    end
  end

  assign head_valid_o = slot_valid_q[0];
  assign head_o       = slot_q[0];

  // ===========================================================================
  // Error report
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o.valid    <= read_i & (read_single_i | read_double_i);
      err_o.source   <= SRC_UPDATE;
      err_o.double   <= read_double_i;
      err_o.array    <= ARRAY;
      err_o.bank     <= read_bank_i;
      err_o.row      <= read_row_i;
      err_o.syndrome <= read_syndrome_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_slots_nonzero, SLOTS >= 1)

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_slots_packed, ((slot_valid_q + 1'b1) & slot_valid_q) == '0)
  `HF_ASSERT(a_fill_room, fill_i |-> !slot_kept[SLOTS-1])
  `HF_ASSERT(a_pop_valid, pop_i |-> slot_valid_q[0])
  /* verilator lint_on SYNCASYNCNET */

endmodule
