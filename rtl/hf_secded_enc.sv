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

  typedef logic [DATA_W-1:0][CHECK_W-1:0] column_set_t;
  typedef logic [CHECK_W-1:0][DATA_W-1:0] row_set_t;

  // Data bit i gets the i-th column of odd weight three or more, taken by
  // weight and then by value. Check bit j has the unit column j.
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

  localparam row_set_t ROWS = check_rows();

  // ===========================================================================
  // Check bits
  // ===========================================================================

  logic [CHECK_W-1:0] check;

  always_comb begin
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      check[row] = ^(data_i & ROWS[row]);
    end
  end

  assign code_o = {check, data_i};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_code_width, CODE_W == DATA_W + CHECK_W)
  `HF_ASSERT_STATIC(a_enough_columns, (1 << CHECK_W) - CHECK_W - 1 >= DATA_W)

endmodule
