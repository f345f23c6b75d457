// =============================================================================
// hf_chunk_alloc_formal.sv : chunk allocator against per-chunk ownership
// =============================================================================

`include "hf_assert.svh"

module hf_chunk_alloc_formal
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Planner side
    input logic               pop_req_i,
    input logic               push_i,
    input logic [CHUNK_W-1:0] push_id_i,
    input logic               meta_rd_req_i,
    input logic [CHUNK_W-1:0] meta_rd_id_i,
    input logic               meta_wr_i,
    input logic [CHUNK_W-1:0] meta_wr_id_i,
    input logic               meta_wr_dirty_i,
    input logic               reclaim_i,
    input logic [CHUNK_W-1:0] reclaim_id_i,
    input logic [  SEQ_W-1:0] reclaim_seq_i,
    input logic               done_valid_i,

    // Array side
    input logic         clean_ent_gnt_i,
    input logic         clean_hdr_gnt_i,
    input hf_bank_acc_t scrub_ent_i,
    input hf_bank_acc_t scrub_hdr_i,

    output logic               init_done_o,
    output logic               pop_valid_o,
    output logic [CHUNK_W-1:0] pop_id_o,
    output logic [       15:0] free_count_o,
    output logic               clean_ent_req_o,
    output logic               clean_hdr_req_o
);

  localparam int unsigned LEVEL = 1;
  localparam int unsigned POOL = pool_chunks(LEVEL);
  localparam int unsigned ID_W = $clog2(POOL);
  localparam int unsigned CNT_W = ID_W + 1;
  localparam int unsigned WINDOW = 4;
  localparam int unsigned AGE_W = 6;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] DRAIN = AGE_W'(LOOKUP_LATENCY);

  // Codes of the allocator's own list port states
  localparam logic [2:0] LIST_NONE = 3'd0;
  localparam logic [2:0] LIST_POP = 3'd3;

  typedef enum logic [1:0] {
    CHUNK_FREE,
    CHUNK_OWNED,
    CHUNK_HELD
  } chunk_state_e;

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic             pop_err;
  logic      [15:0] reclaiming;
  logic             meta_rd_valid;
  hf_meta_t         meta_rd_data;
  logic             meta_rd_double;
  hf_meta_t         meta_wr_data;
  hf_bank_acc_t     clean_ent;
  hf_bank_acc_t     clean_hdr;
  hf_err_rpt_t      err_list;
  hf_err_rpt_t      err_meta;
  logic [SEQ_W-1:0] next_done_q;
  logic             scrub_ent_free;
  logic             scrub_hdr_free;

  // The planner marks its chunks allocated and may mark the word dirty
  always_comb begin
    meta_wr_data            = '0;
    meta_wr_data.allocated  = 1'b1;
    meta_wr_data.dirty_mask = CHUNK_WORDS'(meta_wr_dirty_i);
  end

  hf_chunk_alloc #(
      .LEVEL(LEVEL)
  ) u_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pop_req_i       (pop_req_i),
      .pop_valid_o     (pop_valid_o),
      .pop_id_o        (pop_id_o),
      .pop_err_o       (pop_err),
      .push_i          (push_i),
      .push_id_i       (push_id_i),
      .free_count_o    (free_count_o),
      .reclaiming_o    (reclaiming),
      .retired_o       (),
      .idle_o          (),
      .meta_rd_req_i   (meta_rd_req_i),
      .meta_rd_id_i    (meta_rd_id_i),
      .meta_rd_valid_o (meta_rd_valid),
      .meta_rd_data_o  (meta_rd_data),
      .meta_rd_double_o(meta_rd_double),
      .meta_wr_i       (meta_wr_i),
      .meta_wr_id_i    (meta_wr_id_i),
      .meta_wr_data_i  (meta_wr_data),
      .reclaim_i       (reclaim_i),
      .reclaim_id_i    (reclaim_id_i),
      .reclaim_seq_i   (reclaim_seq_i),
      .done_valid_i    (done_valid_i),
      .done_seq_i      (next_done_q),
      .drained_i       (1'b0),
      .clean_ent_o     (clean_ent),
      .clean_ent_gnt_i (clean_ent_gnt_i),
      .clean_hdr_o     (clean_hdr),
      .clean_hdr_gnt_i (clean_hdr_gnt_i),
      .scrub_ent_i     (scrub_ent_i),
      .scrub_ent_free_o(scrub_ent_free),
      .scrub_hdr_i     (scrub_hdr_i),
      .scrub_hdr_free_o(scrub_hdr_free),
      .init_done_o     (init_done_o),
      .err_list_o      (err_list),
      .err_meta_o      (err_meta)
  );

  assign clean_ent_req_o = clean_ent.req;
  assign clean_hdr_req_o = clean_hdr.req;

  // ===========================================================================
  // Chunk ownership
  // ===========================================================================

  chunk_state_e [POOL-1:0]            state_q;
  logic         [POOL-1:0]            done_seen_q;
  logic         [POOL-1:0][AGE_W-1:0] age_q;
  logic         [SEQ_W-1:0]           seq_q          [POOL];
  logic         [POOL-1:0]            drained;
  logic         [POOL-1:0]            written_q;
  logic         [POOL-1:0]            reused_q;
  logic                               pop_pending_q;
  logic         [2:0]                 done_count_q;
  logic                               reclaim_done;
  logic                               reclaim_window;
  logic                               released;
  logic         [ID_W-1:0]            released_id;
  logic                               pop_in_flight;
  logic         [CNT_W-1:0]           free_chunks;
  logic         [CNT_W-1:0]           held_chunks;
  logic         [CNT_W-1:0]           used_chunks;

  // A chunk leaves the drain region for the free list with its cleaning
  // record write
  assign released    = u_alloc.release_chunk;
  assign released_id = u_alloc.clean_id_q;

  // Popped from the list and not yet answered
  // Popped from the list and not yet owned: states POP_LIST to POP_META and
  // the answer cycle
  assign pop_in_flight = (3'(u_alloc.pop_state_q) >= 3'd2) || pop_valid_o;

  assign reclaim_done = (SEQ_W'(next_done_q - 1'b1 - reclaim_seq_i) < SEQ_W'(done_count_q)) ||
      (done_valid_i && (reclaim_seq_i == next_done_q));
  assign reclaim_window = (SEQ_W'(reclaim_seq_i - next_done_q) < SEQ_W'(WINDOW)) ||
      (SEQ_W'(next_done_q - 1'b1 - reclaim_seq_i) < SEQ_W'(done_count_q));

  always_comb begin
    free_chunks = '0;
    held_chunks = '0;
    used_chunks = '0;
    for (int c = 0; c < POOL; c++) begin
      drained[c]  = (state_q[c] == CHUNK_HELD) && done_seen_q[c] && (age_q[c] >= DRAIN);
      free_chunks = free_chunks + CNT_W'(state_q[c] == CHUNK_FREE);
      held_chunks = held_chunks + CNT_W'(state_q[c] == CHUNK_HELD);
      used_chunks = used_chunks + CNT_W'(state_q[c] != CHUNK_FREE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_done_q   <= '0;
      done_count_q  <= '0;
      pop_pending_q <= 1'b0;
      state_q       <= {POOL{CHUNK_FREE}};
      done_seen_q   <= '0;
      age_q         <= '0;
      written_q     <= '0;
      reused_q      <= '0;
      for (int c = 0; c < POOL; c++) begin
        seq_q[c] <= '0;
      end
    end else begin
      if (done_valid_i) begin
        next_done_q <= next_done_q + 1'b1;
        if (done_count_q != 3'(WINDOW)) begin
          done_count_q <= done_count_q + 1'b1;
        end
      end

      for (int c = 0; c < POOL; c++) begin
        if ((state_q[c] == CHUNK_HELD) && !done_seen_q[c] && done_valid_i &&
            (seq_q[c] == next_done_q)) begin
          done_seen_q[c] <= 1'b1;
          age_q[c]       <= AGE_W'(1);
        end else if (done_seen_q[c] && (age_q[c] != AGE_MAX)) begin
          age_q[c] <= age_q[c] + 1'b1;
        end
      end

      if (pop_req_i) begin
        pop_pending_q <= 1'b1;
      end
      if (pop_valid_o) begin
        pop_pending_q              <= 1'b0;
        state_q[ID_W'(pop_id_o)]   <= CHUNK_OWNED;
        written_q[ID_W'(pop_id_o)] <= 1'b0;
      end
      if (meta_wr_i) begin
        written_q[ID_W'(meta_wr_id_i)] <= 1'b1;
      end
      if (push_i) begin
        state_q[ID_W'(push_id_i)] <= CHUNK_FREE;
      end
      if (reclaim_i) begin
        state_q[ID_W'(reclaim_id_i)]     <= CHUNK_HELD;
        done_seen_q[ID_W'(reclaim_id_i)] <= reclaim_done;
        age_q[ID_W'(reclaim_id_i)]       <= AGE_W'(reclaim_done);
        seq_q[ID_W'(reclaim_id_i)]       <= reclaim_seq_i;
      end
      if (released) begin
        state_q[released_id]     <= CHUNK_FREE;
        reused_q[released_id]    <= 1'b1;
        done_seen_q[released_id] <= 1'b0;
        age_q[released_id]       <= '0;
      end
    end
  end

  // ===========================================================================
  // Scrub read-modify-writes
  // ===========================================================================

  // The scheduler samples the free bit two cycles after the scrub appears
  // and writes the word back while the scrub is still shown. A chunk found
  // free must stay free, neither popped nor under its pop check, until then.
  localparam int unsigned SCRUBS = 2;
  localparam int unsigned SCRUB_ENT = 0;
  localparam int unsigned SCRUB_HDR = 1;
  localparam logic [1:0] SAMPLE_AGE = 2'd2;

  hf_bank_acc_t [SCRUBS-1:0]           scrub;
  logic         [SCRUBS-1:0]           scrub_free;
  logic         [SCRUBS-1:0][ID_W-1:0] scrub_id;
  logic         [SCRUBS-1:0]           scrub_in_pool;
  logic         [SCRUBS-1:0]           scrub_sample;
  hf_bank_acc_t [SCRUBS-1:0]           scrub_q;
  logic         [SCRUBS-1:0][     1:0] scrub_age_q;
  logic         [SCRUBS-1:0]           scrub_found_q;
  logic         [  POOL-1:0]           chunk_free;

  assign scrub      = {scrub_hdr_i, scrub_ent_i};
  assign scrub_free = {scrub_hdr_free, scrub_ent_free};

  always_comb begin
    scrub_in_pool[SCRUB_ENT] = (32'(word_chunk(scrub_ent_i.bank, scrub_ent_i.row)) < POOL);
    scrub_in_pool[SCRUB_HDR] = (32'({scrub_hdr_i.row, scrub_hdr_i.bank}) < POOL);
    scrub_id[SCRUB_ENT]      = ID_W'(word_chunk(scrub_ent_i.bank, scrub_ent_i.row));
    scrub_id[SCRUB_HDR]      = ID_W'({scrub_hdr_i.row, scrub_hdr_i.bank});
    for (int k = 0; k < SCRUBS; k++) begin
      scrub_sample[k] = scrub[k].req && scrub_q[k].req && (scrub_age_q[k] == SAMPLE_AGE - 1'b1);
    end
  end

  // In the free list and not under a pop's metadata check or answer
  always_comb begin
    for (int c = 0; c < POOL; c++) begin
      chunk_free[c] = (state_q[c] == CHUNK_FREE) &&
          !((3'(u_alloc.pop_state_q) == 3'd4) && (u_alloc.pop_id_q == ID_W'(c))) &&
          !(pop_valid_o && (pop_id_o == CHUNK_W'(c)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_q       <= '0;
      scrub_age_q   <= '0;
      scrub_found_q <= '0;
    end else begin
      scrub_q <= scrub;
      for (int k = 0; k < SCRUBS; k++) begin
        if (!scrub[k].req) begin
          scrub_age_q[k]   <= '0;
          scrub_found_q[k] <= 1'b0;
        end else begin
          if (scrub_q[k].req && (scrub_age_q[k] != '1)) begin
            scrub_age_q[k] <= scrub_age_q[k] + 1'b1;
          end
          if (scrub_sample[k]) begin
            scrub_found_q[k] <= scrub_free[k];
          end
        end
      end
    end
  end

  // A scrub is shown for at least three cycles with one word, stays on that
  // word while shown, and the next one appears only after a cycle without
  logic scrub_env_ok;

  always_comb begin
    scrub_env_ok = 1'b1;
    for (int k = 0; k < SCRUBS; k++) begin
      scrub_env_ok &= !scrub[k].req || (init_done_o && scrub_in_pool[k]);
      scrub_env_ok &= !(scrub_q[k].req && (scrub_age_q[k] < SAMPLE_AGE)) ||
          (scrub[k].req && (scrub[k] == scrub_q[k]));
      scrub_env_ok &= !(scrub_q[k].req && scrub[k].req) || (scrub[k] == scrub_q[k]);
    end
  end

  // The answer sampled as free names a free chunk, and the chunk stays free
  // until the scrub ends
  logic scrub_ok;

  always_comb begin
    scrub_ok = 1'b1;
    for (int k = 0; k < SCRUBS; k++) begin
      scrub_ok &= !(scrub_sample[k] && scrub_free[k]) || chunk_free[scrub_id[k]];
      scrub_ok &= !(scrub[k].req && scrub_found_q[k]) || chunk_free[scrub_id[k]];
    end
  end

  // ===========================================================================
  // Environment rules
  // ===========================================================================

  // The planner asks for one chunk at a time and only when one is free,
  // returns or reclaims only chunks it owns, and writes records of its own
  // chunks. A chunk whose record was written is reclaimed, never returned,
  // because only cleaning marks its record free again. Grants answer
  // requests.
  logic env_ok;

  assign env_ok = (!pop_req_i || (init_done_o && !pop_pending_q &&
                                  ((free_count_o != '0) || push_i))) &&
      (!push_i || ((push_id_i < CHUNK_W'(POOL)) && (state_q[ID_W'(push_id_i)] == CHUNK_OWNED) &&
                   !written_q[ID_W'(push_id_i)] && !meta_wr_i)) &&
      (!reclaim_i || ((reclaim_id_i < CHUNK_W'(POOL)) &&
                      (state_q[ID_W'(reclaim_id_i)] == CHUNK_OWNED) && reclaim_window)) &&
      !(push_i && reclaim_i && (push_id_i == reclaim_id_i)) &&
      (!meta_rd_req_i || (init_done_o && (meta_rd_id_i < CHUNK_W'(POOL)))) &&
      (!meta_wr_i || (init_done_o && (meta_wr_id_i < CHUNK_W'(POOL)) &&
                      (state_q[ID_W'(meta_wr_id_i)] == CHUNK_OWNED) &&
                      !(reclaim_i && (reclaim_id_i == meta_wr_id_i)) &&
                      !(push_i && (push_id_i == meta_wr_id_i)))) &&
      (!clean_ent_gnt_i || clean_ent.req) && (!clean_hdr_gnt_i || clean_hdr.req) && scrub_env_ok;

  // ===========================================================================
  // Proof properties
  // ===========================================================================

  logic pool_ok;
  logic count_ok;
  logic bounds_ok;
  logic counters_ok;
  logic [CNT_W-1:0] owned_chunks;
  logic [CNT_W:0]   waiting_chunks;

  always_comb begin
    owned_chunks = '0;
    for (int c = 0; c < POOL; c++) begin
      owned_chunks = owned_chunks + CNT_W'(state_q[c] == CHUNK_OWNED);
    end
    waiting_chunks = (CNT_W + 1)'($countones(u_alloc.u_wait.valid_q));
  end

  // Counter ranges, the list never overflows or underflows
  assign bounds_ok = (u_alloc.reclaiming_q <= u_alloc.allocated_q) &&
      (u_alloc.ready_count_q <= u_alloc.reclaiming_q) &&
      (32'(u_alloc.free_count_q) + 32'(u_alloc.ready_count_q) <= POOL) &&
      ((3'(u_alloc.list_op) != LIST_POP) || (u_alloc.free_count_q != '0));

  // Counters against the drain wait, the cleaner, the pop and the owners
  assign counters_ok = (u_alloc.init_done_q == !u_alloc.init_busy_q) &&
      (!u_alloc.init_busy_q || ((u_alloc.free_count_q == '0) && (u_alloc.allocated_q == '0) &&
                                (u_alloc.reclaiming_q == '0) && (u_alloc.ready_count_q == '0) &&
                                (u_alloc.u_wait.valid_q == '0) &&
                                (3'(u_alloc.pop_state_q) == '0) &&
                                (3'(u_alloc.clean_state_q) == '0) &&
                                (3'(u_alloc.list_rd_op_q) == LIST_NONE))) &&
      ((CNT_W + 1)'(u_alloc.reclaiming_q) == waiting_chunks + (CNT_W + 1)'(u_alloc.ready_count_q)) &&
      ((u_alloc.u_wait.ready_q & ~u_alloc.u_wait.valid_q) == '0) &&
      (u_alloc.ready_any_q == (u_alloc.ready_count_q != '0)) &&
      ((3'(u_alloc.clean_state_q) == '0) || (u_alloc.ready_count_q != '0)) &&
      (pop_pending_q == ((3'(u_alloc.pop_state_q) != '0) || pop_valid_o)) &&
      (32'(owned_chunks) + 32'(pop_in_flight) + 32'(u_alloc.reclaiming_q) <=
       32'(u_alloc.allocated_q));

  assign pool_ok = (32'(u_alloc.free_count_q) + 32'(u_alloc.allocated_q) == POOL);
  assign count_ok = (u_alloc.free_count_q == free_chunks - CNT_W'(pop_in_flight)) &&
      (u_alloc.reclaiming_q == held_chunks) &&
      (u_alloc.allocated_q == used_chunks + CNT_W'(pop_in_flight));

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (env_ok);
`ifdef HF_ALLOC_SCRUB
    // The list RAM is cut, so its words are given the properties that the
    // pool proof shows for the real one: the head names a free chunk and the
    // cleaning fetch a reclaimed one. A word with an uncorrectable error is
    // left out, because its pop names no real chunk and the ownership model
    // above would count it as owned.
    assume (!u_alloc.list_double);
    if (3'(u_alloc.pop_state_q) == 3'd2) begin
      assume (state_q[u_alloc.list_rid] == CHUNK_FREE);
    end
    if (3'(u_alloc.clean_state_q) == 3'd1) begin
      assume (state_q[u_alloc.list_rid] == CHUNK_HELD);
    end
