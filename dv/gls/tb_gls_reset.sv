// =============================================================================
// tb_gls_reset.sv : netlist reset from unknown state
// =============================================================================

module tb_gls_reset;

  import hf_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RUN_CYCLES = 20_000;

  logic clk = 1'b0;

  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  hf_dut_if dif (.clk(clk));

  // ===========================================================================
  // Netlist
  // ===========================================================================

  `include "hf_top_inst.svh"

  // ===========================================================================
  // Control outputs
  // ===========================================================================

  logic [11:0] control;
  assign control = {
    dif.result_valid,
    dif.cmd_awready,
    dif.cmd_wready,
    dif.cmd_bvalid,
    dif.cmd_arready,
    dif.cmd_rvalid,
    dif.csr_awready,
    dif.csr_wready,
    dif.csr_bvalid,
    dif.csr_arready,
    dif.csr_rvalid,
    dif.irq
  };

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  // Every register, macro output and input starts unknown but the reset and
  // the idle valid and ready inputs.
  initial begin
    int unsigned unknown_cycles;
    dif.rst_n = 1'b0;
    dif.lookup_valid = 1'b0;
    dif.cmd_awvalid = 1'b0;
    dif.cmd_wvalid = 1'b0;
    dif.cmd_bready = 1'b0;
    dif.cmd_arvalid = 1'b0;
    dif.cmd_rready = 1'b0;
    dif.csr_awvalid = 1'b0;
    dif.csr_wvalid = 1'b0;
    dif.csr_bready = 1'b0;
    dif.csr_arvalid = 1'b0;
    dif.csr_rready = 1'b0;

    // The registers reset asynchronously, so the outputs are low before the
    // first clock edge
    #1;
    if (control !== '0) begin
      $error("control outputs not low in reset before the first clock edge: %b", control);
    end

    repeat (RESET_CYCLES) @(posedge clk);
    if (control !== '0) begin
      $error("control outputs not low in reset: %b", control);
    end

    dif.rst_n = 1'b1;
    unknown_cycles = 0;
    for (int unsigned cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        unknown_cycles++;
        if (unknown_cycles <= 5) begin
          $error("cycle %0d after reset: control outputs unknown: %b", cycle, control);
        end
      end
    end

    if (unknown_cycles == 0) begin
      $display("TEST PASSED gls_reset: control outputs known in reset and for %0d cycles after",
               RUN_CYCLES);
    end else begin
      $display("TEST FAILED gls_reset: control outputs unknown in %0d cycles", unknown_cycles);
    end
    $finish;
  end

endmodule
