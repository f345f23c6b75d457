// =============================================================================
// hf_banked_ram.sv : eight RAM banks with lookup and update paths
// =============================================================================

`include "hf_assert.svh"

module hf_banked_ram
  import hf_pkg::*;
#(
    parameter hf_array_e   ARRAY      = ARR_NONE,
    parameter int unsigned WIDTH      = WORD_W,
    parameter int unsigned ROWS       = 256,
    parameter bit          LK_OUT_REG = 1'b1,
    parameter bit          SWEEP      = 1'b0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  hf_bank_acc_t                 lk_acc_i,
    output logic         [    WIDTH-1:0] lk_rdata_o,
    input  hf_bank_acc_t                 up_acc_i,
    input  logic         [NUM_BANKS-1:0] up_hit_i,
    input  logic                         up_we_i,
    input  logic                         up_all_i,
    input  logic         [    WIDTH-1:0] up_wdata_i,
    output logic         [    WIDTH-1:0] up_rdata_o,

    // Sweep reads, one per idle bank, data two cycles after the grant
    input  logic [NUM_BANKS-1:0]            sw_req_i,
    input  logic [NUM_BANKS-1:0][ROW_W-1:0] sw_row_i,
    output logic [NUM_BANKS-1:0]            sw_gnt_o,
    output logic [NUM_BANKS-1:0][WIDTH-1:0] sw_rdata_o
);

  localparam int unsigned ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [NUM_BANKS-1:0] bank_req;
  logic [NUM_BANKS-1:0] bank_we;
  logic [ADDR_W-1:0] bank_addr[NUM_BANKS];
  logic [WIDTH-1:0] bank_rdata[NUM_BANKS];

  // The lookup always wins its bank; the scheduler keeps updates off it. A
  // sweep read takes a bank that neither uses.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic lk_hit;
    logic up_hit;

    assign lk_hit = lk_acc_i.req && (lk_acc_i.bank == BANK_W'(b));
    assign up_hit = up_hit_i[b];
    assign sw_gnt_o[b] = SWEEP && sw_req_i[b] && !lk_hit && !up_hit;
    assign bank_req[b] = lk_hit || up_hit || sw_gnt_o[b];
    assign bank_we[b] = !lk_hit && up_hit && up_we_i;
    assign bank_addr[b] = lk_hit ? ADDR_W'(lk_acc_i.row) :
        (up_hit ? ADDR_W'(up_acc_i.row) : ADDR_W'(sw_row_i[b]));

    hf_ram_sp #(
        .ARRAY(ARRAY),
        .BANK (b),
        .WIDTH(WIDTH),
        .DEPTH(ROWS)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(up_wdata_i),
        .rdata_o(bank_rdata[b])
    );

    `HF_ASSERT(a_sweep_row_range, sw_gnt_o[b] |-> (32'(sw_row_i[b]) < ROWS))
  end

  // ===========================================================================
  // Read paths
  // ===========================================================================

  logic              lk_rd_q;
  logic [BANK_W-1:0] lk_bank_q;
  logic              up_rd_q;
  logic [BANK_W-1:0] up_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_rd_q   <= 1'b0;
      lk_bank_q <= '0;
      up_rd_q   <= 1'b0;
      up_bank_q <= '0;
    end else begin
      lk_rd_q <= lk_acc_i.req;
      up_rd_q <= up_acc_i.req && !up_we_i;
      if (lk_acc_i.req) begin
        lk_bank_q <= lk_acc_i.bank;
      end
      if (up_acc_i.req && !up_we_i) begin
        up_bank_q <= up_acc_i.bank;
      end
    end
  end

  if (LK_OUT_REG) begin : g_lk_reg
    logic [WIDTH-1:0] lk_rdata_q;

    always_ff @(posedge clk_i) begin
      if (lk_rd_q) begin
        lk_rdata_q <= bank_rdata[lk_bank_q];
      end
    end

    assign lk_rdata_o = lk_rdata_q;
  end else begin : g_lk_comb
    // The read strobe only gates the output register
    logic unused_lk_rd;

    assign unused_lk_rd = lk_rd_q;
    assign lk_rdata_o   = bank_rdata[lk_bank_q];
  end

  logic [WIDTH-1:0] up_rdata_q;

  always_ff @(posedge clk_i) begin
    if (up_rd_q) begin
      up_rdata_q <= bank_rdata[up_bank_q];
    end
  end

  assign up_rdata_o = up_rdata_q;

  if (SWEEP) begin : g_sweep
    logic [NUM_BANKS-1:0]            sw_rd_q;
    logic [NUM_BANKS-1:0][WIDTH-1:0] sw_rdata_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sw_rd_q <= '0;
      end else begin
        sw_rd_q <= sw_gnt_o;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (sw_rd_q[b]) begin
          sw_rdata_q[b] <= bank_rdata[b];
        end
      end
    end

    assign sw_rdata_o = sw_rdata_q;
  end else begin : g_no_sweep
    // Row and request inputs are unused without the sweep
    logic unused_sweep;

    assign unused_sweep = ^{sw_req_i, sw_row_i};
    assign sw_rdata_o   = '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_rows_fit, ROWS <= (1 << ROW_W))

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_broadcast_write, up_all_i |-> up_we_i && !lk_acc_i.req)
  `HF_ASSERT(a_up_hit,
             up_hit_i == (up_acc_i.req ? (up_all_i ? '1 : (NUM_BANKS'(1) << up_acc_i.bank)) : '0))
  `HF_ASSERT(a_no_bank_conflict,
             !(lk_acc_i.req && up_acc_i.req && (lk_acc_i.bank == up_acc_i.bank)))
  `HF_ASSERT(a_lk_row_range, lk_acc_i.req |-> (32'(lk_acc_i.row) < ROWS))
  `HF_ASSERT(a_up_row_range, up_acc_i.req |-> (32'(up_acc_i.row) < ROWS))
  `HF_ASSERT_KNOWN(a_lk_req_known, lk_acc_i.req)
  `HF_ASSERT_KNOWN(a_up_req_known, up_acc_i.req)
  /* verilator lint_on SYNCASYNCNET */

endmodule
