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

  // Decode of the flipped bits alone
  logic [        DATA_W-1:0] flip_data;
  logic [hf_pkg::SYND_W-1:0] flip_syndrome;
  logic                      flip_single;
  logic                      flip_double;

  hf_secded_dec #(
      .DATA_W(DATA_W)
  ) u_flip_dec (
      .code_i    (flip_i),
      .data_o    (flip_data),
      .syndrome_o(flip_syndrome),
      .single_o  (flip_single),
      .double_o  (flip_double)
  );

  // Clean and single-bit words give the data, two flipped bits are flagged
  logic clean_ok;
  logic single_ok;
  logic double_ok;

  assign clean_ok  = (flips != 8'd0) || ((data == data_i) && !single && !double);
  assign single_ok = (flips != 8'd1) || ((data == data_i) && single && !double);
  assign double_ok = (flips != 8'd2) || (double && !single);

`ifdef FORMAL
  // A code word's own syndrome is zero and the syndrome is linear in the
  // word, so a word with flipped bits has the syndrome of its flips alone.
  // The syndrome runs prove this one row at a time, and the decode runs
  // assume it. With the data free and no such split, the solver spent
  // minutes showing the data cancel out of the syndrome at 88 bits.
`ifdef HF_SECDED_SYNDROME
  for (genvar r = 0; r < hf_pkg::SYND_W; r++) begin : g_row
    always_comb begin
      p_secded_syndrome : assert (syndrome[r] == flip_syndrome[r]);
    end
  end
`else
  always_comb begin
    assume (flips <= 8'd2);
    assume (syndrome == flip_syndrome);
    p_secded_clean : assert (clean_ok);
    p_secded_single : assert (single_ok);
    p_secded_double : assert (double_ok);
  end
`endif
`endif

`ifndef FORMAL
  a_env : assume property (@(posedge clk_i) disable iff (!rst_ni) flips <= 8'd2);

  `HF_ASSERT(s_secded_clean, clean_ok)
  `HF_ASSERT(s_secded_single, single_ok)
  `HF_ASSERT(s_secded_double, double_ok)
  `HF_ASSERT(s_secded_syndrome, syndrome == flip_syndrome)
`endif

endmodule
