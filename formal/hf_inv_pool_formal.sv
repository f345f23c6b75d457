// =============================================================================
// hf_inv_pool_formal.sv : chunk ownership and pool count, unbounded
// =============================================================================

`include "hf_assert.svh"

module hf_inv_pool_formal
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
    input logic clean_ent_gnt_i,
    input logic clean_hdr_gnt_i,

    output logic               init_done_o,
    output logic               pop_valid_o,
    output logic [CHUNK_W-1:0] pop_id_o,
    output logic [       15:0] free_count_o
);

  localparam int unsigned LEVEL = 1;
  localparam int unsigned POOL = pool_chunks(LEVEL);
  localparam int unsigned ID_W = $clog2(POOL);
  localparam int unsigned CNT_W = ID_W + 1;
  localparam int unsigned WINDOW = 4;
  localparam int unsigned AGE_W = 6;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned WBUF_SLOTS = 4;
  localparam int unsigned META_W = $bits(hf_meta_t);
  localparam int unsigned META_CODE_W = META_W + secded_check_w(META_W);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] DRAIN = AGE_W'(LOOKUP_LATENCY);

  // Codes of the allocator's own states
  localparam logic [2:0] POP_IDLE = 3'd0;
  localparam logic [2:0] POP_LIST = 3'd2;
  localparam logic [2:0] POP_CHECK = 3'd3;
  localparam logic [2:0] POP_META = 3'd4;
  localparam logic [2:0] CLEAN_IDLE = 3'd0;
  localparam logic [2:0] CLEAN_FETCH = 3'd1;
  localparam logic [2:0] CLEAN_META_WAIT = 3'd3;
  localparam logic [2:0] LIST_POP = 3'd3;
  localparam logic [2:0] LIST_FETCH = 3'd5;

  // A reclaimed chunk waits for its drain, then sits in the reclaim region
  // of the list until cleaning releases it
  typedef enum logic [1:0] {
    CHUNK_FREE,
    CHUNK_OWNED,
    CHUNK_WAIT,
    CHUNK_CLEAN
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
      .scrub_ent_i     ('0),
      .scrub_ent_free_o(),
      .scrub_hdr_i     ('0),
      .scrub_hdr_free_o(),
      .init_done_o     (init_done_o),
      .err_list_o      (err_list),
      .err_meta_o      (err_meta)
  );

  // ===========================================================================
  // Taps inside the allocator
  // ===========================================================================

  logic [2:0]      pop_state;
  logic [2:0]      clean_state;
  logic [2:0]      list_op;
  logic [ID_W-1:0] head;
  logic [ID_W-1:0] tail;
  logic [ID_W-1:0] rtail;
  logic [CNT_W-1:0] free_count;
  logic [CNT_W-1:0] ready_count;
  logic            take;
  logic [ID_W-1:0] take_id;
  logic            released;
  logic [ID_W-1:0] released_id;

  assign pop_state   = 3'(u_alloc.pop_state_q);
  assign clean_state = 3'(u_alloc.clean_state_q);
  assign list_op     = 3'(u_alloc.list_op);
  assign head        = u_alloc.head_q;
  assign tail        = u_alloc.tail_q;
  assign rtail       = u_alloc.rtail_q;
  assign free_count  = u_alloc.free_count_q;
  assign ready_count = u_alloc.ready_count_q;
  assign take        = u_alloc.u_wait.take_i;
  assign take_id     = u_alloc.u_wait.ready_id_o;
  assign released    = u_alloc.release_chunk;
  assign released_id = u_alloc.clean_id_q;

  // List and record words as stored, and the read registers, decoded
  logic [POOL-1:0][ID_W-1:0] list_id;
  logic [POOL-1:0]           list_clean;
  hf_meta_t                  meta_word     [POOL];
  logic [POOL-1:0]           meta_clean;
  logic [ID_W-1:0]           list_read_id;
  logic                      list_read_clean;
  hf_meta_t                  meta_read;
  logic                      meta_read_clean;

  for (genvar i = 0; i < POOL; i++) begin : g_word
    logic [SYND_W-1:0] list_syndrome;
    logic              list_single;
    logic              list_double;
    logic [SYND_W-1:0] meta_syndrome;
    logic              meta_single;
    logic              meta_double;

    hf_secded_dec #(
        .DATA_W(ID_W)
    ) u_list_dec (
        .code_i    (u_alloc.u_list_ram.u_tiles.g_flops.mem_q[i]),
        .data_o    (list_id[i]),
        .syndrome_o(list_syndrome),
        .single_o  (list_single),
        .double_o  (list_double)
    );

    hf_secded_dec #(
        .DATA_W(META_W)
    ) u_meta_dec (
        .code_i    (u_alloc.u_meta.u_meta_ram.u_tiles.g_flops.mem_q[i]),
        .data_o    (meta_word[i]),
        .syndrome_o(meta_syndrome),
        .single_o  (meta_single),
        .double_o  (meta_double)
    );

    assign list_clean[i] = !list_single && !list_double;
    assign meta_clean[i] = !meta_single && !meta_double;
  end

  // The metadata port register holds an encoded word, which must be a
  // codeword, because the RAM takes it as it is
  logic [META_CODE_W-1:0] port_code_check;

  hf_secded_enc #(
      .DATA_W(META_W)
  ) u_port_enc (
      .data_i(u_alloc.u_meta.port_code_q[META_W-1:0]),
      .code_o(port_code_check)
  );

  assign list_read_id    = u_alloc.list_rid;
  assign list_read_clean = !u_alloc.list_single && !u_alloc.list_double;
  assign meta_read       = u_alloc.meta_rdata;
  assign meta_read_clean = !u_alloc.u_meta.meta_single && !u_alloc.u_meta.meta_double;

  // ===========================================================================
  // Chunk owners
  // ===========================================================================

  chunk_state_e [POOL-1:0]            state_q;
  logic         [POOL-1:0]            done_seen_q;
  logic         [POOL-1:0][AGE_W-1:0] age_q;
  logic         [SEQ_W-1:0]           seq_q          [POOL];
  logic         [POOL-1:0]            drained;
  logic         [POOL-1:0]            written_q;
  logic                               pop_pending_q;
  logic         [2:0]                 done_count_q;
  logic                               reclaim_done;
  logic                               reclaim_window;
  logic                               pop_in_flight;
  logic         [ID_W-1:0]            flight_id;
  logic         [CNT_W-1:0]           free_chunks;
  logic         [CNT_W-1:0]           reclaimed_chunks;
  logic         [CNT_W-1:0]           used_chunks;
  logic         [CNT_W-1:0]           cleaning_chunks;

  // Popped from the list and not yet owned, and the chunk it names
  assign pop_in_flight = (pop_state >= POP_LIST) || pop_valid_o;
  assign flight_id = (pop_state == POP_LIST) ? list_read_id : ID_W'(u_alloc.pop_id_q);

  assign reclaim_done = (SEQ_W'(next_done_q - 1'b1 - reclaim_seq_i) < SEQ_W'(done_count_q)) ||
      (done_valid_i && (reclaim_seq_i == next_done_q));
  assign reclaim_window = (SEQ_W'(reclaim_seq_i - next_done_q) < SEQ_W'(WINDOW)) ||
      (SEQ_W'(next_done_q - 1'b1 - reclaim_seq_i) < SEQ_W'(done_count_q));

  always_comb begin
    free_chunks      = '0;
    reclaimed_chunks = '0;
    used_chunks      = '0;
    cleaning_chunks  = '0;
    for (int c = 0; c < POOL; c++) begin
      drained[c] = (state_q[c] == CHUNK_WAIT) && done_seen_q[c] && (age_q[c] >= DRAIN);
      free_chunks = free_chunks + CNT_W'(state_q[c] == CHUNK_FREE);
      reclaimed_chunks = reclaimed_chunks + CNT_W'(state_q[c] inside {CHUNK_WAIT, CHUNK_CLEAN});
      used_chunks = used_chunks + CNT_W'(state_q[c] != CHUNK_FREE);
      cleaning_chunks = cleaning_chunks + CNT_W'(state_q[c] == CHUNK_CLEAN);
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
        if ((state_q[c] == CHUNK_WAIT) && !done_seen_q[c] && done_valid_i &&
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
        pop_pending_q            <= 1'b0;
        state_q[ID_W'(pop_id_o)] <= CHUNK_OWNED;
      end
      if (meta_wr_i) begin
        written_q[ID_W'(meta_wr_id_i)] <= 1'b1;
      end
      if (push_i) begin
        state_q[ID_W'(push_id_i)] <= CHUNK_FREE;
      end
      if (reclaim_i) begin
        state_q[ID_W'(reclaim_id_i)]     <= CHUNK_WAIT;
        done_seen_q[ID_W'(reclaim_id_i)] <= reclaim_done;
        age_q[ID_W'(reclaim_id_i)]       <= AGE_W'(reclaim_done);
        seq_q[ID_W'(reclaim_id_i)]       <= reclaim_seq_i;
      end
      if (take) begin
        state_q[take_id] <= CHUNK_CLEAN;
      end
      if (released) begin
        state_q[released_id]     <= CHUNK_FREE;
        written_q[released_id]   <= 1'b0;
        done_seen_q[released_id] <= 1'b0;
        age_q[released_id]       <= '0;
      end
    end
  end

  // ===========================================================================
  // Environment rules
  // ===========================================================================

  // As in the allocator's own harness: one pop at a time and only while a
  // chunk is free, returns, reclaims and record writes only of owned chunks,
  // a written chunk is reclaimed and never returned, grants answer requests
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
      (!clean_ent_gnt_i || clean_ent.req) && (!clean_hdr_gnt_i || clean_hdr.req);

  // ===========================================================================
  // Block properties
  // ===========================================================================

  logic pop_ok;
  logic owner_ok;
  logic count_ok;

  assign pop_ok = !pop_valid_o || ((state_q[ID_W'(pop_id_o)] == CHUNK_FREE) && !pop_err);
  assign owner_ok = (!take || drained[take_id]) &&
      (!released || (state_q[released_id] == CHUNK_CLEAN));
  assign count_ok = !init_done_o ||
      ((32'(free_count) + 32'(u_alloc.allocated_q) == POOL) &&
       (free_count == free_chunks - CNT_W'(pop_in_flight)) &&
       (u_alloc.reclaiming_q == reclaimed_chunks) &&
       (u_alloc.allocated_q == used_chunks + CNT_W'(pop_in_flight)));

  // ===========================================================================
  // Lemmas that close the induction
  // ===========================================================================

  // Free list: slots [head, tail) name the free chunks and [tail, rtail) the
  // drained ones in cleaning order. Every stored word is a valid code.
  logic [POOL-1:0] in_free;
  logic [POOL-1:0] in_ready;
  logic            list_ok;

  always_comb begin
    for (int i = 0; i < POOL; i++) begin
      in_free[i]  = (CNT_W'(ID_W'(i - 32'(head))) < free_count);
      in_ready[i] = (CNT_W'(ID_W'(i - 32'(tail))) < ready_count);
    end
    list_ok = !init_done_o ||
        ((tail == ID_W'(head + free_count)) && (rtail == ID_W'(tail + ready_count)) &&
         (&list_clean));
    for (int i = 0; i < POOL; i++) begin
      if (in_free[i] && init_done_o) begin
        list_ok &= (state_q[list_id[i]] == CHUNK_FREE) &&
            !(pop_in_flight && (flight_id == list_id[i]));
      end
      if (in_ready[i] && init_done_o) begin
        list_ok &= (state_q[list_id[i]] == CHUNK_CLEAN);
      end
      for (int j = 0; j < POOL; j++) begin
        if ((i != j) && init_done_o && ((in_free[i] && in_free[j]) || (in_ready[i] && in_ready[j]))) begin
          list_ok &= (list_id[i] != list_id[j]);
        end
      end
    end
  end

  // Pop and cleaning in flight
  logic flight_ok;

  assign flight_ok = !(pop_state == POP_LIST && clean_state == CLEAN_FETCH) &&
      ((pop_state != POP_LIST) || (list_read_clean && (u_alloc.list_rd_op_q == LIST_POP))) &&
      (!pop_in_flight || (state_q[flight_id] == CHUNK_FREE)) &&
      ((pop_state != POP_META) || (meta_read_clean && !meta_read.allocated)) &&
      ((clean_state != CLEAN_FETCH) ||
       (list_read_clean && (ready_count != '0) && (list_read_id == list_id[tail]) &&
        (u_alloc.list_rd_op_q == LIST_FETCH))) &&
      ((clean_state <= CLEAN_FETCH) ||
       ((ready_count != '0) && (released_id == list_id[tail])));

  // Records: a chunk that is free, or owned and never written, reads as free
  // from the RAM and has no write waiting. Writes wait only for written
  // chunks, and none is left once cleaning has read the record.
  logic meta_ok;

  always_comb begin
    meta_ok = (!init_done_o || (&meta_clean)) &&
        (u_alloc.u_meta.port_code_q == port_code_check) &&
        (u_alloc.u_meta.port_valid_q || (u_alloc.u_meta.port_code_q == u_alloc.u_meta.free_code));
    for (int c = 0; c < POOL; c++) begin
      logic pending;
      pending = u_alloc.u_meta.stage_q && (u_alloc.u_meta.stage_id_q == ID_W'(c));
      pending |= u_alloc.u_meta.port_valid_q && (u_alloc.u_meta.port_id_q == ID_W'(c));
      for (int i = 0; i < WBUF_SLOTS; i++) begin
        pending |= u_alloc.u_meta.wbuf_valid_q[i] && (u_alloc.u_meta.wbuf_id_q[i] == ID_W'(c));
      end
      if (init_done_o && ((state_q[c] == CHUNK_FREE) ||
                          ((state_q[c] == CHUNK_OWNED) && !written_q[c]))) begin
        meta_ok &= !pending && !meta_word[c].allocated;
      end
      if (pending) begin
        meta_ok &= written_q[c] && (state_q[c] != CHUNK_FREE);
      end
      if (init_done_o && (clean_state >= CLEAN_META_WAIT) && (released_id == ID_W'(c))) begin
        meta_ok &= !pending;
      end
      if (!written_q[c]) begin
        meta_ok &= !pending;
      end
    end
  end

  // Drain wait slots hold exactly the waiting chunks with their drain state
  logic [POOL-1:0][3:0] slot_count;
  logic [SLOTS-1:0]     slot_ok;
  logic                 wait_ok;

  always_comb begin
    for (int c = 0; c < POOL; c++) begin
      slot_count[c] = '0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_count[c] += 4'(u_alloc.u_wait.valid_q[i] && (u_alloc.u_wait.id_q[i] == ID_W'(c)));
      end
    end
    for (int i = 0; i < SLOTS; i++) begin
      logic [ID_W-1:0] id;
      logic [AGE_W-1:0] age;
      id = u_alloc.u_wait.id_q[i];
      age = age_q[id];
      slot_ok[i] = !u_alloc.u_wait.valid_q[i] ||
          ((state_q[id] == CHUNK_WAIT) && (u_alloc.u_wait.seq_q[i] == seq_q[id]) &&
           (u_alloc.u_wait.done_q[i] == done_seen_q[id]) &&
           (u_alloc.u_wait.done_q[i] ? ((age >= DRAIN) ? (u_alloc.u_wait.timer_q[i] == '0) :
                                        (AGE_W'(u_alloc.u_wait.timer_q[i]) == DRAIN - age)) :
                                       (u_alloc.u_wait.timer_q[i] == '1)));
      slot_ok[i] &= u_alloc.u_wait.ready_q[i] == (u_alloc.u_wait.valid_q[i] &&
          u_alloc.u_wait.done_q[i] && (u_alloc.u_wait.timer_q[i] == '0));
    end
    wait_ok = (done_count_q <= 3'(WINDOW)) &&
        (u_alloc.u_wait.done_seen_q == (done_count_q != '0)) &&
        (!u_alloc.u_wait.done_seen_q || (u_alloc.u_wait.last_done_q == next_done_q - 1'b1)) &&
        (&slot_ok);
    for (int c = 0; c < POOL; c++) begin
      wait_ok &= (slot_count[c] == ((state_q[c] == CHUNK_WAIT) ? 4'd1 : 4'd0)) &&
          ((state_q[c] != CHUNK_WAIT) || done_seen_q[c] ||
           (SEQ_W'(seq_q[c] - next_done_q) < SEQ_W'(WINDOW))) &&
          ((state_q[c] == CHUNK_WAIT) || (!done_seen_q[c] && (age_q[c] == '0)) ||
           (state_q[c] == CHUNK_CLEAN));
    end
  end

  // Counters, as in the allocator's own count proof
  logic counters_ok;

  assign counters_ok = (u_alloc.init_done_q == !u_alloc.init_busy_q) &&
      (!u_alloc.init_busy_q || ((free_count == '0) && (u_alloc.allocated_q == '0) &&
                                (u_alloc.reclaiming_q == '0) && (ready_count == '0) &&
                                (u_alloc.u_wait.valid_q == '0) && (pop_state == POP_IDLE) &&
                                (clean_state == CLEAN_IDLE) && (head == '0) && (tail == '0) &&
                                (rtail == '0) && (state_q == {POOL{CHUNK_FREE}}) &&
                                (written_q == '0) && !u_alloc.u_meta.stage_q &&
                                (u_alloc.u_meta.wbuf_valid_q == '0) &&
                                !u_alloc.u_meta.port_valid_q &&
                                (32'(u_alloc.init_idx_q) < POOL))) &&
      (u_alloc.head_prev_q == head - ID_W'(1)) &&
      (ready_count == cleaning_chunks) &&
      (u_alloc.ready_any_q == (ready_count != '0)) &&
      (pop_pending_q == ((pop_state != POP_IDLE) || pop_valid_o)) &&
      ((pop_state == POP_IDLE) || (pop_state == 3'd1) || (pop_state == POP_LIST) ||
       (pop_state == POP_CHECK) || (pop_state == POP_META)) &&
      (clean_state <= 3'd5) && !(pop_valid_o && (pop_state >= POP_LIST)) &&
      ((clean_state == CLEAN_IDLE) || (ready_count != '0));

  // Initialization writes words [0, init_idx), each a free record and its
  // own ID
  logic init_ok;

  always_comb begin
    init_ok = 1'b1;
    for (int i = 0; i < POOL; i++) begin
      if (u_alloc.init_busy_q && (32'(i) < 32'(u_alloc.init_idx_q))) begin
        init_ok &= list_clean[i] && (list_id[i] == ID_W'(i)) && meta_clean[i] &&
            !meta_word[i].allocated;
      end
    end
  end

  // ===========================================================================
  // Proof properties
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (env_ok);
  end

  // The directed run follows chunks alone through pop, reclaim, drain and
  // cleaning, with no record access, no return and cleaning granted at
  // once, so that its bounded run reaches a cleaning after the full drain
`ifdef HF_POOL_DIRECTED
  always_comb begin
    assume (!meta_rd_req_i && !meta_wr_i && !push_i);
    assume ((clean_ent_gnt_i == clean_ent.req) && (clean_hdr_gnt_i == clean_hdr.req));
  end
