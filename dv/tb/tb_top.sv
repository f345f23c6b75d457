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

  `include "hf_top_inst.svh"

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
