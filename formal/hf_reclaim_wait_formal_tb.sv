// =============================================================================
// hf_reclaim_wait_formal_tb.sv : random stimulus for the drain wait harness
// =============================================================================

module hf_reclaim_wait_formal_tb;

  import hf_pkg::*;

  localparam int unsigned ID_W = 2;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_AT = 22000;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             reclaim;
  logic [ ID_W-1:0] reclaim_id;
  logic [SEQ_W-1:0] reclaim_seq;
  logic             done_valid;
  logic             take;

  logic             ready;
  logic [ ID_W-1:0] ready_id;
  logic             full;
  logic [SEQ_W-1:0] next_done;
  logic [(1<<ID_W)-1:0] waiting;

  int unsigned      takes = 0;
  int unsigned      late_reclaims = 0;

  always #5 clk = !clk;

  hf_reclaim_wait_formal #(
      .ID_W (ID_W),
      .SLOTS(8)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .reclaim_i    (reclaim),
      .reclaim_id_i (reclaim_id),
      .reclaim_seq_i(reclaim_seq),
      .done_valid_i (done_valid),
      .take_i       (take),
      .ready_o      (ready),
      .ready_id_o   (ready_id),
      .full_o       (full),
      .done_seq_o   (next_done),
      .waiting_o    (waiting)
  );

  // Completions come in bursts and gaps, so drains overlap
  task automatic drive();
    int offset;
    reclaim     = 1'b0;
    reclaim_id  = ID_W'($urandom);
    offset      = $urandom_range(6) - 3;
    reclaim_seq = next_done + SEQ_W'(offset);
    done_valid  = ($urandom_range(11) == 0);
    take        = ready && ($urandom_range(3) != 0);

    if (!waiting[reclaim_id] && !full && ($urandom_range(5) == 0) &&
        ((offset >= 0) || (-offset - 1 < int'(u_harness.done_count_q))) &&
        !(take && (reclaim_id == ready_id))) begin
      reclaim = 1'b1;
      late_reclaims += int'(offset < 0);
    end
  endtask

  initial begin
    rst_n       = 1'b0;
    reclaim     = 1'b0;
    reclaim_id  = '0;
    reclaim_seq = '0;
    done_valid  = 1'b0;
    take        = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      takes += int'(take);
      #1;
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        #2 rst_n = 1'b1;
      end
      drive();
    end

    $display("drain wait harness: %0d chunks released, %0d reclaims after completion",
             takes, late_reclaims);
    if (takes == 0 || late_reclaims == 0) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
