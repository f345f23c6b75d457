// =============================================================================
// tb_alloc.sv : chunk allocator unit test
// =============================================================================

module tb_alloc;

  import hf_pkg::*;

  localparam int unsigned LEVEL = 1;
  localparam int unsigned POOL = pool_chunks(LEVEL);
  localparam int unsigned SMALL_LEVEL = 5;
  localparam int unsigned SMALL_POOL = pool_chunks(SMALL_LEVEL);
  localparam hf_array_e LIST_ARRAY = ARR_FREE_L24;
  localparam hf_array_e META_ARRAY = ARR_META_L24;
  localparam int unsigned DRAIN = LOOKUP_LATENCY;
  localparam int unsigned TIMEOUT = 2000;

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  function automatic void fail(string message);
    errors++;
    $error("%0d: %s", cycle, message);
    if (errors == 50) begin
      $fatal(1, "stopping after %0d errors", errors);
    end
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  // ===========================================================================
  // Clock, reset and the level-24 allocator
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;

  // Watchdog: a hang fails the test instead of running on
  localparam longint unsigned WATCHDOG_CYCLES = 200_000 + 200 * POOL;

  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  logic                       pop_req = 1'b0;
  logic                       pop_valid;
  logic         [CHUNK_W-1:0] pop_id;
  logic                       pop_err;
  logic                       push = 1'b0;
  logic         [CHUNK_W-1:0] push_id = '0;
  logic         [       15:0] free_count;
  logic         [       15:0] reclaiming;
  logic  [POOL_COUNT_W-1:0] retired;
  logic                       alloc_idle;
  logic                       meta_rd_req = 1'b0;
  logic         [CHUNK_W-1:0] meta_rd_id = '0;
  logic                       meta_rd_valid;
  hf_meta_t                   meta_rd_data;
  logic                       meta_rd_double;
  logic                       meta_wr = 1'b0;
  logic         [CHUNK_W-1:0] meta_wr_id = '0;
  hf_meta_t                   meta_wr_data = '0;
  logic                       reclaim = 1'b0;
  logic         [CHUNK_W-1:0] reclaim_id = '0;
  logic         [  SEQ_W-1:0] reclaim_seq = '0;
  logic                       done_valid = 1'b0;
  logic         [  SEQ_W-1:0] done_seq = '0;
  hf_bank_acc_t               clean_ent;
  logic                       clean_ent_gnt = 1'b0;
  hf_bank_acc_t               clean_hdr;
  logic                       clean_hdr_gnt = 1'b0;
  hf_bank_acc_t               scrub_ent = '0;
  logic                       scrub_ent_free;
  hf_bank_acc_t               scrub_hdr = '0;
  logic                       scrub_hdr_free;
  logic                       init_done;
  hf_err_rpt_t                err_list;
  hf_err_rpt_t                err_meta;

  hf_chunk_alloc #(
      .LEVEL(LEVEL)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .pop_req_i       (pop_req),
      .pop_valid_o     (pop_valid),
      .pop_id_o        (pop_id),
      .pop_err_o       (pop_err),
      .push_i          (push),
      .push_id_i       (push_id),
      .free_count_o    (free_count),
      .reclaiming_o    (reclaiming),
      .retired_o       (retired),
      .idle_o          (alloc_idle),
      .meta_rd_req_i   (meta_rd_req),
      .meta_rd_id_i    (meta_rd_id),
      .meta_rd_valid_o (meta_rd_valid),
      .meta_rd_data_o  (meta_rd_data),
      .meta_rd_double_o(meta_rd_double),
      .meta_wr_i       (meta_wr),
      .meta_wr_id_i    (meta_wr_id),
      .meta_wr_data_i  (meta_wr_data),
      .reclaim_i       (reclaim),
      .reclaim_id_i    (reclaim_id),
      .reclaim_seq_i   (reclaim_seq),
      .done_valid_i    (done_valid),
      .done_seq_i      (done_seq),
      .drained_i       (1'b0),
      .clean_ent_o     (clean_ent),
      .clean_ent_gnt_i (clean_ent_gnt),
      .clean_hdr_o     (clean_hdr),
      .clean_hdr_gnt_i (clean_hdr_gnt),
      .scrub_ent_i     (scrub_ent),
      .scrub_ent_free_o(scrub_ent_free),
      .scrub_hdr_i     (scrub_hdr),
      .scrub_hdr_free_o(scrub_hdr_free),
      .init_done_o     (init_done),
      .err_list_o      (err_list),
      .err_meta_o      (err_meta)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Chunk states as the planner would see them
  typedef enum int {
    CH_FREE,
    CH_HELD,
    CH_RECLAIM,
    CH_LOST
  } chunk_state_e;

  typedef struct {
    logic [SEQ_W-1:0]       seq;
    bit                     done;
    longint unsigned        done_cycle;
    logic [CHUNK_WORDS-1:0] words_left;
    bit                     header_left;
  } reclaim_t;

  chunk_state_e    state        [POOL];
  hf_meta_t        meta_model   [POOL];
  reclaim_t        reclaims     [int unsigned];
  longint unsigned done_at      [int unsigned];
  int unsigned     held_count;
  int unsigned     lost_count;
  int unsigned     idle_checks = 0;
  bit              pop_pending;
  bit              pop_seen;
  bit              pop_seen_err;
  int unsigned     pop_seen_id;

  // Expected planner read data, in issue order
  typedef struct {
    longint unsigned due;
    hf_meta_t        data;
    bit              double;
  } meta_expect_t;

  meta_expect_t meta_expect        [$];
  bit           expect_meta_double;

  // Error reports seen since the last clear
  hf_err_rpt_t  list_reports       [$];
  hf_err_rpt_t  meta_reports       [$];

  function automatic void model_reset();
    for (int unsigned c = 0; c < POOL; c++) begin
      state[c]      = CH_FREE;
      meta_model[c] = '0;
    end
    reclaims.delete();
    done_at.delete();
    meta_expect.delete();
    held_count  = 0;
    lost_count  = 0;
    pop_pending = 1'b0;
    pop_seen    = 1'b0;
  endfunction

  function automatic int unsigned count_state(chunk_state_e which);
    int unsigned n = 0;
    foreach (state[c]) begin
      if (state[c] == which) begin
        n++;
      end
    end
    return n;
  endfunction

  // ===========================================================================
  // Monitor and scoreboard
  // ===========================================================================

  bit monitor_on = 1'b0;
  bit drain_checked = 1'b1;

  always @(posedge clk) begin
    if (rst_n && monitor_on) begin
      int unsigned in_flight;

      // Pool accounting as seen at the ports, before this edge's requests
      in_flight = pop_pending ? 1 : 0;
      if (init_done) begin
        check(
            free_count + reclaiming + held_count + lost_count + in_flight >= POOL &&
                  free_count + reclaiming + held_count + lost_count <= POOL,
            $sformatf(
            "pool sum: free %0d reclaiming %0d held %0d lost %0d",
            free_count,
            reclaiming,
            held_count,
            lost_count
            ));
        check(reclaiming <= reclaims.num(), $sformatf(
              "reclaiming %0d above %0d outstanding", reclaiming, reclaims.num()));

        // Failed pops of earlier cycles are retired, and at idle every chunk
        // is in exactly one count
        check(retired == lost_count, $sformatf("retired %0d, %0d failed pops", retired, lost_count));
        if (alloc_idle) begin
          idle_checks++;
          check(!pop_pending, "idle with a pop outstanding");
          check(free_count + reclaiming + retired + held_count == POOL, $sformatf(
                "idle identity: free %0d reclaiming %0d retired %0d held %0d",
                free_count, reclaiming, retired, held_count));
        end
      end

      // Pop answers
      if (pop_valid) begin
        check(pop_pending, "pop answer without a request");
        pop_pending  = 1'b0;
        pop_seen     = 1'b1;
        pop_seen_err = pop_err;
        pop_seen_id  = pop_id;
        if (pop_err) begin
          lost_count++;
        end else begin
          check(pop_id < POOL, $sformatf("popped ID %0d out of range", pop_id));
          if (pop_id < POOL) begin
            check(state[pop_id] == CH_FREE, $sformatf(
                  "popped ID %0d is %s", pop_id, state[pop_id].name()));
            check(meta_model[pop_id].allocated == 1'b0, $sformatf(
                  "popped ID %0d has allocated metadata", pop_id));
            state[pop_id] = CH_HELD;
            held_count++;
          end
        end
      end
      if (pop_req) begin
        check(!pop_pending, "second pop while one is outstanding");
        pop_pending = 1'b1;
      end

      // Push back
      if (push) begin
        check(state[push_id] == CH_HELD, $sformatf("pushed ID %0d not held", push_id));
        state[push_id] = CH_FREE;
        held_count--;
      end

      // Planner metadata reads: the answer comes exactly two cycles later and
      // holds every write of earlier cycles
      if (meta_rd_valid) begin
        if (meta_expect.size() == 0) begin
          fail("metadata answer without a request");
        end else begin
          meta_expect_t head;
          head = meta_expect.pop_front();
          check(head.due == cycle, $sformatf("metadata answer at %0d, due %0d", cycle, head.due));
          check(meta_rd_double == head.double, $sformatf(
                "metadata double flag %0b, expected %0b", meta_rd_double, head.double));
          if (!head.double) begin
            check(meta_rd_data == head.data, $sformatf(
                  "metadata %h, expected %h", meta_rd_data, head.data));
          end
        end
      end
      if (meta_expect.size() != 0) begin
        check(meta_expect[0].due >= cycle, "metadata answer missing");
        if (meta_expect[0].due < cycle) begin
          void'(meta_expect.pop_front());
        end
      end
      if (meta_rd_req) begin
        meta_expect.push_back('{due: cycle + 2, data: meta_model[meta_rd_id],
                              double: expect_meta_double});
      end
      if (meta_wr) begin
        meta_model[meta_wr_id] = meta_wr_data;
      end

      // Reclamation
      if (done_valid) begin
        done_at[done_seq] = cycle;
        foreach (reclaims[c]) begin
          if (reclaims[c].seq == done_seq && !reclaims[c].done) begin
            reclaims[c].done       = 1'b1;
            reclaims[c].done_cycle = cycle;
          end
        end
      end
      if (reclaim) begin
        reclaim_t entry;
        check(state[reclaim_id] == CH_HELD, $sformatf("reclaimed ID %0d not held", reclaim_id));
        entry.seq            = reclaim_seq;
        entry.done           = done_at.exists(reclaim_seq);
        entry.done_cycle     = entry.done ? done_at[reclaim_seq] : 0;
        entry.words_left     = meta_model[reclaim_id].dirty_mask;
        entry.header_left    = 1'b1;
        reclaims[reclaim_id] = entry;
        state[reclaim_id]    = CH_RECLAIM;
        held_count--;
      end

      // Cleaning writes: only the dirty words and the header of a drained chunk
      if (clean_ent.req && clean_ent_gnt) begin
        int unsigned chunk;
        int unsigned word;
        chunk = clean_ent.row >> 3;
        word  = {clean_ent.row[2:0], clean_ent.bank};
        if (!reclaims.exists(chunk)) begin
          fail($sformatf("cleaning of word %0d of chunk %0d, not reclaimed", word, chunk));
        end else begin
          check(reclaims[chunk].done && cycle >= reclaims[chunk].done_cycle + DRAIN, $sformatf(
                "chunk %0d word %0d cleaned before drain", chunk, word));
          check(reclaims[chunk].words_left[word], $sformatf(
                "chunk %0d word %0d cleaned but not dirty or already clean", chunk, word));
          reclaims[chunk].words_left[word] = 1'b0;
        end
      end
      if (clean_hdr.req && clean_hdr_gnt) begin
        int unsigned chunk;
        chunk = {clean_hdr.row, clean_hdr.bank};
        if (!reclaims.exists(chunk)) begin
          fail($sformatf("cleaning of header %0d, not reclaimed", chunk));
        end else begin
          check(reclaims[chunk].done && cycle >= reclaims[chunk].done_cycle + DRAIN, $sformatf(
                "header %0d cleaned before drain", chunk));
          check(reclaims[chunk].header_left, $sformatf("header %0d cleaned twice", chunk));
          reclaims[chunk].header_left = 1'b0;
        end
      end

      // Error reports
      if (err_list.valid) begin
        list_reports.push_back(err_list);
      end
      if (err_meta.valid) begin
        meta_reports.push_back(err_meta);
      end
    end
  end

  // Outputs stay quiet while the block is in reset or initializing
  always @(posedge clk) begin
    if (!rst_n || !init_done) begin
      check(!pop_valid && !meta_rd_valid && !clean_ent.req && !clean_hdr.req,
            "activity before initialization");
    end
  end

  // ===========================================================================
  // Cleaning grants with random delays
  // ===========================================================================

  int unsigned grant_delay_max = 0;
  int unsigned ent_wait = 0;
  int unsigned hdr_wait = 0;

  always @(negedge clk) begin
    clean_ent_gnt = 1'b0;
    clean_hdr_gnt = 1'b0;
    if (clean_ent.req) begin
      if (ent_wait == 0) begin
        clean_ent_gnt = 1'b1;
        ent_wait = $urandom_range(grant_delay_max);
      end else begin
        ent_wait--;
      end
    end
    if (clean_hdr.req) begin
      if (hdr_wait == 0) begin
        clean_hdr_gnt = 1'b1;
        hdr_wait = $urandom_range(grant_delay_max);
      end else begin
        hdr_wait--;
      end
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic idle(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_init();
    int unsigned n = 0;
    while (!init_done) begin
      @(negedge clk);
      n++;
      if (n > 4 * POOL) begin
        fail("initialization did not finish");
        return;
      end
    end
  endtask

  // One pop; returns its answer
  task automatic pop(output int unsigned id, output bit err);
    int unsigned n = 0;
    @(negedge clk);
    pop_req = 1'b1;
    @(negedge clk);
    pop_req  = 1'b0;
    pop_seen = 1'b0;
    while (!pop_seen) begin
      @(negedge clk);
      n++;
      if (n > 50) begin
        fail("pop not answered");
        break;
      end
    end
    id  = pop_seen_id;
    err = pop_seen_err;
  endtask

  task automatic push_back(int unsigned id);
    @(negedge clk);
    push    = 1'b1;
    push_id = CHUNK_W'(id);
    @(negedge clk);
    push = 1'b0;
  endtask

  task automatic meta_write(int unsigned id, hf_meta_t data);
    @(negedge clk);
    meta_wr      = 1'b1;
    meta_wr_id   = CHUNK_W'(id);
    meta_wr_data = data;
    @(negedge clk);
    meta_wr = 1'b0;
  endtask

  task automatic meta_read(int unsigned id);
    @(negedge clk);
    meta_rd_req = 1'b1;
    meta_rd_id  = CHUNK_W'(id);
    @(negedge clk);
    meta_rd_req = 1'b0;
    idle(3);
  endtask

  task automatic send_reclaim(int unsigned id, logic [SEQ_W-1:0] seq);
    @(negedge clk);
    reclaim     = 1'b1;
    reclaim_id  = CHUNK_W'(id);
    reclaim_seq = seq;
    @(negedge clk);
    reclaim = 1'b0;
  endtask

  task automatic send_done(logic [SEQ_W-1:0] seq);
    @(negedge clk);
    done_valid = 1'b1;
    done_seq   = seq;
    @(negedge clk);
    done_valid = 1'b0;
  endtask

  function automatic hf_meta_t random_meta(bit allocated);
    hf_meta_t m;
    m = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    m.allocated = allocated;
    return m;
  endfunction

  // Pops every free chunk and checks that exactly the model's free set comes out
  task automatic pop_all_free(string phase);
    int unsigned expected;
    int unsigned id;
    bit err;
    bit seen[int unsigned];
    expected = count_state(CH_FREE);
    check(free_count == expected, $sformatf(
          "%s: free count %0d, model %0d", phase, free_count, expected));
    for (int unsigned i = 0; i < expected; i++) begin
      pop(id, err);
      check(!err, $sformatf("%s: pop %0d failed", phase, i));
      check(!seen.exists(id), $sformatf("%s: ID %0d popped twice", phase, id));
      seen[id] = 1'b1;
    end
    idle(2);
    check(free_count == 0, $sformatf("%s: free count %0d after popping all", phase, free_count));
    check(count_state(CH_FREE) == 0, $sformatf("%s: model still has free chunks", phase));
  endtask

  function automatic int unsigned pick_held();
    int unsigned held[$];
    foreach (state[c]) begin
      if (state[c] == CH_HELD) begin
        held.push_back(c);
      end
    end
    return held[$urandom_range(held.size()-1)];
  endfunction

  // ===========================================================================
  // Test phases
  // ===========================================================================

  task automatic test_init_and_pop_all();
    $display("[tb_alloc] initialization fills the list");
    wait_init();
    idle(1);
    check(free_count == POOL, $sformatf("free count %0d after init", free_count));
    check(reclaiming == 0, "reclaiming after init");
    for (int i = 0; i < 8; i++) begin
      meta_read($urandom_range(POOL - 1));
    end
    pop_all_free("init");
  endtask

  task automatic test_push_and_pop();
    int unsigned ids[$];
    $display("[tb_alloc] push back and pop again");
    for (int i = 0; i < 20; i++) begin
      int unsigned id;
      id = pick_held();
      if (state[id] == CH_HELD) begin
        push_back(id);
        ids.push_back(id);
      end
    end
    idle(2);
    check(free_count == ids.size(), $sformatf(
          "free count %0d after %0d pushes", free_count, ids.size()));
    pop_all_free("push");
    foreach (ids[i]) begin
      check(state[ids[i]] == CH_HELD, $sformatf("pushed ID %0d not popped again", ids[i]));
    end

    // A push in the same cycle as a pop
    begin
      int unsigned id;
      id = pick_held();
      @(negedge clk);
      push    = 1'b1;
      push_id = CHUNK_W'(id);
      pop_req = 1'b1;
      @(negedge clk);
      push    = 1'b0;
      pop_req = 1'b0;
      repeat (20) @(negedge clk);
      check(state[id] == CH_HELD, "push with pop in one cycle: ID not handed out again");
    end
  endtask

  task automatic test_meta_round_trip();
    int unsigned ids[4];
    $display("[tb_alloc] metadata write and read");
    for (int i = 0; i < 4; i++) begin
      ids[i] = pick_held();
      meta_write(ids[i], random_meta(1'b1));
      meta_read(ids[i]);
    end

    // Reads and writes of the same few chunks in random cycles, including
    // a read and a write of one chunk in one cycle
    for (int n = 0; n < 400; n++) begin
      @(negedge clk);
      meta_rd_req  = ($urandom_range(9) < 6);
      meta_rd_id   = CHUNK_W'(ids[$urandom_range(3)]);
      meta_wr      = ($urandom_range(9) < 5);
      meta_wr_id   = CHUNK_W'(ids[$urandom_range(3)]);
      meta_wr_data = random_meta(1'b1);
    end
    @(negedge clk);
    meta_rd_req = 1'b0;
    meta_wr     = 1'b0;
    idle(8);
    foreach (ids[i]) begin
      meta_read(ids[i]);
    end
    check(meta_expect.size() == 0, "metadata answers missing");
  endtask

  task automatic test_pop_of_allocated();
    int unsigned id;
    int unsigned got;
    bit err;
    $display("[tb_alloc] pop of a chunk whose metadata is allocated");

    // Return a held chunk without clearing its metadata, as a corrupt list would
    id = pick_held();
    meta_write(id, random_meta(1'b1));
    push_back(id);
    idle(2);
    meta_reports.delete();
    pop(got, err);
    check(err, "pop of allocated chunk not flagged");
    check(state[id] == CH_FREE, "allocated chunk handed out");
    idle(3);
    check(meta_reports.size() == 1, $sformatf(
          "%0d metadata reports for allocated pop", meta_reports.size()));
    if (meta_reports.size() == 1) begin
      check(
          meta_reports[0].row == id && meta_reports[0].array == META_ARRAY &&
                meta_reports[0].source == SRC_UPDATE && meta_reports[0].double,
          "allocated pop report fields");
    end

    // The model counts it as lost from now on
    state[id] = CH_LOST;
  endtask

  task automatic test_reclaim();
    int unsigned chunks[$];
    logic [SEQ_W-1:0] seq;
    int unsigned n;
    $display("[tb_alloc] deferred reclamation");
    grant_delay_max = 4;
    seq = 8'hfe;

    // Dirty masks: none, all, and random
    for (int i = 0; i < 12; i++) begin
      int unsigned id;
      hf_meta_t m;
      do begin
        id = pick_held();
      end while (id inside {chunks});
      m = random_meta(1'b1);
      if (i == 0) begin
        m.dirty_mask = '0;
      end else if (i == 1) begin
        m.dirty_mask = '1;
      end
      meta_write(id, m);
      chunks.push_back(id);
    end

    // Two chunks per command while the sequence number wraps. One reclaim
    // arrives after its command has completed.
    for (int k = 0; k < 3; k++) begin
      send_reclaim(chunks[2*k], seq + k);
      send_reclaim(chunks[2*k+1], seq + k);
      idle($urandom_range(10));
    end
    idle($urandom_range(40));
    send_done(seq);
    idle($urandom_range(40));
    send_done(seq + 1);
    send_reclaim(chunks[6], seq + 1);
    idle($urandom_range(40));
    send_done(seq + 2);
    idle(DRAIN + 8);
    send_reclaim(chunks[7], seq + 3);
    send_reclaim(chunks[8], seq + 3);
    send_reclaim(chunks[9], seq + 4);
    send_reclaim(chunks[10], seq + 4);
    send_reclaim(chunks[11], seq + 4);
    idle($urandom_range(20));
    send_done(seq + 3);
    send_done(seq + 4);

    // Nothing may be cleaned before its command is done and drained
    n = 0;
    while (reclaiming != 0 && n < TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    check(reclaiming == 0, $sformatf("%0d chunks still reclaiming", reclaiming));
    foreach (chunks[i]) begin
      int unsigned c;
      c = chunks[i];
      if (reclaims.exists(c)) begin
        check(reclaims[c].words_left == '0, $sformatf(
              "chunk %0d words not cleaned: %h", c, reclaims[c].words_left));
        check(!reclaims[c].header_left, $sformatf("chunk %0d header not cleaned", c));
        reclaims.delete(c);
      end
      state[c]      = CH_FREE;
      meta_model[c] = '0;
    end
    idle(4);
    check(free_count == count_state(CH_FREE), "free count after reclamation");
    foreach (chunks[i]) begin
      meta_read(chunks[i]);
    end
    pop_all_free("reclaim");
    foreach (chunks[i]) begin
      check(state[chunks[i]] == CH_HELD, $sformatf("reclaimed chunk %0d not returned", chunks[i]));
    end
    grant_delay_max = 0;
  endtask

  // Scrub read-modify-write of one word of a chunk, as a scheduler shows it
  function automatic hf_bank_acc_t entry_word(int unsigned id, int unsigned word);
    return '{req: 1'b1, bank: BANK_W'(word), row: ROW_W'((id * CHUNK_WORDS + word) / NUM_BANKS)};
  endfunction

  function automatic hf_bank_acc_t header_word(int unsigned id);
    return '{req: 1'b1, bank: BANK_W'(id), row: ROW_W'(id / NUM_BANKS)};
  endfunction

  // The free answer follows the probe by two edges and matches the model
  task automatic probe_free(int unsigned id, bit header, string phase);
    @(negedge clk);
    if (header) begin
      scrub_hdr = header_word(id);
    end else begin
      scrub_ent = entry_word(id, $urandom_range(CHUNK_WORDS - 1));
    end
    repeat (2) @(negedge clk);
    check((header ? scrub_hdr_free : scrub_ent_free) == (state[id] == CH_FREE), $sformatf(
          "%s: chunk %0d %s free answer %0b, model %s", phase, id, header ? "header" : "entry",
          header ? scrub_hdr_free : scrub_ent_free, state[id].name()));
    scrub_ent.req = 1'b0;
    scrub_hdr.req = 1'b0;
  endtask

  // Both arrays show a scrub in the same cycle, and both answers are due two
  // edges later
  task automatic probe_free_both(int unsigned ent_id, int unsigned hdr_id, string phase);
    @(negedge clk);
    scrub_ent = entry_word(ent_id, $urandom_range(CHUNK_WORDS - 1));
    scrub_hdr = header_word(hdr_id);
    repeat (2) @(negedge clk);
    check(scrub_ent_free == (state[ent_id] == CH_FREE), $sformatf(
          "%s: chunk %0d entry free answer %0b beside a header scrub, model %s", phase, ent_id,
          scrub_ent_free, state[ent_id].name()));
    check(scrub_hdr_free == (state[hdr_id] == CH_FREE), $sformatf(
          "%s: chunk %0d header free answer %0b beside an entry scrub, model %s", phase, hdr_id,
          scrub_hdr_free, state[hdr_id].name()));
    scrub_ent.req = 1'b0;
    scrub_hdr.req = 1'b0;
  endtask

  // A pop of a chunk under a scrub read-modify-write waits until the scrub ends
  task automatic fenced_pop(bit header);
    int unsigned id;
    int unsigned held_for;
    bit err;
    pop(id, err);
    check(!err, "fence: first pop failed");
    push_back(id);
    idle(2);
    @(negedge clk);
    if (header) begin
      scrub_hdr = header_word(id);
    end else begin
      scrub_ent = entry_word(id, $urandom_range(CHUNK_WORDS - 1));
    end
    pop_req  = 1'b1;
    pop_seen = 1'b0;
    @(negedge clk);
    pop_req  = 1'b0;
    held_for = 20 + $urandom_range(20);
    repeat (held_for) begin
      @(negedge clk);
      check(!pop_seen, $sformatf("fence: chunk %0d popped under a %s scrub", id,
                                 header ? "header" : "entry"));
      check(header ? scrub_hdr_free : scrub_ent_free, $sformatf(
            "fence: chunk %0d not free while its pop waits", id));
    end
    scrub_ent.req = 1'b0;
    scrub_hdr.req = 1'b0;
    for (int n = 0; n < 50 && !pop_seen; n++) begin
      @(negedge clk);
    end
    check(pop_seen && !pop_seen_err && pop_seen_id == id, $sformatf(
          "fence: pop after the scrub gave %0d (seen %0b, err %0b), expected %0d", pop_seen_id,
          pop_seen, pop_seen_err, id));
    probe_free(id, header, "fence");
  endtask

  task automatic test_scrub_fence();
    int unsigned ids[$];
    $display("[tb_alloc] free map and scrub fence");
    for (int i = 0; i < 16; i++) begin
      int unsigned id;
      id = pick_held();
      if (!(id inside {ids})) begin
        push_back(id);
        ids.push_back(id);
      end
    end
    idle(2);
    for (int i = 0; i < 64; i++) begin
      probe_free($urandom_range(POOL - 1), $urandom_range(1), "map");
    end
    foreach (ids[i]) begin
      probe_free(ids[i], i % 2, "pushed");
    end
    for (int i = 0; i < 32; i++) begin
      probe_free_both($urandom_range(POOL - 1), $urandom_range(POOL - 1), "both");
    end

    // A header scrub that starts under a long entry scrub
    begin
      int unsigned ent_id;
      int unsigned hdr_id;
      ent_id = $urandom_range(POOL - 1);
      @(negedge clk);
      scrub_ent = entry_word(ent_id, 0);
      for (int i = 0; i < 8; i++) begin
        hdr_id = $urandom_range(POOL - 1);
        @(negedge clk);
        scrub_hdr = header_word(hdr_id);
        repeat (2) @(negedge clk);
        check(scrub_hdr_free == (state[hdr_id] == CH_FREE), $sformatf(
              "under entry scrub: chunk %0d header free answer %0b, model %s", hdr_id,
              scrub_hdr_free, state[hdr_id].name()));
        check(scrub_ent_free == (state[ent_id] == CH_FREE), $sformatf(
              "long entry scrub: chunk %0d free answer %0b, model %s", ent_id, scrub_ent_free,
              state[ent_id].name()));
        scrub_hdr.req = 1'b0;
      end
      scrub_ent.req = 1'b0;
    end

    // Another chunk's scrub does not hold a pop
    begin
      int unsigned id;
      bit err;
      @(negedge clk);
      scrub_ent = entry_word(pick_held(), 0);
      pop(id, err);
      check(!err && state[id] == CH_HELD, "pop beside another chunk's scrub");
      scrub_ent.req = 1'b0;
    end
    fenced_pop(1'b0);
    fenced_pop(1'b1);
    pop_all_free("fence");
  endtask

  // Every list row gets the same upset, so whichever slot a pop reads is hit
  task automatic upset_list(int unsigned first, int signed second);
    for (int unsigned row = 0; row < POOL; row++) begin
      if (second < 0) begin
        hf_mem_backdoor_pkg::flip(LIST_ARRAY, 0, row, first);
      end else begin
        hf_mem_backdoor_pkg::flip2(LIST_ARRAY, 0, row, first, second);
      end
    end
  endtask

  task automatic test_upsets();
    int unsigned ids[$];
    int unsigned width;
    int unsigned id;
    int unsigned retired_before;
    bit err;
    $display("[tb_alloc] free-list and metadata upsets");
    width = hf_mem_backdoor_pkg::width(LIST_ARRAY, 0);
    for (int i = 0; i < 6; i++) begin
      id = pick_held();
      meta_write(id, '0);
      push_back(id);
      ids.push_back(id);
    end
    idle(2);

    // Single-bit upsets are corrected and reported
    list_reports.delete();
    upset_list(3, -1);
    for (int i = 0; i < 3; i++) begin
      pop(id, err);
      check(!err, "pop of a corrected list word failed");
      check(id inside {ids}, $sformatf("corrected pop gave ID %0d", id));
    end
    idle(3);
    check(list_reports.size() == 3, $sformatf(
          "%0d list reports for 3 single upsets", list_reports.size()));
    foreach (list_reports[i]) begin
      check(
          !list_reports[i].double && list_reports[i].array == LIST_ARRAY &&
                list_reports[i].source == SRC_UPDATE && list_reports[i].bank == 0 &&
                list_reports[i].syndrome != 0 && list_reports[i].row < POOL,
          "single upset report fields");
    end

    // A second upset in the same words makes them uncorrectable, and each
    // failed pop retires its chunk
    list_reports.delete();
    upset_list(width - 1, -1);
    retired_before = retired;
    for (int i = 0; i < 3; i++) begin
      pop(id, err);
      check(err, "pop of an uncorrectable list word not flagged");
    end
    idle(3);
    check(retired == retired_before + 3, $sformatf(
          "retired %0d after 3 uncorrectable pops, %0d before", retired, retired_before));
    check(alloc_idle && free_count + reclaiming + retired + held_count == POOL,
          "identity after uncorrectable pops");
    check(list_reports.size() == 3, $sformatf(
          "%0d list reports for 3 double upsets", list_reports.size()));
    foreach (list_reports[i]) begin
      check(list_reports[i].double && list_reports[i].array == LIST_ARRAY,
            "double upset report fields");
    end

    // The three chunks behind the bad words are gone from the pool
    foreach (ids[i]) begin
      if (state[ids[i]] == CH_FREE) begin
        state[ids[i]] = CH_LOST;
      end
    end

    // Metadata: a single upset is corrected for the planner, a double one
    // is flagged and fails a pop of that chunk
    id = pick_held();
    meta_write(id, random_meta(1'b1));
    idle(2);
    meta_reports.delete();
    hf_mem_backdoor_pkg::flip(META_ARRAY, 0, id, 17);
    meta_read(id);
    check(
        meta_reports.size() == 1 && !meta_reports[0].double &&
              meta_reports[0].source == SRC_PLANNER && meta_reports[0].row == id,
        "metadata single upset report");
    hf_mem_backdoor_pkg::flip(META_ARRAY, 0, id, 40);
    expect_meta_double = 1'b1;
    meta_read(id);
    expect_meta_double = 1'b0;

    meta_write(id, '0);
    push_back(id);
    idle(2);
    hf_mem_backdoor_pkg::flip2(META_ARRAY, 0, id, 5, 9);
    meta_reports.delete();
    pop(id, err);
    check(err, "pop of a chunk with uncorrectable metadata not flagged");
    state[id] = CH_LOST;
    idle(3);
    check(meta_reports.size() == 1 && meta_reports[0].double, "metadata double upset report");
  endtask

  task automatic test_reset();
    int unsigned id;
    int unsigned chunk;
    bit err;
    $display("[tb_alloc] reset in mid-operation");

    // Reclamation and a pop in progress
    grant_delay_max = 6;
    chunk = pick_held();
    meta_write(chunk, random_meta(1'b1));
    send_reclaim(chunk, 8'h40);
    send_done(8'h40);
    idle(DRAIN + 6);
    push_back(pick_held());
    @(negedge clk);
    pop_req = 1'b1;
    @(negedge clk);
    pop_req = 1'b0;
    rst_n = 1'b0;
    monitor_on = 1'b0;
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    monitor_on = 1'b1;

    // First cycle after reset
    @(posedge clk);
    check(!init_done && free_count == 0 && reclaiming == 0, "state right after reset");
    wait_init();

    // Requests in the first cycle that initialization is done
    pop_req     = 1'b1;
    meta_rd_req = 1'b1;
    meta_rd_id  = CHUNK_W'(chunk);
    @(negedge clk);
    pop_req     = 1'b0;
    meta_rd_req = 1'b0;
    pop_seen    = 1'b0;
    repeat (10) @(negedge clk);
    check(pop_seen && !pop_seen_err, "pop right after initialization");
    check(meta_expect.size() == 0, "metadata read right after initialization");
    pop_all_free("reset");
    grant_delay_max = 0;
  endtask

  // ===========================================================================
  // Level-56 allocator
  // ===========================================================================

  logic                   small_pop_req = 1'b0;
  logic                   small_pop_valid;
  logic     [CHUNK_W-1:0] small_pop_id;
  logic                   small_pop_err;
  logic     [       15:0] small_free_count;
  logic                   small_meta_rd_req = 1'b0;
  logic     [CHUNK_W-1:0] small_meta_id = '0;
  logic                   small_meta_rd_valid;
  hf_meta_t               small_meta_rd_data;
  logic                   small_meta_wr = 1'b0;
  hf_meta_t               small_meta_data = '0;
  logic                   small_init_done;

  /* verilator lint_off PINCONNECTEMPTY */
  hf_chunk_alloc #(
      .LEVEL(SMALL_LEVEL)
  ) u_small (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .pop_req_i       (small_pop_req),
      .pop_valid_o     (small_pop_valid),
      .pop_id_o        (small_pop_id),
      .pop_err_o       (small_pop_err),
      .push_i          (1'b0),
      .push_id_i       ('0),
      .free_count_o    (small_free_count),
      .reclaiming_o    (),
      .retired_o       (),
      .idle_o          (),
      .meta_rd_req_i   (small_meta_rd_req),
      .meta_rd_id_i    (small_meta_id),
      .meta_rd_valid_o (small_meta_rd_valid),
      .meta_rd_data_o  (small_meta_rd_data),
      .meta_rd_double_o(),
      .meta_wr_i       (small_meta_wr),
      .meta_wr_id_i    (small_meta_id),
      .meta_wr_data_i  (small_meta_data),
      .reclaim_i       (1'b0),
      .reclaim_id_i    ('0),
      .reclaim_seq_i   ('0),
      .done_valid_i    (1'b0),
      .done_seq_i      ('0),
      .drained_i       (1'b0),
      .clean_ent_o     (),
      .clean_ent_gnt_i (1'b0),
      .clean_hdr_o     (),
      .clean_hdr_gnt_i (1'b0),
      .scrub_ent_i     ('0),
      .scrub_ent_free_o(),
      .scrub_hdr_i     ('0),
      .scrub_hdr_free_o(),
      .init_done_o     (small_init_done),
      .err_list_o      (),
      .err_meta_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  task automatic test_small_level();
    bit seen[int unsigned];
    hf_meta_t m;
    $display("[tb_alloc] level %0d pool of %0d", 16 + 8 * SMALL_LEVEL, SMALL_POOL);
    while (!small_init_done) @(negedge clk);
    @(negedge clk);
    check(small_free_count == SMALL_POOL, "small pool free count after init");
    for (int unsigned i = 0; i < SMALL_POOL; i++) begin
      int unsigned n = 0;
      @(negedge clk);
      small_pop_req = 1'b1;
      @(negedge clk);
      small_pop_req = 1'b0;
      while (!small_pop_valid && n < 50) begin
        @(negedge clk);
        n++;
      end
      check(small_pop_valid && !small_pop_err, "small pool pop");
      check(small_pop_id < SMALL_POOL && !seen.exists(small_pop_id), $sformatf(
            "small pool ID %0d repeated or out of range", small_pop_id));
      seen[small_pop_id] = 1'b1;
    end
    @(negedge clk);
    check(small_free_count == 0, "small pool not empty after popping all");

    // One metadata round trip
    m = random_meta(1'b1);
    small_meta_id = CHUNK_W'(SMALL_POOL - 1);
    small_meta_data = m;
    small_meta_wr = 1'b1;
    @(negedge clk);
    small_meta_wr     = 1'b0;
    small_meta_rd_req = 1'b1;
    @(negedge clk);
    small_meta_rd_req = 1'b0;
    @(negedge clk);
    check(small_meta_rd_valid && small_meta_rd_data == m, "small pool metadata round trip");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_n = 1'b0;
    model_reset();
    expect_meta_double = 1'b0;
    idle(3);
    rst_n = 1'b1;
    monitor_on = 1'b1;

    fork
      test_small_level();
      begin
        test_init_and_pop_all();
        test_push_and_pop();
        test_meta_round_trip();
        test_pop_of_allocated();
        test_reclaim();
        test_scrub_fence();
        test_upsets();
        test_reset();
      end
    join

    idle(10);
    check(idle_checks > 1000, $sformatf("identity checked in only %0d idle cycles", idle_checks));
    $display("[tb_alloc] %0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1, "tb_alloc failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(200000 + 400 * POOL);
    $display("FAIL");
    $fatal(1, "tb_alloc timed out");
  end

endmodule
