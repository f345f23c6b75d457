// =============================================================================
// hf_planner_port.sv : planner read port sharing and replayed walk words
// =============================================================================

`include "hf_assert.svh"

module hf_planner_port
  import hf_pkg::*;
#(
    parameter int unsigned PUSH_TAG_W  = 1,
    parameter int unsigned FRONT_TAG_W = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Push engine, first on the port
    input  logic                        push_valid_i,
    input  hf_rd_req_t                  push_req_i,
    input  logic       [PUSH_TAG_W-1:0] push_tag_i,
    output logic                        push_ready_o,
    output logic                        push_rsp_valid_o,
    output logic       [PUSH_TAG_W-1:0] push_rsp_tag_o,
    input  logic                        push_pop_i,

    // Plan back, whose first reads of a walked command are replayed
    input  logic                     back_valid_i,
    input  hf_rd_req_t               back_req_i,
    output logic                     back_ready_o,
    output logic                     back_rsp_valid_o,
    output hf_rd_rsp_t               back_rsp_o,
    input  logic                     back_pop_i,
    output logic                     back_idle_o,
    input  logic                     take_i,
    input  logic                     replay_i,
    input  logic       [  LEVEL_W:0] replay_words_i,
    output logic       [LEVEL_W-1:0] replay_index_o,
    input  hf_rd_rsp_t               replay_rsp_i,
    output logic                     replaying_o,

    // Walk front
    input  logic                         front_valid_i,
    input  hf_rd_req_t                   front_req_i,
    input  logic       [FRONT_TAG_W-1:0] front_tag_i,
    output logic                         front_ready_o,
    output logic                         front_rsp_valid_o,
    output logic       [FRONT_TAG_W-1:0] front_rsp_tag_o,
    output logic                         front_pass_o,
    output logic       [FRONT_TAG_W-1:0] front_pass_tag_o,

    // Responses in order
    output hf_rd_rsp_t rsp_o,

    // Arrays, write-queue hazard and root headers
    output logic                        rd_valid_o,
    output hf_rd_req_t                  rd_req_o,
    output logic                        rd_next_valid_o,
    output hf_rd_req_t                  rd_next_req_o,
    input  logic                        rd_gnt_i,
    input  logic       [ NUM_SCHED-1:0] rd_rsp_valid_i,
    input  hf_rd_rsp_t                  rd_rsp_i       [NUM_SCHED],
    input  hf_header_t [NUM_TABLES-1:0] root_hdr_i,
    output hf_rd_req_t                  hz_req_o,
    input  logic                        hz_hit_i
);

  // The top tag bit names the push engine; below it a front read sets the
  // bit above its slot and generation
  localparam int unsigned RD_TAG_W = 1 + PUSH_TAG_W;
  localparam int unsigned REPLAY_W = LEVEL_W + 1;

  logic                      read_valid;
  hf_rd_req_t                read_req;
  logic       [RD_TAG_W-1:0] read_tag;
  logic                      read_ready;
  logic                      rsp_any;
  logic       [RD_TAG_W-1:0] rsp_tag;
  logic                      rsp_push;
  logic                      rsp_front;
  logic                      pass;
  logic       [RD_TAG_W-1:0] pass_tag;
  logic                      back_port_valid;
  logic                      back_port_fire;
  logic                      back_port_pop;
  logic       [REPLAY_W-1:0] replay_left_q;
  logic       [REPLAY_W-1:0] replay_pend_q;
  logic                      replay_busy_q;
  logic                      replay_busy_d;
  logic       [ LEVEL_W-1:0] replay_index_q;
  hf_rd_rsp_t                replay_rsp_q;
  hf_rd_rsp_t                replay_rsp_d;
  logic                      back_rsp_valid_q;
  hf_rd_rsp_t                back_rsp_q;
  logic                      next_any;
  hf_rd_rsp_t                next_rsp;
  logic       [RD_TAG_W-1:0] next_tag;
  logic                      take_q;
  logic                      replay_issue;
  logic                      replay_pop;
  logic       [         3:0] back_reads_q;
  logic                      read_idle;

  // ===========================================================================
  // Requests
  // ===========================================================================

  assign back_port_valid = back_valid_i && (replay_left_q == '0);
  assign read_valid      = push_valid_i || back_port_valid || front_valid_i;
  assign push_ready_o    = read_ready;
  assign back_ready_o    = (replay_left_q != '0) || (read_ready && !push_valid_i);
  assign front_ready_o   = read_ready && !push_valid_i && !back_port_valid;
  assign back_port_fire  = back_port_valid && read_ready && !push_valid_i;

  always_comb begin
    read_req = front_req_i;
    read_tag = {1'b0, PUSH_TAG_W'({1'b1, front_tag_i})};
    if (push_valid_i) begin
      read_req = push_req_i;
      read_tag = {1'b1, push_tag_i};
    end else if (back_port_valid) begin
      read_req = back_req_i;
      read_tag = '0;
    end
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  // The front and the push engine take their own responses; the back's come
  // from the front's words while a replay is pending
  assign rsp_push          = rsp_tag[RD_TAG_W-1];
  assign rsp_front         = !rsp_push && rsp_tag[FRONT_TAG_W];
  assign push_rsp_valid_o  = rsp_any && rsp_push;
  assign push_rsp_tag_o    = rsp_tag[PUSH_TAG_W-1:0];
  assign front_rsp_valid_o = rsp_any && rsp_front;
  assign front_rsp_tag_o   = rsp_tag[FRONT_TAG_W-1:0];
  assign front_pass_o      = pass && !pass_tag[RD_TAG_W-1] && pass_tag[FRONT_TAG_W];
  assign front_pass_tag_o  = pass_tag[FRONT_TAG_W-1:0];
  assign back_rsp_valid_o  = back_rsp_valid_q;
  assign back_rsp_o        = back_rsp_q;
  assign back_port_pop     = back_pop_i && !replay_busy_q;
  assign back_idle_o       = (back_reads_q == '0);

  // ===========================================================================
  // Replay and back reads
  // ===========================================================================

  assign replay_issue      = back_valid_i && (replay_left_q != '0);
  assign replay_pop        = back_pop_i && replay_busy_q;
  assign replaying_o       = (replay_left_q != '0) || replay_busy_q;

  // The replayed word waits in a register, so the front's word select stays
  // off the back's response path. The front is asked for the word after the
  // one held, and for word 0 in the cycle after a take, which is before the
  // back can issue its first read.
  assign replay_index_o    = replay_index_q + LEVEL_W'(!take_q);
  assign replay_rsp_d      = (take_q || replay_pop) ? replay_rsp_i : replay_rsp_q;

  // Pending replay flag for the next cycle, formed from the count for each
  // outcome of the issue and the pop
  always_comb begin
    replay_busy_d = replay_busy_q;
    if (take_i) begin
      replay_busy_d = 1'b0;
    end else if (replay_issue && !replay_pop) begin
      replay_busy_d = 1'b1;
    end else if (!replay_issue && replay_pop) begin
      replay_busy_d = (replay_pend_q > REPLAY_W'(1));
    end
  end

  // The back's response is registered for the next cycle, from the replay
  // word or the next head of the read port. The replay flag and the live
  // response then reach the back's decisions from flops alone.
  always_ff @(posedge clk_i) begin
    replay_rsp_q <= replay_rsp_d;
    back_rsp_q   <= replay_busy_d ? replay_rsp_d : next_rsp;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_left_q    <= '0;
      replay_pend_q    <= '0;
      replay_busy_q    <= 1'b0;
      replay_index_q   <= '0;
      back_reads_q     <= '0;
      back_rsp_valid_q <= 1'b0;
      take_q           <= 1'b0;
    end else begin
      back_reads_q <= back_reads_q + 4'(back_port_fire) - 4'(back_port_pop);
      take_q <= take_i;
      replay_busy_q <= replay_busy_d;
      back_rsp_valid_q <= replay_busy_d ||
          (next_any && !next_tag[RD_TAG_W-1] && !next_tag[FRONT_TAG_W]);
      if (take_i) begin
        replay_left_q  <= replay_i ? replay_words_i : '0;
        replay_pend_q  <= '0;
        replay_index_q <= '0;
      end else begin
        replay_left_q  <= replay_left_q - REPLAY_W'(replay_issue);
        replay_pend_q  <= replay_pend_q + REPLAY_W'(replay_issue) - REPLAY_W'(replay_pop);
        replay_index_q <= replay_index_q + LEVEL_W'(replay_pop);
      end
    end
  end

  hf_planner_read #(
      .DEPTH   (8),
      .RD_TAG_W(RD_TAG_W)
  ) u_read (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (read_valid),
      .req_i           (read_req),
      .req_tag_i       (read_tag),
      .req_ready_o     (read_ready),
      .rsp_valid_o     (rsp_any),
      .rsp_o           (rsp_o),
      .rsp_tag_o       (rsp_tag),
      .rsp_pop_i       (back_port_pop || push_pop_i || front_rsp_valid_o),
      .rsp_next_valid_o(next_any),
      .rsp_next_o      (next_rsp),
      .rsp_next_tag_o  (next_tag),
      .idle_o          (read_idle),
      .rd_valid_o      (rd_valid_o),
      .rd_req_o        (rd_req_o),
      .rd_next_valid_o (rd_next_valid_o),
      .rd_next_req_o   (rd_next_req_o),
      .rd_gnt_i        (rd_gnt_i),
      .rd_rsp_valid_i  (rd_rsp_valid_i),
      .rd_rsp_i        (rd_rsp_i),
      .root_hdr_i      (root_hdr_i),
      .hz_req_o        (hz_req_o),
      .hz_hit_i        (hz_hit_i),
      .pass_o          (pass),
      .pass_tag_o      (pass_tag)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT_STATIC(a_front_tag_fits, PUSH_TAG_W > FRONT_TAG_W)
  `HF_ASSERT(a_replay_index_range,
             (replay_pend_q != '0) |-> (replay_index_q < LEVEL_W'(NUM_LEVELS)))
  `HF_ASSERT(a_replay_first, replay_issue |-> (back_reads_q == '0))
  `HF_ASSERT(a_replay_loaded, take_q |-> (replay_pend_q == '0))
  `HF_ASSERT(a_back_reads_bound, back_reads_q <= 4'(8))
  `HF_ASSERT(a_back_pop_valid, back_pop_i |-> back_rsp_valid_o)
  `HF_ASSERT(a_front_rsp_taken, front_rsp_valid_o |-> !back_port_pop && !push_pop_i)
  `HF_ASSERT(a_idle_counts, read_idle |-> (back_reads_q == '0))
  `HF_ASSERT(a_replay_busy, replay_busy_q == (replay_pend_q != '0))
  `HF_ASSERT(a_back_rsp_valid,
             back_rsp_valid_o == (replay_busy_q || (rsp_any && !rsp_push && !rsp_front)))
  `HF_ASSERT(a_back_rsp_replay, replay_busy_q |-> (back_rsp_o == replay_rsp_q))
  `HF_ASSERT(a_back_rsp_live, (back_rsp_valid_o && !replay_busy_q) |-> (back_rsp_o == rsp_o))

endmodule
