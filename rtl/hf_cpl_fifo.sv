// =============================================================================
// hf_cpl_fifo.sv : completion FIFO with SECDED and head prefetch
// =============================================================================

`include "hf_assert.svh"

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

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned CHECK_W = secded_check_w(CPL_W);
  localparam int unsigned CODE_W = CPL_W + CHECK_W;

  // Pops are at least two cycles apart, so two head slots keep the head
  // valid whenever the FIFO is not empty. CPL_LO never reads an empty head
  // next to a nonzero level.
  localparam int unsigned SLOTS = 2;
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================

  logic [      ADDR_W-1:0] wr_addr_q;
  logic [      ADDR_W-1:0] rd_addr_q;
  logic [      ADDR_W-1:0] read_addr_q;
  logic [ LEVEL_WIDTH-1:0] stored_q;
  logic [ LEVEL_WIDTH-1:0] level_q;
  logic                    read_q;
  logic                    read_issue;
  logic                    bypass;
  logic                    pop;

  logic                    head_valid;
  logic [SLOT_COUNT_W-1:0] slot_count;

  assign pop = pop_i & head_valid;

  // A record that finds nothing older in the RAM goes straight to a slot
  assign bypass = push_i && (stored_q == '0) && !read_q && (slot_count < SLOT_COUNT_W'(SLOTS));

  assign read_issue = (stored_q != '0) &&
                      ((LEVEL_WIDTH'(slot_count) + LEVEL_WIDTH'(read_q)) < LEVEL_WIDTH'(SLOTS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q   <= '0;
      rd_addr_q   <= '0;
      read_addr_q <= '0;
      stored_q    <= '0;
      level_q     <= '0;
      read_q      <= 1'b0;
    end else begin
      if (push_i && !bypass) begin
        wr_addr_q <= wr_addr_q + 1'b1;
      end
      if (read_issue) begin
        rd_addr_q   <= rd_addr_q + 1'b1;
        read_addr_q <= rd_addr_q;
      end
      stored_q <= stored_q + LEVEL_WIDTH'(push_i && !bypass) - LEVEL_WIDTH'(read_issue);
      level_q  <= level_q + LEVEL_WIDTH'(push_i) - LEVEL_WIDTH'(pop);
      read_q   <= read_issue;
    end
  end

  assign level_o = level_q;

  // ===========================================================================
  // RAM and SECDED
  // ===========================================================================

  logic    [CODE_W-1:0] ram_wdata;
  logic    [CODE_W-1:0] ram_rdata;
  logic    [ CPL_W-1:0] read_data;
  logic    [SYND_W-1:0] read_syndrome;
  logic                 read_single;
  logic                 read_double;
  hf_cpl_t              read_cpl;

  hf_secded_enc #(
      .DATA_W(CPL_W)
  ) u_enc (
      .data_i(push_cpl_i),
      .code_o(ram_wdata)
  );

  hf_ram_1r1w #(
      .ARRAY(ARR_CPL_FIFO),
      .WIDTH(CODE_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push_i & ~bypass),
      .waddr_i(wr_addr_q),
      .wdata_i(ram_wdata),
      .re_i   (read_issue),
      .raddr_i(rd_addr_q),
      .rdata_o(ram_rdata)
  );

  hf_secded_dec #(
      .DATA_W(CPL_W)
  ) u_dec (
      .code_i    (ram_rdata),
      .data_o    (read_data),
      .syndrome_o(read_syndrome),
      .single_o  (read_single),
      .double_o  (read_double)
  );

  always_comb begin
    read_cpl = hf_cpl_t'(read_data);
    if (read_double) begin
      read_cpl.status = ST_ECC_ERROR;
      read_cpl.data   = '0;
    end
  end

  // ===========================================================================
  // Head slots and error report
  // ===========================================================================

  logic [CPL_W-1:0] head_data;

  hf_fifo_head #(
      .ARRAY(ARR_CPL_FIFO),
      .WIDTH(CPL_W),
      .SLOTS(SLOTS)
  ) u_head (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pop_i          (pop),
      .fill_i         (read_q || bypass),
      .fill_data_i    (read_q ? read_cpl : push_cpl_i),
      .head_valid_o   (head_valid),
      .head_o         (head_data),
      .count_o        (slot_count),
      .read_i         (read_q),
      .read_single_i  (read_single),
      .read_double_i  (read_double),
      .read_row_i     (ROW_W'(read_addr_q)),
      .read_syndrome_i(read_syndrome),
      .err_o          (err_o)
  );

  assign head_valid_o = head_valid;
  assign head_o       = hf_cpl_t'(head_data);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_depth_pow2, (1 << ADDR_W) == DEPTH)
  `HF_ASSERT_STATIC(a_row_fits, ADDR_W <= ROW_W)

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_no_overflow, push_i |-> level_q < LEVEL_WIDTH'(DEPTH))
  `HF_ASSERT(a_no_underflow, pop_i |-> head_valid_o)
  `HF_ASSERT(a_pop_spacing, pop_i |=> !pop_i)
  `HF_ASSERT(a_head_ready, level_q != '0 |-> head_valid_o)
  `HF_ASSERT(a_level_bound, level_q <= LEVEL_WIDTH'(DEPTH))
  `HF_ASSERT(a_level_sum, level_q == stored_q + LEVEL_WIDTH'(slot_count) + LEVEL_WIDTH'(read_q))
  `HF_ASSERT(a_one_fill, !(read_q && bypass))
  `HF_ASSERT_KNOWN(a_head_valid_known, head_valid_o)
  `HF_ASSERT_KNOWN(a_level_known, level_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
