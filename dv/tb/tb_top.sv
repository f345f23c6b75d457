// =============================================================================
// tb_top.sv : Henna-FIB top-level testbench
// =============================================================================

module tb_top;

  import hf_tb_pkg::*;

  logic clk = 1'b0;

  // The clock starts once reset has been asserted by an edge, so that a
  // design started from random register values is reset before its first
  // clock edge
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  hf_dut_if dif (.clk(clk));

  `include "hf_top_inst.svh"

  hf_top_sva u_sva (.dif(dif));

  // ===========================================================================
  // Inputs at reset
  // ===========================================================================

  initial begin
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
