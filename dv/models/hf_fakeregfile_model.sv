// =============================================================================
// hf_fakeregfile_model.sv : one-read one-write macro storage for simulation
// =============================================================================

module hf_fakeregfile_model #(
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned WIDTH  = 46,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] raddr_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    output logic [ WIDTH-1:0] rdata_out
);

  // The RAM wrapper backdoor reaches this array by name
  logic [WIDTH-1:0] mem[DEPTH];

  // ===========================================================================
  // Ports
  // ===========================================================================

  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int unsigned row = 0; row < DEPTH; row++) begin
        mem[row] <= 'x;
      end
    end else if (wen_in) begin
      // Bit masks are not modelled; the wrappers always write whole words
      if (wmask_in !== '1) begin
        $error("%m: partial write mask %h is not modelled", wmask_in);
      end
      mem[waddr_in] <= wdata_in;
    end
  end

  // A read of the word being written in the same cycle returns X, because the
  // macro does not define which value it gives.
  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in && wen_in === 1'b1 && raddr_in == waddr_in) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
