// =============================================================================
// hf_root_hdr.sv : per-table root header registers
// =============================================================================

`include "hf_assert.svh"

module hf_root_hdr
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic      op_valid_i,
    input  hf_wq_op_t op_i,
    input  logic      op_eligible_i,
    output logic      op_done_o,

    output hf_header_t [NUM_TABLES-1:0] root_hdr_o
);

  // The write is taken one cycle after the head is seen eligible, which keeps
  // the sequencer's eligibility logic off the pop path. The head cannot change
  // in between because only this unit pops it.
  logic                        take_q;
  logic                        take_d;
  hf_header_t [NUM_TABLES-1:0] root_q;
  logic       [   TABLE_W-1:0] table_index;

  assign take_d      = op_valid_i && op_eligible_i && (op_i.array == ARR_HDR_ROOT) && !take_q;
  assign table_index = op_i.row[TABLE_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
      root_q <= {NUM_TABLES{CLEAN_HEADER}};
    end else begin
      take_q <= take_d;
      if (take_q) begin
        root_q[table_index] <= hf_header_t'(op_i.data[HDR_DATA_W-1:0]);
      end
    end
  end

  assign op_done_o  = take_q;
  assign root_hdr_o = root_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT(a_done_has_head, op_done_o |-> op_valid_i && op_i.array == ARR_HDR_ROOT)
  `HF_ASSERT(a_head_stable, take_q |-> $stable(op_i))
  `HF_ASSERT(a_row_is_table, take_d |-> (op_i.row < ROW_W'(NUM_TABLES)))
  `HF_ASSERT_KNOWN(a_done_known, op_done_o)

endmodule
