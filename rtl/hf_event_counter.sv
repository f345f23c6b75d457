// =============================================================================
// hf_event_counter.sv : split counter stepping by one, exact every cycle
// =============================================================================

`include "hf_assert.svh"

module hf_event_counter #(
    parameter int unsigned WIDTH    = 32,
    parameter int unsigned LOW_W    = 8,
    parameter bit          SATURATE = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             inc_i,
    output logic [WIDTH-1:0] value_o
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  typedef logic [LOW_W-1:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;

  localparam low_t LOW_LAST = {{(LOW_W - 1) {1'b1}}, 1'b0};

  // The high part steps on a flag that says the low part is all ones, set a
  // cycle ahead, so both parts change at one edge and every cycle shows a
  // value the count really held. No carry is left for a later cycle.
  low_t  low_q;
  low_t  low_d;
  high_t high_q;
  high_t high_d;
  logic  low_ones_q;
  logic  low_ones_d;
  logic  high_ones_q;
  logic  full_q;
  logic  full_d;
  logic  step;

  assign step = inc_i && !(SATURATE && full_q);

  // Next value; a step at the clearing edge counts after the clear
  always_comb begin
    low_d      = low_q;
    high_d     = high_q;
    low_ones_d = low_ones_q;
    if (clear_i) begin
      low_d      = low_t'(inc_i);
      high_d     = '0;
      low_ones_d = 1'b0;
    end else if (step) begin
      low_d      = low_q + 1'b1;
      low_ones_d = (low_q == LOW_LAST);
      if (low_ones_q) begin
        high_d = high_q + 1'b1;
      end
    end
  end

  // Saturation is known a step ahead from the registered parts, so the
  // compare stays off the adders
  assign full_d = SATURATE && !clear_i && (full_q || (step && high_ones_q && (low_q == LOW_LAST)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q       <= '0;
      high_q      <= '0;
      low_ones_q  <= 1'b0;
      high_ones_q <= 1'b0;
      full_q      <= 1'b0;
    end else begin
      low_q       <= low_d;
      high_q      <= high_d;
      low_ones_q  <= low_ones_d;
      high_ones_q <= &high_d;
      full_q      <= full_d;
    end
  end

  assign value_o = {high_q, low_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_split_fits, LOW_W >= 2 && LOW_W < WIDTH)

  // Lint counts the reset in disable iff and $past as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_low_ones, low_ones_q == (&low_q))
  `HF_ASSERT(a_high_ones, high_ones_q == (&high_q))
  `HF_ASSERT(a_full, full_q == (SATURATE && (&value_o)))
  `HF_ASSERT(a_step_one, $past(rst_ni) && !clear_i && step |=> value_o == $past(value_o) + 1'b1)
  if (SATURATE) begin : g_saturate_check
    `HF_ASSERT(a_saturated, !clear_i && full_q |=> &value_o)
  end
  `HF_ASSERT_KNOWN(a_value_known, value_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
