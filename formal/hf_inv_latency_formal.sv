// =============================================================================
// hf_inv_latency_formal.sv : lookup result latency of the whole block
// =============================================================================

`include "hf_assert.svh"

module hf_inv_latency_formal
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookups
    input logic               lookup_valid_i,
    input logic [TABLE_W-1:0] lookup_table_i,
    input logic [  KEY_W-1:0] lookup_key_i,
    input logic [ HASH_W-1:0] lookup_hash_i,
    input logic [  TAG_W-1:0] lookup_tag_i,

    // Command port
    input logic [  AXI_ID_W-1:0] cmd_awid_i,
    input logic [AXI_ADDR_W-1:0] cmd_awaddr_i,
    input logic [           7:0] cmd_awlen_i,
    input logic [           2:0] cmd_awsize_i,
    input logic [           1:0] cmd_awburst_i,
    input logic                  cmd_awvalid_i,
    input logic [    BEAT_W-1:0] cmd_wdata_i,
    input logic [  BEAT_W/8-1:0] cmd_wstrb_i,
    input logic                  cmd_wlast_i,
    input logic                  cmd_wvalid_i,
    input logic                  cmd_bready_i,
    input logic [  AXI_ID_W-1:0] cmd_arid_i,
    input logic [AXI_ADDR_W-1:0] cmd_araddr_i,
    input logic [           7:0] cmd_arlen_i,
    input logic [           2:0] cmd_arsize_i,
    input logic [           1:0] cmd_arburst_i,
    input logic                  cmd_arvalid_i,
    input logic                  cmd_rready_i,

    // Register port
    input logic [CSR_ADDR_W-1:0] csr_awaddr_i,
    input logic                  csr_awvalid_i,
    input logic [CSR_DATA_W-1:0] csr_wdata_i,
    input logic [CSR_DATA_W/8-1:0] csr_wstrb_i,
    input logic                  csr_wvalid_i,
    input logic                  csr_bready_i,
    input logic [CSR_ADDR_W-1:0] csr_araddr_i,
    input logic                  csr_arvalid_i,
    input logic                  csr_rready_i,

    output logic result_valid_o
);

  // ===========================================================================
  // Block
  // ===========================================================================

  logic [     TAG_W-1:0] result_tag;
  logic [           1:0] result_action;
  logic [     ADJ_W-1:0] result_adj;
  logic [    RLEN_W-1:0] result_length;
  logic                  cmd_awready;
  logic                  cmd_wready;
  logic [  AXI_ID_W-1:0] cmd_bid;
  logic [           1:0] cmd_bresp;
  logic                  cmd_bvalid;
  logic                  cmd_arready;
  logic [  AXI_ID_W-1:0] cmd_rid;
  logic [    BEAT_W-1:0] cmd_rdata;
  logic [           1:0] cmd_rresp;
  logic                  cmd_rlast;
  logic                  cmd_rvalid;
  logic                  csr_awready;
  logic                  csr_wready;
  logic [           1:0] csr_bresp;
  logic                  csr_bvalid;
  logic                  csr_arready;
  logic [CSR_DATA_W-1:0] csr_rdata;
  logic [           1:0] csr_rresp;
  logic                  csr_rvalid;
  logic                  irq;

  hf_top u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_valid_i (lookup_valid_i),
      .lookup_table_i (lookup_table_i),
      .lookup_key_i   (lookup_key_i),
      .lookup_hash_i  (lookup_hash_i),
      .lookup_tag_i   (lookup_tag_i),
      .result_valid_o (result_valid_o),
      .result_tag_o   (result_tag),
      .result_action_o(result_action),
      .result_adj_o   (result_adj),
      .result_length_o(result_length),
      .cmd_awid_i     (cmd_awid_i),
      .cmd_awaddr_i   (cmd_awaddr_i),
      .cmd_awlen_i    (cmd_awlen_i),
      .cmd_awsize_i   (cmd_awsize_i),
      .cmd_awburst_i  (cmd_awburst_i),
      .cmd_awvalid_i  (cmd_awvalid_i),
      .cmd_awready_o  (cmd_awready),
      .cmd_wdata_i    (cmd_wdata_i),
      .cmd_wstrb_i    (cmd_wstrb_i),
      .cmd_wlast_i    (cmd_wlast_i),
      .cmd_wvalid_i   (cmd_wvalid_i),
      .cmd_wready_o   (cmd_wready),
      .cmd_bid_o      (cmd_bid),
      .cmd_bresp_o    (cmd_bresp),
      .cmd_bvalid_o   (cmd_bvalid),
      .cmd_bready_i   (cmd_bready_i),
      .cmd_arid_i     (cmd_arid_i),
      .cmd_araddr_i   (cmd_araddr_i),
      .cmd_arlen_i    (cmd_arlen_i),
      .cmd_arsize_i   (cmd_arsize_i),
      .cmd_arburst_i  (cmd_arburst_i),
      .cmd_arvalid_i  (cmd_arvalid_i),
      .cmd_arready_o  (cmd_arready),
      .cmd_rid_o      (cmd_rid),
      .cmd_rdata_o    (cmd_rdata),
      .cmd_rresp_o    (cmd_rresp),
      .cmd_rlast_o    (cmd_rlast),
      .cmd_rvalid_o   (cmd_rvalid),
      .cmd_rready_i   (cmd_rready_i),
      .csr_awaddr_i   (csr_awaddr_i),
      .csr_awvalid_i  (csr_awvalid_i),
      .csr_awready_o  (csr_awready),
      .csr_wdata_i    (csr_wdata_i),
      .csr_wstrb_i    (csr_wstrb_i),
      .csr_wvalid_i   (csr_wvalid_i),
      .csr_wready_o   (csr_wready),
      .csr_bresp_o    (csr_bresp),
      .csr_bvalid_o   (csr_bvalid),
      .csr_bready_i   (csr_bready_i),
      .csr_araddr_i   (csr_araddr_i),
      .csr_arvalid_i  (csr_arvalid_i),
      .csr_arready_o  (csr_arready),
      .csr_rdata_o    (csr_rdata),
      .csr_rresp_o    (csr_rresp),
      .csr_rvalid_o   (csr_rvalid),
      .csr_rready_i   (csr_rready_i),
      .irq_o          (irq)
  );

  // ===========================================================================
  // Lookups in flight
  // ===========================================================================

  // A lookup is taken once the synchronized reset has been released, and one
  // bit per cycle of its flight follows it
  logic                      taken;
  logic [LOOKUP_LATENCY-1:0] flight_q;
  logic                      on_time;
  logic                      no_stray;

  assign taken = lookup_valid_i && u_dut.rst_n;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[LOOKUP_LATENCY-2:0], taken};
    end
  end

  assign on_time  = !flight_q[LOOKUP_LATENCY-1] || result_valid_o;
  assign no_stray = !result_valid_o || flight_q[LOOKUP_LATENCY-1];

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
  end

  // One property per task, so that a failed run names its property
  always_comb begin
    if (rst_ni) begin
`ifdef HF_INV_STRAY
      p_result_no_stray : assert (no_stray);
`else
      p_result_on_time : assert (on_time);
`endif
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  `HF_ASSERT(s_result_on_time, taken |-> ##LOOKUP_LATENCY result_valid_o)
  `HF_ASSERT(s_result_no_stray, result_valid_o |-> $past(taken, LOOKUP_LATENCY))
`endif

endmodule
