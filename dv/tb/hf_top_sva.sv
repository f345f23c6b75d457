// =============================================================================
// hf_top_sva.sv : Port protocol and latency assertions
// =============================================================================

module hf_top_sva
  import hf_pkg::*;
(
    hf_dut_if dif
);

  localparam int unsigned MAX_BUSY_RUN = 127;

  logic clk;
  logic rst_n;
  assign clk   = dif.clk;
  assign rst_n = dif.rst_n;

  // ===========================================================================
  // Accepted lookups, 32 cycles deep
  // ===========================================================================

  logic [LOOKUP_LATENCY-1:0] lookup_q;
  logic [TAG_W-1:0] tag_q[LOOKUP_LATENCY];
  logic lookup_accepted;
  int unsigned busy_run_q;

  assign lookup_accepted = dif.lookup_valid && dif.up_edges >= 2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= '0;
      for (int i = 0; i < LOOKUP_LATENCY; i++) tag_q[i] <= '0;
    end else begin
      lookup_q <= {lookup_q[LOOKUP_LATENCY-2:0], lookup_accepted};
      tag_q[0] <= dif.lookup_tag;
      for (int i = 1; i < LOOKUP_LATENCY; i++) tag_q[i] <= tag_q[i-1];
    end
  end

  always @(posedge clk) begin
    if (dif.lookup_valid === 1'b1) busy_run_q <= busy_run_q + 1;
    else busy_run_q <= 0;
  end

  initial busy_run_q = 0;

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(dif.result_valid || dif.cmd_awready ||
                   dif.cmd_wready || dif.cmd_bvalid || dif.cmd_arready || dif.cmd_rvalid ||
                   dif.csr_awready || dif.csr_wready || dif.csr_bvalid || dif.csr_arready ||
                   dif.csr_rvalid || dif.irq))
  else $error("transfer output high during reset");

  a_window_ready_late :
  assert property (@(posedge clk) (rst_n && dif.up_edges < 3) |->
                   !(dif.cmd_awready || dif.cmd_wready || dif.cmd_arready))
  else $error("command window ready before edge R+3");

  a_csr_handshake_late :
  assert property (@(posedge clk) (rst_n && dif.up_edges < 3) |->
                   !((dif.csr_awvalid && dif.csr_awready) || (dif.csr_wvalid && dif.csr_wready) ||
                     (dif.csr_arvalid && dif.csr_arready)))
  else $error("register handshake before edge R+3");

  // ===========================================================================
  // Known outputs
  // ===========================================================================

  a_known_irq :
  assert property (@(posedge clk) !$isunknown(dif.irq))
  else $error("irq_o unknown");

  a_known_handshakes :
  assert property (@(posedge clk) !$isunknown(
      {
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
        dif.csr_rvalid
      }
  ))
  else $error("handshake output unknown");

  a_known_result :
  assert property (@(posedge clk) dif.result_valid |-> !$isunknown(
      {dif.result_tag, dif.result_action, dif.result_adj, dif.result_length}
  ))
  else $error("result fields unknown");

  // ===========================================================================
  // Fixed latency
  // ===========================================================================

  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dif.result_valid == lookup_q[LOOKUP_LATENCY-1])
  else $error("result_valid_o differs from the lookup 32 cycles earlier");

  a_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dif.result_valid |-> dif.result_tag == tag_q[LOOKUP_LATENCY-1])
  else $error("result_tag_o differs from the lookup 32 cycles earlier");

  a_idle_slot :
  assert property (@(posedge clk) busy_run_q <= MAX_BUSY_RUN)
  else $error("lookup source left no idle slot in 128 cycles");

  // ===========================================================================
  // Command window, subordinate side
  // ===========================================================================

  a_cmd_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dif.cmd_bvalid && !dif.cmd_bready |=>
                   dif.cmd_bvalid && $stable(
      {dif.cmd_bid, dif.cmd_bresp}
  ))
  else $error("cmd B channel changed before its handshake");

  a_cmd_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dif.cmd_rvalid && !dif.cmd_rready |=>
                   dif.cmd_rvalid && $stable(
      {dif.cmd_rid, dif.cmd_rdata, dif.cmd_rresp, dif.cmd_rlast}
  ))
  else $error("cmd R channel changed before its handshake");

  a_cmd_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dif.cmd_bvalid |-> (dif.cmd_bresp == 2'b00 || dif.cmd_bresp == 2'b10))
  else $error("cmd_bresp_o neither OKAY nor SLVERR");

  a_cmd_read_error :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dif.cmd_rvalid |-> (dif.cmd_rresp == 2'b10 && dif.cmd_rdata == '0))
  else $error("cmd read beat not SLVERR with data 0");

  // ===========================================================================
  // Register port, subordinate side
  // ===========================================================================

  a_csr_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dif.csr_bvalid && !dif.csr_bready |=>
                   dif.csr_bvalid && $stable(
      dif.csr_bresp
  ))
  else $error("csr B channel changed before its handshake");

  a_csr_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dif.csr_rvalid && !dif.csr_rready |=>
                   dif.csr_rvalid && $stable(
      {dif.csr_rdata, dif.csr_rresp}
  ))
  else $error("csr R channel changed before its handshake");

  a_csr_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dif.csr_bvalid |-> (dif.csr_bresp == 2'b00 || dif.csr_bresp == 2'b10))
  else $error("csr_bresp_o neither OKAY nor SLVERR");

  a_csr_rresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dif.csr_rvalid |-> (dif.csr_rresp == 2'b00 || dif.csr_rresp == 2'b10))
  else $error("csr_rresp_o neither OKAY nor SLVERR");

  // ===========================================================================
  // Manager side, held by the testbench
  // ===========================================================================

  a_tb_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dif.cmd_awvalid && !dif.cmd_awready |=>
                   dif.cmd_awvalid && $stable(
      {dif.cmd_awid, dif.cmd_awlen, dif.cmd_awsize}
  ))
  else $error("testbench dropped cmd AW before its handshake");

  a_tb_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dif.cmd_wvalid && !dif.cmd_wready |=>
                   dif.cmd_wvalid && $stable(
      {dif.cmd_wdata, dif.cmd_wstrb, dif.cmd_wlast}
  ))
  else $error("testbench dropped cmd W before its handshake");

  a_tb_csr_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dif.csr_arvalid && !dif.csr_arready |=>
                   dif.csr_arvalid && $stable(
      dif.csr_araddr
  ))
  else $error("testbench dropped csr AR before its handshake");

endmodule
