// =============================================================================
// hf_scrubber.sv : error report gathering, repair queue and scrub walk
// =============================================================================

`include "hf_assert.svh"

module hf_scrubber
  import hf_pkg::*;
  import hf_scrubber_pkg::*;
#(
    parameter int unsigned REPAIR_DEPTH = 4
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         init_done_i,
    input  logic         [         15:0] scrub_rate_i,
    input  hf_err_rpt_t                  err_i       [  NUM_ERR],
    output hf_bank_acc_t                 scrub_o     [NUM_SCHED],
    input  logic         [NUM_SCHED-1:0] scrub_gnt_i,
    input  hf_bank_acc_t                 scrub_rmw_i [NUM_SCHED],
    input  logic         [NUM_SCHED-1:0] scrub_free_i,
    input  logic         [NUM_SCHED-1:0] op_done_i,
    // Only the word of a queue head is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  hf_wq_op_t                    op_i        [   NUM_WQ],
    input  hf_bank_acc_t                 clean_i     [NUM_SCHED],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NUM_SCHED-1:0] clean_gnt_i,
    output logic                         log_push_o,
    output hf_err_rpt_t                  log_o,
    output logic                         single_inc_o,
    output logic                         double_inc_o,
    output logic         [   LOST_W-1:0] lost_count_o
);

  // ===========================================================================
  // Event stamp
  // ===========================================================================

  logic [STAMP_W-1:0] stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + STAMP_W'(1);
    end
  end

  // ===========================================================================
  // Watch of each array
  // ===========================================================================

  watch_t watch[NUM_SCHED];

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_watch
    hf_scrubber_watch u_watch (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .err_i       (err_i[ERR_SCHED+s]),
        .scrub_rmw_i (scrub_rmw_i[s]),
        .scrub_free_i(scrub_free_i[s]),
        .op_done_i   (op_done_i[s]),
        .op_i        (op_i[sched_queue(s)]),
        .clean_i     (clean_i[s]),
        .clean_gnt_i (clean_gnt_i[s]),
        .watch_o     (watch[s])
    );
  end

  // ===========================================================================
  // Report holders and arbiter
  // ===========================================================================

  hf_err_rpt_t               cand;
  logic                      cand_stale;
  logic        [STAMP_W-1:0] cand_stamp;

  hf_scrubber_report u_report (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stamp_i     (stamp_q),
      .err_i       (err_i),
      .watch_i     (watch),
      .cand_o      (cand),
      .cand_stale_o(cand_stale),
      .cand_stamp_o(cand_stamp),
      .lost_count_o(lost_count_o)
  );

  // ===========================================================================
  // Filter and log
  // ===========================================================================

  repair_t                    repair        [REPAIR_DEPTH];
  logic                       queue;
  logic    [     SCHED_W-1:0] queue_sched;
  logic    [REPAIR_DEPTH-1:0] entry_loaded;
  logic    [REPAIR_DEPTH-1:0] entry_granted;

  hf_scrubber_filter #(
      .REPAIR_DEPTH(REPAIR_DEPTH)
  ) u_filter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stamp_i      (stamp_q),
      .cand_i       (cand),
      .cand_stale_i (cand_stale),
      .cand_stamp_i (cand_stamp),
      .watch_i      (watch),
      .repair_i     (repair),
      .queue_o      (queue),
      .queue_sched_o(queue_sched),
      .log_push_o   (log_push_o),
      .log_o        (log_o),
      .single_inc_o (single_inc_o),
      .double_inc_o (double_inc_o)
  );

  // ===========================================================================
  // Repair queue
  // ===========================================================================

  hf_scrubber_repair #(
      .REPAIR_DEPTH(REPAIR_DEPTH)
  ) u_repair (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stamp_i      (stamp_q),
      .watch_i      (watch),
      .queue_i      (queue),
      .queue_sched_i(queue_sched),
      .cand_i       (cand),
      .loaded_i     (entry_loaded),
      .granted_i    (entry_granted),
      .repair_o     (repair)
  );

  // ===========================================================================
  // Walk and scrub requests
  // ===========================================================================

  hf_scrubber_walk #(
      .REPAIR_DEPTH(REPAIR_DEPTH)
  ) u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (init_done_i),
      .scrub_rate_i(scrub_rate_i),
      .repair_i    (repair),
      .scrub_o     (scrub_o),
      .scrub_gnt_i (scrub_gnt_i),
      .loaded_o    (entry_loaded),
      .granted_o   (entry_granted)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_sched_fits, NUM_SCHED <= (1 << SCHED_W))

  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_stamp_known, !$isunknown(stamp_q))
  /* verilator lint_on SYNCASYNCNET */

endmodule
