// =============================================================================
// hf_ram_1r1w.sv : one-read one-write RAM, register files or flops
// =============================================================================

`include "hf_assert.svh"

module hf_ram_1r1w
  import hf_pkg::*;
#(
    parameter hf_array_e   ARRAY  = ARR_NONE,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  hf_ram_tiles #(
      .FAMILY(MACRO_REGFILE),
      .ARRAY (ARRAY),
      .BANK  (0),
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_tiles (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The wrapper has no reset, so these hold from the first clock
  `HF_ASSERT(a_waddr_range, we_i |-> (32'(waddr_i) < DEPTH) && !$isunknown(wdata_i), clk_i, 1'b1)
  `HF_ASSERT(a_raddr_range, re_i |-> (32'(raddr_i) < DEPTH), clk_i, 1'b1)

  // The register files leave a read of the word written in the same cycle undefined
  `HF_ASSERT(a_no_read_during_write, re_i && we_i |-> raddr_i != waddr_i, clk_i, 1'b1)

endmodule
