// =============================================================================
// hf_ag_planner_front_formal.sv : planner intake against sequencer slots
// =============================================================================

`include "hf_assert.svh"

module hf_ag_planner_front_formal
  import hf_pkg::*;
#(
    parameter int unsigned SLOTS  = 8,
    parameter int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Environment choices
    input logic                           init_step_i,
    input hf_table_cfg_t [NUM_TABLES-1:0] table_cfg_i,
    input logic                           cmd_new_valid_i,
    input hf_cmd_t                        cmd_new_i,
    input logic          [           8:0] cpl_free_pick_i,
    input logic          [           3:0] inflight_pick_i,
    input logic                           cpl_now_i,
    input logic                           cpl_pop_i,

    // Plan back, one command at a time
    input logic back_take_pick_i,
    input logic back_start_pick_i,
    input logic back_end_pick_i,

    // Read port
    input logic                     rd_ready_i,
    input logic                     rsp_valid_i,
    input hf_rd_rsp_t               rsp_i,
    input logic       [   SLOT_W:0] rsp_tag_i,
    input logic                     pass_i,
    input hf_rd_req_t               pass_req_i,
    input logic       [   SLOT_W:0] pass_tag_i,
    input logic       [ NUM_WQ-1:0] wq_push_i,
    input hf_wq_op_t                wq_op_i,
    input logic       [LEVEL_W-1:0] replay_index_i
);

  localparam int unsigned WALKS = 6;

  typedef struct packed {
    logic [SWTAG_W-1:0] tag;
    logic [7:0]         opcode;
  } taken_t;

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic                   init_done_q;
  logic                   cmd_held_q;
  hf_cmd_t                cmd_held;
  logic                   cmd_valid;
  hf_cmd_t                cmd;
  logic                   cmd_ready;
  logic                   next_valid;
  hf_cmd_t                next_cmd;
  logic       [SEQ_W-1:0] next_seq;
  logic                   next_replay;
  logic       [LEVEL_W:0] next_words;
  logic                   next_stale;
  logic                   back_stale;
  hf_rd_rsp_t             replay_rsp;
  logic                   rd_valid;
  hf_rd_req_t             rd_req;
  logic       [ SLOT_W:0] rd_tag;

  assign cmd_valid = cmd_held_q || cmd_new_valid_i;
  assign cmd       = cmd_held_q ? cmd_held : cmd_new_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      cmd_held_q  <= 1'b0;
      cmd_held    <= '0;
    end else begin
      init_done_q <= init_done_q || init_step_i;
      cmd_held_q  <= cmd_valid && !cmd_ready;
      cmd_held    <= cmd;
    end
  end

  // Counts of commands taken by the front, taken by the back, started by a
  // commit or abort, ended and completed, and of completions waiting in the
  // completion FIFO
  logic [SEQ_W-1:0] taken_q;
  logic [SEQ_W-1:0] back_q;
  logic [SEQ_W-1:0] started_q;
  logic [SEQ_W-1:0] ended_q;
  logic [SEQ_W-1:0] done_q;
  logic [SEQ_W-1:0] done_seen_q;
  logic [SEQ_W-1:0] level_q;
  logic             take;
  logic             back_take;
  logic             start;
  logic             cmd_end;
  logic             cpl_now;
  logic             cpl_pop;
  logic [SEQ_W-1:0] open_cmds;
  logic [SEQ_W-1:0] seq_busy;
  logic [      8:0] cpl_room;
  logic [      8:0] cpl_free;
  logic [      3:0] inflight;

  // The back starts each command once and ends it, and takes the next one
  // once the one before has started. That one then ends in the next cycle,
  // because the end leaves the back a cycle after the take. The plan's proof
  // shows this (p_take, p_start and p_end).
  logic             back_two;

  assign back_two = (SEQ_W'(back_q - ended_q) == SEQ_W'(2));
  assign start = back_start_pick_i && (started_q != back_q) && (started_q == ended_q);
  assign back_take = back_take_pick_i && next_valid && ((back_q == ended_q) ||
      ((SEQ_W'(back_q - ended_q) == SEQ_W'(1)) && ((started_q == back_q) || start)));
  assign cmd_end = (back_end_pick_i || back_two) && (ended_q != back_q) &&
      ((started_q != ended_q) || start);

  // As in the whole planner's harness, the sequencer and the register block
  // may report more busy slots and fewer free entries, never the reverse
  assign open_cmds = taken_q - done_q;
  assign seq_busy = started_q - done_seen_q;
  assign cpl_room = (level_q >= SEQ_W'(CPL_FIFO_DEPTH)) ? '0 : 9'(CPL_FIFO_DEPTH) - 9'(level_q);
  assign cpl_free = (cpl_free_pick_i < cpl_room) ? cpl_free_pick_i : cpl_room;
  assign inflight  = ((SEQ_W'(inflight_pick_i) > seq_busy) && (inflight_pick_i <= 4'(SLOTS + 1))) ?
      inflight_pick_i : 4'(seq_busy);
  assign cpl_now = cpl_now_i && (done_q != ended_q);
  assign cpl_pop = cpl_pop_i && (level_q != '0);

  // ===========================================================================
  // Front
  // ===========================================================================

  hf_planner_front #(
      .WALKS (WALKS),
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_q),
      .table_cfg_i   (table_cfg_i),
      .cmd_valid_i   (cmd_valid),
      .cmd_i         (cmd),
      .cmd_ready_o   (cmd_ready),
      .cpl_free_i    (cpl_free),
      .inflight_i    (inflight),
      .next_valid_o  (next_valid),
      .next_cmd_o    (next_cmd),
      .next_seq_o    (next_seq),
      .next_replay_o (next_replay),
      .next_words_o  (next_words),
      .next_stale_o  (next_stale),
      .back_take_i   (back_take),
      .back_stale_o  (back_stale),
      .replay_index_i(replay_index_i),
      .replay_rsp_o  (replay_rsp),
      .seq_start_i   (start),
      .seq_id_i      (started_q),
      .cmd_end_i     (cmd_end),
      .cmd_end_seq_i (ended_q),
      .rd_valid_o    (rd_valid),
      .rd_req_o      (rd_req),
      .rd_tag_o      (rd_tag),
      .rd_ready_i    (rd_ready_i),
      .rsp_valid_i   (rsp_valid_i),
      .rsp_i         (rsp_i),
      .rsp_tag_i     (rsp_tag_i),
      .pass_i        (pass_i),
      .pass_req_i    (pass_req_i),
      .pass_tag_i    (pass_tag_i),
      .wq_push_i     (wq_push_i),
      .wq_op_i       (wq_op_i)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================

  taken_t taken_rec_q[SLOTS];

  assign take = cmd_valid && cmd_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q     <= '0;
      back_q      <= '0;
      started_q   <= '0;
      ended_q     <= '0;
      done_q      <= '0;
      done_seen_q <= '0;
      level_q     <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        taken_rec_q[s] <= '0;
      end
    end else begin
      if (take) begin
        taken_rec_q[taken_q[SLOT_W-1:0]] <= '{tag: cmd.tag, opcode: cmd.opcode};
      end
      taken_q     <= taken_q + SEQ_W'(take);
      back_q      <= back_q + SEQ_W'(back_take);
      started_q   <= started_q + SEQ_W'(start);
      ended_q     <= ended_q + SEQ_W'(cmd_end);
      done_q      <= done_q + SEQ_W'(cpl_now);
      done_seen_q <= done_q;
      level_q     <= level_q + SEQ_W'(cpl_now) - SEQ_W'(cpl_pop);
    end
  end

  // Every command taken holds a sequencer slot and a completion entry until
  // its completion, and the back receives the commands in intake order with
  // their numbers
  logic intake_ok;
  logic next_ok;

  assign intake_ok = (open_cmds <= SEQ_W'(SLOTS)) &&
      (open_cmds + level_q <= SEQ_W'(CPL_FIFO_DEPTH));
  assign next_ok = !back_take || ((back_q != taken_q) && (next_seq == back_q) &&
      (next_cmd.tag == taken_rec_q[back_q[SLOT_W-1:0]].tag) &&
      (next_cmd.opcode == taken_rec_q[back_q[SLOT_W-1:0]].opcode));

  // ===========================================================================
  // Lemmas that close the induction
  // ===========================================================================

  // The counts keep their order, and each front slot holds the command of
  // its number from the oldest not ended to the newest taken, seen by the
  // sequencer once started
  logic counts_ok;
  logic slots_ok;

  assign counts_ok = (SEQ_W'(taken_q - ended_q) <= SEQ_W'(SLOTS)) &&
      (SEQ_W'(back_q - ended_q) <= SEQ_W'(taken_q - ended_q)) &&
      (SEQ_W'(started_q - ended_q) <= SEQ_W'(back_q - ended_q)) &&
      (SEQ_W'(back_q - ended_q) <= SEQ_W'(2)) &&
      ((SEQ_W'(back_q - ended_q) != SEQ_W'(2)) || (started_q != ended_q)) &&
      (SEQ_W'(ended_q - done_q) <= SEQ_W'(taken_q - done_q)) &&
      (SEQ_W'(done_q - done_seen_q) <= SEQ_W'(1)) && (level_q <= SEQ_W'(CPL_FIFO_DEPTH)) &&
      (SEQ_W'(taken_q - done_q) <= SEQ_W'(taken_q - done_seen_q)) &&
      (u_dut.tail_q == taken_q) && (u_dut.head_q == back_q) &&
      (u_dut.head_hot_q == (SLOTS'(1) << back_q[SLOT_W-1:0]));

  always_comb begin
    slots_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      logic [SLOT_W-1:0] slot_age;
      logic [ SEQ_W-1:0] age;
      slot_age = SLOT_W'(s) - ended_q[SLOT_W-1:0];
      age      = SEQ_W'(slot_age);
      slots_ok &= (u_dut.valid_q[s] == (age < SEQ_W'(taken_q - ended_q)));
      if (u_dut.valid_q[s]) begin
        slots_ok &= (u_dut.seq_q[s] == SEQ_W'(ended_q + age)) &&
            (u_dut.cmd_q[s].tag == taken_rec_q[s].tag) &&
            (u_dut.cmd_q[s].opcode == taken_rec_q[s].opcode) &&
            (u_dut.seen_q[s] == (age < SEQ_W'(started_q - ended_q)));
      end
    end
  end

  // ===========================================================================
  // Proof properties
  // ===========================================================================

`ifdef FORMAL
  logic                           init_q = 1'b1;
  hf_table_cfg_t [NUM_TABLES-1:0] table_cfg_q;

  always_ff @(posedge clk_i) begin
    init_q      <= 1'b0;
    table_cfg_q <= table_cfg_i;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (table_cfg_i == table_cfg_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_intake : assert (intake_ok);
      p_next : assert (next_ok);
`ifndef HF_INV_NO_LEMMAS
      p_front_counts : assert (counts_ok);
      p_front_slots : assert (slots_ok);
`endif

      c_full : cover (open_cmds == SEQ_W'(CPL_FIFO_DEPTH));
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  `HF_ASSERT(s_intake, intake_ok)
  `HF_ASSERT(s_next, next_ok)
  `HF_ASSERT(s_front_counts, counts_ok)
  `HF_ASSERT(s_front_slots, slots_ok)
`endif

endmodule
