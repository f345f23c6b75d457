// =============================================================================
// hf_rst_sync.sv : reset synchronizer, asynchronous assert
// =============================================================================

`include "hf_assert.svh"

module hf_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The raw reset is sampled here on purpose, to check the asynchronous assert
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_low_in_reset, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `HF_ASSERT(a_release_delay, $rose(rst_no) |-> rst_ni && $past(rst_ni), clk_i, 1'b1)
  /* verilator lint_on SYNCASYNCNET */

endmodule
