// =============================================================================
// hf_secded_dec.sv : SECDED decoder and corrector
// =============================================================================

`include "hf_assert.svh"

module hf_secded_dec #(
    parameter int unsigned DATA_W  = 32,
    parameter int unsigned CHECK_W = hf_pkg::secded_check_w(DATA_W),
    parameter int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [        CODE_W-1:0] code_i,
    output logic [        DATA_W-1:0] data_o,
    output logic [hf_pkg::SYND_W-1:0] syndrome_o,
    output logic                      single_o,
    output logic                      double_o
);

  // ===========================================================================
  // Parity-check matrix
  // ===========================================================================

  localparam hf_pkg::hf_secded_columns_t COLUMNS = hf_pkg::secded_columns(DATA_W, CHECK_W);
  localparam hf_pkg::hf_secded_rows_t ROWS = hf_pkg::secded_rows(DATA_W, CHECK_W);

  // ===========================================================================
  // Syndrome
  // ===========================================================================

  logic [ DATA_W-1:0] data_in;
  logic [CHECK_W-1:0] check_in;
  logic [CHECK_W-1:0] syndrome;

  assign data_in  = code_i[DATA_W-1:0];
  assign check_in = code_i[CODE_W-1:DATA_W];

  always_comb begin
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      syndrome[row] = check_in[row] ^ (^(data_in & ROWS[row][DATA_W-1:0]));
    end
  end

  // ===========================================================================
  // Correction
  // ===========================================================================

  logic [DATA_W-1:0] flip;
  logic              data_hit;
  logic              check_hit;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      flip[bit_index] = (syndrome == COLUMNS[bit_index][CHECK_W-1:0]);
    end
  end

  assign data_hit  = |flip;
  assign check_hit = ($countones(syndrome) == 1);

  assign data_o    = data_in ^ flip;
  assign single_o  = data_hit | check_hit;

  // Any other nonzero syndrome is uncorrectable, even weight or an unused column
  assign double_o  = (syndrome != '0) & ~single_o;

  if (CHECK_W <= hf_pkg::SYND_W) begin : g_synd_extend
    assign syndrome_o = hf_pkg::SYND_W'(syndrome);
  end else begin : g_synd_fold
    assign syndrome_o = syndrome[hf_pkg::SYND_W-1:0];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_code_width, CODE_W == DATA_W + CHECK_W)
  `HF_ASSERT_STATIC(a_enough_columns, (1 << CHECK_W) - CHECK_W - 1 >= DATA_W)
  `HF_ASSERT_STATIC(a_matrix_fits,
                    DATA_W <= hf_pkg::SECDED_DATA_MAX && CHECK_W <= hf_pkg::SECDED_CHECK_MAX)

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(code_i)) begin
      a_flags_exclusive :
      assert (!(single_o && double_o))
      else $error("single and double flags both set in %m");
    end
  end
`endif

endmodule
