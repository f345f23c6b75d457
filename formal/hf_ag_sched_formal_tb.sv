// =============================================================================
// hf_ag_sched_formal_tb.sv : random requests for the scheduler harness
// =============================================================================

module hf_ag_sched_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned IDLE_PERIOD = 8;

  logic                           clk = 1'b0;
  logic                           rst_n;
  logic                           lk_req;
  logic         [     BANK_W-1:0] lk_bank;
  logic         [     BANK_W-1:0] hammer_bank;
  logic                           op_valid;
  hf_wq_op_t                      op;
  logic                           op_eligible;
  logic         [     WORD_W-1:0] op_code;
  logic                           op_next_valid;
  hf_wq_op_t                      op_next;
  logic         [     WORD_W-1:0] op_next_code;
  logic                           rd_valid;
  hf_rd_req_t                     rd_req;
  logic                           rd_next_valid;
  hf_rd_req_t                     rd_next_req;
  hf_bank_acc_t                   clean;
  hf_bank_acc_t                   scrub;
  logic         [WORD_DATA_W-1:0] up_data;
  logic                           up_single;
  logic                           up_double;
  logic                           sweep_busy;
  int unsigned                    busy_run = 0;
  int unsigned                    done = 0;
  int unsigned                    partial = 0;
  int unsigned                    reads = 0;
  int unsigned                    back_to_back = 0;
  logic                           popped_last = 1'b0;
  int unsigned                    longest = 0;
  int unsigned                    wait_run = 0;
  logic                           popped = 1'b0;
  logic                           granted = 1'b0;
  logic                           cleaned = 1'b0;
  logic                           scrubbed = 1'b0;
  logic                           hammer_phase = 1'b0;
  int unsigned                    slot_done = 0;
  int unsigned                    slot_reads = 0;

  always #5 clk = !clk;

  hf_ag_sched_formal u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lk_req_i       (lk_req),
      .lk_bank_i      (lk_bank),
      .hammer_bank_i  (hammer_bank),
      .sim_hammer_i   (hammer_phase),
      .op_valid_i     (op_valid),
      .op_i           (op),
      .op_eligible_i  (op_eligible),
      .op_code_i      (op_code),
      .op_next_valid_i(op_next_valid),
      .op_next_i      (op_next),
      .op_next_code_i (op_next_code),
      .rd_valid_i     (rd_valid),
      .rd_req_i       (rd_req),
      .rd_next_valid_i(rd_next_valid),
      .rd_next_req_i  (rd_next_req),
      .clean_i        (clean),
      .clean_code_i   ('0),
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
    req.array = ($urandom_range(3) == 0) ? ARR_ENT_L24 : ARR_ENT_L16;
    req.bank  = BANK_W'($urandom);
    req.row   = ROW_W'($urandom_range(1));
    return req;
  endfunction

  // Lookups hammer one bank in phases and leave the idle cycle as late as
  // the pattern allows. A head stays until it is performed, a read until it
  // is granted, after which the port offers its next read. The next read is
  // held with its head. Scrubs arrive freely. In the hammer phase every
  // lookup takes bank 0, idle slots are at least IDLE_PERIOD cycles apart,
  // and reads of every bank stream while a head waits.
  task automatic drive();
    logic waiting;
    logic new_read;
    logic next_held;
    logic quiet;
    quiet = !hammer_phase;
    if (!hammer_phase && ($urandom_range(499) == 0)) begin
      hammer_bank = BANK_W'($urandom);
    end
    if ($urandom_range(999) == 0) begin
      sweep_busy = !sweep_busy;
    end
    if (hammer_phase) begin
      lk_req  = u_harness.init_done && ((busy_run < IDLE_PERIOD - 1) || ($urandom_range(3) != 0));
      lk_bank = hammer_bank;
    end else begin
      lk_req  = u_harness.init_done && (busy_run < IDLE_PERIOD - 1) && ($urandom_range(15) != 0);
      lk_bank = ($urandom_range(3) == 0) ? BANK_W'($urandom) : hammer_bank;
    end
    busy_run = lk_req ? busy_run + 1 : 0;
    // A head of another array leaves through that array's scheduler
    if (op_valid && op_eligible && (op.array != ARR_ENT_L16) && ($urandom_range(3) == 0)) begin
      popped = 1'b1;
    end
    if (popped && op_next_valid) begin
      op            = op_next;
      op_code       = op_next_code;
      op_next_valid = 1'b0;
    end else if (!op_valid || popped) begin
      op_next_valid = 1'b0;
      op_valid      = u_harness.init_done && ($urandom_range(3) == 0);
      op            = '0;
      op.array      = ($urandom_range(3) == 0) ? ARR_ENT_L24 : ARR_ENT_L16;
      op.bank       = ($urandom_range(1) == 0) ? hammer_bank : BANK_W'($urandom);
      op.row        = ROW_W'($urandom_range(1));
      op.lanes      = ($urandom_range(1) == 0) ? '1 : LANES'($urandom);
      op.data       = WORD_DATA_W'({$urandom, $urandom, $urandom});
      op_code       = WORD_W'({$urandom, $urandom, $urandom, $urandom});
      op_eligible   = 1'b0;
    end
    waiting = op_valid && op_eligible && (op.array == ARR_ENT_L16);

    // The queue offers a further op of the head's command, class and array,
    // often in the hammered bank
    if (op_valid && !op_next_valid && ($urandom_range(1) == 0)) begin
      op_next_valid = 1'b1;
      op_next       = op;
      op_next.bank  = ($urandom_range(1) == 0) ? hammer_bank : BANK_W'($urandom);
      op_next.row   = ROW_W'($urandom_range(1));
      op_next.lanes = ($urandom_range(1) == 0) ? '1 : LANES'($urandom);
      op_next.data  = WORD_DATA_W'({$urandom, $urandom, $urandom});
      op_next_code  = WORD_W'({$urandom, $urandom, $urandom, $urandom});
    end

    // A read of another array is granted by that array's scheduler
    if (rd_valid && (rd_req.array != ARR_ENT_L16) && ($urandom_range(1) == 0)) begin
      granted = 1'b1;
    end
    if (granted) begin
      rd_valid = rd_next_valid;
      rd_req   = rd_next_req;
    end else if (!rd_valid) begin
      rd_valid = u_harness.init_done && !(quiet && waiting) && ($urandom_range(5) == 0);
      rd_req   = random_read();
    end
    new_read  = rd_valid && (rd_req.array == ARR_ENT_L16) && !u_harness.read_held_q;
    next_held = rd_valid && rd_next_valid && !granted;
    drive_clean_scrub();

    // A head becomes eligible only in a cycle without a new or held next read
    // of this array, which would otherwise break the quiet rule
    if (op_valid && !op_eligible) begin
      op_eligible = ($urandom_range(3) == 0) &&
          ((op.array != ARR_ENT_L16) || !quiet ||
           !(new_read || (next_held && (rd_next_req.array == ARR_ENT_L16))));
    end
    waiting = op_valid && op_eligible && (op.array == ARR_ENT_L16);
    if (!next_held) begin
      rd_next_req = random_read();
      rd_next_valid = u_harness.init_done && ($urandom_range(1) == 0) &&
          (!(quiet && waiting) || (rd_next_req.array != ARR_ENT_L16));
    end
    drive_read_data();
  endtask

  // Inputs at reset
  task automatic idle_inputs();
    op_valid      = 1'b0;
    op_eligible   = 1'b0;
    rd_valid      = 1'b0;
    clean         = '0;
    scrub         = '0;
    hammer_bank   = '0;
    op            = '0;
    op_code       = '0;
    op_next_valid = 1'b0;
    op_next       = '0;
    op_next_code  = '0;
    rd_req        = '0;
    lk_req        = 1'b0;
    lk_bank       = '0;
    rd_next_valid = 1'b0;
    rd_next_req   = '0;
    up_data       = '0;
    up_single     = 1'b0;
    up_double     = 1'b0;
    sweep_busy    = 1'b0;
    busy_run      = 0;
    popped        = 1'b0;
    granted       = 1'b0;
    cleaned       = 1'b0;
    scrubbed      = 1'b0;
  endtask

  // The free phase, then the hammer phase from a new reset
  initial begin
    for (int phase = 0; phase < 2; phase++) begin
      rst_n = 1'b0;
      idle_inputs();
      hammer_phase = (phase == 1);
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;
      // Grants are taken mid-cycle, and the next requests are driven just
      // after the edge
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);
        popped   = u_harness.op_done;
        granted  = u_harness.rd_gnt;
        cleaned  = u_harness.clean_gnt;
        scrubbed = u_harness.scrub_gnt;
        done += int'(rst_n && popped);
        partial += int'(rst_n && popped && !(&op.lanes));
        reads += int'(rst_n && granted);
        back_to_back += int'(rst_n && popped && popped_last);
        slot_done += int'(hammer_phase && popped && (op.bank == hammer_bank));
        slot_reads += int'(hammer_phase && granted && u_harness.waiting &&
                           (op.bank == hammer_bank) && (rd_req.bank == hammer_bank));
        popped_last = popped;
        if (u_harness.waiting) begin
          wait_run++;
          longest = (wait_run > longest) ? wait_run : longest;
        end else begin
          wait_run = 0;
        end
        @(posedge clk);
        #1;
        drive();
      end
    end
    $display(
        "scheduler harness: %0d heads performed (%0d partial, %0d right after another), %0d reads, longest wait %0d",
        done, partial, back_to_back, reads, longest);
    $display(
        "scheduler harness, hammer phase: %0d heads performed in the hammered bank, %0d reads of that bank granted while one waited",
        slot_done, slot_reads);
    if (partial == 0 || reads == 0 || back_to_back == 0 || slot_done == 0 || slot_reads == 0) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
