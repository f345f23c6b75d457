// =============================================================================
// hf_cpl_fifo.sv : completion FIFO on two one-port RAM banks
// =============================================================================

`include "hf_assert.svh"

// Records alternate between two one-port banks by the low address bit, so a
// push takes one bank and a read the other one in most cycles. A read that
// meets a push in its bank waits one cycle, and the next push goes to the
// other bank, so no read waits longer. Read data is registered before the
// SECDED decode, and a record reaches the head slots three cycles after its
// read is issued.

module hf_cpl_fifo
  import hf_pkg::*;
#(
    parameter int unsigned DEPTH = CPL_FIFO_DEPTH,
    parameter int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    push_i,
    input hf_cpl_t push_cpl_i,

    input  logic    pop_i,
    output logic    head_valid_o,
    output hf_cpl_t head_o,

    output logic        [LEVEL_WIDTH-1:0] level_o,
    output hf_err_rpt_t                   err_o
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned BANK_ROWS = DEPTH / BANKS;
  localparam int unsigned BANK_ADDR_W = ADDR_W - 1;
  localparam int unsigned CHECK_W = secded_check_w(CPL_W);
  localparam int unsigned CODE_W = CPL_W + CHECK_W;

  // Pops are at least two cycles apart and a read takes at most four cycles
  // from the pop that frees its slot to a valid slot, so three slots keep
  // the head valid while the RAM holds records. The fourth is margin.
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);

  // An uncorrectable completion leaves as ECC_ERROR with no data
  function automatic hf_cpl_t poison(hf_cpl_t cpl);
    hf_cpl_t result;
    result        = cpl;
    result.status = ST_ECC_ERROR;
    result.data   = '0;
    return result;
  endfunction

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================

  logic [      ADDR_W-1:0] wr_addr_q;
  logic [      ADDR_W-1:0] rd_addr_q;
  logic [ LEVEL_WIDTH-1:0] stored_q;
  logic [ LEVEL_WIDTH-1:0] level_q;
  logic                    read_q;
  logic                    read_ram_q;
  logic [      ADDR_W-1:0] read_addr_q;
  logic                    fetch_q;
  logic                    fetch_ram_q;
  logic [      ADDR_W-1:0] fetch_addr_q;

  logic                    pop;
  logic                    bypass;
  logic                    late_bypass;
  logic                    ram_write;
  logic                    read_issue;
  logic                    bank_busy;
  logic                    head_valid;
  logic [SLOT_COUNT_W-1:0] slot_count;
  logic [ LEVEL_WIDTH-1:0] slots_held;

  assign pop = pop_i && head_valid;

  // A push goes straight to a slot when nothing older is in the RAM or on
  // its way out of it. When older records are still on their way out, it
  // follows them through the read stages instead of the RAM, because a trip
  // through the RAM could leave the head slots empty behind them.
  assign bypass = push_i && (stored_q == '0) && !read_q && !fetch_q &&
      (slot_count < SLOT_COUNT_W'(SLOTS));
  assign late_bypass = push_i && !bypass && (stored_q == '0) && (slots_held < LEVEL_WIDTH'(SLOTS));
  assign ram_write = push_i && !bypass && !late_bypass;

  // The write keeps its bank, and a read of the same bank waits
  assign bank_busy = ram_write && (wr_addr_q[0] == rd_addr_q[0]);
  assign slots_held = LEVEL_WIDTH'(slot_count) + LEVEL_WIDTH'(read_q) + LEVEL_WIDTH'(fetch_q);
  assign read_issue = (stored_q != '0) && !bank_busy && (slots_held < LEVEL_WIDTH'(SLOTS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q    <= '0;
      rd_addr_q    <= '0;
      stored_q     <= '0;
      level_q      <= '0;
      read_q       <= 1'b0;
      read_ram_q   <= 1'b0;
      read_addr_q  <= '0;
      fetch_q      <= 1'b0;
      fetch_ram_q  <= 1'b0;
      fetch_addr_q <= '0;
    end else begin
      if (ram_write) begin
        wr_addr_q <= wr_addr_q + 1'b1;
      end
      if (read_issue) begin
        rd_addr_q   <= rd_addr_q + 1'b1;
        read_addr_q <= rd_addr_q;
      end
      stored_q    <= stored_q + LEVEL_WIDTH'(ram_write) - LEVEL_WIDTH'(read_issue);
      level_q     <= level_q + LEVEL_WIDTH'(push_i) - LEVEL_WIDTH'(pop);
      read_q      <= read_issue || late_bypass;
      read_ram_q  <= read_issue;
      fetch_q     <= read_q;
      fetch_ram_q <= read_q && read_ram_q;
      if (read_q) begin
        fetch_addr_q <= read_addr_q;
      end
    end
  end

  assign level_o = level_q;

  // ===========================================================================
  // RAM banks
  // ===========================================================================

  logic [CODE_W-1:0] write_code;
  logic [CODE_W-1:0] bank_rdata[BANKS];
  logic [CODE_W-1:0] late_code_q;
  logic [CODE_W-1:0] fetch_code_q;

  hf_secded_enc #(
      .DATA_W(CPL_W)
  ) u_enc (
      .data_i(push_cpl_i),
      .code_o(write_code)
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = ram_write && (wr_addr_q[0] == 1'(b));
    assign bank_read  = read_issue && (rd_addr_q[0] == 1'(b));

    hf_ram_sp #(
        .ARRAY(ARR_CPL_FIFO),
        .BANK (b),
        .WIDTH(CODE_W),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_write || bank_read),
        .we_i   (bank_write),
        .addr_i (bank_write ? wr_addr_q[ADDR_W-1:1] : rd_addr_q[ADDR_W-1:1]),
        .wdata_i(write_code),
        .rdata_o(bank_rdata[b])
    );
  end

  // Read data register ahead of the decode; datapath, so not reset
  always_ff @(posedge clk_i) begin
    if (late_bypass) begin
      late_code_q <= write_code;
    end
    if (read_q) begin
      fetch_code_q <= read_ram_q ? bank_rdata[read_addr_q[0]] : late_code_q;
    end
  end

  // ===========================================================================
  // Decode, head slots and error report
  // ===========================================================================

  hf_cpl_t              fetch_data;
  logic    [SYND_W-1:0] fetch_syndrome;
  logic                 fetch_single;
  logic                 fetch_double;
  logic    [ CPL_W-1:0] head;

  hf_secded_dec #(
      .DATA_W(CPL_W)
  ) u_dec (
      .code_i    (fetch_code_q),
      .data_o    (fetch_data),
      .syndrome_o(fetch_syndrome),
      .single_o  (fetch_single),
      .double_o  (fetch_double)
  );

  hf_fifo_head #(
      .ARRAY(ARR_CPL_FIFO),
      .WIDTH(CPL_W),
      .SLOTS(SLOTS)
  ) u_head (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pop_i          (pop),
      .fill_i         (fetch_q || bypass),
      .fill_data_i    (fetch_q ? (fetch_double ? poison(fetch_data) : fetch_data) : push_cpl_i),
      .head_valid_o   (head_valid),
      .head_o         (head),
      .count_o        (slot_count),
      .read_i         (fetch_ram_q),
      .read_single_i  (fetch_single),
      .read_double_i  (fetch_double),
      .read_bank_i    (BANK_W'(fetch_addr_q[0])),
      .read_row_i     (ROW_W'(fetch_addr_q[ADDR_W-1:1])),
      .read_syndrome_i(fetch_syndrome),
      .err_o          (err_o)
  );

  assign head_valid_o = head_valid;
  assign head_o       = hf_cpl_t'(head);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_depth_pow2, (1 << ADDR_W) == DEPTH)
  `HF_ASSERT_STATIC(a_depth_banks, DEPTH >= 2 * BANKS)
  `HF_ASSERT_STATIC(a_row_fits, BANK_ADDR_W <= ROW_W)

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_no_underflow, pop_i |-> head_valid_o)
  `HF_ASSERT(a_pop_spacing, pop_i |=> !pop_i)
  `HF_ASSERT(a_head_ready, level_o != '0 |-> head_valid_o)
  `HF_ASSERT(a_no_overflow, push_i |-> level_q < LEVEL_WIDTH'(DEPTH))
  `HF_ASSERT(a_level_bound, level_q <= LEVEL_WIDTH'(DEPTH))
  `HF_ASSERT(a_level_sum, level_q == stored_q + slots_held)
  `HF_ASSERT(a_read_not_empty, read_issue |-> stored_q != '0)
  `HF_ASSERT(a_one_fill, !(fetch_q && bypass))
  `HF_ASSERT(a_one_read_stage, !(read_issue && late_bypass))
  `HF_ASSERT(a_ram_read_flight, fetch_ram_q |-> fetch_q)
  `HF_ASSERT(
      a_read_wait,
      stored_q != '0 && slots_held < LEVEL_WIDTH'(SLOTS) && !read_issue |=> read_issue || stored_q == '0 || slots_held >= LEVEL_WIDTH'(SLOTS))
  `HF_ASSERT_KNOWN(a_head_valid_known, head_valid_o)
  `HF_ASSERT_KNOWN(a_level_known, level_q)
  `HF_ASSERT_KNOWN(a_err_known, err_o.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