`endif

  always_comb begin
    if (rst_ni) begin
      p_pop_free : assert (pop_ok);
      p_release_owner : assert (owner_ok);
      p_count : assert (count_ok);

      // The bounded run leaves the lemmas out, so that a fault is reported
      // by the property it breaks
`ifndef HF_INV_NO_LEMMAS
      p_list : assert (list_ok);
      p_flight : assert (flight_ok);
      p_meta : assert (meta_ok);
      p_wait : assert (wait_ok);
      p_counters : assert (counters_ok);
      p_init : assert (init_ok);
`endif
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_env : assume property (@(posedge clk_i) disable iff (!rst_ni) env_ok);

  `HF_ASSERT(s_pop_free, pop_valid_o |-> (state_q[ID_W'(pop_id_o)] == CHUNK_FREE) && !pop_err)
  `HF_ASSERT(s_release_owner, owner_ok)
  `HF_ASSERT(s_count, init_done_o |-> count_ok)
  `HF_ASSERT(s_list, list_ok)
  `HF_ASSERT(s_flight, flight_ok)
  `HF_ASSERT(s_meta, meta_ok)
  `HF_ASSERT(s_wait, wait_ok)
  `HF_ASSERT(s_counters, counters_ok)
  `HF_ASSERT(s_init, init_ok)

  c_release : cover property (@(posedge clk_i) disable iff (!rst_ni) released);
`endif

endmodule
