// =============================================================================
// hf_rst_sync.sv : reset synchronizer, asynchronous assert
// =============================================================================

`include "hf_assert.svh"

module hf_rst_sync #(
    parameter int unsigned COPIES = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic [COPIES-1:0] rst_no
);

  // The second stage is one register per reset branch, so that no register
  // drives the whole block's clear pins. Every copy samples the one first
  // stage at the same edge, so all branches release together, and keep stops
  // synthesis from joining the equal copies into one driver again.
  logic              first_q;
  (* keep *)logic [COPIES-1:0] copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
      copy_q  <= '0;
    end else begin
      first_q <= 1'b1;
      copy_q  <= {COPIES{first_q}};
    end
  end

  assign rst_no = copy_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The raw reset is sampled here on purpose, to check the asynchronous assert
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_low_in_reset, !rst_ni |-> (rst_no == '0), clk_i, 1'b1)
  `HF_ASSERT(a_release_delay, $rose(rst_no[0]) |-> rst_ni && $past(rst_ni), clk_i, 1'b1)
  /* verilator lint_on SYNCASYNCNET */
  `HF_ASSERT(a_copies_agree, (rst_no == '0) || (rst_no == '1), clk_i, 1'b1)

endmodule
