// =============================================================================
// hf_ag_sched_formal.sv : bank scheduler grants and head progress
// =============================================================================

`include "hf_assert.svh"

module hf_ag_sched_formal
  import hf_pkg::*;
#(
    // Cycles without a lookup that an eligible head may see before it is
    // performed, under any lookup pattern
    parameter int unsigned IDLE_BOUND = 15,
    // Idle slots of a hammered bank that an eligible head in that bank may
    // see before it is performed, and the least distance between the slots
    parameter int unsigned SLOT_BOUND = 5,
    parameter int unsigned SLOT_GAP   = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              lk_req_i,
    input logic [BANK_W-1:0] hammer_bank_i,
    // Simulation only: the testbench's hammer phase, in which the hammer
    // rules replace the quiet rule
    input logic              sim_hammer_i,
    input logic [BANK_W-1:0] lk_bank_i,

    input logic                   op_valid_i,
    input hf_wq_op_t              op_i,
    input logic                   op_eligible_i,
    input logic      [WORD_W-1:0] op_code_i,
    input logic                   op_next_valid_i,
    input hf_wq_op_t              op_next_i,
    input logic      [WORD_W-1:0] op_next_code_i,

    input logic       rd_valid_i,
    input hf_rd_req_t rd_req_i,
    input logic       rd_next_valid_i,
    input hf_rd_req_t rd_next_req_i,

    input hf_bank_acc_t              clean_i,
    input logic         [WORD_W-1:0] clean_code_i,
    input hf_bank_acc_t              scrub_i,
    input logic                      scrub_free_i,
    input logic                      sweep_busy_i,

    input logic [WORD_DATA_W-1:0] up_data_i,
    input logic [     SYND_W-1:0] up_syndrome_i,
    input logic                   up_single_i,
    input logic                   up_double_i,
    input logic [     WORD_W-1:0] merge_code_i
);

  localparam hf_array_e ARRAY = ARR_ENT_L16;
  localparam int unsigned ROWS = 2;
  localparam int unsigned IDLE_W = $clog2(IDLE_BOUND + 2);
  localparam int unsigned SLOT_W = $clog2(SLOT_BOUND + 2);
  localparam int unsigned GAP_W = $clog2(SLOT_GAP + 1);

  // ===========================================================================
  // Unit
  // ===========================================================================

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
      .op_valid_i     (op_valid_i),
      .op_i           (op_i),
      .op_eligible_i  (op_eligible_i),
      .op_code_i      (op_code_i),
      .op_done_o      (op_done),
      .op_next_valid_i(op_next_valid_i),
      .op_next_i      (op_next_i),
      .op_next_code_i (op_next_code_i),
      .rd_valid_i     (rd_valid_i),
      .rd_req_i       (rd_req_i),
      .rd_next_valid_i(rd_next_valid_i),
      .rd_next_req_i  (rd_next_req_i),
      .rd_gnt_o       (rd_gnt),
      .rd_rsp_valid_o (rd_rsp_valid),
      .rd_rsp_o       (rd_rsp),
      .clean_i        (clean_i),
      .clean_code_i   (clean_code_i),
      .clean_gnt_o    (clean_gnt),
      .scrub_i        (scrub_i),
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

  // ===========================================================================
  // History
  // ===========================================================================

  // Head of this array that the sequencer has made eligible
  logic head_mine;
  logic read_mine;
  logic waiting;

  assign head_mine = op_valid_i && op_eligible_i && (op_i.array == ARRAY);
  assign read_mine = rd_valid_i && (rd_req_i.array == ARRAY);
  assign waiting   = head_mine && !op_done;

  logic                      head_held_q;
  hf_wq_op_t                 head_q;
  logic         [WORD_W-1:0] head_code_q;
  logic                      read_held_q;
  logic                      offer_held_q;
  hf_rd_req_t                read_q;
  logic                      granted_q;
  logic                      next_valid_q;
  hf_rd_req_t                next_req_q;
  logic                      clean_held_q;
  hf_bank_acc_t              clean_q;
  logic                      scrub_held_q;
  hf_bank_acc_t              scrub_q;
  logic         [       2:0] gnt_pipe_q;
  logic         [IDLE_W-1:0] idle_seen_q;
  logic                      next_held_q;
  logic                      promoted_q;
  hf_wq_op_t                 next_q;
  logic         [WORD_W-1:0] next_code_q;
  logic         [BANK_W-1:0] hammer_q;
  logic                      slot;
  logic         [ GAP_W-1:0] gap_q;
  logic         [SLOT_W-1:0] slot_seen_q;

  // Idle slot of the hammered bank
  assign slot = !(lk_req_i && (lk_bank_i == hammer_bank_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_held_q  <= 1'b0;
      head_q       <= '0;
      head_code_q  <= '0;
      read_held_q  <= 1'b0;
      offer_held_q <= 1'b0;
      read_q       <= '0;
      granted_q    <= 1'b0;
      next_valid_q <= 1'b0;
      next_req_q   <= '0;
      clean_held_q <= 1'b0;
      clean_q      <= '0;
      scrub_held_q <= 1'b0;
      scrub_q      <= '0;
      gnt_pipe_q   <= '0;
      idle_seen_q  <= '0;
      next_held_q  <= 1'b0;
      promoted_q   <= 1'b0;
      next_q       <= '0;
      next_code_q  <= '0;
      hammer_q     <= '0;
      gap_q        <= '0;
      slot_seen_q  <= '0;
    end else begin
      head_held_q  <= waiting;
      head_q       <= op_i;
      head_code_q  <= op_code_i;
      read_held_q  <= read_mine && !rd_gnt;
      offer_held_q <= rd_valid_i && !rd_gnt;
      read_q       <= rd_req_i;
      granted_q    <= rd_gnt;
      next_valid_q <= rd_next_valid_i;
      next_req_q   <= rd_next_req_i;
      clean_held_q <= clean_i.req && !clean_gnt;
      clean_q      <= clean_i;
      scrub_held_q <= scrub_i.req && !scrub_gnt;
      scrub_q      <= scrub_i;
      gnt_pipe_q   <= {gnt_pipe_q[1:0], rd_gnt};
      next_held_q  <= waiting && op_next_valid_i;
      promoted_q   <= op_done && op_next_valid_i;
      next_q       <= op_next_i;
      next_code_q  <= op_next_code_i;
      hammer_q     <= hammer_bank_i;
      if (slot) begin
        gap_q <= '0;
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
      if (!waiting || (op_i.bank != hammer_bank_i)) begin
        slot_seen_q <= '0;
      end else if (slot && (slot_seen_q != '1)) begin
        slot_seen_q <= slot_seen_q + 1'b1;
      end
      if (!waiting) begin
        idle_seen_q <= '0;
      end else if (!lk_req_i && (idle_seen_q != '1)) begin
        idle_seen_q <= idle_seen_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Environment rules
  // ===========================================================================

  // The write queue keeps an eligible head, its eligibility and its code
  // until the scheduler reports it done. The read port holds an offer until
  // it is granted and then offers what it named as its next read. A head
  // that this array does not grant either stays with its next read or gives
  // way to that next read. Cleaning and scrub requests are held until
  // granted. Nothing is asked before the initialization sweep ends, and
  // every row lies in the array.
  //
  // The queue offers the entry behind the head only when it shares the
  // head's command, class and array, keeps it while the head stays, and
  // makes it the eligible head when the head is performed.
  logic env_ok;
  logic next_ok;

  assign next_ok = (!op_next_valid_i || (op_valid_i && (op_next_i.seq == op_i.seq) &&
                                         (op_next_i.cls == op_i.cls) &&
                                         (op_next_i.array == op_i.array))) &&
      (!next_held_q || (op_next_valid_i && (op_next_i == next_q) &&
                        (op_next_code_i == next_code_q))) &&
      (!promoted_q || (head_mine && (op_i == next_q) && (op_code_i == next_code_q))) &&
      (32'(op_next_i.row) < ROWS);

  assign env_ok = (!head_held_q || (head_mine && (op_i == head_q) && (op_code_i == head_code_q))) &&
      (!read_held_q || (read_mine && (rd_req_i == read_q))) &&
      (!granted_q || ((rd_valid_i == next_valid_q) && (!rd_valid_i || (rd_req_i == next_req_q)))) &&
      (!offer_held_q || !next_valid_q || (rd_valid_i && ((rd_req_i == next_req_q) ||
       ((rd_req_i == read_q) && rd_next_valid_i && (rd_next_req_i == next_req_q))))) &&
      (!clean_held_q || (clean_i == clean_q)) && (!scrub_held_q || (scrub_i == scrub_q)) &&
      (init_done || !(op_valid_i || rd_valid_i || rd_next_valid_i || clean_i.req || scrub_i.req ||
                      lk_req_i)) &&
      (32'(op_i.row) < ROWS) && (32'(rd_req_i.row) < ROWS) && (32'(rd_next_req_i.row) < ROWS) &&
      (32'(clean_i.row) < ROWS) && (32'(scrub_i.row) < ROWS) && next_ok;

  // While an eligible head waits, the planner offers no new read of this
  // array and the scrubber no new word. A read outranks a queued head, so a
  // read stream can keep the head waiting. The starvation run drops the scrub
  // rule, because the scheduler starts no scrub while a head waits.
  logic read_quiet_ok;
  logic scrub_quiet_ok;

  assign read_quiet_ok = !head_mine || ((!read_mine || read_held_q) &&
                                        !(rd_next_valid_i && (rd_next_req_i.array == ARRAY)));
  assign scrub_quiet_ok = !head_mine || !scrub_i.req || scrub_held_q;

  // The hammer run: every lookup takes one bank, except in idle slots at
  // least SLOT_GAP cycles apart. Reads of this array stream freely, in the
  // hammered bank as well, while a head waits.
  logic hammer_ok;

  assign hammer_ok = (hammer_bank_i == hammer_q) &&
      (!init_done || !slot || (!lk_req_i && (32'(gap_q) >= SLOT_GAP - 1)));

  // ===========================================================================
  // Properties
  // ===========================================================================

  // A head is reported done only while it is valid and eligible, in the
  // cycle its word is written, and a full word takes the head's own code
  logic done_ok;

  assign done_ok = !op_done || (head_mine && up_acc.req && up_we && !up_all &&
                                (up_acc.bank == op_i.bank) && (up_acc.row == op_i.row) &&
                                (!(&op_i.lanes) || (up_wdata == op_code_i)));

  // A read is granted in the cycle it takes the bank, and its response comes
  // exactly three cycles later, once for every grant
  logic read_ok;

  assign read_ok = (!rd_gnt || (read_mine && up_acc.req && !up_we &&
                                (up_acc.bank == rd_req_i.bank) && (up_acc.row == rd_req_i.row))) &&
      (rd_rsp_valid == gnt_pipe_q[2]);

  // Cleaning and scrub grants answer requests in the cycle they take the
  // bank, and after initialization the array is written only by a performed
  // head, a cleaning write or the write-back of the scrub in flight
  logic other_ok;

  assign other_ok = (!clean_gnt || (clean_i.req && up_acc.req && up_we &&
                                    (up_acc.bank == clean_i.bank) && (up_acc.row == clean_i.row))) &&
      (!scrub_gnt || (scrub_i.req && up_acc.req && !up_we &&
                      (up_acc.bank == scrub_i.bank) && (up_acc.row == scrub_i.row))) &&
      (!(init_done && up_acc.req && up_we) || op_done || clean_gnt ||
       (scrub_rmw.req && (up_acc.bank == scrub_rmw.bank) && (up_acc.row == scrub_rmw.row)));

  // Under any lookup pattern, an eligible head is performed by its
  // IDLE_BOUND-th cycle without a lookup. With an idle cycle in every P
  // cycles it therefore waits at most IDLE_BOUND * P cycles, for any P.
  logic idle_ok;

  assign idle_ok = !waiting || (32'(idle_seen_q) < IDLE_BOUND);

  // Under hammering, an eligible head in the hammered bank is performed by
  // the SLOT_BOUND-th idle slot, whatever reads of other banks do
  logic slot_ok;

  assign slot_ok = !waiting || (32'(slot_seen_q) < SLOT_BOUND);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      assume (env_ok);
`ifdef HF_SCHED_HAMMER
      assume (hammer_ok);
