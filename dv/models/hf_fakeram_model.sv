// =============================================================================
// hf_fakeram_model.sv : single-port macro storage for simulation
// =============================================================================

module hf_fakeram_model #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  // Never-written words stay X so that reads of them show up in the testbench.
  // The RAM wrapper backdoor reaches this array by name.
  logic [WIDTH-1:0] mem[DEPTH];

  // ===========================================================================
  // Port
  // ===========================================================================

  // Unknown controls corrupt the whole array, as a real macro may
  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      for (int unsigned row = 0; row < DEPTH; row++) begin
        mem[row] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
