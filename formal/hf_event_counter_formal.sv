// =============================================================================
// hf_event_counter_formal.sv : split counter against a plain count
// =============================================================================

`include "hf_assert.svh"

module hf_event_counter_formal #(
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

  // ===========================================================================
  // Unit
  // ===========================================================================

  hf_event_counter #(
      .WIDTH   (WIDTH),
      .LOW_W   (LOW_W),
      .SATURATE(SATURATE)
  ) u_counter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .inc_i  (inc_i),
      .value_o(value_o)
  );

  // ===========================================================================
  // Reference count
  // ===========================================================================

  // One full-width add a cycle: the value a read must return
  logic [WIDTH-1:0] count_q;
  logic [WIDTH-1:0] count_d;
  logic [WIDTH-1:0] base;

  always_comb begin
    base    = clear_i ? '0 : count_q;
    count_d = base;
    if (inc_i && !(SATURATE && !clear_i && (&count_q))) begin
      count_d = base + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // ===========================================================================
  // Proof property
  // ===========================================================================

  // A read or a snapshot in any cycle, the low part's carry cycle included,
  // sees the whole count
`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      p_exact : assert property (value_o == count_q);
    end
  end
`endif

  // ===========================================================================
  // Simulation property
  // ===========================================================================

`ifndef FORMAL
  `HF_ASSERT(s_exact, value_o == count_q)
`endif

endmodule
