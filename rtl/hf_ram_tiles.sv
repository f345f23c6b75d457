// =============================================================================
// hf_ram_tiles.sv : macro tiles or flops behind both RAM wrappers
// =============================================================================

`include "hf_assert.svh"

module hf_ram_tiles
  import hf_pkg::*;
#(
    parameter hf_macro_family_e FAMILY = MACRO_RAM,
    // Name the memory for the testbench backdoor only
    /* verilator lint_off UNUSEDPARAM */
    parameter hf_array_e        ARRAY  = ARR_NONE,
    parameter int unsigned      BANK   = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned      WIDTH  = 32,
    parameter int unsigned      DEPTH  = 256,
    parameter int unsigned      ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  localparam bit USE_FLOPS = (WIDTH * DEPTH <= RAM_FLOP_LIMIT);
  localparam int unsigned KIND = macro_kind(FAMILY, DEPTH, WIDTH);
  localparam int unsigned MACRO_DEPTH = macro_info(FAMILY, KIND).depth;
  localparam int unsigned MACRO_W = macro_info(FAMILY, KIND).width;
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
    logic [ADDR_W-1:0] wrow;
    logic [ADDR_W-1:0] rrow;

    assign wrow = (DEPTH > 1) ? waddr_i : '0;
    assign rrow = (DEPTH > 1) ? raddr_i : '0;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[wrow] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[rrow];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    // =========================================================================
    // Macro tiles
    // =========================================================================

    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [      DEEP_W-1:0] deep_wsel;
    logic [      DEEP_W-1:0] deep_rsel;
    logic [WIDE*MACRO_W-1:0] wdata_pad;
    logic [WIDE*MACRO_W-1:0] rdata_pad   [DEEP];

    if (DEEP > 1) begin : g_deep_addr
      assign macro_waddr = waddr_i[MACRO_ADDR_W-1:0];
      assign macro_raddr = raddr_i[MACRO_ADDR_W-1:0];
      assign deep_wsel   = waddr_i[MACRO_ADDR_W+:DEEP_W];
      assign deep_rsel   = raddr_i[MACRO_ADDR_W+:DEEP_W];
    end else begin : g_shallow_addr
      assign macro_waddr = MACRO_ADDR_W'(waddr_i);
      assign macro_raddr = MACRO_ADDR_W'(raddr_i);
      assign deep_wsel   = '0;
      assign deep_rsel   = '0;
    end

    // Macros have no write mask, so the spare bits of the last column are written as zero
    assign wdata_pad = (WIDE * MACRO_W)'(wdata_i);

    for (genvar d = 0; d < DEEP; d++) begin : g_deep
      logic wen;
      logic ren;

      assign wen = we_i && (deep_wsel == DEEP_W'(d));
      assign ren = re_i && (deep_rsel == DEEP_W'(d));

      for (genvar w = 0; w < WIDE; w++) begin : g_wide
        logic [MACRO_W-1:0] wd;
        logic [MACRO_W-1:0] rd;

        assign wd = wdata_pad[w*MACRO_W+:MACRO_W];
        assign rdata_pad[d][w*MACRO_W+:MACRO_W] = rd;

        if (FAMILY == MACRO_REGFILE) begin : g_family
          case (KIND)
            0: begin : g_kind
              fakeregfile_128x64 u_macro (
                  .rclk     (clk_i),
                  .wclk     (clk_i),
                  .ren_in   (ren),
                  .wen_in   (wen),
                  .raddr_in (macro_raddr),
                  .waddr_in (macro_waddr),
                  .wdata_in (wd),
                  .wmask_in ('1),
                  .rdata_out(rd)
              );
            end
            1: begin : g_kind
              fakeregfile_64x64 u_macro (
                  .rclk     (clk_i),
                  .wclk     (clk_i),
                  .ren_in   (ren),
                  .wen_in   (wen),
                  .raddr_in (macro_raddr),
                  .waddr_in (macro_waddr),
                  .wdata_in (wd),
                  .wmask_in ('1),
                  .rdata_out(rd)
              );
            end
            default:
            begin : g_kind
              fakeregfile_32x46 u_macro (
                  .rclk     (clk_i),
                  .wclk     (clk_i),
                  .ren_in   (ren),
                  .wen_in   (wen),
                  .raddr_in (macro_raddr),
                  .waddr_in (macro_waddr),
                  .wdata_in (wd),
                  .wmask_in ('1),
                  .rdata_out(rd)
              );
            end
          endcase
        end else begin : g_family
          // One port: a write and a read never share a cycle
          logic                    ce;
          logic [MACRO_ADDR_W-1:0] addr;

          assign ce   = wen || ren;
          assign addr = we_i ? macro_waddr : macro_raddr;

          case (KIND)
            0: begin : g_kind
              fakeram7_2048x39 u_macro (
                  .clk    (clk_i),
                  .ce_in  (ce),
                  .we_in  (we_i),
                  .addr_in(addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            1: begin : g_kind
              fakeram7_256x256 u_macro (
                  .clk    (clk_i),
                  .ce_in  (ce),
                  .we_in  (we_i),
                  .addr_in(addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            2: begin : g_kind
              fakeram7_256x34 u_macro (
                  .clk    (clk_i),
                  .ce_in  (ce),
                  .we_in  (we_i),
                  .addr_in(addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            3: begin : g_kind
              fakeram7_256x32 u_macro (
                  .clk    (clk_i),
                  .ce_in  (ce),
                  .we_in  (we_i),
                  .addr_in(addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            4: begin : g_kind
              fakeram7_128x64 u_macro (
                  .clk    (clk_i),
                  .ce_in  (ce),
                  .we_in  (we_i),
                  .addr_in(addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            5: begin : g_kind
              fakeram7_64x256 u_macro (
                  .clk    (clk_i),
                  .ce_in  (ce),
                  .we_in  (we_i),
                  .addr_in(addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            6: begin : g_kind
              fakeram7_64x28 u_macro (
                  .clk    (clk_i),
                  .ce_in  (ce),
                  .we_in  (we_i),
                  .addr_in(addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            7: begin : g_kind
              fakeram7_64x25 u_macro (
                  .clk    (clk_i),
                  .ce_in  (ce),
                  .we_in  (we_i),
                  .addr_in(addr),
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
                  .addr_in(addr),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
          endcase
        end
      end
    end

    // Spare bits of the last column are dropped here
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDE*MACRO_W-1:0] rdata_sel;
    /* verilator lint_on UNUSEDSIGNAL */

    if (DEEP > 1) begin : g_deep_mux
      logic [DEEP_W-1:0] deep_rsel_q;

      // Output mux select; a datapath flop, so it is not reset
      always_ff @(posedge clk_i) begin
        if (re_i) begin
          deep_rsel_q <= deep_rsel;
        end
      end

      assign rdata_sel = rdata_pad[deep_rsel_q];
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

endmodule
