// =============================================================================
// hf_inv_fifo_formal_tb.sv : random stimulus for the FIFO order harness
// =============================================================================

module hf_inv_fifo_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic       clk = 1'b0;
  logic       rst_n;
  logic [1:0] push;
  logic [1:0] push_data;
  logic [1:0] pop;
  logic [1:0] head_valid;
  logic [1:0] head [2];
  int unsigned pops = 0;

  always #5 clk = !clk;

  hf_inv_fifo_formal #(
      .CPL(1'b0)
  ) u_cmd (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_i      (push[0]),
      .push_data_i (push_data),
      .pop_i       (pop[0]),
      .head_valid_o(head_valid[0]),
      .head_o      (head[0])
  );

  hf_inv_fifo_formal #(
      .CPL(1'b1)
  ) u_cpl (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_i      (push[1]),
      .push_data_i (push_data),
      .pop_i       (pop[1]),
      .head_valid_o(head_valid[1]),
      .head_o      (head[1])
  );

  initial begin
    rst_n     = 1'b0;
    push      = '0;
    push_data = '0;
    pop       = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      pops += $countones(pop);
      #1;
      push_data = 2'($urandom);
      push[0] = (u_cmd.level != u_cmd.LEVEL_W'(u_cmd.DEPTH)) && ($urandom_range(2) != 0);
      push[1] = (u_cpl.level != u_cpl.LEVEL_W'(u_cpl.DEPTH)) && ($urandom_range(2) != 0);
      pop[0]  = head_valid[0] && ($urandom_range(2) != 0);
      pop[1]  = head_valid[1] && ($urandom_range(2) != 0);
    end

    $display("FIFO order harness: %0d pops", pops);
    if (pops == 0) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
