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

  typedef logic [DATA_W-1:0][CHECK_W-1:0] column_set_t;
  typedef logic [CHECK_W-1:0][DATA_W-1:0] row_set_t;

  // Same matrix as the encoder
  function automatic column_set_t data_columns();
    column_set_t columns;
    int unsigned next;
    columns = '0;
    next = 0;
    for (int unsigned weight = 3; weight <= CHECK_W; weight += 2) begin
      for (int unsigned value = 0; value < (1 << CHECK_W); value++) begin
        if (next < DATA_W && $countones(value) == weight) begin
          columns[next] = CHECK_W'(value);
          next++;
        end
      end
    end
    return columns;
  endfunction

  function automatic row_set_t check_rows();
    column_set_t columns;
    row_set_t rows;
    columns = data_columns();
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
        rows[row][bit_index] = columns[bit_index][row];
      end
    end
    return rows;
  endfunction

  localparam column_set_t COLUMNS = data_columns();
  localparam row_set_t ROWS = check_rows();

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
      syndrome[row] = check_in[row] ^ (^(data_in & ROWS[row]));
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
      flip[bit_index] = (syndrome == COLUMNS[bit_index]);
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
