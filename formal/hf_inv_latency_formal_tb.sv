// =============================================================================
// hf_inv_latency_formal_tb.sv : random stimulus for the latency harness
// =============================================================================

module hf_inv_latency_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 4000;
  localparam int unsigned RESET_AT = 2100;

  logic               clk = 1'b0;
  logic               rst_n;
  logic               lookup_valid;
  logic [TABLE_W-1:0] lookup_table;
  logic [  KEY_W-1:0] lookup_key;
  logic [ HASH_W-1:0] lookup_hash;
  logic [  TAG_W-1:0] lookup_tag;
  logic               result_valid;
  int unsigned        results = 0;

  always #5 clk = !clk;

  // The command and register ports stay idle; the proof leaves them free
  hf_inv_latency_formal u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lookup_valid_i(lookup_valid),
      .lookup_table_i(lookup_table),
      .lookup_key_i  (lookup_key),
      .lookup_hash_i (lookup_hash),
      .lookup_tag_i  (lookup_tag),
      .cmd_awid_i    ('0),
      .cmd_awaddr_i  ('0),
      .cmd_awlen_i   ('0),
      .cmd_awsize_i  (3'd3),
      .cmd_awburst_i (2'd1),
      .cmd_awvalid_i (1'b0),
      .cmd_wdata_i   ('0),
      .cmd_wstrb_i   ('1),
      .cmd_wlast_i   (1'b1),
      .cmd_wvalid_i  (1'b0),
      .cmd_bready_i  (1'b1),
      .cmd_arid_i    ('0),
      .cmd_araddr_i  ('0),
      .cmd_arlen_i   ('0),
      .cmd_arsize_i  (3'd3),
      .cmd_arburst_i (2'd1),
      .cmd_arvalid_i (1'b0),
      .cmd_rready_i  (1'b1),
      .csr_awaddr_i  ('0),
      .csr_awvalid_i (1'b0),
      .csr_wdata_i   ('0),
      .csr_wstrb_i   ('0),
      .csr_wvalid_i  (1'b0),
      .csr_bready_i  (1'b1),
      .csr_araddr_i  ('0),
      .csr_arvalid_i (1'b0),
      .csr_rready_i  (1'b1),
      .result_valid_o(result_valid)
  );

  initial begin
    rst_n        = 1'b0;
    lookup_valid = 1'b0;
    lookup_table = '0;
    lookup_key   = '0;
    lookup_hash  = '0;
    lookup_tag   = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      results += int'(result_valid);
      #1;
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        #2 rst_n = 1'b1;
      end
      lookup_valid = ($urandom_range(2) != 0);
      lookup_table = TABLE_W'($urandom);
      lookup_key   = KEY_W'($urandom);
      lookup_hash  = HASH_W'($urandom);
      lookup_tag   = TAG_W'($urandom);
    end

    $display("latency harness: %0d results", results);
    if (results == 0) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