`elsif HF_SCHED_IDLE
`ifndef HF_SCHED_READS
      assume (read_quiet_ok);
`endif
`ifndef HF_SCHED_STARVE
      assume (scrub_quiet_ok);
`endif
`endif
    end
  end

  always_comb begin
    if (rst_ni) begin
`ifdef HF_SCHED_IDLE
`ifdef HF_SCHED_HAMMER
      p_sched_slot : assert (slot_ok);
      c_sched_slot : cover (waiting && (32'(slot_seen_q) == SLOT_BOUND - 1));
`elsif HF_SCHED_READS
      p_sched_idle_reads : assert (idle_ok);
      c_sched_idle_reads : cover (waiting && (32'(idle_seen_q) == IDLE_BOUND - 1));
`else
      p_sched_idle : assert (idle_ok);
      c_sched_idle : cover (waiting && (32'(idle_seen_q) == IDLE_BOUND - 1));
`endif
`else
      p_sched_done : assert (done_ok);
      p_sched_read : assert (read_ok);
      p_sched_other : assert (other_ok);
      c_sched_rmw_done : cover (op_done && !(&op_i.lanes) && lk_req_i);
      c_sched_read_back : cover (rd_gnt && granted_q);
`endif
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_env :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_ok);
  a_quiet :
  assume property (@(posedge clk_i) disable iff (!rst_ni || sim_hammer_i) read_quiet_ok);
  a_hammer :
  assume property (@(posedge clk_i) disable iff (!rst_ni || !sim_hammer_i) hammer_ok);

  `HF_ASSERT(s_sched_done, done_ok)
  `HF_ASSERT(s_sched_read, read_ok)
  `HF_ASSERT(s_sched_other, other_ok)
  `HF_ASSERT(s_sched_idle, idle_ok)
  `HF_ASSERT(s_sched_slot, slot_ok, clk_i, rst_ni && sim_hammer_i)
`endif

endmodule
