// =============================================================================
// hf_sequencer_formal_tb.sv : random stimulus for the sequencer harness
// =============================================================================

module hf_sequencer_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_AT = 25000;
  localparam int unsigned FAIR_WAIT = 2;

  logic                clk = 1'b0;
  logic                rst_n;
  logic                push;
  logic         [ 1:0] push_queue;
  hf_wq_class_e        push_cls;
  logic         [ 1:0] push_kind;
  logic                commit;
  logic                abort;
  logic                cmd_end;
  hf_cpl_t             end_cpl;
  logic         [NUM_WQ-1:0] perform;

  logic         [NUM_WQ-1:0] head_eligible;
  logic         [NUM_WQ-1:0] pop;
  logic         [NUM_WQ-1:0] full;
  logic                done_valid;
  logic         [SEQ_W-1:0] cur_seq;
  logic                env_room;
  logic                cur_settled;
  logic                cur_ended;
  logic                cur_live;

  int unsigned         completions = 0;
  int unsigned         live_pops = 0;
  int unsigned         aborts = 0;
  int unsigned         longest = 0;

  always #5 clk = !clk;

  hf_sequencer_formal #(
      .DEPTH    (4),
      .FAIR_WAIT(FAIR_WAIT),
      .BOUND    (64)
  ) u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .push_i         (push),
      .push_queue_i   (push_queue),
      .push_cls_i     (push_cls),
      .push_kind_i    (push_kind),
      .commit_i       (commit),
      .abort_i        (abort),
      .end_i          (cmd_end),
      .end_cpl_i      (end_cpl),
      .perform_i      (perform),
      .head_eligible_o(head_eligible),
      .pop_o          (pop),
      .full_o         (full),
      .done_valid_o   (done_valid),
      .cur_seq_o      (cur_seq),
      .env_room_o     (env_room),
      .cur_settled_o  (cur_settled),
      .cur_ended_o    (cur_ended),
      .cur_live_o     (cur_live)
  );

  // Legal planner and scheduler moves, drawn after each rising edge
  task automatic drive();
    logic cur_aborted;
    cur_aborted = u_harness.h_aborted_q[u_harness.cur_slot];
    push       = 1'b0;
    push_queue = 2'($urandom_range(NUM_WQ - 1));
    push_cls   = (cur_live || ($urandom_range(2) == 0)) ? WQ_LIVE : WQ_FRESH;
    push_kind  = 2'($urandom);
    commit     = 1'b0;
    abort      = 1'b0;
    cmd_end    = 1'b0;
    end_cpl    = hf_cpl_t'({$urandom, $urandom});

    for (int q = 0; q < NUM_WQ; q++) begin
      perform[q] = ($urandom_range(3) == 0) ||
          (u_harness.fair_q[q] >= 4'(FAIR_WAIT - 1));
    end

    if (env_room && !cur_ended) begin
      if (!cur_settled && ($urandom_range(40) == 0)) begin
        abort = 1'b1;
      end else begin
        if (!cur_settled && ($urandom_range(5) == 0)) begin
          commit = 1'b1;
        end
        push = !full[push_queue] && !cur_aborted && ($urandom_range(2) != 0);
        if (cur_settled && ($urandom_range(6) == 0)) begin
          cmd_end = 1'b1;
        end
      end
    end
  endtask

  initial begin
    rst_n      = 1'b0;
    push       = 1'b0;
    push_queue = '0;
    push_cls   = WQ_FRESH;
    push_kind  = '0;
    commit     = 1'b0;
    abort      = 1'b0;
    cmd_end    = 1'b0;
    end_cpl    = '0;
    perform    = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      completions += int'(done_valid);
      aborts      += int'(abort);
      for (int q = 0; q < NUM_WQ; q++) begin
        live_pops += int'(pop[q] && (u_harness.head[q].cls == WQ_LIVE));
      end
      if (int'(u_harness.wait_q) > longest) begin
        longest = int'(u_harness.wait_q);
      end
      #1;
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        #2 rst_n = 1'b1;
      end
      drive();
    end

    $display("sequencer harness: %0d completions, %0d LIVE performs, %0d aborts, longest wait %0d",
             completions, live_pops, aborts, longest);
    if (completions == 0 || live_pops == 0 || aborts == 0) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
