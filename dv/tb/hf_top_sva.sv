// =============================================================================
// hf_top_sva.sv : Port protocol and latency assertions
// =============================================================================

module hf_top_sva
  import hf_pkg::*;
(
    hf_dut_if dif
);

  localparam int unsigned MAX_BUSY_RUN = 127;

  logic clk;
  logic rst_n;
  logic armed;
  assign clk   = dif.clk;
  assign armed = dif.armed;

  // Until the harness has applied reset with an edge the block holds its
  // power-up state, so the checks and their own registers stay in reset
  assign rst_n = dif.rst_n && armed;

  // ===========================================================================
  // Accepted lookups, 32 cycles deep
  // ===========================================================================

  logic [LOOKUP_LATENCY-1:0] lookup_q;
  logic [TAG_W-1:0] tag_q[LOOKUP_LATENCY];
  logic lookup_accepted;
  int unsigned busy_run_q;

  assign lookup_accepted = dif.lookup_valid && dif.up_edges >= 2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= '0;
      for (int i = 0; i < LOOKUP_LATENCY; i++) tag_q[i] <= '0;
    end else begin
      lookup_q <= {lookup_q[LOOKUP_LATENCY-2:0], lookup_accepted};
      tag_q[0] <= dif.lookup_tag;
      for (int i = 1; i < LOOKUP_LATENCY; i++) tag_q[i] <= tag_q[i-1];
    end
  end

  always @(posedge clk) begin
    if (dif.lookup_valid === 1'b1) busy_run_q <= busy_run_q + 1;
    else busy_run_q <= 0;
  end

  initial busy_run_q = 0;

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!armed) !dif.rst_n |-> !(dif.result_valid || dif.cmd_awready ||
                   dif.cmd_wready || dif.cmd_bvalid || dif.cmd_arready || dif.cmd_rvalid ||
                   dif.csr_awready || dif.csr_wready || dif.csr_bvalid || dif.csr_arready ||
                   dif.csr_rvalid || dif.irq))
  else $error("transfer output high during reset");

  a_window_ready_late :
  assert property (@(posedge clk) (rst_n && dif.up_edges < 3) |->
                   !(dif.cmd_awready || dif.cmd_wready || dif.cmd_arready))
  else $error("command window ready before edge R+3");

  a_csr_handshake_late :
  assert property (@(posedge clk) (rst_n && dif.up_edges < 3) |->
                   !((dif.csr_awvalid && dif.csr_awready) || (dif.csr_wvalid && dif.csr_wready) ||
                     (dif.csr_arvalid && dif.csr_arready)))
  else $error("register handshake before edge R+3");

  // ===========================================================================
  // Known outputs
  // ===========================================================================

  a_known_irq :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(dif.irq))
  else $error("irq_o unknown");

  a_known_handshakes :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(
      {
        dif.result_valid,
        dif.cmd_awready,
        dif.cmd_wready,
        dif.cmd_bvalid,
        dif.cmd_arready,
        dif.cmd_rvalid,
        dif.csr_awready,
        dif.csr_wready,
        dif.csr_bvalid,
        dif.csr_arready,
        dif.csr_rvalid
      }
  ))
  else $error("handshake output unknown");

  a_known_result :
  assert property (@(posedge clk) disable iff (!armed) dif.result_valid |-> !$isunknown(
      {dif.result_tag, dif.result_action, dif.result_adj, dif.result_length}
  ))
  else $error("result fields unknown");

  // ===========================================================================
  // Fixed latency
  // ===========================================================================

  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dif.result_valid == lookup_q[LOOKUP_LATENCY-1])
  else $error("result_valid_o differs from the lookup 32 cycles earlier");

  a_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dif.result_valid |-> dif.result_tag == tag_q[LOOKUP_LATENCY-1])
  else $error("result_tag_o differs from the lookup 32 cycles earlier");

  a_idle_slot :
  assert property (@(posedge clk) disable iff (!armed) busy_run_q <= MAX_BUSY_RUN)
  else $error("lookup source left no idle slot in 128 cycles");

  // ===========================================================================
  // Command window, subordinate side
  // ===========================================================================

  a_cmd_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dif.cmd_bvalid && !dif.cmd_bready |=>
                   dif.cmd_bvalid && $stable(
      {dif.cmd_bid, dif.cmd_bresp}
  ))
  else $error("cmd B channel changed before its handshake");

  a_cmd_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dif.cmd_rvalid && !dif.cmd_rready |=>
                   dif.cmd_rvalid && $stable(
      {dif.cmd_rid, dif.cmd_rdata, dif.cmd_rresp, dif.cmd_rlast}
  ))
  else $error("cmd R channel changed before its handshake");

  a_cmd_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dif.cmd_bvalid |-> (dif.cmd_bresp == 2'b00 || dif.cmd_bresp == 2'b10))
  else $error("cmd_bresp_o neither OKAY nor SLVERR");

  a_cmd_read_error :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dif.cmd_rvalid |-> (dif.cmd_rresp == 2'b10 && dif.cmd_rdata == '0))
  else $error("cmd read beat not SLVERR with data 0");

  // ===========================================================================
  // Register port, subordinate side
  // ===========================================================================

  a_csr_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dif.csr_bvalid && !dif.csr_bready |=>
                   dif.csr_bvalid && $stable(
      dif.csr_bresp
  ))
  else $error("csr B channel changed before its handshake");

  a_csr_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dif.csr_rvalid && !dif.csr_rready |=>
                   dif.csr_rvalid && $stable(
      {dif.csr_rdata, dif.csr_rresp}
  ))
  else $error("csr R channel changed before its handshake");

  a_csr_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dif.csr_bvalid |-> (dif.csr_bresp == 2'b00 || dif.csr_bresp == 2'b10))
  else $error("csr_bresp_o neither OKAY nor SLVERR");

  a_csr_rresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dif.csr_rvalid |-> (dif.csr_rresp == 2'b00 || dif.csr_rresp == 2'b10))
  else $error("csr_rresp_o neither OKAY nor SLVERR");

  // ===========================================================================
  // Manager side, held by the testbench
  // ===========================================================================

  a_tb_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dif.cmd_awvalid && !dif.cmd_awready |=>
                   dif.cmd_awvalid && $stable(
      {dif.cmd_awid, dif.cmd_awlen, dif.cmd_awsize}
  ))
  else $error("testbench dropped cmd AW before its handshake");

  a_tb_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dif.cmd_wvalid && !dif.cmd_wready |=>
                   dif.cmd_wvalid && $stable(
      {dif.cmd_wdata, dif.cmd_wstrb, dif.cmd_wlast}
  ))
  else $error("testbench dropped cmd W before its handshake");

  a_tb_csr_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dif.csr_arvalid && !dif.csr_arready |=>
                   dif.csr_arvalid && $stable(
      dif.csr_araddr
  ))
  else $error("testbench dropped csr AR before its handshake");


  // ===========================================================================
  // Block invariants, on the update engine inside the block
  // ===========================================================================

