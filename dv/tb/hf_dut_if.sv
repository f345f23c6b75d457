// =============================================================================
// hf_dut_if.sv : Henna-FIB top-level signals for the testbench
// =============================================================================

interface hf_dut_if (
    input logic clk
);

  import hf_pkg::*;

  logic                             rst_n;

  // Set by the harness once reset has been applied with an edge
  logic                             armed;

  // Lookup and result ports
  logic                             lookup_valid;
  logic            [   TABLE_W-1:0] lookup_table;
  logic            [     KEY_W-1:0] lookup_key;
  logic            [    HASH_W-1:0] lookup_hash;
  logic            [     TAG_W-1:0] lookup_tag;
  logic                             result_valid;
  logic            [     TAG_W-1:0] result_tag;
  logic            [           1:0] result_action;
  logic            [     ADJ_W-1:0] result_adj;
  logic            [    RLEN_W-1:0] result_length;

  // Command window
  logic            [  AXI_ID_W-1:0] cmd_awid;
  logic            [AXI_ADDR_W-1:0] cmd_awaddr;
  logic            [           7:0] cmd_awlen;
  logic            [           2:0] cmd_awsize;
  logic            [           1:0] cmd_awburst;
  logic                             cmd_awvalid;
  logic                             cmd_awready;
  logic            [    BEAT_W-1:0] cmd_wdata;
  logic            [  BEAT_W/8-1:0] cmd_wstrb;
  logic                             cmd_wlast;
  logic                             cmd_wvalid;
  logic                             cmd_wready;
  logic            [  AXI_ID_W-1:0] cmd_bid;
  logic            [           1:0] cmd_bresp;
  logic                             cmd_bvalid;
  logic                             cmd_bready;
  logic            [  AXI_ID_W-1:0] cmd_arid;
  logic            [AXI_ADDR_W-1:0] cmd_araddr;
  logic            [           7:0] cmd_arlen;
  logic            [           2:0] cmd_arsize;
  logic            [           1:0] cmd_arburst;
  logic                             cmd_arvalid;
  logic                             cmd_arready;
  logic            [  AXI_ID_W-1:0] cmd_rid;
  logic            [    BEAT_W-1:0] cmd_rdata;
  logic            [           1:0] cmd_rresp;
  logic                             cmd_rlast;
  logic                             cmd_rvalid;
  logic                             cmd_rready;

  // Register port
  logic            [CSR_ADDR_W-1:0] csr_awaddr;
  logic                             csr_awvalid;
  logic                             csr_awready;
  logic            [CSR_DATA_W-1:0] csr_wdata;
  logic            [           3:0] csr_wstrb;
  logic                             csr_wvalid;
  logic                             csr_wready;
  logic            [           1:0] csr_bresp;
  logic                             csr_bvalid;
  logic                             csr_bready;
  logic            [CSR_ADDR_W-1:0] csr_araddr;
  logic                             csr_arvalid;
  logic                             csr_arready;
  logic            [CSR_DATA_W-1:0] csr_rdata;
  logic            [           1:0] csr_rresp;
  logic                             csr_rvalid;
  logic                             csr_rready;
  logic                             irq;

  // Time base
  // cycle holds the index of the current edge when sampled at that edge.
  // up_edges holds E - R at edge E, where R is the first edge with rst_n high.
  longint unsigned                  cycle;
  int unsigned                      up_edges;
  int unsigned                      reset_count;

  initial begin
    cycle = 0;
    up_edges = 0;
    reset_count = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_edges <= 0;
    end else if (up_edges != 32'hffff_ffff) begin
      up_edges <= up_edges + 1;
    end
  end

  always @(negedge rst_n) reset_count <= reset_count + 1;

endinterface
