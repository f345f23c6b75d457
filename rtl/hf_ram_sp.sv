// =============================================================================
// hf_ram_sp.sv : single-port RAM, macro tiles or flops
// =============================================================================

`include "hf_assert.svh"

module hf_ram_sp
  import hf_pkg::*;
#(
    // Names the memory for the testbench backdoor only
    /* verilator lint_off UNUSEDPARAM */
    parameter hf_array_e   ARRAY  = ARR_NONE,
    /* verilator lint_on UNUSEDPARAM */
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

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  localparam bit USE_FLOPS = (WIDTH * DEPTH <= RAM_FLOP_LIMIT);
  localparam int unsigned KIND = macro_kind(MACRO_RAM, DEPTH, WIDTH);
  localparam int unsigned MACRO_DEPTH = macro_info(MACRO_RAM, KIND).depth;
  localparam int unsigned MACRO_W = macro_info(MACRO_RAM, KIND).width;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned DEEP = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned WIDE = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned DEEP_W = (DEEP > 1) ? $clog2(DEEP) : 1;

  if (USE_FLOPS) begin : g_flops

    // =========================================================================
    // Flop array
    // =========================================================================

    // A one-row memory still has a one-bit address, so it gets a spare row
    localparam int unsigned FLOP_ROWS = (DEPTH > 1) ? DEPTH : 2;

    logic [WIDTH-1:0] mem_q[FLOP_ROWS];
    logic [WIDTH-1:0] rdata_q;
    logic [ADDR_W-1:0] row;

    assign row = (DEPTH > 1) ? addr_i : '0;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[row] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[row];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    // =========================================================================
    // Macro tiles
    // =========================================================================

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [      DEEP_W-1:0] deep_sel;
    logic [WIDE*MACRO_W-1:0] wdata_pad;
    logic [WIDE*MACRO_W-1:0] rdata_pad  [DEEP];

    if (DEEP > 1) begin : g_deep_addr
      assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
      assign deep_sel   = addr_i[MACRO_ADDR_W+:DEEP_W];
    end else begin : g_shallow_addr
      assign macro_addr = MACRO_ADDR_W'(addr_i);
      assign deep_sel   = '0;
    end

    // Macros have no write mask, so the spare bits of the last column are written as zero
    assign wdata_pad = (WIDE * MACRO_W)'(wdata_i);

    for (genvar d = 0; d < DEEP; d++) begin : g_deep
      logic ce;

      assign ce = req_i && (deep_sel == DEEP_W'(d));

      for (genvar w = 0; w < WIDE; w++) begin : g_wide
        logic [MACRO_W-1:0] wd;
        logic [MACRO_W-1:0] rd;

        assign wd = wdata_pad[w*MACRO_W+:MACRO_W];
        assign rdata_pad[d][w*MACRO_W+:MACRO_W] = rd;

        case (KIND)
          0: begin : g_kind
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : g_kind
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : g_kind
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : g_kind
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          4: begin : g_kind
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          5: begin : g_kind
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          6: begin : g_kind
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          7: begin : g_kind
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_kind
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end

    // Spare bits of the last column are dropped here
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDE*MACRO_W-1:0] rdata_sel;
    /* verilator lint_on UNUSEDSIGNAL */

    if (DEEP > 1) begin : g_deep_mux
      logic [DEEP_W-1:0] deep_sel_q;

      // Output mux select; a datapath flop, so it is not reset
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          deep_sel_q <= deep_sel;
        end
      end

      assign rdata_sel = rdata_pad[deep_sel_q];
    end else begin : g_shallow_mux
      assign rdata_sel = rdata_pad[0];
    end

    assign rdata_o = rdata_sel[WIDTH-1:0];

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_depth_nonzero, DEPTH >= 1)
  `HF_ASSERT_STATIC(a_addr_width, (1 << ADDR_W) >= DEPTH)
  `HF_ASSERT_STATIC(a_bank_range, BANK < NUM_BANKS)

  // The wrapper has no reset, so these hold from the first clock
  `HF_ASSERT(a_ctrl_known, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `HF_ASSERT(a_addr_range, req_i |-> (32'(addr_i) < DEPTH), clk_i, 1'b1)
  `HF_ASSERT(a_wdata_known, req_i && we_i |-> !$isunknown(wdata_i), clk_i, 1'b1)

endmodule
