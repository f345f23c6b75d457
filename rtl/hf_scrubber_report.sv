// =============================================================================
// hf_scrubber_report.sv : report holders, arbiter and lost-report count
// =============================================================================

`include "hf_assert.svh"

module hf_scrubber_report
  import hf_pkg::*;
  import hf_scrubber_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic        [STAMP_W-1:0] stamp_i,
    input  hf_err_rpt_t               err_i       [  NUM_ERR],
    // Each holder reads the watch of its own array only
    /* verilator lint_off UNUSEDSIGNAL */
    input  watch_t                    watch_i     [NUM_SCHED],
    /* verilator lint_on UNUSEDSIGNAL */
    output hf_err_rpt_t               cand_o,
    output logic                      cand_stale_o,
    output logic        [STAMP_W-1:0] cand_stamp_o,
    output logic        [ LOST_W-1:0] lost_count_o
);

  // ===========================================================================
  // Report holders, one per reader
  // ===========================================================================

  // A holder marks its report stale when the word is repaired, rewritten or
  // found clean while the report waits, as the read came before that. A stale
  // lookup or command-read report of a repaired word is dropped at once.
  // Arrivals up to one cycle after the end of a repair or a write still come
  // from earlier reads. A clean read ends three cycles after its read, so a
  // report that arrived in the cycle before comes from a later read and is
  // not marked. A stale report keeps the stamp of the first event after it.
  typedef struct packed {
    hf_err_rpt_t        report;
    logic               stale;
    logic               recent;
    logic [STAMP_W-1:0] event_stamp;
  } held_t;

  held_t               held_q       [NUM_ERR];
  held_t               held_d       [NUM_ERR];
  logic  [NUM_ERR-1:0] held_valid;
  logic  [NUM_ERR-1:0] held_stale;
  logic  [NUM_ERR-1:0] held_drop;
  logic  [NUM_ERR-1:0] arrive_drop;
  logic  [NUM_ERR-1:0] arrive_stale;
  logic  [STAMP_W-1:0] arrive_stamp [NUM_ERR];
  logic  [STAMP_W-1:0] held_stamp   [NUM_ERR];
  logic  [NUM_ERR-1:0] grant;
  logic  [NUM_ERR-1:0] lost_d;

  for (genvar s = 0; s < NUM_ERR; s++) begin : g_stale
    localparam target_t SLOT = slot_target(s);

    if (SLOT.repairable) begin : g_repairable
      // The kept and end flags serve the filter and the repair queue
      /* verilator lint_off UNUSEDSIGNAL */
      watch_t watch;
      /* verilator lint_on UNUSEDSIGNAL */
      logic   held_word;
      logic   arrive_late_write;
      logic   arrive_now;

      assign watch = watch_i[SLOT.sched];
      assign held_word = (held_q[s].report.bank == watch.rmw.bank) &&
          (held_q[s].report.row == watch.rmw.row);
      assign held_stale[s] = held_q[s].stale || at_word(
          held_q[s].report, watch.written
      ) || (held_word && (watch.repaired || (watch.clean && !held_q[s].recent)));
      assign held_drop[s] = held_word && watch.repaired && droppable(held_q[s].report);

      assign arrive_now = watch.repaired && (err_i[s].bank == watch.rmw.bank) &&
          (err_i[s].row == watch.rmw.row);
      assign arrive_drop[s] = err_i[s].valid && droppable(
          err_i[s]
      ) && (arrive_now || at_word(
          err_i[s], watch.repaired_late
      ));
      assign arrive_late_write = at_word(err_i[s], watch.written_late);
      assign arrive_stale[s] = at_word(err_i[s], watch.written) || arrive_late_write;
      assign arrive_stamp[s] = arrive_late_write ? stamp_i - STAMP_W'(1) : stamp_i;
    end else begin : g_any
      assign held_stale[s]   = held_q[s].stale;
      assign held_drop[s]    = 1'b0;
      assign arrive_stale[s] = 1'b0;
      assign arrive_stamp[s] = stamp_i;

      // The planner reports a double-bit word of a lookup-visible array again,
      // some cycles after the update port has reported the same read and with
      // no sight of the writes in between. The update port's report stands
      // for that read, so the planner's is dropped.
      if (s == ERR_PLANNER) begin : g_planner
        assign arrive_drop[s] = target_of(err_i[s].array).repairable;
      end else begin : g_other
        assign arrive_drop[s] = 1'b0;
      end
    end

    assign held_valid[s] = held_q[s].report.valid;
    assign held_stamp[s] = held_q[s].stale ? held_q[s].event_stamp : stamp_i;
  end

  // A new report takes a free holder, or one freed by this cycle's grant. A
  // busy holder keeps its report unless the new one may not be dropped and the
  // held one may. The report that loses is counted. A matching report from a
  // read after the held word's rewrite or repair takes the holder from the
  // stale one without a count, so that a new upset is not taken for a repeat.
  // The grant settles late in the cycle, so the next state is formed for
  // both outcomes of the holder's grant and the grant only selects one.
  always_comb begin
    for (int unsigned s = 0; s < NUM_ERR; s++) begin
      held_t held_next[2];
      logic  lost_next[2];

      for (int unsigned granted = 0; granted < 2; granted++) begin
        logic busy;
        held_next[granted]             = held_q[s];
        held_next[granted].stale       = held_stale[s];
        held_next[granted].recent      = 1'b0;
        held_next[granted].event_stamp = held_stamp[s];
        lost_next[granted]             = 1'b0;
        busy                           = held_valid[s] && (granted == 0) && !held_drop[s];
        if ((granted != 0) || held_drop[s]) begin
          held_next[granted].report.valid = 1'b0;
        end
        // A report of the word and kind already held is a repeat of it
        if (err_i[s].valid && !arrive_drop[s]) begin
          if (!busy) begin
            held_next[granted] = '{
                report: err_i[s],
                stale: arrive_stale[s],
                recent: 1'b1,
                event_stamp: arrive_stamp[s]
            };
          end else if (!same_kind(err_i[s], held_q[s].report)) begin
            lost_next[granted] = 1'b1;
            if (!droppable(err_i[s]) && droppable(held_q[s].report)) begin
              held_next[granted] = '{
                  report: err_i[s],
                  stale: arrive_stale[s],
                  recent: 1'b1,
                  event_stamp: arrive_stamp[s]
              };
            end
          end else if (held_stale[s] && !arrive_stale[s]) begin
            held_next[granted] = '{
                report: err_i[s],
                stale: 1'b0,
                recent: 1'b1,
                event_stamp: stamp_i
            };
          end
        end
      end

      held_d[s] = grant[s] ? held_next[1] : held_next[0];
      lost_d[s] = grant[s] ? lost_next[1] : lost_next[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_ERR; s++) begin
        held_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_ERR; s++) begin
        held_q[s] <= held_d[s];
      end
    end
  end

  // ===========================================================================
  // Round-robin arbiter
  // ===========================================================================

  // Holders above the last grant
  logic [NUM_ERR-1:0] above_q;
  logic [NUM_ERR-1:0] above_d;
  logic [NUM_ERR-1:0] upper;
  logic [NUM_ERR-1:0] upper_below;
  logic [NUM_ERR-1:0] valid_below;
  logic               pick_valid;
  logic               pick_upper;

  assign upper = held_valid & above_q;

  // Lowest holder above the last grant, else the lowest holder
  function automatic logic [NUM_ERR-1:0] any_below(logic [NUM_ERR-1:0] bits);
    logic [NUM_ERR-1:0] span;
    span = bits << 1;
    for (int unsigned step = 1; step < NUM_ERR; step = step * 2) begin
      span = span | (span << step);
    end
    return span;
  endfunction

  assign upper_below = any_below(upper);
  assign valid_below = any_below(held_valid);

  assign pick_valid = |held_valid;
  assign pick_upper = |upper;
  assign grant = pick_upper ? (upper & ~upper_below) : (held_valid & ~valid_below);

  // A holder lies above the grant when the granted set has a holder below it
  assign above_d = pick_upper ? upper_below : valid_below;

  // One-hot select, so no index reaches past the last holder. A report
  // dropped in the cycle of its grant goes no further.
  hf_err_rpt_t               picked;
  logic                      picked_stale;
  logic                      picked_drop;
  logic        [STAMP_W-1:0] picked_stamp;

  always_comb begin
    picked       = '0;
    picked_stale = 1'b0;
    picked_drop  = 1'b0;
    picked_stamp = '0;
    for (int unsigned s = 0; s < NUM_ERR; s++) begin
      if (grant[s]) begin
        picked       = picked | held_q[s].report;
        picked_stamp = picked_stamp | held_stamp[s];
      end
    end
    picked_stale = |(grant & held_stale);
    picked_drop  = |(grant & held_drop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q      <= ~NUM_ERR'(1);
      cand_o       <= '0;
      cand_stale_o <= 1'b0;
      cand_stamp_o <= '0;
    end else begin
      if (pick_valid) begin
        above_q      <= above_d;
        cand_o       <= picked;
        cand_o.valid <= !picked_drop;
        cand_stale_o <= picked_stale;
        cand_stamp_o <= picked_stamp;
      end else begin
        cand_o.valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Lost reports
  // ===========================================================================

  // Several holders can lose a report in one cycle, so the count leaves as a
  // number, from its own register
  logic [NUM_ERR-1:0] lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q       <= '0;
      lost_count_o <= '0;
    end else begin
      lost_q       <= lost_d;
      lost_count_o <= LOST_W'($countones(lost_q));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_grant_onehot, $onehot0(grant))
  `HF_ASSERT(a_grant_any, pick_valid |-> grant != '0)
  `HF_ASSERT(a_grant_held, (grant & ~held_valid) == '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
