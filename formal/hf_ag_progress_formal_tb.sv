// =============================================================================
// hf_ag_progress_formal_tb.sv : random traffic for the progress harness
// =============================================================================

module hf_ag_progress_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam hf_array_e ARRAY = ARR_ENT_L16;

  logic                           clk = 1'b0;
  logic                           rst_n;
  logic                           lk_req;
  logic         [     BANK_W-1:0] lk_bank;
  logic                           push;
  hf_wq_op_t                      push_op;
  logic                           abort;
  logic                           eligible;
  logic                           other_done;
  hf_rd_req_t                     hz_req;
  logic                           rd_valid;
  hf_rd_req_t                     rd_req;
  logic                           rd_next_valid;
  hf_rd_req_t                     rd_next_req;
  hf_bank_acc_t                   clean;
  hf_bank_acc_t                   scrub;
  logic                           sweep_busy;
  logic         [WORD_DATA_W-1:0] up_data;
  logic                           up_single;
  logic                           up_double;

  // Command state as the sequencer and planner would hold it
  logic         [      SEQ_W-1:0] open_seq = '0;
  logic                           open_committed = 1'b0;
  logic                           open_aborted = 1'b0;
  logic         [     BANK_W-1:0] hammer_bank = '0;
  int unsigned                    phase_left = 0;
  int unsigned                    lookup_mode = 0;
  int unsigned                    busy_run = 0;
  logic                           granted = 1'b0;
  logic                           cleaned = 1'b0;
  logic                           scrubbed = 1'b0;
  int unsigned                    done = 0;
  int unsigned                    done_aged = 0;
  int unsigned                    reads = 0;
  int unsigned                    aborts = 0;
  int unsigned                    longest = 0;

  always #5 clk = !clk;

  hf_ag_progress_formal u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lk_req_i       (lk_req),
      .lk_bank_i      (lk_bank),
      .push_i         (push),
      .push_op_i      (push_op),
      .abort_i        (abort),
      .eligible_i     (eligible),
      .other_done_i   (other_done),
      .hz_req_i       (hz_req),
      .rd_valid_i     (rd_valid),
      .rd_req_i       (rd_req),
      .rd_next_valid_i(rd_next_valid),
      .rd_next_req_i  (rd_next_req),
      .clean_i        (clean),
      .scrub_i        (scrub),
      .scrub_free_i   (1'b0),
      .sweep_busy_i   (sweep_busy),
      .up_data_i      (up_data),
      .up_syndrome_i  ('0),
      .up_single_i    (up_single),
      .up_double_i    (up_double),
      .merge_code_i   (WORD_W'(up_data))
  );

  `include "hf_ag_sched_stimulus.svh"

  function automatic hf_rd_req_t random_read();
    hf_rd_req_t req;
    req.array = ($urandom_range(3) == 0) ? ARR_ENT_L24 : ARRAY;
    req.bank  = ($urandom_range(1) == 0) ? hammer_bank : BANK_W'($urandom);
    req.row   = ROW_W'($urandom_range(1));
    return req;
  endfunction

  // ===========================================================================
  // Lookups
  // ===========================================================================

  // Phases of no lookups, random lookups and one hammered bank with an idle
  // cycle at most every 8 cycles
  task automatic drive_lookups();
    if (phase_left == 0) begin
      lookup_mode = $urandom_range(2);
      phase_left  = $urandom_range(200, 2000);
      hammer_bank = BANK_W'($urandom);
    end
    phase_left--;
    case (lookup_mode)
      0: lk_req = u_harness.init_done && ($urandom_range(7) == 0);
      1: lk_req = u_harness.init_done && ($urandom_range(99) < 60);
      default: lk_req = u_harness.init_done && (busy_run < 7) && ($urandom_range(15) != 0);
    endcase
    lk_bank  = ((lookup_mode == 2) && ($urandom_range(7) != 0)) ? hammer_bank : BANK_W'($urandom);
    busy_run = lk_req ? busy_run + 1 : 0;
  endtask

  // ===========================================================================
  // Queue side
  // ===========================================================================

  // Ops of the open command are pushed until it ends or aborts, and a new
  // command opens with the next sequence number, which the harness counts
  // in three bits, unless that would reach the head's command. Older
  // commands count as committed. The head is eligible once its command is
  // committed, which keeps the eligibility until the head leaves.
  task automatic drive_queue();
    logic             head_open;
    logic [SEQ_W-1:0] next_seq;
    head_open = u_harness.head_valid && (u_harness.head.seq == open_seq);
    next_seq = SEQ_W'(3'(open_seq + 1'b1));

    abort = u_harness.init_done && !open_aborted && !open_committed && !head_open &&
        ($urandom_range(199) == 0);
    if (abort) begin
      open_aborted = 1'b1;
      aborts++;
    end

    push = 1'b0;
    push_op = '0;
    if (u_harness.init_done && !u_harness.full && ($urandom_range(3) == 0)) begin
      push = 1'b1;
      if (open_aborted || ($urandom_range(3) == 0)) begin
        if (u_harness.head_valid && (u_harness.head.seq == next_seq)) begin
          push = open_aborted ? 1'b0 : push;
        end else begin
          open_seq       = next_seq;
          open_committed = 1'b0;
          open_aborted   = 1'b0;
        end
      end
      push_op.seq   = open_seq;
      push_op.cls   = hf_wq_class_e'($urandom_range(1));
      push_op.array = ($urandom_range(3) == 0) ? ARR_ENT_L24 : ARRAY;
      push_op.bank  = ($urandom_range(1) == 0) ? hammer_bank : BANK_W'($urandom);
      push_op.row   = ROW_W'($urandom_range(1));
      push_op.lanes = ($urandom_range(1) == 0) ? '1 : LANES'($urandom);
    end

    if (!open_aborted && !abort && ($urandom_range(15) == 0)) begin
      open_committed = 1'b1;
    end
    eligible = u_harness.head_valid &&
        ((u_harness.head.seq != open_seq) || (open_committed && !open_aborted));

    other_done = u_harness.head_valid && u_harness.head_eligible &&
        (u_harness.head.array != ARRAY) && ($urandom_range(3) == 0);
    hz_req = random_read();
  endtask

  // ===========================================================================
  // Read port, cleaning and scrub
  // ===========================================================================

  // The port holds an offer until it is granted and then offers the read it
  // named next. An offer of another array is granted by its own scheduler.
  // Reads stream freely, also while a head waits.
  task automatic drive_port();
    logic next_held;
    if (rd_valid && (rd_req.array != ARRAY) && ($urandom_range(1) == 0)) begin
      granted = 1'b1;
    end
    if (granted) begin
      rd_valid = rd_next_valid;
      rd_req   = rd_next_req;
    end else if (!rd_valid) begin
      rd_valid = u_harness.init_done && ($urandom_range(2) == 0);
      rd_req   = random_read();
    end
    next_held = rd_valid && rd_next_valid && !granted;
    if (!next_held) begin
      rd_next_req   = random_read();
      rd_next_valid = u_harness.init_done && ($urandom_range(1) == 0);
    end
    drive_clean_scrub();
    if ($urandom_range(999) == 0) begin
      sweep_busy = !sweep_busy;
    end
    drive_read_data();
  endtask

  initial begin
    rst_n         = 1'b0;
    lk_req        = 1'b0;
    lk_bank       = '0;
    push          = 1'b0;
    push_op       = '0;
    abort         = 1'b0;
    eligible      = 1'b0;
    other_done    = 1'b0;
    hz_req        = '0;
    rd_valid      = 1'b0;
    rd_req        = '0;
    rd_next_valid = 1'b0;
    rd_next_req   = '0;
    clean         = '0;
    scrub         = '0;
    sweep_busy    = 1'b0;
    up_data       = '0;
    up_single     = 1'b0;
    up_double     = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Grants are taken mid-cycle, and the next inputs are driven just after
    // the edge
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      granted  = u_harness.rd_gnt;
      cleaned  = u_harness.clean_gnt;
      scrubbed = u_harness.scrub_gnt;
      done += int'(u_harness.op_done);
      done_aged += int'(u_harness.op_done && u_harness.u_sched.head_aged_q);
      reads += int'(granted && u_harness.waiting);
      longest = (32'(u_harness.head_idle_q) > longest) ? 32'(u_harness.head_idle_q) : longest;
      @(posedge clk);
      #1;
      drive_lookups();
      drive_queue();
      drive_port();
    end
    $display(
        "progress harness: %0d heads performed, %0d of them aged, %0d reads while a head waited, %0d aborts, longest wait %0d",
        done, done_aged, reads, aborts, longest);
    if (done == 0 || done_aged == 0 || reads == 0 || aborts == 0) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
