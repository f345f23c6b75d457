// =============================================================================
// hf_ag_progress_formal.sv : update progress of a scheduler and its queue
// =============================================================================

`include "hf_assert.svh"

module hf_ag_progress_formal
  import hf_pkg::*;
#(
    // Lookup-free cycles of one wait by the last of which an access is made
    parameter int unsigned ACCESS_BOUND = 7,
    // Lookup-free cycles by the last of which a waiting head is performed
    parameter int unsigned HEAD_BOUND   = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              lk_req_i,
    input logic [BANK_W-1:0] lk_bank_i,

    input logic       push_i,
    input hf_wq_op_t  push_op_i,
    input logic       abort_i,
    input logic       eligible_i,
    input logic       other_done_i,
    input hf_rd_req_t hz_req_i,

    input logic       rd_valid_i,
    input hf_rd_req_t rd_req_i,
    input logic       rd_next_valid_i,
    input hf_rd_req_t rd_next_req_i,

    input hf_bank_acc_t clean_i,
    input hf_bank_acc_t scrub_i,
    input logic         scrub_free_i,
    input logic         sweep_busy_i,

    input logic [WORD_DATA_W-1:0] up_data_i,
    input logic [     SYND_W-1:0] up_syndrome_i,
    input logic                   up_single_i,
    input logic                   up_double_i,
    input logic [     WORD_W-1:0] merge_code_i
);

  localparam hf_array_e ARRAY = ARR_ENT_L16;
  localparam int unsigned ROWS = 2;
  localparam int unsigned ACCESS_W = $clog2(ACCESS_BOUND + 1);
  localparam int unsigned HEAD_W = $clog2(HEAD_BOUND + 1);

  // ===========================================================================
  // Units
  // ===========================================================================

  // Word contents play no part in progress, so pushed data and codes are zero.
  // Of the rows only bit 0 is used (ROWS is 2), and of the sequence number
  // only CMD_W bits, enough to tell apart the eight commands that the window
  // rule below allows from the head's to the newest. Only those bits are
  // passed on, so that the rest stay zero and drop out of the proof, which
  // did not decide with them.
  localparam int unsigned CMD_W = 3;

  hf_wq_op_t             push_op;
  logic                  full;
  logic                  head_valid;
  hf_wq_op_t             head;
  logic                  pop;
  logic                  next_valid;
  hf_wq_op_t             next;
  logic                  head_eligible;
  logic                  hz_hit;
  logic      [SEQ_W-1:0] abort_seq;

  always_comb begin
    push_op      = push_op_i;
    push_op.data = '0;
    push_op.row  = ROW_W'(push_op_i.row[0]);
    push_op.seq  = SEQ_W'(push_op_i.seq[CMD_W-1:0]);
  end

  hf_rd_req_t   rd_req;
  hf_rd_req_t   rd_next_req;
  hf_bank_acc_t clean;
  hf_bank_acc_t scrub;

  always_comb begin
    rd_req          = rd_req_i;
    rd_req.row      = ROW_W'(rd_req_i.row[0]);
    rd_next_req     = rd_next_req_i;
    rd_next_req.row = ROW_W'(rd_next_req_i.row[0]);
    clean           = clean_i;
    clean.row       = ROW_W'(clean_i.row[0]);
    scrub           = scrub_i;
    scrub.row       = ROW_W'(scrub_i.row[0]);
  end

  hf_write_queue #(
      .DEPTH(WQ_DEPTH)
  ) u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push_i),
      .push_op_i      (push_op),
      .full_o         (full),
      .abort_i        (abort_i),
      .abort_seq_i    (abort_seq),
      .head_valid_o   (head_valid),
      .head_o         (head),
      .pop_i          (pop),
      .next_valid_o   (next_valid),
      .next_o         (next),
      .eligible_i     (eligible_i),
      .head_eligible_o(head_eligible),
      .hz_req_i       (hz_req_i),
      .hz_hit_o       (hz_hit)
  );

  logic                           op_done;
  logic                           rd_gnt;
  logic                           rd_rsp_valid;
  hf_rd_rsp_t                     rd_rsp;
  logic                           clean_gnt;
  logic                           scrub_gnt;
  hf_bank_acc_t                   scrub_rmw;
  hf_bank_acc_t                   up_acc;
  logic                           up_we;
  logic                           up_all;
  logic         [     WORD_W-1:0] up_wdata;
  logic         [WORD_DATA_W-1:0] merge_data;
  logic                           init_done;
  hf_err_rpt_t                    err;

  hf_bank_sched #(
      .ARRAY (ARRAY),
      .DATA_W(WORD_DATA_W),
      .CODE_W(WORD_W),
      .ROWS  (ROWS),
      .LANES (LANES)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lk_req_i       (lk_req_i),
      .lk_bank_i      (lk_bank_i),
      .op_valid_i     (head_valid),
      .op_i           (head),
      .op_eligible_i  (head_eligible),
      .op_code_i      ('0),
      .op_done_o      (op_done),
      .op_next_valid_i(next_valid),
      .op_next_i      (next),
      .op_next_code_i ('0),
      .rd_valid_i     (rd_valid_i),
      .rd_req_i       (rd_req),
      .rd_next_valid_i(rd_next_valid_i),
      .rd_next_req_i  (rd_next_req),
      .rd_gnt_o       (rd_gnt),
      .rd_rsp_valid_o (rd_rsp_valid),
      .rd_rsp_o       (rd_rsp),
      .clean_i        (clean),
      .clean_code_i   ('0),
      .clean_gnt_o    (clean_gnt),
      .scrub_i        (scrub),
      .scrub_gnt_o    (scrub_gnt),
      .scrub_rmw_o    (scrub_rmw),
      .scrub_free_i   (scrub_free_i),
      .sweep_busy_i   (sweep_busy_i),
      .up_acc_o       (up_acc),
      .up_we_o        (up_we),
      .up_all_o       (up_all),
      .up_wdata_o     (up_wdata),
      .up_data_i      (up_data_i),
      .up_syndrome_i  (up_syndrome_i),
      .up_single_i    (up_single_i),
      .up_double_i    (up_double_i),
      .merge_data_o   (merge_data),
      .merge_code_i   (merge_code_i),
      .init_done_o    (init_done),
      .err_o          (err)
  );

  // A head of another array leaves by that array's scheduler
  assign pop = op_done || other_done_i;

  // ===========================================================================
  // Planner and port history
  // ===========================================================================

  logic                        read_mine;
  logic                        head_mine;
  logic                        waiting;
  logic                        stalled;
  logic                        access;
  logic                        head_read;

  logic         [   SEQ_W-1:0] open_seq_q;
  logic                        open_committed_q;
  logic                        open_eligible;
  logic                        open_aborted_q;
  logic                        read_held_q;
  logic                        offer_held_q;
  hf_rd_req_t                  read_q;
  logic                        granted_q;
  logic                        next_valid_q;
  hf_rd_req_t                  next_req_q;
  logic                        clean_held_q;
  hf_bank_acc_t                clean_q;
  logic                        scrub_held_q;
  hf_bank_acc_t                scrub_q;
  logic         [ACCESS_W-1:0] access_idle_q;
  logic         [  HEAD_W-1:0] head_idle_q;

  assign read_mine = rd_valid_i && (rd_req.array == ARRAY);
  assign head_mine = head_valid && head_eligible && (head.array == ARRAY);
  assign waiting   = head_mine && !op_done;
  assign abort_seq = open_seq_q;

  // Accesses of this pair: a planner read, a queued or cleaning write, or the
  // read half of a queued read-modify-write, the only read that is neither a
  // planner read nor a scrub
  assign head_read = init_done && up_acc.req && !up_we && !rd_gnt && !scrub_gnt;
  assign access    = op_done || rd_gnt || clean_gnt || head_read;
  assign stalled   = waiting && !access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_seq_q       <= '0;
      open_aborted_q   <= 1'b0;
      open_committed_q <= 1'b0;
      read_held_q      <= 1'b0;
      offer_held_q     <= 1'b0;
      read_q           <= '0;
      granted_q        <= 1'b0;
      next_valid_q     <= 1'b0;
      next_req_q       <= '0;
      clean_held_q     <= 1'b0;
      clean_q          <= '0;
      scrub_held_q     <= 1'b0;
      scrub_q          <= '0;
      access_idle_q    <= '0;
      head_idle_q      <= '0;
    end else begin
      if (push_i && (push_op.seq != open_seq_q)) begin
        open_seq_q       <= push_op.seq;
        open_aborted_q   <= 1'b0;
        open_committed_q <= 1'b0;
      end else begin
        if (abort_i) begin
          open_aborted_q <= 1'b1;
        end
        if (open_eligible) begin
          open_committed_q <= 1'b1;
        end
      end
      read_held_q  <= read_mine && !rd_gnt;
      offer_held_q <= rd_valid_i && !rd_gnt;
      read_q       <= rd_req;
      granted_q    <= rd_gnt;
      next_valid_q <= rd_next_valid_i;
      next_req_q   <= rd_next_req;
      clean_held_q <= clean.req && !clean_gnt;
      clean_q      <= clean;
      scrub_held_q <= scrub.req && !scrub_gnt;
      scrub_q      <= scrub;

      if (!stalled) begin
        access_idle_q <= '0;
      end else if (!lk_req_i && (access_idle_q != '1)) begin
        access_idle_q <= access_idle_q + 1'b1;
      end

      if (!waiting) begin
        head_idle_q <= '0;
      end else if (!lk_req_i && (head_idle_q != '1)) begin
        head_idle_q <= head_idle_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Environment rules
  // ===========================================================================

  // Commands are pushed in order, and only the newest one can be aborted, so
  // aborted ops sit at the tail. A new command starts only while fewer than
  // eight commands lie from the head's to it, as in the sequencer's slots. The sequencer makes a head eligible only
  // once its command is committed, and a committed command is never aborted.
  // The eligibility of a head stays until the head leaves. Another array's
  // head leaves only when that array performs it.
  logic queue_ok;

  assign open_eligible = head_valid && (head.seq == open_seq_q) && (eligible_i || head_eligible);

  assign queue_ok = (!push_i || (!full && (32'(push_op_i.row) < ROWS) &&
                                 (((push_op.seq == open_seq_q) && !open_aborted_q && !abort_i) ||
                                  ((push_op.seq == SEQ_W'(CMD_W'(open_seq_q + 1'b1))) &&
                                   !(head_valid && (push_op.seq == head.seq)))))) &&
      (!abort_i || (!open_aborted_q && !open_committed_q && !open_eligible)) &&
      (!head_eligible || eligible_i) &&
      (!other_done_i || (head_valid && head_eligible && (head.array != ARRAY))) &&
      (init_done || !(push_i || abort_i));

  // The read port holds an offer of this array until it is granted, and then
  // offers the read it named next. An offer of another array that is not
  // granted stays, or gives way to its own next read. Cleaning and scrub
  // requests are held until granted. Nothing is asked before the
  // initialization sweep ends.
  logic port_ok;

  assign port_ok = (!read_held_q || (read_mine && (rd_req == read_q))) &&
      (!granted_q || ((rd_valid_i == next_valid_q) && (!rd_valid_i || (rd_req == next_req_q)))) &&
      (!offer_held_q || !next_valid_q || (rd_valid_i && ((rd_req == next_req_q) ||
       ((rd_req == read_q) && rd_next_valid_i && (rd_next_req == next_req_q))))) &&
      (!clean_held_q || (clean == clean_q)) && (!scrub_held_q || (scrub == scrub_q)) &&
      (init_done || !(rd_valid_i || rd_next_valid_i || clean.req || scrub.req || lk_req_i)) &&
      (32'(rd_req.row) < ROWS) && (32'(rd_next_req.row) < ROWS) &&
      (32'(clean.row) < ROWS) && (32'(scrub.row) < ROWS);

  // ===========================================================================
  // Properties
  // ===========================================================================

  // While an eligible head of this array waits, the pair makes a command
  // access at the latest in the ACCESS_BOUND-th cycle without a lookup
  logic access_ok;

  assign access_ok = !(stalled && !lk_req_i && (32'(access_idle_q) >= ACCESS_BOUND - 1));

  // The head itself is performed at the latest in its HEAD_BOUND-th cycle
  // without a lookup, whatever the planner reads
  logic head_ok;

  assign head_ok = !(waiting && !lk_req_i && (32'(head_idle_q) >= HEAD_BOUND - 1));

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      assume (queue_ok);
      assume (port_ok);
    end
  end

  always_comb begin
    if (rst_ni) begin
`ifdef HF_PROGRESS_HEAD
      p_progress_head : assert (head_ok);
      c_progress_head : cover (waiting && !lk_req_i && (32'(head_idle_q) == HEAD_BOUND - 2));
`else
      p_progress_access : assert (access_ok);
      c_progress_access : cover (stalled && !lk_req_i && (32'(access_idle_q) == ACCESS_BOUND - 2));
`endif
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_queue :
  assume property (@(posedge clk_i) disable iff (!rst_ni) queue_ok);
  a_port :
  assume property (@(posedge clk_i) disable iff (!rst_ni) port_ok);

  `HF_ASSERT(s_progress_access, access_ok)
  `HF_ASSERT(s_progress_head, head_ok)
`endif

endmodule
