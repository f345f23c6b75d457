// =============================================================================
// hf_write_queue_formal_tb.sv : random stimulus for the write queue harness
// =============================================================================

module hf_write_queue_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_AT = 9000;

  logic                    clk = 1'b0;
  logic                    rst_n;
  logic                    push;
  hf_wq_op_t               push_op;
  logic                    commit;
  logic                    abort;
  logic        [SEQ_W-1:0] abort_seq;
  logic                    pop;
  hf_rd_req_t              hz_req;
  logic                    eligible;
  logic                    head_eligible;

  logic                    full;
  logic                    head_valid;
  hf_wq_op_t               head;
  logic                    hz_hit;
  logic        [SEQ_W-1:0] open_seq;
  logic                    open_committed;
  logic                    open_aborted;
  logic                    head_committed;

  int unsigned             pops = 0;
  int unsigned             aborts = 0;
  int unsigned             hits = 0;
  int unsigned             fulls = 0;
  int unsigned             kept = 0;

  always #5 clk = !clk;

  hf_write_queue_formal #(
      .DEPTH(4)
  ) u_harness (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .push_i          (push),
      .push_op_i       (push_op),
      .commit_i        (commit),
      .abort_i         (abort),
      .abort_seq_i     (abort_seq),
      .pop_i           (pop),
      .hz_req_i        (hz_req),
      .eligible_i      (eligible),
      .head_eligible_o (head_eligible),
      .full_o          (full),
      .head_valid_o    (head_valid),
      .head_o          (head),
      .hz_hit_o        (hz_hit),
      .open_seq_o      (open_seq),
      .open_committed_o(open_committed),
      .open_aborted_o  (open_aborted),
      .head_committed_o(head_committed)
  );

  // Small address space, so hazards and matches are frequent
  function automatic hf_wq_op_t random_op(logic [SEQ_W-1:0] seq);
    hf_wq_op_t op;
    op       = '0;
    op.seq   = seq;
    op.cls   = hf_wq_class_e'($urandom_range(1));
    op.array = $urandom_range(1) ? ARR_ENT_L24 : ARR_HDR_L24;
    op.bank  = BANK_W'($urandom_range(1));
    op.row   = ROW_W'($urandom_range(1));
    op.lanes = LANES'($urandom);
    op.data  = {$urandom, $urandom, $urandom};
    return op;
  endfunction

  // The sequencer decides eligibility from the head's command, class and
  // array, and never takes it back from a head. Here it depends on the
  // command alone, which is given it at random once committed.
  logic [(1<<SEQ_W)-1:0] cmd_ready = '0;

  // Legal planner and scheduler moves, drawn after each rising edge
  task automatic drive();
    logic settled;
    push = 1'b0;
    push_op = '0;
    commit = 1'b0;
    abort = 1'b0;
    abort_seq = '0;
    pop = head_eligible && ($urandom_range(2) != 0);
    if (head_valid && head_committed && ($urandom_range(3) == 0)) begin
      cmd_ready[head.seq] = 1'b1;
    end
    eligible = head_valid && head_committed && cmd_ready[head.seq];
    hz_req = '{
        array: ($urandom_range(1) ? ARR_ENT_L24 : ARR_HDR_L24),
        bank: BANK_W'($urandom_range(1)),
        row: ROW_W'($urandom_range(1))
    };
    settled = open_committed || open_aborted;

    if (!settled && ($urandom_range(15) == 0)) begin
      abort     = 1'b1;
      abort_seq = open_seq;
    end else begin
      if (!settled && ($urandom_range(5) == 0)) begin
        commit = 1'b1;
      end
      if (!full && ($urandom_range(2) != 0)) begin
        if (!open_aborted && !commit && ($urandom_range(2) != 0)) begin
          push    = 1'b1;
          push_op = random_op(open_seq);
        end else if (settled && u_harness.env_window_ok) begin
          push    = 1'b1;
          push_op = random_op(open_seq + 1'b1);
          cmd_ready[push_op.seq] = 1'b0;
        end
      end
    end
  endtask

  initial begin
    rst_n     = 1'b0;
    push      = 1'b0;
    push_op   = '0;
    commit    = 1'b0;
    abort     = 1'b0;
    abort_seq = '0;
    pop       = 1'b0;
    hz_req    = '0;
    eligible  = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      pops += int'(pop);
      aborts += int'(abort && (u_harness.ref_aborted != '0));
      hits += int'(hz_hit);
      fulls += int'(full);
      kept += int'(head_eligible && (u_harness.ref_q[0] != u_harness.past_head_q));
      #1;
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        #2 rst_n = 1'b1;
      end
      drive();
    end

    $display(
        "write queue harness: %0d pops, %0d aborts with ops, %0d hazard hits, %0d full cycles, %0d eligibilities kept over a pop",
        pops, aborts, hits, fulls, kept);
    if (pops == 0 || aborts == 0 || hits == 0 || fulls == 0 || kept == 0) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
