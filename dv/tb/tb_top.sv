// =============================================================================
// tb_top.sv : Henna-FIB top-level testbench
// =============================================================================

module tb_top;

  import hf_tb_pkg::*;

  logic clk = 1'b0;

  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  hf_dut_if dif (.clk(clk));

  hf_top u_dut (
      .clk_i          (clk),
      .rst_ni         (dif.rst_n),
      .lookup_valid_i (dif.lookup_valid),
      .lookup_table_i (dif.lookup_table),
      .lookup_key_i   (dif.lookup_key),
      .lookup_hash_i  (dif.lookup_hash),
      .lookup_tag_i   (dif.lookup_tag),
      .result_valid_o (dif.result_valid),
      .result_tag_o   (dif.result_tag),
      .result_action_o(dif.result_action),
      .result_adj_o   (dif.result_adj),
      .result_length_o(dif.result_length),
      .cmd_awid_i     (dif.cmd_awid),
      .cmd_awaddr_i   (dif.cmd_awaddr),
      .cmd_awlen_i    (dif.cmd_awlen),
      .cmd_awsize_i   (dif.cmd_awsize),
      .cmd_awburst_i  (dif.cmd_awburst),
      .cmd_awvalid_i  (dif.cmd_awvalid),
      .cmd_awready_o  (dif.cmd_awready),
      .cmd_wdata_i    (dif.cmd_wdata),
      .cmd_wstrb_i    (dif.cmd_wstrb),
      .cmd_wlast_i    (dif.cmd_wlast),
      .cmd_wvalid_i   (dif.cmd_wvalid),
      .cmd_wready_o   (dif.cmd_wready),
      .cmd_bid_o      (dif.cmd_bid),
      .cmd_bresp_o    (dif.cmd_bresp),
      .cmd_bvalid_o   (dif.cmd_bvalid),
      .cmd_bready_i   (dif.cmd_bready),
      .cmd_arid_i     (dif.cmd_arid),
      .cmd_araddr_i   (dif.cmd_araddr),
      .cmd_arlen_i    (dif.cmd_arlen),
      .cmd_arsize_i   (dif.cmd_arsize),
      .cmd_arburst_i  (dif.cmd_arburst),
      .cmd_arvalid_i  (dif.cmd_arvalid),
      .cmd_arready_o  (dif.cmd_arready),
      .cmd_rid_o      (dif.cmd_rid),
      .cmd_rdata_o    (dif.cmd_rdata),
      .cmd_rresp_o    (dif.cmd_rresp),
      .cmd_rlast_o    (dif.cmd_rlast),
      .cmd_rvalid_o   (dif.cmd_rvalid),
      .cmd_rready_i   (dif.cmd_rready),
      .csr_awaddr_i   (dif.csr_awaddr),
      .csr_awvalid_i  (dif.csr_awvalid),
      .csr_awready_o  (dif.csr_awready),
      .csr_wdata_i    (dif.csr_wdata),
      .csr_wstrb_i    (dif.csr_wstrb),
      .csr_wvalid_i   (dif.csr_wvalid),
      .csr_wready_o   (dif.csr_wready),
      .csr_bresp_o    (dif.csr_bresp),
      .csr_bvalid_o   (dif.csr_bvalid),
      .csr_bready_i   (dif.csr_bready),
      .csr_araddr_i   (dif.csr_araddr),
      .csr_arvalid_i  (dif.csr_arvalid),
      .csr_arready_o  (dif.csr_arready),
      .csr_rdata_o    (dif.csr_rdata),
      .csr_rresp_o    (dif.csr_rresp),
      .csr_rvalid_o   (dif.csr_rvalid),
      .csr_rready_i   (dif.csr_rready),
      .irq_o          (dif.irq)
  );

  hf_top_sva u_sva (.dif(dif));

  // ===========================================================================
  // Inputs at reset
  // ===========================================================================

  // From a random start the reset synchronizer's output can already be low,
  // so asserting rst_ni would give the registers behind it no falling edge.
  // A pulse on rst_ni clears the synchronizer, two edges with rst_ni high
  // raise its output, and rst_ni is then asserted with an edge that every
  // register sees. The block's own reset is low at both of those edges, and
  // the port checks are armed with the final assertion.
  initial begin
    dif.armed = 1'b0;
    dif.rst_n = 1'b1;
    dif.lookup_valid = 1'b0;
    dif.lookup_table = '0;
    dif.lookup_key = '0;
    dif.lookup_hash = '0;
    dif.lookup_tag = '0;
    dif.cmd_awid = '0;
    dif.cmd_awaddr = '0;
    dif.cmd_awlen = '0;
    dif.cmd_awsize = 3'd3;
    dif.cmd_awburst = 2'd1;
    dif.cmd_awvalid = 1'b0;
    dif.cmd_wdata = '0;
    dif.cmd_wstrb = '0;
    dif.cmd_wlast = 1'b0;
    dif.cmd_wvalid = 1'b0;
    dif.cmd_bready = 1'b0;
    dif.cmd_arid = '0;
    dif.cmd_araddr = '0;
    dif.cmd_arlen = '0;
    dif.cmd_arsize = 3'd3;
    dif.cmd_arburst = 2'd1;
    dif.cmd_arvalid = 1'b0;
    dif.cmd_rready = 1'b0;
    dif.csr_awaddr = '0;
    dif.csr_awvalid = 1'b0;
    dif.csr_wdata = '0;
    dif.csr_wstrb = '0;
    dif.csr_wvalid = 1'b0;
    dif.csr_bready = 1'b0;
    dif.csr_araddr = '0;
    dif.csr_arvalid = 1'b0;
    dif.csr_rready = 1'b0;
    #1 dif.rst_n = 1'b0;
    #1 dif.rst_n = 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);
    dif.rst_n = 1'b0;
    dif.armed = 1'b1;
  end

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    string name;
    int unsigned seed;
    longint unsigned limit;
    hf_env env;
    hf_tests tests;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no +TEST given");
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("TIMEOUT_CYCLES=%d", limit)) limit = 3_000_000;
    $display("test %s", name);
    wait (dif.armed === 1'b1);
    fork
      begin
        env   = new(dif);
        tests = new(env);
        tests.run(name);
      end
      begin
        repeat (limit) @(posedge clk);
        $fatal(1, "TEST FAILED %s: watchdog after %0d cycles", name, limit);
      end
    join_any
  end

endmodule