`endif
  end

  always_comb begin
    if (rst_ni) begin
      p_pool : assert (!init_done_o || pool_ok);
      p_bounds : assert (bounds_ok);
      p_counters : assert (counters_ok);
`ifndef HF_FORMAL_CUT_RAM
      p_pop_free : assert (!pop_valid_o || (state_q[ID_W'(pop_id_o)] == CHUNK_FREE));
      p_pop_no_error : assert (!pop_valid_o || !pop_err);
      p_release_drained : assert (!released || drained[released_id]);
      p_count : assert (!init_done_o || count_ok);
      p_scrub_free : assert (scrub_ok);
`elsif HF_ALLOC_SCRUB
      p_scrub_free : assert (scrub_ok);
`endif
      c_empty : cover (init_done_o && (free_count_o == '0));
      c_all_held : cover (init_done_o && (u_alloc.reclaiming_q == 3'(POOL)));
      c_scrub_free : cover (scrub_sample[SCRUB_ENT] && scrub_free[SCRUB_ENT] &&
                            scrub_sample[SCRUB_HDR] && scrub_free[SCRUB_HDR]);
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_env : assume property (@(posedge clk_i) disable iff (!rst_ni) env_ok);

  `HF_ASSERT(s_pop_free, pop_valid_o |-> (state_q[ID_W'(pop_id_o)] == CHUNK_FREE))
  `HF_ASSERT(s_pop_no_error, pop_valid_o |-> !pop_err)
  `HF_ASSERT(s_release_drained, released |-> drained[released_id])
  `HF_ASSERT(s_pool, init_done_o |-> pool_ok)
  `HF_ASSERT(s_bounds, bounds_ok)
  `HF_ASSERT(s_counters, counters_ok)
  `HF_ASSERT(s_count, init_done_o |-> count_ok)
  `HF_ASSERT(s_scrub_free, scrub_ok)

  c_release : cover property (@(posedge clk_i) disable iff (!rst_ni) released);
  c_reuse : cover property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_o && reused_q[ID_W'(pop_id_o)]);
  c_empty : cover property (@(posedge clk_i) disable iff (!rst_ni)
      init_done_o && (free_count_o == '0));
  c_scrub_free : cover property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_sample[SCRUB_ENT] && scrub_free[SCRUB_ENT]);
  c_scrub_fenced : cover property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_found_q[SCRUB_ENT] && scrub_ent_i.req && (3'(u_alloc.pop_state_q) == 3'd3) &&
      (u_alloc.pop_id_q == scrub_id[SCRUB_ENT]));
`endif

endmodule