`define HF_DUT tb_top.u_dut

  // The port checks are off only at edges where the block's own reset holds
  a_unarmed_in_reset :
  assert property (@(posedge clk) !armed |-> !`HF_DUT.rst_n)
  else $error("block out of reset before the port checks were armed");

  localparam int unsigned SEQS = 1 << SEQ_W;
  localparam int unsigned RANKS = 3;
  localparam int unsigned MAX_POOL = 8192;

  typedef struct packed {
    logic [SWTAG_W-1:0] tag;
    logic [7:0]         opcode;
  } cmd_id_t;

  typedef enum logic [2:0] {
    CHUNK_FREE,
    CHUNK_OWNED,
    CHUNK_RECLAIM,
    CHUNK_CLEAN,
    CHUNK_LOST
  } chunk_state_e;

  function automatic int rank_of(hf_array_e array);
    case (array)
      ARR_NH:     return 1;
      ARR_GROUP:  return 2;
      ARR_BUCKET: return 3;
      default:    return 0;
    endcase
  endfunction

  longint unsigned                 cycle_q;
  longint unsigned                 sample_cycle_q  [LOOKUP_LATENCY];
  longint                          live_cycle_q    [RANKS][SEQS];
  logic            [     SEQS-1:0] performed_q;
  cmd_id_t                         taken_q         [$];
  logic            [    SEQ_W-1:0] next_done_q;
  chunk_state_e                    chunk_q         [NUM_LEVELS][MAX_POOL];
  longint                          release_cycle_q [NUM_LEVELS][MAX_POOL];
  logic            [    SEQ_W-1:0] unlink_seq_q    [NUM_LEVELS][MAX_POOL];
  longint                          done_cycle_q    [SEQS];
  logic            [NUM_LEVELS-1:0] pop_wait_q;
  longint                          reclaim_cycle_q [NUM_LEVELS][MAX_POOL];
  int unsigned                     lost_q          [NUM_LEVELS];
  int unsigned                     unnamed_q       [NUM_LEVELS];

  // Drain-wait hand-over and cleaned chunk of each allocator
  logic [NUM_LEVELS-1:0] take;
  logic [   CHUNK_W-1:0] take_id        [NUM_LEVELS];
  logic [NUM_LEVELS-1:0] release_named;
  logic [NUM_LEVELS-1:0] release_unnamed;
  logic [   CHUNK_W-1:0] release_id     [NUM_LEVELS];

  assign take[0]            = 1'b0;
  assign take_id[0]         = '0;
  assign release_named[0]   = 1'b0;
  assign release_unnamed[0] = 1'b0;
  assign release_id[0]      = '0;

  for (genvar l = 1; l < NUM_LEVELS; l++) begin : g_alloc_taps
    logic fetch_double;
    assign fetch_double = `HF_DUT.g_alloc[l].u_alloc.clean_state_q ==
        `HF_DUT.g_alloc[l].u_alloc.CLEAN_FETCH && `HF_DUT.g_alloc[l].u_alloc.list_double;
    assign take[l] = `HF_DUT.g_alloc[l].u_alloc.u_wait.take_i;
    assign take_id[l] = CHUNK_W'(`HF_DUT.g_alloc[l].u_alloc.u_wait.ready_id_o);
    assign release_named[l] = `HF_DUT.g_alloc[l].u_alloc.release_chunk && !fetch_double;
    assign release_unnamed[l] = `HF_DUT.g_alloc[l].u_alloc.release_chunk && fetch_double;
    assign release_id[l] = CHUNK_W'(`HF_DUT.g_alloc[l].u_alloc.clean_id_q);
  end

  logic rule7_bad_q;
  logic order_bad_q;
  logic failed_bad_q;
  logic pop_bad_q;
  logic owner_bad_q;
  logic reach_bad_q;
  logic drain_bad_q;
  logic count_bad_q;
  logic stage_bad_q;

  // Lookup sampling cycles, and the walk of each level checked against them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q     <= 0;
      stage_bad_q <= 1'b0;
      for (int i = 0; i < LOOKUP_LATENCY; i++) sample_cycle_q[i] <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      sample_cycle_q[0] <= cycle_q;
      for (int i = 1; i < LOOKUP_LATENCY; i++) sample_cycle_q[i] <= sample_cycle_q[i-1];
      stage_bad_q <= 1'b0;
      for (int l = 0; l < NUM_LEVELS; l++) begin
        if (`HF_DUT.level_ctx[l].valid !== lookup_q[3*l] ||
            (lookup_q[3*l] && `HF_DUT.level_ctx[l].tag !== tag_q[3*l])) begin
          stage_bad_q <= 1'b1;
        end
      end
    end
  end

  // Write queue pops, completions and chunk events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      performed_q  <= '0;
      next_done_q  <= '0;
      pop_wait_q   <= '0;
      rule7_bad_q  <= 1'b0;
      order_bad_q  <= 1'b0;
      failed_bad_q <= 1'b0;
      pop_bad_q    <= 1'b0;
      owner_bad_q  <= 1'b0;
      reach_bad_q  <= 1'b0;
      drain_bad_q  <= 1'b0;
      count_bad_q  <= 1'b0;
      taken_q.delete();
      for (int r = 0; r < RANKS; r++) begin
        for (int s = 0; s < SEQS; s++) live_cycle_q[r][s] = -1000;
      end
      for (int s = 0; s < SEQS; s++) done_cycle_q[s] = -1000;
      for (int l = 0; l < NUM_LEVELS; l++) begin
        lost_q[l] = 0;
        unnamed_q[l] = 0;
        for (int c = 0; c < MAX_POOL; c++) begin
          chunk_q[l][c] = (c < pool_chunks(l)) ? CHUNK_FREE : CHUNK_LOST;
          release_cycle_q[l][c] = -1000;
          reclaim_cycle_q[l][c] = -1000;
          unlink_seq_q[l][c] = '0;
        end
      end
    end else begin
      longint now;
      now = longint'(cycle_q);
      rule7_bad_q  <= 1'b0;
      order_bad_q  <= 1'b0;
      failed_bad_q <= 1'b0;
      pop_bad_q    <= 1'b0;
      owner_bad_q  <= 1'b0;
      reach_bad_q  <= 1'b0;
      drain_bad_q  <= 1'b0;
      count_bad_q  <= 1'b0;

      for (int q = 0; q < NUM_WQ; q++) begin
        hf_wq_op_t op;
        op = `HF_DUT.wq_head[q];
        if (`HF_DUT.wq_pop[q]) begin
          performed_q[op.seq] = 1'b1;
          if (op.cls == WQ_LIVE && rank_of(op.array) < RANKS) begin
            live_cycle_q[rank_of(op.array)][op.seq] = now;
          end
        end
      end

      // Rule 7: a LIVE next-hop, group or bucket write waits 32 cycles after
      // the last LIVE write of every earlier command to an array read sooner
      for (int q = 0; q < NUM_WQ; q++) begin
        hf_wq_op_t op;
        op = `HF_DUT.wq_head[q];
        if (`HF_DUT.wq_pop[q] && op.cls == WQ_LIVE) begin
          for (int r = 0; r < rank_of(op.array); r++) begin
            for (int back = 1; back < SEQS / 2; back++) begin
              logic [SEQ_W-1:0] earlier;
              earlier = op.seq - SEQ_W'(back);
              if (now - live_cycle_q[r][earlier] < longint'(LOOKUP_LATENCY)) rule7_bad_q <= 1'b1;
            end
          end
        end
      end
      // Completions: exactly one per command, in the order taken, and a
      // failed command has performed no write
      if (`HF_DUT.cmd_valid && `HF_DUT.cmd_ready) begin
        taken_q.push_back('{tag: `HF_DUT.cmd.tag, opcode: `HF_DUT.cmd.opcode});
      end
      if (`HF_DUT.done_valid) begin
        done_cycle_q[`HF_DUT.done_seq] = now;
      end
      if (`HF_DUT.cpl_push) begin
        if (taken_q.size() == 0) begin
          order_bad_q <= 1'b1;
        end else begin
          cmd_id_t first;
          first = taken_q.pop_front();
          if (first.tag !== `HF_DUT.cpl.tag || first.opcode !== `HF_DUT.cpl.opcode ||
              !`HF_DUT.done_valid || `HF_DUT.done_seq !== next_done_q) begin
            order_bad_q <= 1'b1;
          end
        end
        next_done_q <= next_done_q + 1'b1;
        if (`HF_DUT.cpl.status != ST_OK && performed_q[`HF_DUT.done_seq]) failed_bad_q <= 1'b1;
        performed_q[`HF_DUT.done_seq] = 1'b0;
      end
      if (`HF_DUT.done_valid && !`HF_DUT.cpl_push) order_bad_q <= 1'b1;

      for (int l = 1; l < NUM_LEVELS; l++) begin
        int unsigned free_seen;

        // A pop returns a free chunk; reclaim, return and cleaning follow the
        // owner's life
        if (`HF_DUT.alloc_pop_valid[l]) begin
          if (`HF_DUT.alloc_pop_err[l]) begin
            lost_q[l]++;
          end else if (chunk_q[l][`HF_DUT.alloc_pop_id[l]] != CHUNK_FREE) begin
            pop_bad_q <= 1'b1;
          end else begin
            chunk_q[l][`HF_DUT.alloc_pop_id[l]] = CHUNK_OWNED;
          end
        end
        if (`HF_DUT.alloc_push[l]) begin
          if (chunk_q[l][`HF_DUT.alloc_push_id[l]] != CHUNK_OWNED) owner_bad_q <= 1'b1;
          chunk_q[l][`HF_DUT.alloc_push_id[l]] = CHUNK_FREE;
        end
        if (`HF_DUT.reclaim[l]) begin
          if (chunk_q[l][`HF_DUT.reclaim_id[l]] != CHUNK_OWNED) owner_bad_q <= 1'b1;
          chunk_q[l][`HF_DUT.reclaim_id[l]] = CHUNK_RECLAIM;
          unlink_seq_q[l][`HF_DUT.reclaim_id[l]] = `HF_DUT.reclaim_seq[l];
          reclaim_cycle_q[l][`HF_DUT.reclaim_id[l]] = now;
        end
        free_seen = 0;
        for (int c = 0; c < pool_chunks(l); c++) free_seen += (chunk_q[l][c] == CHUNK_FREE);
        if (`HF_DUT.alloc_init_done[l] && !pop_wait_q[l] && !`HF_DUT.alloc_pop_req[l] &&
            `HF_DUT.pool_free[l] + lost_q[l] != free_seen + unnamed_q[l]) begin
          count_bad_q <= 1'b1;
        end
        if (`HF_DUT.alloc_pop_valid[l]) pop_wait_q[l] <= 1'b0;
        else if (`HF_DUT.alloc_pop_req[l]) pop_wait_q[l] <= 1'b1;
      end

      // A chunk is handed to cleaning only after its unlinking command has
      // completed and the lookups of 32 more cycles have left
      for (int l = 1; l < NUM_LEVELS; l++) begin
          if (take[l]) begin
          int unsigned id;
          id = int'(take_id[l]);
          if (chunk_q[l][id] != CHUNK_RECLAIM ||
              now - done_cycle_q[unlink_seq_q[l][id]] < longint'(LOOKUP_LATENCY) ||
              done_cycle_q[unlink_seq_q[l][id]] < reclaim_cycle_q[l][id]) begin
            drain_bad_q <= 1'b1;
          end
          chunk_q[l][id] = CHUNK_CLEAN;
          release_cycle_q[l][id] = now;
        end
        if (release_named[l]) chunk_q[l][release_id[l]] = CHUNK_FREE;
        if (release_unnamed[l]) unnamed_q[l]++;
      end

      // A walk reaches only a chunk that is in use and was not handed to
      // cleaning after the lookup was sampled
      for (int l = 1; l < NUM_LEVELS; l++) begin
        hf_lk_ctx_t ctx;
        ctx = `HF_DUT.level_ctx[l];
        if (ctx.valid && ctx.walking) begin
          if (!(chunk_q[l][ctx.chunk] inside {CHUNK_OWNED, CHUNK_RECLAIM}) ||
              release_cycle_q[l][ctx.chunk] >= longint'(sample_cycle_q[3*l])) begin
            reach_bad_q <= 1'b1;
          end
        end
      end
    end
  end

  // One assertion for each flag. The flag's former assertion name leads its
  // message, so that a log still names the invariant that failed.
  localparam int unsigned NUM_INVARIANTS = 9;

  logic [NUM_INVARIANTS-1:0] invariant_bad;
  assign invariant_bad = {
    stage_bad_q,
    count_bad_q,
    reach_bad_q,
    drain_bad_q,
    owner_bad_q,
    pop_bad_q,
    failed_bad_q,
    order_bad_q,
    rule7_bad_q
  };

  function automatic string invariant_text(int unsigned index);
    case (index)
      0: return {"a_rule7: next-hop, group or bucket write within 32 cycles of an ",
                 "earlier command's write"};
      1: return "a_cpl_order: completion out of order, repeated or without a command";
      2: return "a_failed_quiet: failed command performed a write";
      3: return "a_pop_free: allocator returned a chunk that is not free";
      4: return "a_chunk_owner: chunk returned or reclaimed while not in use";
      5: return "a_chunk_drain: chunk handed to cleaning before its command's lookups drained";
      6: return {"a_chunk_reach: lookup reached a chunk that is free or was reclaimed ",
                 "during its flight"};
      7: return "a_pool_count: free count differs from the chunks that are free";
      8: return {"a_stage_timing: level stage holds a lookup other than the one sampled ",
                 "3 cycles per level earlier"};
      default: return "unknown invariant";
    endcase
  endfunction

  for (genvar i = 0; i < NUM_INVARIANTS; i++) begin : g_invariant
    a_invariant :
    assert property (@(posedge clk) disable iff (!rst_n) !invariant_bad[i])
    else $error("%s", invariant_text(i));
  end

  // ===========================================================================
  // Update progress
  // ===========================================================================

  // While a command is in flight, or waits at the command FIFO with room for
  // its completion, some update access of a command follows within
  // ACCESS_BOUND cycles, and some write or completion within WRITE_BOUND.
  // Both bounds come from the worst lookup pattern that the port allows, one
  // bank of each array taken in every cycle but one idle slot in 128.
  localparam int unsigned IDLE_PERIOD = MAX_BUSY_RUN + 1;
  localparam int unsigned ACCESS_BOUND = 8 * IDLE_PERIOD;
  localparam int unsigned SWEEP_ROWS = entry_words(0) / NUM_TABLES / NUM_BANKS;
  localparam int unsigned WRITE_BOUND = SWEEP_ROWS * IDLE_PERIOD + ACCESS_BOUND;

  logic        cmd_pending;
  logic        cmd_access;
  logic        cmd_write;
  int unsigned access_gap_q;
  int unsigned write_gap_q;

  assign cmd_pending = `HF_DUT.init_done &&
      ((`HF_DUT.inflight != '0) || (`HF_DUT.cmd_valid && (`HF_DUT.cpl_free != '0)));
  assign cmd_write = `HF_DUT.cpl_push || `HF_DUT.root_done || (|`HF_DUT.sched_done) ||
      (|`HF_DUT.clean_gnt);
  assign cmd_access = cmd_write || (|`HF_DUT.rd_gnt) || (|`HF_DUT.g_ent[0].u_array.sw_gnt);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_gap_q <= 0;
      write_gap_q  <= 0;
    end else begin
      access_gap_q <= (cmd_pending && !cmd_access) ? access_gap_q + 1 : 0;
      write_gap_q  <= (cmd_pending && !cmd_write) ? write_gap_q + 1 : 0;
    end
  end

  a_update_access :
  assert property (@(posedge clk) disable iff (!rst_n) access_gap_q < ACCESS_BOUND)
  else $error("command pending with no update access of a command for %0d cycles", ACCESS_BOUND);

  a_update_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_gap_q < WRITE_BOUND)
  else $error("command pending with no update write or completion for %0d cycles", WRITE_BOUND);

  // ===========================================================================
  // Longest match of a table version inside the flight window
  // ===========================================================================

  // Versions count the commands the planner has taken. A route, next-hop or
  // group change of command v is entered as version v when its completion
  // reports OK. A lookup sampled with c completions and returned with t
  // commands taken may use versions c to t, and its check waits until
  // commands 1 to t have completed.

  typedef struct {
    int unsigned version;
    bit          present;
    int unsigned value;
  } lpm_event_t;

  typedef struct {
    logic [TABLE_W-1:0] tbl;
    logic [63:0]        prefix;
    logic               bypass;
    logic               ipv6;
    logic               miss_punt;
    int unsigned        low;
    int unsigned        high;
    hf_action_e         action;
    logic [ADJ_W-1:0]   adj;
    logic [RLEN_W-1:0]  length;
    bit                 upset;
  } lpm_lookup_t;

  typedef struct {
    hf_action_e       action;
    logic [ADJ_W-1:0] adj;
    int unsigned      length;
    bit               any_adj;
  } lpm_outcome_t;

  lpm_event_t  lpm_route_q [bit [72:0]][$];
  lpm_event_t  lpm_nh_q    [int unsigned][$];
  lpm_event_t  lpm_group_q [int unsigned][$];
  hf_cmd_t     lpm_cmd_q   [$];
  lpm_lookup_t lpm_flight_q[$];
  lpm_lookup_t lpm_wait_q  [$];
  int unsigned lpm_taken_q;
  int unsigned lpm_done_q;
  bit          lpm_upset_q;
  logic        lpm_bad_q;

  function automatic logic [63:0] lpm_prefix(logic [KEY_W-1:0] key);
    logic [127:0] aligned;
    aligned = 128'(key) << (128 - KEY_W);
    return aligned[127:64];
  endfunction

  function automatic logic [63:0] lpm_mask(int unsigned length);
    return (length == 0) ? 64'd0 : ~(64'hffff_ffff_ffff_ffff >> length);
  endfunction

  function automatic bit [72:0] lpm_key(int unsigned tbl, int unsigned length,
                                        logic [63:0] prefix);
    return {2'(tbl), 7'(length), prefix & lpm_mask(length)};
  endfunction

  // Latest event of a history at or before a version
  function automatic bit lpm_at(lpm_event_t history[$], int unsigned version,
                                output int unsigned value);
    value = 0;
    for (int i = history.size() - 1; i >= 0; i--) begin
      if (history[i].version <= version) begin
        value = history[i].value;
        return history[i].present;
      end
    end
    return 0;
  endfunction

  function automatic lpm_outcome_t lpm_expect(lpm_lookup_t lookup, int unsigned version);
    lpm_outcome_t outcome;
    int unsigned  width;
    int unsigned  nh;
    int unsigned  entry;
    int unsigned  count;
    bit [72:0]    route;
    outcome = '{action: lookup.miss_punt ? ACT_PUNT : ACT_DROP, adj: '0, length: 0, any_adj: 0};
    width = lookup.ipv6 ? IPV6_DEPTH : IPV4_DEPTH;
    for (int length = int'(width); length >= 0; length--) begin
      route = lpm_key(lookup.tbl, length, lookup.prefix);
      if (lpm_route_q.exists(route) && lpm_at(lpm_route_q[route], version, nh)) begin
        entry = 0;
        if (lpm_nh_q.exists(nh)) void'(lpm_at(lpm_nh_q[nh], version, entry));
        outcome.length = length;
        case (hf_nh_type_e'(entry[19:18]))
          NH_FORWARD: begin
            outcome.action = ACT_FORWARD;
            outcome.adj    = ADJ_W'(entry[17:0]);
          end
          NH_DROP: outcome.action = ACT_DROP;
          NH_PUNT: outcome.action = ACT_PUNT;
          default: begin
            count = 0;
            if (lpm_group_q.exists(entry[11:0])) begin
              void'(lpm_at(lpm_group_q[entry[11:0]], version, count));
            end
            if (count == 0) begin
              outcome.action = ACT_ERROR;
              outcome.length = 0;
            end else begin
              outcome.action  = ACT_FORWARD;
              outcome.any_adj = 1'b1;
            end
          end
        endcase
        return outcome;
      end
    end
    return outcome;
  endfunction

  function automatic bit lpm_matches(lpm_lookup_t lookup);
    lpm_outcome_t outcome;
    if (lookup.bypass) begin
      return lookup.action == ACT_DROP && lookup.length == 0 && lookup.adj == 0;
    end
    if (lookup.upset && lookup.action == ACT_ERROR && lookup.length == 0) return 1;
    for (int unsigned version = lookup.low; version <= lookup.high; version++) begin
      outcome = lpm_expect(lookup, version);
      if (lookup.action == outcome.action && 32'(lookup.length) == outcome.length &&
          (outcome.any_adj || lookup.adj == outcome.adj)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void lpm_apply(hf_cmd_t command, int unsigned version, hf_status_e status);
    bit [72:0] route;
    if (status != ST_OK) return;
    case (hf_opcode_e'(command.opcode))
      OP_ADD, OP_MODIFY, OP_DELETE: begin
        int unsigned nh;
        route = lpm_key(command.tbl, command.length, command.prefix);
        // A modify of a prefix that only longer routes cover succeeds and
        // adds nothing
        if (command.opcode == 8'(OP_MODIFY) &&
            !(lpm_route_q.exists(route) && lpm_at(lpm_route_q[route], version, nh))) begin
          return;
        end
        lpm_route_q[route].push_back('{
            version: version,
            present: command.opcode != 8'(OP_DELETE),
            value: command.nh
        });
      end
      OP_NH_WRITE: begin
        lpm_nh_q[command.index].push_back('{version: version, present: 1, value: command.data});
      end
      OP_GROUP_WRITE: begin
        lpm_group_q[command.index].push_back('{
            version: version,
            present: 1,
            value: command.data[28:18]
        });
      end
      default: ;
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpm_route_q.delete();
      lpm_nh_q.delete();
      lpm_group_q.delete();
      lpm_cmd_q.delete();
      lpm_flight_q.delete();
      lpm_wait_q.delete();
      lpm_taken_q = 0;
      lpm_done_q  = 0;
      lpm_upset_q = 0;
      lpm_bad_q <= 1'b0;
    end else begin
      hf_lk_ctx_t entering;
      lpm_bad_q <= 1'b0;

      // Lookups entering the first level
      entering = `HF_DUT.level_ctx[0];
      if (entering.valid) begin
        lpm_lookup_t lookup;
        lookup.tbl       = entering.tbl;
        lookup.prefix    = lpm_prefix(entering.key);
        lookup.bypass    = entering.bypass;
        lookup.ipv6      = entering.ipv6;
        lookup.miss_punt = entering.miss_punt;
        lookup.low       = lpm_done_q;
        lpm_flight_q.push_back(lookup);
      end

      // Commands and their completions
      if (`HF_DUT.cmd_valid && `HF_DUT.cmd_ready) begin
        lpm_cmd_q.push_back(`HF_DUT.cmd);
        lpm_taken_q++;
      end
      if (`HF_DUT.cpl_push && lpm_cmd_q.size() != 0) begin
        lpm_done_q++;
        lpm_apply(lpm_cmd_q.pop_front(), lpm_done_q, `HF_DUT.cpl.status);
      end
      if (`HF_DUT.err_double_inc) lpm_upset_q = 1;

      // Results, checked once every command of their window has completed
      if (dif.result_valid && lpm_flight_q.size() != 0) begin
        lpm_lookup_t lookup;
        lookup        = lpm_flight_q.pop_front();
        lookup.high   = lpm_taken_q;
        lookup.action = hf_action_e'(dif.result_action);
        lookup.adj    = dif.result_adj;
        lookup.length = dif.result_length;
        lookup.upset  = lpm_upset_q;
        lpm_wait_q.push_back(lookup);
      end
      while (lpm_wait_q.size() != 0 && lpm_wait_q[0].high <= lpm_done_q) begin
        if (!lpm_matches(lpm_wait_q[0])) lpm_bad_q <= 1'b1;
        void'(lpm_wait_q.pop_front());
      end
    end
  end

  a_longest_match :
  assert property (@(posedge clk) disable iff (!rst_n) !lpm_bad_q)
  else $error("lookup result is the longest match of no table version inside its flight");

`undef HF_DUT

endmodule
