// =============================================================================
// hf_ag_planner_front_formal_tb.sv : random stimulus for the intake harness
// =============================================================================

module hf_ag_planner_front_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_AT = 21000;
  localparam int unsigned SLOT_W = 3;

  logic                                     clk = 1'b0;
  logic                                     rst_n;
  logic                                     init_step;
  hf_table_cfg_t [NUM_TABLES-1:0]           table_cfg;
  logic                                     cmd_new_valid;
  hf_cmd_t                                  cmd_new;
  logic          [           8:0]           cpl_free_pick;
  logic          [           3:0]           inflight_pick;
  logic                                     cpl_now;
  logic                                     cpl_pop;
  logic                                     back_take_pick;
  logic                                     back_start_pick;
  logic                                     back_end_pick;
  logic                                     rd_ready;
  hf_rd_rsp_t                               rsp;
  logic          [           2:0]           rsp_valid_q = '0;
  logic          [           2:0][SLOT_W:0] rsp_tag_q = '0;
  hf_rd_req_t                               pass_req_q = '0;
  int unsigned                              taken = 0;
  int unsigned                              full = 0;

  always #5 clk = !clk;

  // Read answers carry the tag of the read granted three cycles before
  hf_ag_planner_front_formal u_harness (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_step_i      (init_step),
      .table_cfg_i      (table_cfg),
      .cmd_new_valid_i  (cmd_new_valid),
      .cmd_new_i        (cmd_new),
      .cpl_free_pick_i  (cpl_free_pick),
      .inflight_pick_i  (inflight_pick),
      .cpl_now_i        (cpl_now),
      .cpl_pop_i        (cpl_pop),
      .back_take_pick_i (back_take_pick),
      .back_start_pick_i(back_start_pick),
      .back_end_pick_i  (back_end_pick),
      .rd_ready_i       (rd_ready),
      .rsp_valid_i      (rsp_valid_q[2]),
      .rsp_i            (rsp),
      .rsp_tag_i        (rsp_tag_q[2]),
      .pass_i           (rsp_valid_q[0]),
      .pass_req_i       (pass_req_q),
      .pass_tag_i       (rsp_tag_q[0]),
      .wq_push_i        ('0),
      .wq_op_i          ('0),
      .replay_index_i   ('0)
  );

  always_ff @(posedge clk) begin
    rsp_valid_q <= {rsp_valid_q[1:0], u_harness.rd_valid && rd_ready};
    rsp_tag_q   <= {rsp_tag_q[1:0], u_harness.rd_tag};
    pass_req_q  <= u_harness.rd_req;
  end

  initial begin
    rd_ready        = 1'b0;
    rsp             = '0;
    rst_n           = 1'b0;
    init_step       = 1'b0;
    table_cfg       = '0;
    cmd_new_valid   = 1'b0;
    cmd_new         = '0;
    cpl_free_pick   = '0;
    inflight_pick   = '0;
    cpl_now         = 1'b0;
    cpl_pop         = 1'b0;
    back_take_pick  = 1'b0;
    back_start_pick = 1'b0;
    back_end_pick   = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      taken += int'(u_harness.take);
      full += int'(u_harness.open_cmds == 8'(CPL_FIFO_DEPTH));
      #1;
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        #2 rst_n = 1'b1;
      end
      init_step = ($urandom_range(7) == 0);
      if (!u_harness.cmd_held_q) begin
        cmd_new_valid = ($urandom_range(3) != 0);
        cmd_new = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      end
      cpl_free_pick   = 9'($urandom_range(CPL_FIFO_DEPTH));
      inflight_pick   = 4'($urandom_range(9));
      cpl_now         = ($urandom_range(2) == 0);
      cpl_pop         = ($urandom_range(2) == 0);
      back_take_pick  = ($urandom_range(1) == 0);
      back_start_pick = ($urandom_range(1) == 0);
      back_end_pick   = ($urandom_range(2) == 0);
      rd_ready        = ($urandom_range(1) == 0);
      rsp             = hf_rd_rsp_t'({$urandom, $urandom, $urandom, $urandom});
      rsp.double      = 1'b0;
    end

    $display("intake harness: %0d commands taken, %0d cycles with every entry held", taken, full);
    if ((taken == 0) || (full == 0)) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
