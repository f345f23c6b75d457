// =============================================================================
// hf_inv_fifo_formal.sv : command and completion FIFO order
// =============================================================================

`include "hf_assert.svh"

module hf_inv_fifo_formal
  import hf_pkg::*;
#(
    // Completion FIFO set-up when set, else the command FIFO's
    parameter bit CPL = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       push_i,
    input  logic [1:0] push_data_i,
    input  logic       pop_i,
    output logic       head_valid_o,
    output logic [1:0] head_o
);

  // The FIFO never looks at its data beyond the code, so two bits stand for
  // a command or a completion
  localparam int unsigned WIDTH = 2;
  localparam int unsigned DEPTH = CPL ? CPL_FIFO_DEPTH : CMD_FIFO_DEPTH;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic [LEVEL_W-1:0] level;
  hf_err_rpt_t        err;

  hf_ecc_fifo #(
      .ARRAY       (CPL ? ARR_CPL_FIFO : ARR_CMD_FIFO),
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .LEVEL_WIDTH (LEVEL_W),
      .SLOTS       (CPL ? 2 : 3),
      .TWO_PORT    (CPL),
      .BYPASS      (CPL),
      .POISON_MASK ('0),
      .POISON_VALUE('0)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i),
      .push_data_i (push_data_i),
      .pop_i       (pop_i),
      .head_valid_o(head_valid_o),
      .head_o      (head_o),
      .level_o     (level),
      .err_o       (err)
  );

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  logic [WIDTH-1:0]   queue_q [DEPTH];
  logic [PTR_W-1:0]   rd_q;
  logic [PTR_W-1:0]   wr_q;
  logic [LEVEL_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q    <= '0;
      wr_q    <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        queue_q[wr_q] <= push_data_i;
        wr_q          <= wr_q + 1'b1;
      end
      if (pop_i) begin
        rd_q <= rd_q + 1'b1;
      end
      count_q <= count_q + LEVEL_W'(push_i) - LEVEL_W'(pop_i);
    end
  end

  // Every record leaves once, in order and unchanged, and none is reported
  // as an error
  logic order_ok;

  assign order_ok = (level == count_q) && !err.valid &&
      (!head_valid_o || ((count_q != '0) && (head_o == queue_q[rd_q])));

  // No push to a full FIFO, and a pop only of a valid head
  logic env_ok;

  assign env_ok = (!push_i || (level != LEVEL_W'(DEPTH))) && (!pop_i || head_valid_o);

  // ===========================================================================
  // Proof properties
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (env_ok);
  end

  always_comb begin
    if (rst_ni) begin
      p_fifo_order : assert (order_ok);
      c_full_pop : cover ((level == LEVEL_W'(DEPTH)) && pop_i);
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_env : assume property (@(posedge clk_i) disable iff (!rst_ni) env_ok);

  `HF_ASSERT(s_fifo_order, order_ok)

  c_full_pop : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (level == LEVEL_W'(DEPTH)) && pop_i);
`endif

endmodule
