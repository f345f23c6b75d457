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

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned NUM_KINDS = 9;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } macro_t;

  // Area in thousandths of a square micron, from the Liberty files
  function automatic macro_t macro_info(int unsigned kind);
    case (kind)
      0:       return '{depth: 2048, width: 39, area: 3353857};
      1:       return '{depth: 256, width: 256, area: 2751883};
      2:       return '{depth: 256, width: 34, area: 365484};
      3:       return '{depth: 256, width: 32, area: 343985};
      4:       return '{depth: 128, width: 64, area: 343985};
      5:       return '{depth: 64, width: 256, area: 1517411};
      6:       return '{depth: 64, width: 28, area: 75247};
      7:       return '{depth: 64, width: 25, area: 67185};
      default: return '{depth: 64, width: 21, area: 56435};
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned kind);
    return ((DEPTH + macro_info(kind).depth - 1) / macro_info(kind).depth) *
        ((WIDTH + macro_info(kind).width - 1) / macro_info(kind).width);
  endfunction

  // Fewest macros, then least area
  function automatic int unsigned best_kind();
    int unsigned best;
    int unsigned best_count;
    int unsigned best_area;
    best = 0;
    best_count = tile_count(0);
    best_area = best_count * macro_info(0).area;
    for (int unsigned kind = 1; kind < NUM_KINDS; kind++) begin
      if (tile_count(
              kind
          ) < best_count || (tile_count(
              kind
          ) == best_count && tile_count(
              kind
          ) * macro_info(
              kind
          ).area < best_area)) begin
        best = kind;
        best_count = tile_count(kind);
        best_area = best_count * macro_info(kind).area;
      end
    end
    return best;
  endfunction

  localparam bit USE_FLOPS = (WIDTH * DEPTH <= FLOP_LIMIT);
  localparam int unsigned KIND = best_kind();
  localparam int unsigned MACRO_DEPTH = macro_info(KIND).depth;
  localparam int unsigned MACRO_W = macro_info(KIND).width;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned DEEP = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned WIDE = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned DEEP_W = (DEEP > 1) ? $clog2(DEEP) : 1;

  if (USE_FLOPS) begin : g_flops

    // =========================================================================
    // Flop array
    // =========================================================================

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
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
