// =============================================================================
// hf_ecc_fifo.sv : SECDED FIFO on a RAM wrapper with head prefetch
// =============================================================================

`include "hf_assert.svh"

module hf_ecc_fifo
  import hf_pkg::*;
#(
    parameter hf_array_e               ARRAY        = ARR_NONE,
    parameter int unsigned             WIDTH        = 32,
    parameter int unsigned             DEPTH        = 256,
    parameter int unsigned             LEVEL_WIDTH  = $clog2(DEPTH + 1),
    parameter int unsigned             SLOTS        = 2,
    // One-read one-write RAM, else single-port with the write first
    parameter bit                      TWO_PORT     = 1'b0,
    // A record that finds nothing older in the RAM goes straight to a slot
    parameter bit                      BYPASS       = 1'b0,
    // Fields replaced in a record read back uncorrectable
    parameter logic        [WIDTH-1:0] POISON_MASK  = '0,
    parameter logic        [WIDTH-1:0] POISON_VALUE = '0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             push_i,
    input logic [WIDTH-1:0] push_data_i,

    input  logic             pop_i,
    output logic             head_valid_o,
    output logic [WIDTH-1:0] head_o,

    output logic        [LEVEL_WIDTH-1:0] level_o,
    output hf_err_rpt_t                   err_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned CHECK_W = secded_check_w(WIDTH);
  localparam int unsigned CODE_W = WIDTH + CHECK_W;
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
  logic                    ram_write;
  logic                    pop;
  logic [ LEVEL_WIDTH-1:0] level_kept;
  logic [ LEVEL_WIDTH-1:0] level_taken;

  logic                    head_valid;
  logic [SLOT_COUNT_W-1:0] slot_count;

  assign pop = pop_i & head_valid;

  assign bypass = BYPASS && push_i && (stored_q == '0) && !read_q &&
      (slot_count < SLOT_COUNT_W'(SLOTS));
  assign ram_write = push_i && !bypass;

  // The level for either outcome of a pop is formed from the registers and
  // the push, and the late pop only selects one
  assign level_kept = push_i ? level_q + 1'b1 : level_q;
  assign level_taken = push_i ? level_q : level_q - 1'b1;

  // On a single-port RAM the write always wins the port
  assign read_issue = (TWO_PORT || !ram_write) && (stored_q != '0) &&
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
      if (ram_write) begin
        wr_addr_q <= wr_addr_q + 1'b1;
      end
      if (read_issue) begin
        rd_addr_q   <= rd_addr_q + 1'b1;
        read_addr_q <= rd_addr_q;
      end
      stored_q <= stored_q + LEVEL_WIDTH'(ram_write) - LEVEL_WIDTH'(read_issue);
      level_q  <= pop ? level_taken : level_kept;
      read_q   <= read_issue;
    end
  end

  assign level_o = level_q;

  // ===========================================================================
  // RAM and SECDED
  // ===========================================================================

  logic [CODE_W-1:0] ram_wdata;
  logic [CODE_W-1:0] ram_rdata;
  logic [ WIDTH-1:0] read_data;
  logic [SYND_W-1:0] read_syndrome;
  logic              read_single;
  logic              read_double;
  logic [ WIDTH-1:0] read_record;

  hf_secded_enc #(
      .DATA_W(WIDTH)
  ) u_enc (
      .data_i(push_data_i),
      .code_o(ram_wdata)
  );

  if (TWO_PORT) begin : g_two_port
    hf_ram_1r1w #(
        .ARRAY(ARRAY),
        .WIDTH(CODE_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_write),
        .waddr_i(wr_addr_q),
        .wdata_i(ram_wdata),
        .re_i   (read_issue),
        .raddr_i(rd_addr_q),
        .rdata_o(ram_rdata)
    );
  end else begin : g_one_port
    hf_ram_sp #(
        .ARRAY(ARRAY),
        .BANK (0),
        .WIDTH(CODE_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_write | read_issue),
        .we_i   (ram_write),
        .addr_i (ram_write ? wr_addr_q : rd_addr_q),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata)
    );
  end

  hf_secded_dec #(
      .DATA_W(WIDTH)
  ) u_dec (
      .code_i    (ram_rdata),
      .data_o    (read_data),
      .syndrome_o(read_syndrome),
      .single_o  (read_single),
      .double_o  (read_double)
  );

  assign read_record = read_double ? ((read_data & ~POISON_MASK) | POISON_VALUE) : read_data;

  // ===========================================================================
  // Head slots and error report
  // ===========================================================================

  hf_fifo_head #(
      .ARRAY(ARRAY),
      .WIDTH(WIDTH),
      .SLOTS(SLOTS)
  ) u_head (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pop_i          (pop),
      .fill_i         (read_q || bypass),
      .fill_data_i    (read_q ? read_record : push_data_i),
      .head_valid_o   (head_valid),
      .head_o         (head_o),
      .count_o        (slot_count),
      .read_i         (read_q),
      .read_single_i  (read_single),
      .read_double_i  (read_double),
      .read_bank_i    ('0),
      .read_row_i     (ROW_W'(read_addr_q)),
      .read_syndrome_i(read_syndrome),
      .err_o          (err_o)
  );

  assign head_valid_o = head_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_depth_pow2, (1 << ADDR_W) == DEPTH)
  `HF_ASSERT_STATIC(a_row_fits, ADDR_W <= ROW_W)
  `HF_ASSERT_STATIC(a_poison_in_mask, (POISON_VALUE & ~POISON_MASK) == '0)

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_no_overflow, push_i |-> level_q < LEVEL_WIDTH'(DEPTH))
  `HF_ASSERT(a_level_bound, level_q <= LEVEL_WIDTH'(DEPTH))
  `HF_ASSERT(a_stored_bound, stored_q <= LEVEL_WIDTH'(DEPTH))
  `HF_ASSERT(a_level_sum, level_q == stored_q + LEVEL_WIDTH'(slot_count) + LEVEL_WIDTH'(read_q))
  `HF_ASSERT(a_read_not_empty, read_issue |-> stored_q != '0)
  `HF_ASSERT(a_one_fill, !(read_q && bypass))
  `HF_ASSERT_KNOWN(a_head_valid_known, head_valid_o)
  `HF_ASSERT_KNOWN(a_level_known, level_q)
  `HF_ASSERT_KNOWN(a_err_known, err_o.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
