// =============================================================================
// hf_secded_enc.sv : SECDED encoder, odd-weight column code
// =============================================================================

`include "hf_assert.svh"

module hf_secded_enc #(
    parameter int unsigned DATA_W  = 32,
    parameter int unsigned CHECK_W = hf_pkg::secded_check_w(DATA_W),
    parameter int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  // ===========================================================================
  // Parity-check matrix
  // ===========================================================================

  localparam hf_pkg::hf_secded_rows_t ROWS = hf_pkg::secded_rows(DATA_W, CHECK_W);

  // ===========================================================================
  // Check bits
  // ===========================================================================

  logic [CHECK_W-1:0] check;

  always_comb begin
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      check[row] = ^(data_i & ROWS[row][DATA_W-1:0]);
    end
  end

  assign code_o = {check, data_i};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_code_width, CODE_W == DATA_W + CHECK_W)
  `HF_ASSERT_STATIC(a_enough_columns, (1 << CHECK_W) - CHECK_W - 1 >= DATA_W)
  `HF_ASSERT_STATIC(a_matrix_fits,
                    DATA_W <= hf_pkg::SECDED_DATA_MAX && CHECK_W <= hf_pkg::SECDED_CHECK_MAX)

endmodule
