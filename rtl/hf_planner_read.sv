// =============================================================================
// hf_planner_read.sv : planner read port with hazard wait
// =============================================================================

`include "hf_assert.svh"

module hf_planner_read
  import hf_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned RD_TAG_W = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests from the planner, answered in order
    input  logic                      req_valid_i,
    input  hf_rd_req_t                req_i,
    input  logic       [RD_TAG_W-1:0] req_tag_i,
    output logic                      req_ready_o,
    output logic                      rsp_valid_o,
    output hf_rd_rsp_t                rsp_o,
    output logic       [RD_TAG_W-1:0] rsp_tag_o,
    input  logic                      rsp_pop_i,
    output logic                      rsp_next_valid_o,
    output hf_rd_rsp_t                rsp_next_o,
    output logic       [RD_TAG_W-1:0] rsp_next_tag_o,
    output logic                      idle_o,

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
    input  logic                        hz_hit_i,

    // Read passing the hazard check in this cycle
    output logic                pass_o,
    output logic [RD_TAG_W-1:0] pass_tag_o
);

  localparam int unsigned SCHED_W = $clog2(NUM_SCHED);
  localparam int unsigned OCC_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned RSP_LATENCY = 3;

  // Scheduler index of an array; root headers are registers and have none
  function automatic logic [SCHED_W-1:0] sched_index(hf_array_e array);
    logic [5:0] code;
    code = 6'(array);
    if (code < 6'(NUM_LEVELS)) begin
      return SCHED_W'(code);
    end
    if (code > 6'(ARR_HDR_ROOT) && code < 6'(ARR_NH)) begin
      return SCHED_W'(code - 6'(ARR_HDR_ROOT) + 6'(NUM_LEVELS) - 6'd1);
    end
    return SCHED_W'(code - 6'(ARR_NH) + 6'(SCHED_NH));
  endfunction

  // ===========================================================================
  // Issue queue
  // ===========================================================================

  // The hazard check is made on the oldest slot not yet cleared, and its
  // result is registered in the slot. The write queues count the op pushed in
  // the cycle of the check as queued, so no push can fall between the check
  // and the offer a cycle later. A slot keeps its clearance, so the head
  // stays offered until its grant, and the slot behind the head is offered as
  // the next read, which lets a scheduler grant reads on consecutive cycles.
  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_W = $clog2(SLOTS + 1);

  typedef struct packed {
    logic                valid;
    logic                clear;
    logic                offer;
    logic                root;
    hf_rd_req_t          req;
    logic [RD_TAG_W-1:0] tag;
  } slot_t;

  slot_t                     slot_q      [SLOTS];
  slot_t                     slot_d      [SLOTS];
  slot_t                     slot_next   [    2] [SLOTS];
  slot_t                     slot_stay   [SLOTS];
  slot_t                     slot_shift  [SLOTS];
  slot_t                     slot_new;
  logic       [   SLOTS-1:0] slot_clear  [    2];
  logic       [  SLOT_W-1:0] count_q;
  logic       [  SLOT_W-1:0] count_left;
  logic       [   OCC_W-1:0] pending_q;
  logic                      check_any;
  logic       [  SLOT_W-1:0] check_sel;
  logic       [RD_TAG_W-1:0] check_tag;
  hf_rd_req_t                check_req;
  logic       [  SLOT_W-1:0] next_hit;
  logic       [  SLOT_W-1:0] next_pass;
  hf_rd_req_t                hz_req_hit;
  hf_rd_req_t                hz_req_pass;
  hf_rd_req_t                hz_req_q;
  logic                      check_pass;
  logic                      pass_q;
  logic       [RD_TAG_W-1:0] pass_tag_q;
  logic                      head_ready;
  logic                      issue_root;
  logic                      issue_done;
  logic                      req_fire;

  always_comb begin
    check_any = 1'b0;
    check_sel = '0;
    check_req = slot_q[0].req;
    check_tag = slot_q[0].tag;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (slot_q[i].valid && !slot_q[i].clear) begin
        check_any = 1'b1;
        check_sel = SLOT_W'(i);
        check_req = slot_q[i].req;
        check_tag = slot_q[i].tag;
      end
    end
  end

  // The request under check leaves a register. Cleared slots are a prefix
  // of the queue, so the next check is on the same slot after a hit and on
  // the one behind it after a pass, or on the request taken in this cycle
  // when no older slot is left.
  assign next_hit  = check_any ? check_sel : count_q;
  assign next_pass = next_hit + SLOT_W'(check_any);

  always_comb begin
    hz_req_hit  = req_i;
    hz_req_pass = req_i;
    for (int i = 0; i < SLOTS; i++) begin
      if (SLOT_W'(i) < count_q) begin
        if (next_hit == SLOT_W'(i)) begin
          hz_req_hit = slot_q[i].req;
        end
        if (next_pass == SLOT_W'(i)) begin
          hz_req_pass = slot_q[i].req;
        end
      end
    end
  end

  assign hz_req_o   = hz_req_q;

  assign check_pass = check_any && !hz_hit_i;

  // Index 0 holds the slots after a hit and index 1 after a pass
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < SLOTS; i++) begin
        slot_clear[p][i] = slot_q[i].valid &&
            (slot_q[i].clear || ((p == 1) && check_any && (check_sel == SLOT_W'(i))));
      end
    end
  end

  assign head_ready      = slot_q[0].valid && slot_q[0].clear;
  assign issue_root      = slot_q[0].root;
  assign issue_done      = head_ready && (issue_root || rd_gnt_i);
  assign req_ready_o     = (pending_q < OCC_W'(DEPTH)) && (count_q < SLOT_W'(SLOTS));
  assign req_fire        = req_valid_i && req_ready_o;

  // Offers leave from flops
  assign rd_valid_o      = slot_q[0].offer;
  assign rd_req_o        = slot_q[0].req;
  assign rd_next_valid_o = slot_q[0].offer && slot_q[1].offer;
  assign rd_next_req_o   = slot_q[1].req;

  // Both outcomes of the grant and of the hazard hit are formed from flops.
  // The grant and the hit arrive late in the cycle, so they select last.
  always_comb begin
    slot_new       = '0;
    slot_new.valid = 1'b1;
    slot_new.root  = (req_i.array == ARR_HDR_ROOT);
    slot_new.req   = req_i;
    slot_new.tag   = req_tag_i;
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < SLOTS; i++) begin
        slot_stay[i]       = slot_q[i];
        slot_stay[i].clear = slot_clear[p][i];
      end
      for (int i = 0; i < SLOTS - 1; i++) begin
        slot_shift[i] = slot_stay[i+1];
      end
      slot_shift[SLOTS-1] = '0;
      if (req_fire) begin
        slot_stay[count_q] = slot_new;
        if (count_q != '0) begin
          slot_shift[count_q-1'b1] = slot_new;
        end
      end
      for (int i = 0; i < SLOTS; i++) begin
        slot_stay[i].offer  = slot_stay[i].valid && slot_stay[i].clear && !slot_stay[i].root;
        slot_shift[i].offer = slot_shift[i].valid && slot_shift[i].clear && !slot_shift[i].root;
        slot_next[p][i]     = issue_done ? slot_shift[i] : slot_stay[i];
      end
    end
    for (int i = 0; i < SLOTS; i++) begin
      slot_d[i] = hz_hit_i ? slot_next[0][i] : slot_next[1][i];
    end
  end

  assign count_left = issue_done ? count_q - 1'b1 : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < SLOTS; i++) begin
        slot_q[i] <= '0;
      end
      count_q    <= '0;
      pass_q     <= 1'b0;
      pass_tag_q <= '0;
      hz_req_q   <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        slot_q[i] <= slot_d[i];
      end
      count_q    <= count_left + SLOT_W'(req_fire);
      pass_q     <= check_pass;
      pass_tag_q <= check_tag;
      hz_req_q   <= hz_hit_i ? hz_req_hit : hz_req_pass;
    end
  end

  // A read counts as passing in the cycle it is first offered, the first in
  // which a push is no longer covered by its check
  assign pass_o     = pass_q;
  assign pass_tag_o = pass_tag_q;

  // ===========================================================================
  // Response tracking
  // ===========================================================================

  // The array answers exactly three cycles after its grant
  logic [RSP_LATENCY-1:0]               track_valid_q;
  logic [RSP_LATENCY-1:0]               track_root_q;
  logic [RSP_LATENCY-1:0][ SCHED_W-1:0] track_sched_q;
  logic [RSP_LATENCY-1:0][ TABLE_W-1:0] track_tbl_q;
  logic [RSP_LATENCY-1:0][RD_TAG_W-1:0] track_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= '0;
      track_root_q  <= '0;
      track_sched_q <= '0;
      track_tbl_q   <= '0;
      track_tag_q   <= '0;
    end else begin
      track_valid_q <= {track_valid_q[RSP_LATENCY-2:0], issue_done};
      track_root_q  <= {track_root_q[RSP_LATENCY-2:0], issue_root};
      track_sched_q <= {track_sched_q[RSP_LATENCY-2:0], sched_index(slot_q[0].req.array)};
      track_tbl_q   <= {track_tbl_q[RSP_LATENCY-2:0], slot_q[0].req.row[TABLE_W-1:0]};
      track_tag_q   <= {track_tag_q[RSP_LATENCY-2:0], slot_q[0].tag};
    end
  end

  logic       arrive;
  hf_rd_rsp_t arrive_rsp;

  assign arrive = track_valid_q[RSP_LATENCY-1];

  always_comb begin
    arrive_rsp = '0;
    if (32'(track_sched_q[RSP_LATENCY-1]) < NUM_SCHED) begin
      arrive_rsp = rd_rsp_i[track_sched_q[RSP_LATENCY-1]];
    end
    if (track_root_q[RSP_LATENCY-1]) begin
      arrive_rsp      = '0;
      arrive_rsp.data = WORD_DATA_W'(root_hdr_i[track_tbl_q[RSP_LATENCY-1]]);
    end
  end

  // ===========================================================================
  // Response head and FIFO
  // ===========================================================================

  // Responses leave from the head register, which takes the oldest FIFO word,
  // or the arriving word when the FIFO is empty. No consumer sees the FIFO's
  // read pointer, so a word is used one cycle after it arrives.
  hf_rd_rsp_t                fifo_q       [DEPTH];
  logic       [RD_TAG_W-1:0] tag_fifo_q   [DEPTH];
  logic       [   PTR_W-1:0] wr_ptr_q;
  logic       [   PTR_W-1:0] rd_ptr_q;
  logic       [   OCC_W-1:0] fill_q;
  logic                      head_valid_q;
  hf_rd_rsp_t                head_rsp_q;
  logic       [RD_TAG_W-1:0] head_tag_q;
  logic                      fifo_empty;
  logic                      head_load;
  logic                      head_direct;
  logic                      fifo_push;
  logic                      fifo_pop;
  logic                      rsp_done;
  logic                      head_valid_d;
  hf_rd_rsp_t                head_rsp_d;
  logic       [RD_TAG_W-1:0] head_tag_d;

  assign fifo_empty       = (fill_q == '0);
  assign head_load        = !head_valid_q || rsp_pop_i;
  assign head_direct      = head_load && fifo_empty && arrive;
  assign fifo_push        = arrive && !head_direct;
  assign fifo_pop         = head_load && !fifo_empty;
  assign rsp_done         = rsp_pop_i && head_valid_q;
  assign rsp_valid_o      = head_valid_q;
  assign rsp_o            = head_rsp_q;
  assign rsp_tag_o        = head_tag_q;
  assign rsp_next_valid_o = head_valid_d;
  assign rsp_next_o       = head_rsp_d;
  assign rsp_next_tag_o   = head_tag_d;
  assign idle_o           = (pending_q == '0);

  // Next head, also given to a consumer that keeps its own copy
  always_comb begin
    head_valid_d = head_valid_q;
    head_rsp_d   = head_rsp_q;
    head_tag_d   = head_tag_q;
    if (head_load) begin
      head_valid_d = !fifo_empty || arrive;
      head_rsp_d   = fifo_empty ? arrive_rsp : fifo_q[rd_ptr_q];
      head_tag_d   = fifo_empty ? track_tag_q[RSP_LATENCY-1] : tag_fifo_q[rd_ptr_q];
    end
  end

  // Data only, qualified by head_valid_q and fill_q. An arriving word is
  // written at the write pointer even when it goes straight to the head, into
  // a slot that is free then, to keep the response pop out of the enables.
  always_ff @(posedge clk_i) begin
    if (arrive) begin
      fifo_q[wr_ptr_q]     <= arrive_rsp;
      tag_fifo_q[wr_ptr_q] <= track_tag_q[RSP_LATENCY-1];
    end
    head_rsp_q <= head_rsp_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      fill_q       <= '0;
      head_valid_q <= 1'b0;
      head_tag_q   <= '0;
      pending_q    <= '0;
    end else begin
      if (fifo_push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (fifo_pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      head_valid_q <= head_valid_d;
      head_tag_q   <= head_tag_d;
      fill_q    <= fill_q + OCC_W'(fifo_push) - OCC_W'(fifo_pop);
      pending_q <= pending_q + OCC_W'(req_fire) - OCC_W'(rsp_done);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT_STATIC(a_depth_pow2, (DEPTH & (DEPTH - 1)) == 0)
  `HF_ASSERT(a_req_held, (rd_valid_o && !rd_gnt_i) |=> (rd_valid_o && $stable(rd_req_o)))
  `HF_ASSERT(
      a_rsp_on_time,
      (arrive && !track_root_q[RSP_LATENCY-1]) |-> rd_rsp_valid_i[track_sched_q[RSP_LATENCY-1]])
  `HF_ASSERT(a_pop_valid, rsp_pop_i |-> rsp_valid_o)
  `HF_ASSERT(a_fifo_room, fifo_push |-> (fill_q < OCC_W'(DEPTH)))
  `HF_ASSERT(a_pending_cover, OCC_W'(fill_q) + OCC_W'(count_q) + OCC_W'(head_valid_q) <= pending_q)
  `HF_ASSERT(a_head_first, !head_valid_q |-> fifo_empty)
  `HF_ASSERT(a_head_held, (rsp_valid_o && !rsp_pop_i) |=> (rsp_valid_o && $stable(rsp_tag_o)))
  `HF_ASSERT(a_next_held, (rd_next_valid_o && !issue_done) |=> (rd_next_valid_o && $stable
                          (rd_next_req_o)))
  `HF_ASSERT(a_next_promoted, (rd_next_valid_o && issue_done) |=> (rd_valid_o && (rd_req_o == $past
                              (rd_next_req_o))))
  `HF_ASSERT(a_slots_packed, !slot_q[0].valid |-> (count_q == '0))
  `HF_ASSERT(a_offer_cleared,
             rd_valid_o |-> (slot_q[0].valid && slot_q[0].clear && !slot_q[0].root))
  `HF_ASSERT(a_hz_req_held, check_any |-> (hz_req_o == check_req))
  `HF_ASSERT(a_clear_prefix,
             (!slot_q[1].clear || slot_q[0].clear) && (!slot_q[2].clear || slot_q[1].clear))
  `HF_ASSERT(a_offer_after_check, (req_fire && !issue_done && (count_q == '0)) |=> !rd_valid_o)

endmodule
