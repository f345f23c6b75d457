// =============================================================================
// hf_ag_secded_formal.sv : SECDED decode of a code with flipped bits
// =============================================================================

`include "hf_assert.svh"

module hf_ag_secded_formal #(
    parameter int unsigned DATA_W = 88,
    parameter int unsigned CODE_W = DATA_W + hf_pkg::secded_check_w(DATA_W)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [DATA_W-1:0] data_i,
    input logic [CODE_W-1:0] flip_i
);

  logic [        CODE_W-1:0] code;
  logic [        DATA_W-1:0] data;
  logic [hf_pkg::SYND_W-1:0] syndrome;
  logic                      single;
  logic                      double;
  logic [               7:0] flips;

  hf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  hf_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i    (code ^ flip_i),
      .data_o    (data),
      .syndrome_o(syndrome),
      .single_o  (single),
      .double_o  (double)
  );

  assign flips = 8'($countones(flip_i));

  // Clean and single-bit words give the data, two flipped bits are flagged
  logic clean_ok;
  logic single_ok;
  logic double_ok;

  assign clean_ok  = (flips != 8'd0) || ((data == data_i) && !single && !double);
  assign single_ok = (flips != 8'd1) || ((data == data_i) && single && !double);
  assign double_ok = (flips != 8'd2) || (double && !single);

`ifdef FORMAL
  always_comb begin
    assume (flips <= 8'd2);
    p_secded_clean : assert (clean_ok);
    p_secded_single : assert (single_ok);
    p_secded_double : assert (double_ok);
  end
`endif

`ifndef FORMAL
  a_env : assume property (@(posedge clk_i) disable iff (!rst_ni) flips <= 8'd2);

  `HF_ASSERT(s_secded_clean, clean_ok)
  `HF_ASSERT(s_secded_single, single_ok)
  `HF_ASSERT(s_secded_double, double_ok)
`endif

endmodule
