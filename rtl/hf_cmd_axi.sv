// =============================================================================
// hf_cmd_axi.sv : AXI4 command window and command assembly
// =============================================================================

`include "hf_assert.svh"

module hf_cmd_axi
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Write address
    input  logic [  AXI_ID_W-1:0] awid_i,
    input  logic [AXI_ADDR_W-1:0] awaddr_i,
    input  logic [           7:0] awlen_i,
    input  logic [           2:0] awsize_i,
    input  logic [           1:0] awburst_i,
    input  logic                  awvalid_i,
    output logic                  awready_o,

    // Write data
    input  logic [  BEAT_W-1:0] wdata_i,
    input  logic [BEAT_W/8-1:0] wstrb_i,
    input  logic                wlast_i,
    input  logic                wvalid_i,
    output logic                wready_o,

    // Write response
    output logic [AXI_ID_W-1:0] bid_o,
    output logic [         1:0] bresp_o,
    output logic                bvalid_o,
    input  logic                bready_i,

    // Read address
    input  logic [  AXI_ID_W-1:0] arid_i,
    input  logic [AXI_ADDR_W-1:0] araddr_i,
    input  logic [           7:0] arlen_i,
    input  logic [           2:0] arsize_i,
    input  logic [           1:0] arburst_i,
    input  logic                  arvalid_i,
    output logic                  arready_o,

    // Read data
    output logic [AXI_ID_W-1:0] rid_o,
    output logic [  BEAT_W-1:0] rdata_o,
    output logic [         1:0] rresp_o,
    output logic                rlast_o,
    output logic                rvalid_o,
    input  logic                rready_i,

    // Commands to the planner
    output logic              cmd_valid_o,
    output hf_cmd_t           cmd_o,
    input  logic              cmd_ready_i,
    output logic        [9:0] level_o,
    output logic              win_err_o,
    output hf_err_rpt_t       err_o
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [2:0] SIZE_BEAT = 3'($clog2(BEAT_W / 8));
  localparam int unsigned BEAT_IDX_W = $clog2(CMD_BEATS);
  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(CMD_BEATS - 1);

  typedef enum logic [1:0] {
    WR_IDLE = 2'd0,
    WR_DATA = 2'd1,
    WR_RESP = 2'd2
  } wr_state_e;

  // The window ignores addresses and burst types
  logic unused_ok;
  assign unused_ok = ^{awaddr_i, awburst_i, araddr_i, arsize_i, arburst_i, wlast_i};

  // ===========================================================================
  // Port enable
  // ===========================================================================

  // The READY outputs come up one cycle after reset ends, so that no
  // transfer is accepted while any register is still held in reset.
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Write burst
  // ===========================================================================

  wr_state_e                              wr_state_q;
  logic      [  AXI_ID_W-1:0]             wr_id_q;
  logic      [           7:0]             wr_left_q;
  logic                                   wr_size_bad_q;
  logic                                   wr_err_q;
  logic      [BEAT_IDX_W-1:0]             beat_q;
  logic                                   push_q;
  logic      [ CMD_BEATS-1:0][BEAT_W-1:0] asm_q;

  logic                                   fifo_full;
  logic                                   aw_fire;
  logic                                   w_fire;
  logic                                   b_fire;
  logic                                   beat_good;
  logic                                   r_fire;
  logic                                   win_err_q;

  assign awready_o = open_q && (wr_state_q == WR_IDLE);
  assign wready_o  = (wr_state_q == WR_DATA) && !(beat_q == LAST_BEAT && fifo_full);
  assign bvalid_o  = (wr_state_q == WR_RESP);
  assign bid_o     = wr_id_q;
  assign bresp_o   = wr_err_q ? RESP_SLVERR : RESP_OKAY;

  assign aw_fire   = awvalid_i && awready_o;
  assign w_fire    = wvalid_i && wready_o;
  assign b_fire    = bvalid_o && bready_i;
  assign beat_good = (&wstrb_i) && !wr_size_bad_q;

  // Window errors reach the registers from a flop, one cycle after the
  // write response or the last read beat that carries SLVERR
  assign win_err_o = win_err_q;

  // Every register has a default, so no branch leaves a value undefined
  wr_state_e                  wr_state_d;
  logic      [           7:0] wr_left_d;
  logic                       wr_err_d;
  logic      [BEAT_IDX_W-1:0] beat_d;

  always_comb begin
    wr_state_d = wr_state_q;
    wr_left_d  = wr_left_q;
    wr_err_d   = wr_err_q;
    beat_d     = beat_q;

    if (wr_state_q == WR_IDLE && aw_fire) begin
      wr_state_d = WR_DATA;
      wr_left_d  = awlen_i;
      wr_err_d   = 1'b0;
    end

    if (w_fire) begin
      if (beat_good) begin
        beat_d = beat_q + 1'b1;
      end else begin
        wr_err_d = 1'b1;
      end
      if (wr_left_q == '0) begin
        wr_state_d = WR_RESP;
      end else begin
        wr_left_d = wr_left_q - 1'b1;
      end
    end

    if (b_fire || !(wr_state_q inside {WR_IDLE, WR_DATA, WR_RESP})) begin
      wr_state_d = WR_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q    <= WR_IDLE;
      wr_id_q       <= '0;
      wr_left_q     <= '0;
      wr_size_bad_q <= 1'b0;
      wr_err_q      <= 1'b0;
      beat_q        <= '0;
      push_q        <= 1'b0;
    end else begin
      wr_state_q <= wr_state_d;
      wr_left_q  <= wr_left_d;
      wr_err_q   <= wr_err_d;
      beat_q     <= beat_d;
      push_q     <= w_fire && beat_good && (beat_q == LAST_BEAT);
      if (aw_fire) begin
        wr_id_q       <= awid_i;
        wr_size_bad_q <= (awsize_i != SIZE_BEAT);
      end
    end
  end

  // Assembly register. A finished command is written to the FIFO in the next
  // cycle, while the first beat of the next one may already be arriving.
  always_ff @(posedge clk_i) begin
    if (w_fire && beat_good) begin
      asm_q[beat_q] <= wdata_i;
    end
  end

  // ===========================================================================
  // Read burst
  // ===========================================================================

  logic                rd_active_q;
  logic [AXI_ID_W-1:0] rd_id_q;
  logic [         7:0] rd_left_q;

  assign arready_o = open_q && !rd_active_q;
  assign rvalid_o  = rd_active_q;
  assign rid_o     = rd_id_q;
  assign rdata_o   = '0;
  assign rresp_o   = RESP_SLVERR;
  assign rlast_o   = (rd_left_q == '0);

  logic       rd_active_d;
  logic [7:0] rd_left_d;

  assign r_fire = rvalid_o && rready_i;

  always_comb begin
    rd_active_d = rd_active_q;
    rd_left_d   = rd_left_q;
    if (arvalid_i && arready_o) begin
      rd_active_d = 1'b1;
      rd_left_d   = arlen_i;
    end else if (r_fire) begin
      if (rd_left_q == '0) begin
        rd_active_d = 1'b0;
      end else begin
        rd_left_d = rd_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_id_q     <= '0;
      rd_left_q   <= '0;
      win_err_q   <= 1'b0;
    end else begin
      rd_active_q <= rd_active_d;
      rd_left_q   <= rd_left_d;
      win_err_q   <= (b_fire && wr_err_q) || (r_fire && rlast_o);
      if (arvalid_i && arready_o) begin
        rd_id_q <= arid_i;
      end
    end
  end

  // ===========================================================================
  // Command FIFO
  // ===========================================================================

  hf_cmd_fifo #(
      .DEPTH(CMD_FIFO_DEPTH),
      .LEVEL_WIDTH(10)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_q),
      .push_cmd_i (asm_q),
      .full_o     (fifo_full),
      .level_o    (level_o),
      .cmd_valid_o(cmd_valid_o),
      .cmd_o      (cmd_o),
      .cmd_ready_i(cmd_ready_i),
      .err_o      (err_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // Manager side
  `HF_ASSERT(a_aw_hold, awvalid_i && !awready_o |=> awvalid_i)
  `HF_ASSERT(a_aw_stable, awvalid_i && !awready_o |=> $stable({awid_i, awaddr_i, awlen_i, awsize_i,
                                                               awburst_i}))
  `HF_ASSERT(a_w_hold, wvalid_i && !wready_o |=> wvalid_i)
  `HF_ASSERT(a_w_stable, wvalid_i && !wready_o |=> $stable({wdata_i, wstrb_i, wlast_i}))
  `HF_ASSERT(a_ar_hold, arvalid_i && !arready_o |=> arvalid_i)
  `HF_ASSERT(a_ar_stable, arvalid_i && !arready_o |=> $stable({arid_i, araddr_i, arlen_i, arsize_i,
                                                               arburst_i}))
  `HF_ASSERT(a_wlast_match, w_fire |-> wlast_i == (wr_left_q == '0))

  // Subordinate side
  `HF_ASSERT(a_b_hold, bvalid_o && !bready_i |=> bvalid_o && $stable({bid_o, bresp_o}))
  `HF_ASSERT(a_r_hold, rvalid_o && !rready_i |=> rvalid_o && $stable({rid_o, rlast_o}))
  `HF_ASSERT(a_one_burst, aw_fire |-> !bvalid_o)
  `HF_ASSERT(a_wready_full, wready_o |-> !(beat_q == LAST_BEAT && fifo_full))
  `HF_ASSERT(a_push_gap, push_q |=> !push_q)
  `HF_ASSERT(a_win_err_cause, win_err_o |-> $past((b_fire && wr_err_q) || (r_fire && rlast_o)))
  `HF_ASSERT(a_wr_state_legal, wr_state_q inside {WR_IDLE, WR_DATA, WR_RESP})
  `HF_ASSERT(a_rd_left_idle, !rd_active_q |-> rd_left_q == '0)
  `HF_ASSERT_STATIC(a_beat_index, (1 << BEAT_IDX_W) == CMD_BEATS)

  `HF_ASSERT_KNOWN(a_awready_known, awready_o)
  `HF_ASSERT_KNOWN(a_wready_known, wready_o)
  `HF_ASSERT_KNOWN(a_bvalid_known, bvalid_o)
  `HF_ASSERT_KNOWN(a_arready_known, arready_o)
  `HF_ASSERT_KNOWN(a_rvalid_known, rvalid_o)
  `HF_ASSERT_KNOWN(a_level_known, level_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
