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
