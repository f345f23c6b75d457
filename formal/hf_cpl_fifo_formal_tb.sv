// =============================================================================
// hf_cpl_fifo_formal_tb.sv : random stimulus for the completion FIFO harness
// =============================================================================

module hf_cpl_fifo_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned SIZES = 2;

  logic                    clk = 1'b0;
  logic                    rst_n;
  logic        [SIZES-1:0] push;
  logic        [      1:0] push_data;
  logic        [SIZES-1:0] pop;
  logic        [SIZES-1:0] pop_q;
  logic        [SIZES-1:0] head_valid;
  logic        [      1:0] head            [SIZES];
  logic        [SIZES-1:0] full;
  int unsigned             pops = 0;
  int unsigned             full_pops = 0;
  int unsigned             late_pushes = 0;

  always #5 clk = !clk;

  // The formal size and the size of the bounded check it replaces
  hf_cpl_fifo_formal #(
      .DEPTH(CPL_FIFO_DEPTH)
  ) u_small (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_i      (push[0]),
      .push_data_i (push_data),
      .pop_i       (pop[0]),
      .head_valid_o(head_valid[0]),
      .head_o      (head[0])
  );

  hf_cpl_fifo_formal #(
      .DEPTH(8)
  ) u_eight (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_i      (push[1]),
      .push_data_i (push_data),
      .pop_i       (pop[1]),
      .head_valid_o(head_valid[1]),
      .head_o      (head[1])
  );

  assign full[0] = (u_small.level == u_small.LEVEL_W'(u_small.DEPTH));
  assign full[1] = (u_eight.level == u_eight.LEVEL_W'(u_eight.DEPTH));

  // Bursts of pushes and of pops, so both the full and the empty FIFO are seen
  initial begin
    rst_n     = 1'b0;
    push      = '0;
    push_data = '0;
    pop       = '0;
    pop_q     = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      pops += $countones(pop);
      full_pops += $countones(pop & full);
      late_pushes += int'(u_eight.u_fifo.late_bypass);
      pop_q = pop;
      #1;
      push_data = 2'($urandom);
      for (int s = 0; s < SIZES; s++) begin
        case ((cycle / 64) % 3)
          0: begin
            push[s] = !full[s] && ($urandom_range(3) != 0);
            pop[s]  = head_valid[s] && !pop_q[s] && ($urandom_range(3) == 0);
          end
          1: begin
            push[s] = !full[s] && ($urandom_range(3) == 0);
            pop[s]  = head_valid[s] && !pop_q[s] && ($urandom_range(3) != 0);
          end
          default: begin
            // Pops at the highest rate against pushes at about the same
            // rate, which sends pushes behind records still in the read
            // stages
            push[s] = !full[s] && ($urandom_range(1) == 0);
            pop[s]  = head_valid[s] && !pop_q[s];
          end
        endcase
      end
    end

    $display(
        "completion FIFO harness: %0d pops, %0d of a full FIFO, %0d pushes behind the read stages",
        pops, full_pops, late_pushes);
    if (full_pops == 0 || late_pushes == 0) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
