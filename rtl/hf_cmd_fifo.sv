// =============================================================================
// hf_cmd_fifo.sv : command FIFO on single-port RAM
// =============================================================================

`include "hf_assert.svh"

module hf_cmd_fifo
  import hf_pkg::*;
#(
    parameter int unsigned DEPTH = CMD_FIFO_DEPTH,
    parameter int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   push_i,
    input  logic [      CMD_W-1:0] push_cmd_i,
    output logic                   full_o,
    output logic [LEVEL_WIDTH-1:0] level_o,

    output logic    cmd_valid_o,
    output hf_cmd_t cmd_o,
    input  logic    cmd_ready_i,

    output hf_err_rpt_t err_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned CHECK_W = secded_check_w(CMD_W);
  localparam int unsigned CODE_W = CMD_W + CHECK_W;

  // Three head slots keep one pop per cycle going across the two-cycle read
  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);

  localparam logic [7:0] BAD_OPCODE_BYTE = 8'hff;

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
  logic                    pop;

  logic                    head_valid;
  logic [SLOT_COUNT_W-1:0] slot_count;

  assign pop = head_valid & cmd_ready_i;

  // The write of a finished command always wins the port
  assign read_issue = !push_i && (stored_q != '0) &&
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
      if (push_i) begin
        wr_addr_q <= wr_addr_q + 1'b1;
      end
      if (read_issue) begin
        rd_addr_q   <= rd_addr_q + 1'b1;
        read_addr_q <= rd_addr_q;
      end
      stored_q <= stored_q + LEVEL_WIDTH'(push_i) - LEVEL_WIDTH'(read_issue);
      level_q  <= level_q + LEVEL_WIDTH'(push_i) - LEVEL_WIDTH'(pop);
      read_q   <= read_issue;
    end
  end

  assign full_o  = (level_q == LEVEL_WIDTH'(DEPTH));
  assign level_o = level_q;

  // ===========================================================================
  // RAM and SECDED
  // ===========================================================================

  logic    [CODE_W-1:0] ram_wdata;
  logic    [CODE_W-1:0] ram_rdata;
  logic    [ CMD_W-1:0] read_data;
  logic    [SYND_W-1:0] read_syndrome;
  logic                 read_single;
  logic                 read_double;
  hf_cmd_t              read_cmd;

  hf_secded_enc #(
      .DATA_W(CMD_W)
  ) u_enc (
      .data_i(push_cmd_i),
      .code_o(ram_wdata)
  );

  hf_ram_sp #(
      .ARRAY(ARR_CMD_FIFO),
      .BANK (0),
      .WIDTH(CODE_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (push_i | read_issue),
      .we_i   (push_i),
      .addr_i (push_i ? wr_addr_q : rd_addr_q),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  hf_secded_dec #(
      .DATA_W(CMD_W)
  ) u_dec (
      .code_i    (ram_rdata),
      .data_o    (read_data),
      .syndrome_o(read_syndrome),
      .single_o  (read_single),
      .double_o  (read_double)
  );

  // An uncorrectable command goes on with an undefined opcode so that the
  // planner completes it as BAD_OPCODE and keeps the tags in step.
  always_comb begin
    read_cmd = hf_cmd_t'(read_data);
    if (read_double) begin
      read_cmd.opcode = BAD_OPCODE_BYTE;
    end
  end

  // ===========================================================================
  // Head slots and error report
  // ===========================================================================

  logic [CMD_W-1:0] head_data;

  hf_fifo_head #(
      .ARRAY(ARR_CMD_FIFO),
      .WIDTH(CMD_W),
      .SLOTS(SLOTS)
  ) u_head (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pop_i          (pop),
      .fill_i         (read_q),
      .fill_data_i    (read_cmd),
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

  assign cmd_valid_o = head_valid;
  assign cmd_o       = hf_cmd_t'(head_data);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_depth_pow2, (1 << ADDR_W) == DEPTH)
  `HF_ASSERT_STATIC(a_row_fits, ADDR_W <= ROW_W)

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_no_overflow, push_i |-> !full_o)
  `HF_ASSERT(a_level_bound, level_q <= LEVEL_WIDTH'(DEPTH))
  `HF_ASSERT(a_stored_bound, stored_q <= LEVEL_WIDTH'(DEPTH))
  `HF_ASSERT(a_level_sum, level_q == stored_q + LEVEL_WIDTH'(slot_count) + LEVEL_WIDTH'(read_q))
  `HF_ASSERT(a_read_not_empty, read_issue |-> stored_q != '0)
  `HF_ASSERT(a_head_stable, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o))
  `HF_ASSERT_KNOWN(a_valid_known, cmd_valid_o)
  `HF_ASSERT_KNOWN(a_head_known, cmd_valid_o ? cmd_o : '0)
  `HF_ASSERT_KNOWN(a_err_known, err_o.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
