// =============================================================================
// hf_ram_sp.sv : single-port RAM, macro tiles or flops
// =============================================================================

`include "hf_assert.svh"

module hf_ram_sp
  import hf_pkg::*;
#(
    parameter hf_array_e   ARRAY  = ARR_NONE,
    parameter int unsigned BANK   = 0,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  hf_ram_tiles #(
      .FAMILY(MACRO_RAM),
      .ARRAY (ARRAY),
      .BANK  (BANK),
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_tiles (
      .clk_i  (clk_i),
      .we_i   (req_i && we_i),
      .waddr_i(addr_i),
      .wdata_i(wdata_i),
      .re_i   (req_i && !we_i),
      .raddr_i(addr_i),
      .rdata_o(rdata_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_bank_range, BANK < NUM_BANKS)

  // The wrapper has no reset, so these hold from the first clock
  `HF_ASSERT(a_ctrl_known, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `HF_ASSERT(a_addr_range, req_i |-> (32'(addr_i) < DEPTH), clk_i, 1'b1)
  `HF_ASSERT(a_wdata_known, req_i && we_i |-> !$isunknown(wdata_i), clk_i, 1'b1)

endmodule
