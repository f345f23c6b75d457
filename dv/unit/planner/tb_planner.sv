// =============================================================================
// tb_planner.sv : planner unit testbench with array and queue models
// =============================================================================

`timescale 1ns / 1ps

module tb_planner;
  import hf_pkg::*;

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  hf_table_cfg_t [NUM_TABLES-1:0]       table_cfg;
  logic                                 cmd_valid;
  hf_cmd_t                              cmd;
  logic                                 cmd_ready;
  logic          [           8:0]       cpl_free;
  logic                                 rd_valid;
  hf_rd_req_t                           rd_req;
  logic                                 rd_next_valid;
  hf_rd_req_t                           rd_next_req;
  logic                                 sw_start;
  logic          [   TABLE_W-1:0]       sw_tbl;
  logic                                 sw_busy = 1'b0;
  logic                                 sw_valid = 1'b0;
  hf_rd_rsp_t                           sw_rsp = '0;
  logic          [ ROOT_BITS-1:0]       sw_index = '0;
  logic                                 sw_pop;
  logic                                 rd_gnt;
  logic          [ NUM_SCHED-1:0]       rd_rsp_valid;
  hf_rd_rsp_t                           rd_rsp          [ NUM_SCHED];
  hf_header_t    [NUM_TABLES-1:0]       root_hdr;
  hf_rd_req_t                           hz_req;
  logic                                 hz_hit;
  logic                                 hz_hit_push;
  logic          [    NUM_WQ-1:0]       wq_push;
  hf_wq_op_t                            wq_op;
  logic          [    NUM_WQ-1:0]       wq_full;
  logic                                 seq_commit;
  logic                                 seq_abort;
  logic          [     SEQ_W-1:0]       seq_id;
  logic                                 cmd_end;
  logic          [     SEQ_W-1:0]       cmd_end_seq;
  hf_cpl_t                              cmd_end_cpl;
  logic          [           3:0]       inflight;
  logic                                 done_valid;
  logic          [     SEQ_W-1:0]       done_seq;
  logic                                 drained;
  logic          [NUM_LEVELS-1:0]       pop_req;
  logic          [NUM_LEVELS-1:0]       pop_valid;
  logic          [   CHUNK_W-1:0]       pop_id          [NUM_LEVELS];
  logic          [NUM_LEVELS-1:0]       pop_err;
  logic          [NUM_LEVELS-1:0]       push;
  logic          [   CHUNK_W-1:0]       push_id         [NUM_LEVELS];
  logic          [NUM_LEVELS-1:0][15:0] pool_free;
  logic          [NUM_LEVELS-1:0][15:0] pool_reclaiming;
  logic          [NUM_LEVELS-1:0]       meta_rd_req;
  logic          [   CHUNK_W-1:0]       meta_rd_id      [NUM_LEVELS];
  logic          [NUM_LEVELS-1:0]       meta_rd_valid;
  hf_meta_t                             meta_rd_data    [NUM_LEVELS];
  logic          [NUM_LEVELS-1:0]       meta_rd_double;
  logic          [NUM_LEVELS-1:0]       meta_wr;
  logic          [   CHUNK_W-1:0]       meta_wr_id      [NUM_LEVELS];
  hf_meta_t                             meta_wr_data    [NUM_LEVELS];
  logic          [NUM_LEVELS-1:0]       reclaim;
  logic          [   CHUNK_W-1:0]       reclaim_id      [NUM_LEVELS];
  logic          [     SEQ_W-1:0]       reclaim_seq     [NUM_LEVELS];
  hf_err_rpt_t                          err;
  logic                                 restart;
  logic                                 take;
  logic          [     SEQ_W-1:0]       take_seq;
  hf_cmd_sum_t                          cmd_end_sum;
  logic                                 planner_idle;

  hf_planner dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_i      (rst_n),
      .table_cfg_i      (table_cfg),
      .cmd_valid_i      (cmd_valid),
      .cmd_i            (cmd),
      .cmd_ready_o      (cmd_ready),
      .cpl_free_i       (cpl_free),
      .take_o           (take),
      .take_seq_o       (take_seq),
      .cmd_end_sum_o    (cmd_end_sum),
      .idle_o           (planner_idle),
      .rd_valid_o       (rd_valid),
      .rd_req_o         (rd_req),
      .rd_next_valid_o  (rd_next_valid),
      .rd_next_req_o    (rd_next_req),
      .rd_gnt_i         (rd_gnt),
      .rd_rsp_valid_i   (rd_rsp_valid),
      .rd_rsp_i         (rd_rsp),
      .root_hdr_i       (root_hdr),
      .hz_req_o         (hz_req),
      .hz_hit_i         (hz_hit || hz_hit_push),
      .sw_start_o       (sw_start),
      .sw_tbl_o         (sw_tbl),
      .sw_busy_i        (sw_busy),
      .sw_valid_i       (sw_valid),
      .sw_rsp_i         (sw_rsp),
      .sw_index_i       (sw_index),
      .sw_pop_o         (sw_pop),
      .wq_push_o        (wq_push),
      .wq_op_o          (wq_op),
      .wq_full_i        (wq_full),
      .seq_commit_o     (seq_commit),
      .seq_abort_o      (seq_abort),
      .seq_id_o         (seq_id),
      .cmd_end_o        (cmd_end),
      .cmd_end_seq_o    (cmd_end_seq),
      .cmd_end_cpl_o    (cmd_end_cpl),
      .inflight_i       (inflight),
      .done_valid_i     (done_valid),
      .done_seq_i       (done_seq),
      .drained_i        (drained),
      .alloc_pop_req_o  (pop_req),
      .alloc_pop_valid_i(pop_valid),
      .alloc_pop_id_i   (pop_id),
      .alloc_pop_err_i  (pop_err),
      .alloc_push_o     (push),
      .alloc_push_id_o  (push_id),
      .pool_free_i      (pool_free),
      .pool_reclaiming_i(pool_reclaiming),
      .meta_rd_req_o    (meta_rd_req),
      .meta_rd_id_o     (meta_rd_id),
      .meta_rd_valid_i  (meta_rd_valid),
      .meta_rd_data_i   (meta_rd_data),
      .meta_rd_double_i (meta_rd_double),
      .meta_wr_o        (meta_wr),
      .meta_wr_id_o     (meta_wr_id),
      .meta_wr_data_o   (meta_wr_data),
      .reclaim_o        (reclaim),
      .reclaim_id_o     (reclaim_id),
      .reclaim_seq_o    (reclaim_seq),
      .err_o            (err),
      .restart_o        (restart)
  );

  int errors = 0;

  function automatic void fail_check(string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endfunction

  // ===========================================================================
  // Array model
  // ===========================================================================

  // Unwritten words read as the clean pattern
  hf_word_t          ent_mem            [NUM_LEVELS] [int];
  hf_header_t        hdr_mem            [NUM_LEVELS] [int];
  logic       [31:0] res_mem            [         3] [int];
  bit                ent_bad            [NUM_LEVELS] [int];
  hf_header_t        root_q             [NUM_TABLES];
  int                grant_percent = 88;
  bit                next_offered_q = 1'b0;
  hf_rd_req_t        next_req_q;
  bit                rd_gnt_prev_q = 1'b0;
  int unsigned       back_to_back_grants = 0;

  function automatic int addr_key(logic [BANK_W-1:0] bank, logic [ROW_W-1:0] row);
    return int'(row) * NUM_BANKS + int'(bank);
  endfunction

  function automatic hf_word_t ent_read(int level, int key);
    return ent_mem[level].exists(key) ? ent_mem[level][key] : CLEAN_WORD;
  endfunction

  function automatic hf_header_t hdr_read(int level, int chunk);
    return hdr_mem[level].exists(chunk) ? hdr_mem[level][chunk] : CLEAN_HEADER;
  endfunction

  function automatic hf_rd_rsp_t array_read(hf_rd_req_t req, output int sched);
    hf_rd_rsp_t rsp;
    int code;
    int key;
    code = int'(req.array);
    key  = addr_key(req.bank, req.row);
    rsp  = '0;
    if (code < NUM_LEVELS) begin
      sched    = code;
      rsp.data = ent_read(code, key);
      if (ent_bad[code].exists(key)) begin
        rsp.double = 1'b1;
      end
    end else if (code > 8 && code < 8 + NUM_LEVELS) begin
      sched    = NUM_LEVELS + code - 9;
      rsp.data = WORD_DATA_W'(hdr_read(code - 8, key));
    end else begin
      sched    = SCHED_NH + code - int'(ARR_NH);
      rsp.data = res_mem[code-int'(ARR_NH)].exists(key) ? res_mem[code-int'(ARR_NH)][key] : '0;
    end
    return rsp;
  endfunction

  function automatic void apply_op(hf_wq_op_t op);
    int code;
    int key;
    code = int'(op.array);
    key  = addr_key(op.bank, op.row);
    if (code < NUM_LEVELS) begin
      hf_word_t word;
      hf_word_t data;
      word = ent_read(code, key);
      data = hf_word_t'(op.data);
      for (int lane = 0; lane < LANES; lane++) begin
        if (op.lanes[lane]) begin
          word[lane] = data[lane];
        end
      end
      ent_mem[code][key] = word;
    end else if (op.array == ARR_HDR_ROOT) begin
      root_q[op.row] = hf_header_t'(op.data[HDR_DATA_W-1:0]);
    end else if (code > 8 && code < 8 + NUM_LEVELS) begin
      hdr_mem[code-8][key] = hf_header_t'(op.data[HDR_DATA_W-1:0]);
    end else begin
      res_mem[code-int'(ARR_NH)][key] = op.data[31:0];
    end
  endfunction

  // Three-cycle read pipeline
  typedef struct {
    bit         valid;
    int         sched;
    hf_rd_rsp_t rsp;
  } rsp_slot_t;

  rsp_slot_t rsp_pipe[3];

  always_comb begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      rd_rsp_valid[s] = rsp_pipe[2].valid && (rsp_pipe[2].sched == s);
      rd_rsp[s]       = rsp_pipe[2].rsp;
    end
    for (int t = 0; t < NUM_TABLES; t++) begin
      root_hdr[t] = root_q[t];
    end
  end

  // ===========================================================================
  // Write queue, sequencer and allocator models
  // ===========================================================================

  hf_wq_op_t               wq               [    NUM_WQ] [$];
  bit                      committed        [int];
  bit                      aborted          [int];
  bit                      ended            [int];
  bit                      started          [int];
  int                      fresh_left       [int];
  int                      live_left        [int];
  hf_cpl_t                 cpl_of           [int];
  int                      next_cpl = 0;
  int                      cpl_count = 0;
  int                      last_live = -100;
  int                      cycle = 0;
  hf_cpl_t                 cpl_log          [         $];
  int                      cpl_cycle        [         $];

  logic      [CHUNK_W-1:0] free_list        [NUM_LEVELS] [$];
  int                      pop_delay        [NUM_LEVELS];
  bit                      pop_err_next     [NUM_LEVELS];
  bit                      allocated        [NUM_LEVELS] [int];

  // Chunk records, reclamation and cleaning
  typedef struct {
    int level;
    int id;
    int seq;
    int ready;
  } reclaim_t;

  hf_meta_t meta_mem    [NUM_LEVELS] [int];
  bit       meta_bad    [NUM_LEVELS] [int];
  reclaim_t reclaim_list[         $];
  bit       mrd_p1      [NUM_LEVELS];
  hf_meta_t mrd_data1   [NUM_LEVELS];
  bit       mrd_bad1    [NUM_LEVELS];
  int       reuse_last  [NUM_LEVELS];

  function automatic int reclaim_count(int level);
    int count;
    count = 0;
    foreach (reclaim_list[i]) if (reclaim_list[i].level == level) count++;
    return count;
  endfunction

  function automatic bit reclaiming(int level, int id);
    foreach (reclaim_list[i]) begin
      if (reclaim_list[i].level == level && reclaim_list[i].id == id) return 1;
    end
    return 0;
  endfunction

  // Word w of chunk c is bank w[2:0], row {c, w[5:3]}
  function automatic int chunk_word_key(int chunk, int word);
    return chunk * CHUNK_WORDS + word;
  endfunction

  // Cleaning rewrites only the words the record marks dirty, as the
  // allocator does, so a missing dirty bit leaves a stale word behind
  function automatic void clean_chunk(int level, int id);
    hf_meta_t meta;
    meta = meta_mem[level].exists(id) ? meta_mem[level][id] : '0;
    for (int w = 0; w < CHUNK_WORDS; w++) begin
      if (meta.dirty_mask[w] || meta_bad[level].exists(id))
        ent_mem[level].delete(chunk_word_key(id, w));
    end
    hdr_mem[level].delete(id);
    meta_mem[level].delete(id);
    meta_bad[level].delete(id);
    allocated[level].delete(id);
    free_list[level].push_back(CHUNK_W'(id));
  endfunction

  function automatic bit live_clear(int seq);
    for (int older = next_cpl; older < seq; older++) begin
      if (live_left.exists(older) && live_left[older] != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit op_eligible(hf_wq_op_t op, int seq);
    if (!committed.exists(seq)) begin
      return 1'b0;
    end
    if (op.cls == WQ_FRESH) begin
      return 1'b1;
    end
    return (!fresh_left.exists(seq) || fresh_left[seq] == 0) && live_clear(seq);
  endfunction

  // Sequence numbers seen by the model are unwrapped
  function automatic int full_seq(logic [SEQ_W-1:0] seq);
    int base;
    base = next_cpl & ~((1 << SEQ_W) - 1);
    if (int'(seq) < (next_cpl & ((1 << SEQ_W) - 1))) begin
      base += (1 << SEQ_W);
    end
    return base + int'(seq);
  endfunction

  // Watchdog: a command that never completes fails the test
  localparam int unsigned WATCHDOG_CYCLES = 500_000;
  int unsigned quiet_cycles = 0;
  int unsigned seen_cpl = 0;

  always @(posedge clk) begin
    if (cpl_log.size() != seen_cpl || expect_cpl.size() <= cpl_log.size()) begin
      seen_cpl     <= cpl_log.size();
      quiet_cycles <= 0;
    end else begin
      quiet_cycles <= quiet_cycles + 1;
      if (quiet_cycles == WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: no completion for %0d cycles", WATCHDOG_CYCLES);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // Ops performed by the arrays
      for (int q = 0; q < NUM_WQ; q++) begin
        if (wq[q].size() > 0 && ($urandom_range(99) < 75)) begin
          hf_wq_op_t op;
          int seq;
          op  = wq[q][0];
          seq = full_seq(op.seq);
          if (op_eligible(op, seq)) begin
            void'(wq[q].pop_front());
            apply_op(op);
            if (op.cls == WQ_FRESH) begin
              fresh_left[seq]--;
            end else begin
              live_left[seq]--;
              last_live = cycle;
            end
          end
        end
      end

      // The next read offered with a granted read is the following head
      if (next_offered_q && !(rd_valid && rd_req == next_req_q)) begin
        fail_check("offered next read is not the following head");
      end
      if (rd_next_valid && !rd_valid) fail_check("next read offered without a head");
      next_offered_q <= rd_valid && rd_gnt && rd_next_valid;
      next_req_q     <= rd_next_req;
      if (rd_valid && rd_gnt && rd_gnt_prev_q) back_to_back_grants++;
      rd_gnt_prev_q <= rd_valid && rd_gnt;

      // Planner reads, after this cycle's writes
      rsp_pipe[2] <= rsp_pipe[1];
      rsp_pipe[1] <= rsp_pipe[0];
      rsp_pipe[0].valid <= 1'b0;
      if (rd_valid && rd_gnt) begin
        int sched;
        hf_rd_rsp_t rsp;
        for (int q = 0; q < NUM_WQ; q++) begin
          foreach (wq[q][i]) begin
            if (wq[q][i].array == rd_req.array && wq[q][i].bank == rd_req.bank &&
                wq[q][i].row == rd_req.row) begin
              // A walk read ahead may be overtaken after its hazard check,
              // but only by a write that marked its command stale or that
              // leaves the lanes it decides from alone
              if (front_read_allowed(wq[q][i])) begin
                overtaken_reads++;
              end else begin
                fail_check("planner read granted over a queued write to its word");
              end
            end
          end
        end
        rsp = array_read(rd_req, sched);
        rsp_pipe[0].valid <= 1'b1;
        rsp_pipe[0].sched <= sched;
        rsp_pipe[0].rsp   <= rsp;
      end

      // Pushes, commit, abort and end
      for (int q = 0; q < NUM_WQ; q++) begin
        if (wq_push[q]) begin
          int seq;
          seq = full_seq(wq_op.seq);
          if (wq[q].size() >= WQ_DEPTH) fail_check("push to a full queue");
          if (committed.exists(seq) == 0 && aborted.exists(seq)) fail_check("push after abort");
          wq[q].push_back(wq_op);
          started[seq] = 1;
          if (wq_op.cls == WQ_FRESH) begin
            if (live_left.exists(seq) && live_left[seq] > 0) fail_check("FRESH op after LIVE");
            fresh_left[seq] = fresh_left.exists(seq) ? fresh_left[seq] + 1 : 1;
          end else begin
            live_left[seq] = live_left.exists(seq) ? live_left[seq] + 1 : 1;
          end
        end
      end
      if (seq_commit) begin
        committed[full_seq(seq_id)] = 1;
        started[full_seq(seq_id)]   = 1;
      end
      if (seq_abort) begin
        int seq;
        seq = full_seq(seq_id);
        if (committed.exists(seq)) fail_check("abort after commit");
        aborted[seq] = 1;
        started[seq] = 1;
        for (int q = 0; q < NUM_WQ; q++) begin
          for (int i = wq[q].size() - 1; i >= 0; i--) begin
            if (full_seq(wq[q][i].seq) == seq) wq[q].delete(i);
          end
        end
        fresh_left[seq] = 0;
        live_left[seq]  = 0;
      end
      if (cmd_end) begin
        int seq;
        seq = full_seq(cmd_end_seq);
        if (ended.exists(seq)) fail_check("command ended twice");
        if (!committed.exists(seq) && !aborted.exists(seq))
          fail_check("end before commit or abort");
        ended[seq]   = 1;
        started[seq] = 1;
        cpl_of[seq]  = cmd_end_cpl;
        if (!fresh_left.exists(seq)) fresh_left[seq] = 0;
        if (!live_left.exists(seq)) live_left[seq] = 0;
      end

      // In-order completion
      done_valid <= 1'b0;
      if (ended.exists(next_cpl) && fresh_left[next_cpl] == 0 && live_left[next_cpl] == 0) begin
        cpl_log.push_back(cpl_of[next_cpl]);
        cpl_cycle.push_back(cycle);
        done_valid <= 1'b1;
        done_seq   <= SEQ_W'(next_cpl);
        started.delete(next_cpl);
        next_cpl++;
      end

      // Records: read two cycles ahead of the answer, before this cycle's writes
      for (int l = 1; l < NUM_LEVELS; l++) begin
        meta_rd_valid[l]  <= mrd_p1[l];
        meta_rd_data[l]   <= mrd_data1[l];
        meta_rd_double[l] <= mrd_p1[l] && mrd_bad1[l];
        mrd_p1[l] = meta_rd_req[l];
        if (meta_rd_req[l]) begin
          int id;
          id = int'(meta_rd_id[l]);
          if (meta_wr[l]) fail_check("record read and write in one cycle");
          if (!allocated[l].exists(id))
            fail_check($sformatf("record read of free chunk %0d/%0d", l, id));
          mrd_data1[l] = meta_mem[l].exists(id) ? meta_mem[l][id] : '0;
          mrd_bad1[l]  = meta_bad[l].exists(id);
        end
        if (meta_wr[l]) begin
          meta_mem[l][int'(meta_wr_id[l])] = meta_wr_data[l];
          meta_bad[l].delete(int'(meta_wr_id[l]));
        end
        if (reclaim[l]) begin
          reclaim_t r;
          r.level = l;
          r.id    = int'(reclaim_id[l]);
          r.seq   = full_seq(reclaim_seq[l]);
          r.ready = -1;
          if (!allocated[l].exists(r.id)) fail_check("reclaim of a free chunk");
          if (reclaiming(l, r.id)) fail_check("chunk reclaimed twice");
          if (reclaim_count(l) >= 8) fail_check("more than eight chunks wait for reclamation");
          reclaim_list.push_back(r);
        end
      end
      for (int i = reclaim_list.size() - 1; i >= 0; i--) begin
        if (reclaim_list[i].ready < 0 && next_cpl > reclaim_list[i].seq) begin
          reclaim_list[i].ready = cycle + LOOKUP_LATENCY + $urandom_range(40, 4);
        end else if (reclaim_list[i].ready >= 0 && cycle >= reclaim_list[i].ready) begin
          clean_chunk(reclaim_list[i].level, reclaim_list[i].id);
          reuse_last[reclaim_list[i].level] = reclaim_list[i].id;
          reclaim_list.delete(i);
        end
      end

      // Allocator
      pop_valid <= '0;
      for (int l = 1; l < NUM_LEVELS; l++) begin
        if (push[l]) begin
          if (!allocated[l].exists(int'(push_id[l]))) fail_check("push of a chunk never popped");
          allocated[l].delete(int'(push_id[l]));
          free_list[l].push_front(push_id[l]);
        end
        if (meta_wr[l]) begin
          if (!allocated[l].exists(int'(meta_wr_id[l]))) fail_check("metadata of a free chunk");
          if (!meta_wr_data[l].allocated) fail_check("metadata not marked allocated");
        end
        if (pop_req[l]) begin
          if (pop_delay[l] != 0) fail_check("second pop outstanding");
          pop_delay[l] = $urandom_range(4, 1);
        end else if (pop_delay[l] > 0) begin
          pop_delay[l]--;
          if (pop_delay[l] == 0) begin
            pop_valid[l] <= 1'b1;
            pop_err[l]   <= pop_err_next[l];
            pop_id[l]    <= free_list[l][0];
            if (!pop_err_next[l]) begin
              allocated[l][int'(free_list[l][0])] = 1;
            end
            void'(free_list[l].pop_front());
            pop_err_next[l] = 1'b0;
          end
        end
      end
    end
  end

  // Level-16 sweep: every bank walks the table's rows when a random idle
  // slot allows, and words with inheriting pivots or errors are kept
  localparam int SWEEP_ROWS = entry_rows(0) / NUM_TABLES;

  bit           sweep_active = 1'b0;
  int           sweep_tbl;
  int           sweep_ptr    [NUM_BANKS];
  hf_rd_rsp_t   sweep_kept_rsp[$];
  int           sweep_kept_index[$];
  int unsigned  sweep_words = 0;

  always @(posedge clk) begin
    if (sw_pop) begin
      if (sweep_kept_rsp.size() == 0) fail_check("sweep pop without a word");
      else begin
        void'(sweep_kept_rsp.pop_front());
        void'(sweep_kept_index.pop_front());
      end
    end
    if (sw_start) begin
      if (sweep_active) fail_check("sweep started twice");
      if (!drained) fail_check("sweep started before the queues drained");
      sweep_active = 1'b1;
      sweep_tbl    = int'(sw_tbl);
      foreach (sweep_ptr[b]) sweep_ptr[b] = 0;
    end else if (sweep_active) begin
      bit all_done;
      all_done = 1'b1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (sweep_ptr[b] < SWEEP_ROWS && sweep_kept_rsp.size() < 16 &&
            $urandom_range(7) != 0) begin
          hf_rd_req_t req;
          hf_rd_rsp_t rsp;
          hf_word_t   word;
          bit         keep;
          int         sched;
          req       = '0;
          req.array = ARR_ENT_L16;
          req.bank  = BANK_W'(b);
          req.row   = ROW_W'(sweep_tbl * SWEEP_ROWS + sweep_ptr[b]);
          rsp       = array_read(req, sched);
          word      = hf_word_t'(rsp.data);
          keep      = rsp.single || rsp.double;
          for (int lane = 0; lane < LANES; lane++) begin
            if (word[lane].child && word[lane].inherited) keep = 1'b1;
          end
          if (keep) begin
            sweep_kept_rsp.push_back(rsp);
            sweep_kept_index.push_back((sweep_ptr[b] * NUM_BANKS + b) * LANES);
          end
          sweep_ptr[b]++;
          sweep_words++;
        end
        if (sweep_ptr[b] < SWEEP_ROWS) all_done = 1'b0;
      end
      if (all_done && sweep_kept_rsp.size() == 0) sweep_active = 1'b0;
    end
    #0.2;
    sw_busy  = sweep_active;
    sw_valid = (sweep_kept_rsp.size() != 0);
    sw_rsp   = sw_valid ? sweep_kept_rsp[0] : '0;
    sw_index = sw_valid ? ROOT_BITS'(sweep_kept_index[0]) : '0;
  end

  // The queues count the op pushed in the cycle of a check as queued
  assign hz_hit_push = (wq_push != '0) && (wq_op.array == hz_req.array) &&
      (wq_op.bank == hz_req.bank) && (wq_op.row == hz_req.row);

  // Inputs that answer this cycle's requests
  always @(posedge clk) begin
    #0.2;
    hz_hit = 1'b0;
    for (int q = 0; q < NUM_WQ; q++) begin
      wq_full[q] = (wq[q].size() >= WQ_DEPTH);
      foreach (wq[q][i]) begin
        if (wq[q][i].array == hz_req.array && wq[q][i].bank == hz_req.bank &&
            wq[q][i].row == hz_req.row) begin
          hz_hit = 1'b1;
        end
      end
    end
    rd_gnt   = ($urandom_range(99) < grant_percent);
    inflight = 4'(started.num());
    drained  = (cycle - last_live > LOOKUP_LATENCY);
    for (int q = 0; q < NUM_WQ; q++) begin
      if (wq[q].size() != 0) drained = 1'b0;
    end
    for (int l = 0; l < NUM_LEVELS; l++) begin
      pool_free[l]       = (l == 0) ? '0 : 16'(free_list[l].size());
      pool_reclaiming[l] = (l == 0) ? '0 : 16'(reclaim_count(l));
    end
  end

  // ===========================================================================
  // Reference model and command stream state
  // ===========================================================================

  // Prefix set per table, keyed by length and masked prefix
  typedef struct {
    int                  length;
    logic [63:0]         prefix;
    logic [NH_IDX_W-1:0] nh;
  } route_t;

  logic [NH_IDX_W-1:0] routes     [NUM_TABLES] [int][logic [63:0]];
  bit                  chunks     [NUM_TABLES] [int][logic [63:0]];
  int                  chunks_used[NUM_LEVELS];

  hf_cmd_t            cmd_fifo          [$];
  hf_cpl_t            expect_cpl        [$];
  int                 tag_next = 1;
  int                 status_seen       [int][int];
  int                 default_route_cmds = 0;
  int                 wide_range_cmds = 0;
  int                 lookups_checked = 0;
  int                 meta_checked = 0;
  logic        [63:0] bases             [8];
  hf_err_rpt_t        err_log           [$];

  // Cycle-level command source
  assign cmd_valid = (cmd_fifo.size() > 0);
  assign cmd       = cmd_valid ? cmd_fifo[0] : '0;
  assign cpl_free  = 9'd200;

  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      note_take();
      void'(cmd_fifo.pop_front());
    end
  end

  always @(posedge clk) begin
    if (rst_n && err.valid) err_log.push_back(err);
  end

  // ===========================================================================
  // Takes, command summaries and idle
  // ===========================================================================

  // Chunks each command popped and kept, returned and handed to reclamation,
  // as the allocator model sees them, by unwrapped sequence number
  int unsigned                  takes = 0;
  int unsigned                  ends = 0;
  int unsigned                  idle_cycles = 0;
  int unsigned                  summaries_popped = 0;
  int unsigned                  summaries_unlinked = 0;
  logic        [   TABLE_W-1:0] take_tbl         [int];
  logic        [NUM_LEVELS-1:0] pops_of          [int];
  logic        [NUM_LEVELS-1:0] returns_of       [int];
  logic        [NUM_LEVELS-1:0] reclaims_of      [int];
  int                           held             [NUM_LEVELS];

  initial foreach (held[l]) held[l] = 0;

  // Sequence numbers of commands not yet ended, unwrapped from the oldest
  function automatic int open_seq(logic [SEQ_W-1:0] seq);
    return int'(ends) + int'(SEQ_W'(seq - SEQ_W'(ends)));
  endfunction

  // Called where the command source takes its command, in the same cycle
  function automatic void note_take();
    if (!take) fail_check("command taken without the take flag");
    if (take_seq != SEQ_W'(takes)) fail_check($sformatf("take %0d numbered %0d", takes, take_seq));
    take_tbl[takes]    = cmd.tbl;
    pops_of[takes]     = '0;
    returns_of[takes]  = '0;
    reclaims_of[takes] = '0;
    takes++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int back_seq;
      back_seq = open_seq(seq_id);
      for (int l = 0; l < NUM_LEVELS; l++) begin
        if (pop_valid[l] && !pop_err[l]) pops_of[back_seq][l] = 1'b1;
        if (push[l]) returns_of[back_seq][l] = 1'b1;
        if (reclaim[l]) reclaims_of[open_seq(reclaim_seq[l])][l] = 1'b1;
      end
      if (cmd_end) begin
        int                    seq;
        logic [NUM_LEVELS-1:0] kept;
        seq = open_seq(cmd_end_seq);
        if (seq != int'(ends)) fail_check($sformatf("end of %0d out of take order", seq));
        ends++;
        kept = (cmd_end_cpl.status == ST_OK) ? (pops_of[seq] & ~returns_of[seq]) : '0;
        if (cmd_end_sum.tbl != take_tbl[seq]) fail_check($sformatf("summary of %0d: table", seq));
        if (cmd_end_sum.popped != kept) begin
          fail_check($sformatf("summary of %0d: popped %b, kept %b", seq, cmd_end_sum.popped,
                               kept));
        end
        if (cmd_end_sum.unlinked != reclaims_of[seq]) begin
          fail_check($sformatf("summary of %0d: unlinked %b, reclaimed %b", seq,
                               cmd_end_sum.unlinked, reclaims_of[seq]));
        end
        if ((cmd_end_cpl.status != ST_OK) && (reclaims_of[seq] != '0)) begin
          fail_check($sformatf("failed command %0d reclaimed a chunk", seq));
        end
        for (int l = 0; l < NUM_LEVELS; l++) begin
          held[l] += int'(cmd_end_sum.popped[l]) - int'(cmd_end_sum.unlinked[l]);
        end
        if (cmd_end_sum.popped != '0) summaries_popped++;
        if (cmd_end_sum.unlinked != '0) summaries_unlinked++;
        take_tbl.delete(seq);
        pops_of.delete(seq);
        returns_of.delete(seq);
        reclaims_of.delete(seq);
      end
    end
  end

  // While the planner is idle, every chunk out of the free list is held by
  // the summaries of ended commands or waits for reclamation
  always @(posedge clk) begin
    #0.3;
    if (rst_n && planner_idle) begin
      idle_cycles++;
      if (takes != ends) fail_check("planner idle with a command not ended");
      for (int l = 1; l < NUM_LEVELS; l++) begin
        if (pop_delay[l] != 0) fail_check("planner idle with a pop outstanding");
        if (allocated[l].num() != held[l] + reclaim_count(l)) begin
          fail_check($sformatf("idle level %0d: %0d chunks allocated, %0d held, %0d reclaiming",
                               l, allocated[l].num(), held[l], reclaim_count(l)));
        end
      end
    end
  end

  // ===========================================================================
  // Walk front
  // ===========================================================================

  int overtaken_reads = 0;
  int lane_overtaken_reads = 0;
  int restarts = 0;
  int replays = 0;
  int front_reads = 0;
  int front_stale_pushes = 0;

  // Head read of the planner's read port as a front walk read that the
  // queued write may overtake
  function automatic bit front_read_allowed(hf_wq_op_t op);
    int tag;
    int slot;
    logic [LANES-1:0] lanes;
    tag = int'(dut.u_port.u_read.slot_q[0].tag);
    if (((tag >> dut.PUSH_TAG_W) & 1) != 0) return 0;
    if (((tag >> dut.FRONT_TAG_W) & 1) == 0) return 0;
    slot = (tag >> 1) & (dut.SEQ_SLOTS - 1);
    if (dut.u_front.stale_q[slot] || dut.u_front.stale_set[slot]) return 1;
    lanes = (int'(op.array) < NUM_LEVELS) ? op.lanes : '1;
    if ((lanes & dut.u_front.read_lanes[slot]) == '0) begin
      lane_overtaken_reads++;
      return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (restart) restarts++;
      if (dut.take && dut.next_replay) replays++;
      if (dut.u_front.rd_valid_o && dut.u_front.rd_ready_i) front_reads++;
      if (dut.u_front.stale_set != '0) front_stale_pushes++;
      // A restart follows a walk left stale, and a replayed walk was never hit
      if (dut.take && dut.next_replay && (dut.u_front.stale_q[dut.next_seq[2:0]] ||
                                           dut.u_front.stale_set[dut.next_seq[2:0]])) begin
        fail_check("words of a stale walk replayed");
      end
    end
  end

  // ===========================================================================
  // Reference model, checks and tests
  // ===========================================================================

  // The checks and tests are methods of a class because Verilator inlines
  // every module task and function into its caller, which turned the main
  // initial block into one routine too large to compile
  class hf_planner_tests;

    // =========================================================================
    // Reference model
    // =========================================================================

    function logic [63:0] mask_prefix(logic [63:0] prefix, int length);
      return (length == 0) ? 64'd0 : prefix & ~(64'hffff_ffff_ffff_ffff >> length);
    endfunction

    function int depth_of(int level);
      return ROOT_BITS + STRIDE * level;
    endfunction

    function int target_of(int length);
      return (length <= ROOT_BITS) ? 0 : (length - ROOT_BITS + STRIDE - 1) / STRIDE;
    endfunction

    function route_t lpm(int tbl, logic [63:0] key, int max_length);
      route_t best;
      best.length = -1;
      best.prefix = '0;
      best.nh     = '0;
      for (int length = max_length; length >= 0; length--) begin
        logic [63:0] masked;
        masked = mask_prefix(key, length);
        if (routes[tbl].exists(length) && routes[tbl][length].exists(masked)) begin
          best.length = length;
          best.prefix = masked;
          best.nh     = routes[tbl][length][masked];
          return best;
        end
      end
      return best;
    endfunction

    // Status by the routes that hold the entries of the range
    function hf_status_e expect_status(int op, int tbl, logic [63:0] prefix, int length);
      int target;
      int entry_depth;
      int entries;
      bit held;
      bit shorter;
      target      = target_of(length);
      entry_depth = depth_of(target);
      entries     = 1 << (entry_depth - length);
      held        = 0;
      shorter     = 0;
      for (int e = 0; e < entries; e++) begin
        logic [63:0] block;
        route_t route;
        block = prefix | (64'(e) << (64 - entry_depth));
        route = lpm(tbl, block, entry_depth);
        if (route.length == length) held = 1;
        if (route.length < length) shorter = 1;
      end
      if (op == OP_ADD) return held ? ST_EXISTS : ST_OK;
      if (held) return ST_OK;
      return shorter ? ST_NOT_FOUND : ST_OK;
    endfunction

    // A chunk exists while some route below its path is longer than the
    // depth above it; collapse keeps the design to that rule.
    function void recount_chunks();
      for (int level = 1; level < NUM_LEVELS; level++) chunks_used[level] = 0;
      for (int tbl = 0; tbl < NUM_TABLES; tbl++) begin
        chunks[tbl].delete();
        foreach (routes[tbl][length]) begin
          foreach (routes[tbl][length][prefix]) begin
            for (int level = 1; level <= target_of(length) && level < NUM_LEVELS; level++) begin
              logic [63:0] path;
              path = mask_prefix(prefix, depth_of(level - 1));
              if (!(chunks[tbl].exists(level) && chunks[tbl][level].exists(path))) begin
                chunks[tbl][level][path] = 1;
                chunks_used[level]++;
              end
            end
          end
        end
      end
    endfunction

    function bit pools_cover(int tbl, logic [63:0] prefix, int length);
      for (int level = 1; level <= target_of(length); level++) begin
        logic [63:0] path;
        path = mask_prefix(prefix, depth_of(level - 1));
        if (!(chunks[tbl].exists(
                level
            ) && chunks[tbl][level].exists(
                path
            )) && chunks_used[level] >= pool_chunks(
                level
            )) begin
          return 0;
        end
      end
      return 1;
    endfunction

    // =========================================================================
    // Command stream
    // =========================================================================

    function hf_cmd_t base_cmd(hf_opcode_e opcode, int tbl);
      hf_cmd_t c;
      c        = '0;
      c.opcode = 8'(opcode);
      c.tbl    = TABLE_W'(tbl);
      c.tag    = SWTAG_W'(tag_next);
      tag_next++;
      return c;
    endfunction


    function void queue_cmd(hf_cmd_t c, hf_status_e status, logic [31:0] data = '0);
      hf_cpl_t e;
      status_seen[int'(c.opcode)][int'(status)]++;
      if (c.opcode inside {8'(OP_ADD), 8'(OP_DELETE), 8'(OP_MODIFY)}) begin
        if (c.length == 0) default_route_cmds++;
        else if (depth_of(target_of(int'(c.length))) - int'(c.length) > 2) wide_range_cmds++;
      end
      e        = '0;
      e.tag    = c.tag;
      e.opcode = c.opcode;
      e.status = status;
      e.data   = data;
      cmd_fifo.push_back(c);
      expect_cpl.push_back(e);
    endfunction

    // Prefix command with its expected status; the reference applies it
    function bit prefix_cmd(hf_opcode_e opcode, int tbl, logic [63:0] prefix, int length,
                                      int nh);
      hf_cmd_t    c;
      hf_status_e status;
      route_t     repl;
      int         max_length;
      max_length = table_cfg[tbl].ipv6 ? IPV6_DEPTH : IPV4_DEPTH;
      prefix     = mask_prefix(prefix, length);
      c          = base_cmd(opcode, tbl);
      c.prefix   = prefix;
      c.length   = PLEN_W'(length);
      c.nh       = NH_IDX_W'(nh);
      if (length > max_length) begin
        queue_cmd(c, ST_BAD_ARG);
        return 1;
      end
      if (length == 0) begin
        bit present;
        present = routes[tbl].exists(0) && routes[tbl][0].exists(64'd0);
        if (opcode == OP_ADD) status = present ? ST_EXISTS : ST_OK;
        else status = present ? ST_OK : ST_NOT_FOUND;
      end else begin
        status = expect_status(opcode, tbl, prefix, length);
      end
      if (opcode == OP_DELETE) begin
        // Replacement: longest remaining route that covers the prefix
        repl          = lpm(tbl, prefix, length - 1);
        c.repl_valid  = (repl.length >= 0);
        c.repl_length = PLEN_W'(repl.length < 0 ? 0 : repl.length);
        c.nh          = repl.length < 0 ? '0 : repl.nh;
      end
      if (opcode == OP_ADD && status == ST_OK && length > 0 && !pools_cover(
              tbl, prefix, length
          )) begin
        status = ST_NO_SPACE;
      end
      queue_cmd(c, status);
      if (status == ST_OK) begin
        unique case (opcode)
          OP_ADD: begin
            routes[tbl][length][prefix] = NH_IDX_W'(nh);
          end
          OP_DELETE: begin
            if (routes[tbl].exists(length)) routes[tbl][length].delete(prefix);
          end
          default: begin
            if (routes[tbl].exists(length) && routes[tbl][length].exists(prefix)) begin
              routes[tbl][length][prefix] = NH_IDX_W'(nh);
            end
          end
        endcase
        recount_chunks();
      end
      return 1;
    endfunction

    // =========================================================================
    // Checks
    // =========================================================================

    function void check_completions();
      while (cpl_log.size() > 0) begin
        hf_cpl_t got;
        hf_cpl_t want;
        got = cpl_log.pop_front();
        if (expect_cpl.size() == 0) begin
          fail_check("completion without a command");
          return;
        end
        want = expect_cpl.pop_front();
        if (got !== want) begin
          fail_check($sformatf(
                     "completion tag %0d op %0d: got status %s data %h, want %s data %h",
                     want.tag,
                     want.opcode,
                     got.status.name(),
                     got.data,
                     want.status.name(),
                     want.data
                     ));
        end
      end
    endfunction

    // Walk the array model as a lookup would
    function route_t walk(int tbl, logic [63:0] key);
      route_t     route;
      int         level;
      int         chunk;
      hf_entry_t  entry;
      hf_header_t header;
      route.length = -1;
      route.prefix = '0;
      route.nh     = '0;
      level        = 0;
      chunk        = 0;
      forever begin
        logic     [15:0] index;
        hf_word_t        word;
        int              key_row;
        if (level == 0) begin
          index   = key[63:48];
          key_row = int'({TABLE_W'(tbl), index[15:5]});
        end else begin
          index   = 16'(8'(key >> (48 - 8 * level)));
          key_row = chunk * 8 + int'(index[7:5]);
        end
        word  = ent_read(level, key_row * NUM_BANKS + int'(index[4:2]));
        entry = word[index[1:0]];
        if (entry.child) begin
          if (level == NUM_LEVELS - 1) begin
            route.length = -2;
            return route;
          end
          level++;
          chunk = int'(entry.payload);
          continue;
        end
        if (!entry.inherited) begin
          route.length = (level == 0) ? int'(entry.length) :
                                       depth_of(level - 1) + int'(entry.length);
          route.nh = entry.payload;
          return route;
        end
        header = (level == 0) ? root_q[tbl] : hdr_read(level, chunk);
        if (header.valid) begin
          route.length = int'(header.length);
          route.nh     = header.nh;
        end
        return route;
      end
    endfunction


    function void check_key(int tbl, logic [63:0] key);
      route_t want;
      route_t got;
      int     max_length;
      max_length = table_cfg[tbl].ipv6 ? IPV6_DEPTH : IPV4_DEPTH;
      if (!table_cfg[tbl].ipv6) key[31:0] = '0;
      want = lpm(tbl, key, max_length);
      got  = walk(tbl, key);
      lookups_checked++;
      if (want.length != got.length || (want.length >= 0 && want.nh != got.nh)) begin
        fail_check($sformatf(
                   "lookup table %0d key %h: got /%0d nh %0d, want /%0d nh %0d",
                   tbl,
                   key,
                   got.length,
                   got.nh,
                   want.length,
                   want.nh
                   ));
      end
    endfunction

    function void check_lookups(int random_keys);
      for (int tbl = 0; tbl < NUM_TABLES; tbl++) begin
        foreach (routes[tbl][length]) begin
          foreach (routes[tbl][length][prefix]) begin
            check_key(tbl, prefix);
            check_key(tbl, prefix | (64'hffff_ffff_ffff_ffff >> length));
            check_key(tbl, prefix | ({$urandom, $urandom} >> length));
          end
        end
        for (int i = 0; i < random_keys; i++) begin
          check_key(tbl, {$urandom, $urandom});
        end
      end
    endfunction

    // Chunk records against the array model, and allocated against reachable

    function void mark_reachable(int level, int chunk, ref bit seen[NUM_LEVELS][int]);
      if (level >= NUM_LEVELS) begin
        fail_check("pivot below the last level");
        return;
      end
      if (seen[level].exists(chunk))
        fail_check($sformatf("chunk %0d/%0d linked twice", level, chunk));
      seen[level][chunk] = 1;
      for (int w = 0; w < CHUNK_WORDS; w++) begin
        hf_word_t word;
        word = ent_read(level, chunk_word_key(chunk, w));
        for (int lane = 0; lane < LANES; lane++) begin
          if (word[lane].child) mark_reachable(level + 1, int'(word[lane].payload), seen);
        end
      end
    endfunction

    function void check_structure();
      bit seen[NUM_LEVELS][int];
      foreach (ent_mem[0][key]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (ent_mem[0][key][lane].child)
            mark_reachable(1, int'(ent_mem[0][key][lane].payload), seen);
        end
      end
      for (int l = 1; l < NUM_LEVELS; l++) begin
        foreach (seen[l][id]) begin
          if (!allocated[l].exists(id) || reclaiming(l, id))
            fail_check($sformatf("reachable chunk %0d/%0d not allocated", l, id));
        end
        if (held[l] != seen[l].num()) begin
          fail_check($sformatf("level %0d: summaries hold %0d chunks, %0d reachable", l, held[l],
                               seen[l].num()));
        end
        foreach (allocated[l][id]) begin
          hf_meta_t want;
          hf_meta_t got;
          if (reclaiming(l, id)) continue;
          if (!seen[l].exists(id)) begin
            fail_check($sformatf("allocated chunk %0d/%0d unreachable", l, id));
            continue;
          end
          want = '0;
          for (int w = 0; w < CHUNK_WORDS; w++) begin
            hf_word_t word;
            word = ent_read(l, chunk_word_key(id, w));
            for (int lane = 0; lane < LANES; lane++) begin
              if (word[lane].child) want.pivots++;
              else if (!word[lane].inherited) want.owns++;
              if (word[lane].child && word[lane].inherited) want.inherit_mask[w] = 1'b1;
            end
            if (word != CLEAN_WORD) want.dirty_mask[w] = 1'b1;
          end
          // The planner takes header routes from the header array, so the
          // record's header copy is not compared
          want.header = hdr_read(l, id);
          got = meta_mem[l].exists(id) ? meta_mem[l][id] : '0;
          meta_checked++;
          if (got.pivots != want.pivots || got.owns != want.owns ||
              got.inherit_mask != want.inherit_mask ||
              (want.dirty_mask & ~got.dirty_mask) != '0 || !got.allocated) begin
            fail_check($sformatf(
                       "record %0d/%0d: got piv %0d own %0d inh %h hdr %h dirty %h, want piv %0d own %0d inh %h hdr %h dirty %h",
                       l,
                       id,
                       got.pivots,
                       got.owns,
                       got.inherit_mask,
                       got.header,
                       got.dirty_mask,
                       want.pivots,
                       want.owns,
                       want.inherit_mask,
                       want.header,
                       want.dirty_mask
                       ));
          end
        end
      end
    endfunction

    task wait_quiet();
      int guard;
      guard = 0;
      while ((cmd_fifo.size() > 0 || expect_cpl.size() > cpl_log.size()) && guard < 2_000_000) begin
        @(posedge clk);
        guard++;
      end
      repeat (4) @(posedge clk);
      if (guard >= 2_000_000) fail_check("time-out waiting for completions");
      check_completions();
      check_structure();
    endtask

    // Back-to-back commands on one word: the younger walks read the word
    // before the older writes it, so they must be restarted and still end
    // with the right routes
    task test_walk_restarts(int count);
      logic [63:0] prefixes[$];
      int restarts_before;
      int replays_before;
      $display("[tb] dependent commands read ahead: %0d", count);
      for (int i = 0; i < 4; i++) begin
        logic [63:0] p;
        p = {8'd120, 8'd7, 8'(i), 40'd0};
        if (prefix_cmd(OP_ADD, 0, p, 24, i + 1)) prefixes.push_back(mask_prefix(p, 24));
      end
      wait_quiet();
      restarts_before = restarts;
      replays_before  = replays;
      for (int i = 0; i < count; i++) begin
        // Lanes of one level-24 word, and one route modified over and over
        void'(prefix_cmd(OP_MODIFY, 0, prefixes[i % 4], 24, $urandom_range(1, NUM_NH - 1)));
        if (i % 16 == 15) begin
          void'(prefix_cmd(OP_DELETE, 0, prefixes[0], 24, 0));
          void'(prefix_cmd(OP_ADD, 0, prefixes[0], 24, $urandom_range(1, NUM_NH - 1)));
        end
      end
      wait_quiet();
      $display("[tb] restarts %0d, replayed walks %0d", restarts - restarts_before,
               replays - replays_before);
      if (restarts == restarts_before) fail_check("no walk restarted behind a write to its word");
    endtask

    // =========================================================================
    // Tests
    // =========================================================================

    // Prefixes near a few bases so that routes nest and share chunks

    function logic [63:0] near_prefix(int tbl);
      logic [63:0] p;
      p = bases[$urandom_range(7)];
      if (tbl == 0) begin
        p[47:32] = 16'($urandom_range(3)) << 8 | 16'($urandom_range(255));
        p[31:0]  = '0;
      end else begin
        p[31:0] = {8'($urandom_range(3)), 24'($urandom)};
      end
      return p;
    endfunction

    function int pick_length(int tbl);
      int r;
      r = $urandom_range(99);
      if (tbl == 0) begin
        if (r < 3) return 0;
        if (r < 10) return $urandom_range(15, 8);
        if (r < 25) return 16;
        if (r < 45) return $urandom_range(23, 17);
        if (r < 75) return 24;
        return $urandom_range(32, 25);
      end
      if (r < 20) return $urandom_range(32, 17);
      if (r < 40) return $urandom_range(48, 33);
      return $urandom_range(64, 49);
    endfunction

    task test_resolver_writes();
      hf_cmd_t c;
      $display("[tb] resolver writes, readback and argument checks");
      c = base_cmd(OP_NH_WRITE, 0);
      c.index = 24'd1234;
      c.data = 32'h0003_0abc;
      queue_cmd(c, ST_OK);
      c = base_cmd(OP_NH_WRITE, 0);
      c.index = 24'(NUM_NH);
      queue_cmd(c, ST_BAD_ARG);
      c = base_cmd(OP_NH_WRITE, 0);
      c.index = 24'd7;
      c.data = {12'd0, 2'(NH_ECMP), 18'(NUM_GROUPS)};
      queue_cmd(c, ST_BAD_ARG);
      c = base_cmd(OP_GROUP_WRITE, 0);
      c.index = 24'd33;
      c.data = {3'd0, 11'd64, 18'd100};
      queue_cmd(c, ST_OK);
      c = base_cmd(OP_GROUP_WRITE, 0);
      c.index = 24'd34;
      c.data = {3'd0, 11'd15, 18'd0};
      queue_cmd(c, ST_BAD_ARG);
      c = base_cmd(OP_GROUP_WRITE, 0);
      c.index = 24'd35;
      c.data = {3'd0, 11'd16, 18'(NUM_BUCKETS - 8)};
      queue_cmd(c, ST_BAD_ARG);
      c = base_cmd(OP_BUCKET_WRITE, 0);
      c.index = 24'd9999;
      c.data = 32'h0002_5555;
      queue_cmd(c, ST_OK);
      c = base_cmd(OP_READBACK, 0);
      c.array = 6'(ARR_NH);
      c.index = 24'd1234;
      queue_cmd(c, ST_OK, 32'h0003_0abc);
      c = base_cmd(OP_READBACK, 0);
      c.array = 6'(ARR_GROUP);
      c.index = 24'd33;
      queue_cmd(c, ST_OK, {3'd0, 11'd64, 18'd100});
      c = base_cmd(OP_READBACK, 0);
      c.array = 6'(ARR_BUCKET);
      c.index = 24'd9999;
      queue_cmd(c, ST_OK, 32'h0002_5555);
      c = base_cmd(OP_READBACK, 0);
      c.array = 6'h13;
      queue_cmd(c, ST_BAD_ARG);
      c = base_cmd(OP_READBACK, 0);
      c.array = 6'(ARR_HDR_L24);
      c.index = 24'(pool_chunks(1));
      queue_cmd(c, ST_BAD_ARG);
      c = base_cmd(OP_BARRIER, 0);
      c.opcode = 8'h2a;
      queue_cmd(c, ST_BAD_OPCODE);
      c = base_cmd(OP_BARRIER, 0);
      queue_cmd(c, ST_OK);
      wait_quiet();
    endtask

    task test_random_prefixes(int count);
      int issued;
      issued = 0;
      $display("[tb] random prefix commands: %0d", count);
      while (issued < count) begin
        int                tbl;
        int                length;
        int                r;
        hf_opcode_e        opcode;
        logic       [63:0] prefix;
        tbl    = $urandom_range(1);
        length = pick_length(tbl);
        prefix = near_prefix(tbl);
        r      = $urandom_range(99);
        opcode = (r < 55) ? OP_ADD : (r < 80) ? OP_DELETE : OP_MODIFY;
        // Deletes and modifies mostly hit existing routes
        if (opcode != OP_ADD && $urandom_range(
                3
            ) != 0 && routes[tbl].exists(
                length
            ) && routes[tbl][length].num() > 0) begin
          int pick;
          int i;
          pick = $urandom_range(routes[tbl][length].num() - 1);
          i = 0;
          foreach (routes[tbl][length][p]) begin
            if (i == pick) prefix = p;
            i++;
          end
        end
        if (prefix_cmd(opcode, tbl, prefix, length, $urandom_range(NUM_NH - 1))) begin
          issued++;
        end
        if (cmd_fifo.size() > 64) begin
          wait_quiet();
        end
      end
      wait_quiet();
      check_lookups(200);
    endtask

    task test_errors();
      hf_cmd_t        c;
      logic    [63:0] prefix;
      int             key;
      $display("[tb] uncorrectable words and pool errors");
      // Double-bit error in the level-16 word on the walk
      prefix = 64'h0a63_0500_0000_0000;
      void'(prefix_cmd(OP_ADD, 0, prefix, 24, 77));
      wait_quiet();
      key             = int'({2'd0, prefix[63:53]}) * NUM_BANKS + int'(prefix[52:50]);
      ent_bad[0][key] = 1;
      c               = base_cmd(OP_MODIFY, 0);
      c.prefix        = prefix;
      c.length        = 7'd24;
      c.nh            = 15'd5;
      queue_cmd(c, ST_ECC_ERROR);
      c = base_cmd(OP_READBACK, 0);
      c.array = 6'(ARR_ENT_L16);
      c.index = 24'(prefix[63:48]);
      queue_cmd(c, ST_ECC_ERROR);
      wait_quiet();
      ent_bad[0].delete(key);
      // Pop error on a split returns the other chunk
      pop_err_next[2] = 1;
      c               = base_cmd(OP_ADD, 0);
      c.prefix        = 64'h0b0c_0d0e_0000_0000;
      c.length        = 7'd32;
      c.nh            = 15'd9;
      queue_cmd(c, ST_ECC_ERROR);
      wait_quiet();
      if (allocated[1].num() != chunks_used[1] + reclaim_count(1))
        fail_check("popped chunk not returned");

      // Double-bit error in an inheriting-pivot word that a header push reads
      push_word_error();
    endtask

    task push_word_error();
      logic [63:0] covering;
      logic [63:0] leaf;
      int          chunk;
      int          key;
      bit          logged;
      covering = 64'h2e00_0000_0000_0000;
      leaf  = 64'h2e01_0203_0000_0000;
      void'(prefix_cmd(OP_ADD, 0, covering, 8, 50));
      void'(prefix_cmd(OP_ADD, 0, leaf, 32, 60));
      wait_quiet();
      chunk = chunk_at(0, leaf, 1);
      if (chunk < 0) begin
        fail_check("no level-24 chunk under the /32");
        return;
      end

      // Word 0 of the level-24 chunk holds the inheriting pivot of entry 2
      key             = addr_key(BANK_W'(0), ROW_W'(chunk * 8));
      ent_bad[1][key] = 1;
      err_log.delete();
      void'(prefix_cmd(OP_MODIFY, 0, covering, 8, 51));
      wait_quiet();
      logged = 0;
      foreach (err_log[i]) begin
        if (err_log[i].array == ARR_ENT_L24 && err_log[i].bank == '0 &&
            int'(err_log[i].row) == chunk * 8 && err_log[i].source == SRC_PLANNER) begin
          logged = 1;
          if (!err_log[i].double) fail_check("push word error logged as a single-bit error");
        end
      end
      if (!logged) fail_check("push word error not logged");
      ent_bad[1].delete(key);

      // A second change pushes through the readable word again
      void'(prefix_cmd(OP_MODIFY, 0, covering, 8, 52));
      wait_quiet();
      err_log.delete();
    endtask

    // Default route over level-24 chunks, with a flap
    task test_default_route();
      logic [63:0] base;
      $display("[tb] default route changes");
      base = 64'h2d00_0000_0000_0000;
      for (int i = 0; i < 40; i++) begin
        logic [63:0] p;
        int          length;
        p      = base | (64'($urandom_range(15)) << 52) | (64'($urandom) << 32);
        length = (i % 3 == 0) ? $urandom_range(16, 9) : $urandom_range(24, 17);
        void'(prefix_cmd(OP_ADD, 2, p, length, 100 + i));
      end
      void'(prefix_cmd(OP_MODIFY, 2, 64'd0, 0, 5));
      void'(prefix_cmd(OP_ADD, 2, 64'd0, 0, 6));
      void'(prefix_cmd(OP_ADD, 2, 64'd0, 0, 7));
      void'(prefix_cmd(OP_MODIFY, 2, 64'd0, 0, 8));
      wait_quiet();
      check_lookups(100);
      void'(prefix_cmd(OP_DELETE, 2, 64'd0, 0, 0));
      void'(prefix_cmd(OP_DELETE, 2, 64'd0, 0, 0));
      wait_quiet();
      check_lookups(100);
      void'(prefix_cmd(OP_ADD, 2, 64'd0, 0, 9));
      void'(prefix_cmd(OP_ADD, 2, base, 20, 10));
      wait_quiet();
      check_lookups(100);
    endtask

    // Chains of inheriting chunks three and more levels deep under /8 and /0
    task test_deep_push();
      logic [63:0] base;
      $display("[tb] header pushes through inheriting chains");
      base = 64'h3c00_0000_0000_0000;
      for (int i = 0; i < 24; i++) begin
        logic [63:0] p;
        p = base | (64'($urandom_range(3)) << 48) | (64'($urandom_range(7)) << 40) |
            (64'($urandom) << 8);
        void'(prefix_cmd(OP_ADD, 1, p, (i % 2 == 0) ? 40 : $urandom_range(64, 49), 300 + i));
      end
      wait_quiet();
      check_lookups(50);
      void'(prefix_cmd(OP_ADD, 1, base, 8, 21));
      wait_quiet();
      check_lookups(50);
      void'(prefix_cmd(OP_MODIFY, 1, base, 8, 22));
      void'(prefix_cmd(OP_ADD, 1, 64'd0, 0, 23));
      wait_quiet();
      check_lookups(50);
      void'(prefix_cmd(OP_DELETE, 1, base, 8, 0));
      wait_quiet();
      check_lookups(50);
      void'(prefix_cmd(OP_MODIFY, 1, 64'd0, 0, 24));
      void'(prefix_cmd(OP_ADD, 1, base | (64'd1 << 48), 24, 25));
      wait_quiet();
      check_lookups(50);
      void'(prefix_cmd(OP_DELETE, 1, 64'd0, 0, 0));
      wait_quiet();
      check_lookups(50);
    endtask

    // Fill the level-56 pool, fail a split in its middle, then collapse one
    // chunk and take it again at once while it is still being reclaimed
    task test_collapse_reuse();
      logic [63:0] base;
      logic [63:0] taken      [         $];
      int          pool;
      int          free_before[NUM_LEVELS];
      int          pick;
      $display("[tb] collapse, pool exhaustion and reuse");
      base = 64'h5a5a_0000_0000_0000;
      pool = pool_chunks(5) - chunks_used[5];
      for (int i = 0; i < pool; i++) begin
        logic [63:0] p;
        p = base | (64'(i) << 16) | 64'h00ab_0000_0000_0000;
        void'(prefix_cmd(OP_ADD, 1, p, 56, 400 + i));
        taken.push_back(mask_prefix(p, 56));
      end
      wait_quiet();
      if (free_list[5].size() != 0) fail_check("level-56 pool not exhausted");
      for (int l = 1; l < NUM_LEVELS; l++) free_before[l] = free_list[l].size();
      // Needs new chunks at 24 to 56: the last level has none
      void'(prefix_cmd(OP_ADD, 1, 64'h6b00_1122_3344_5566, 60, 77));
      wait_quiet();
      for (int l = 1; l < NUM_LEVELS; l++) begin
        if (free_list[l].size() != free_before[l])
          fail_check($sformatf("level %0d pool changed by NO_SPACE", l));
      end
      // Collapse one chunk, then split into the chunk being reclaimed. Earlier
      // tests may leave fewer than four chunks of the pool to take.
      if (taken.size() == 0) begin
        fail_check("level-56 pool already exhausted");
        return;
      end
      pick = (taken.size() > 3) ? 3 : 0;
      void'(prefix_cmd(OP_DELETE, 1, taken[pick], 56, 0));
      void'(prefix_cmd(OP_ADD, 1, base | 64'h00ab_7700_0000_0000, 56, 78));
      wait_quiet();
      if (reuse_last[5] < 0) fail_check("collapsed chunk never reclaimed");
      check_lookups(50);
      // Delete everything below the base so the whole chain collapses
      foreach (taken[i]) begin
        if (i != pick) void'(prefix_cmd(OP_DELETE, 1, taken[i], 56, 0));
      end
      void'(prefix_cmd(OP_DELETE, 1, base | 64'h00ab_7700_0000_0000, 56, 0));
      wait_quiet();
      check_lookups(50);
      while (reclaim_list.size() != 0) @(posedge clk);
      for (int l = 1; l < NUM_LEVELS; l++) begin
        if (allocated[l].num() != chunks_used[l])
          fail_check(
              $sformatf(
              "level %0d: %0d chunks allocated, %0d in use", l, allocated[l].num(),
              chunks_used[l]));
      end
    endtask

    // =========================================================================
    // Uncorrectable chunk records
    // =========================================================================

    // Chunk that holds the key at a level, or -1 when the walk ends above it
    function int chunk_at(int tbl, logic [63:0] key, int level);
      int chunk;
      chunk = 0;
      for (int l = 0; l < level; l++) begin
        logic      [15:0] index;
        int               key_row;
        hf_word_t         word;
        hf_entry_t        entry;
        if (l == 0) begin
          index   = key[63:48];
          key_row = int'({TABLE_W'(tbl), index[15:5]});
        end else begin
          index   = 16'(8'(key >> (48 - 8 * l)));
          key_row = chunk * 8 + int'(index[7:5]);
        end
        word  = ent_read(l, key_row * NUM_BANKS + int'(index[4:2]));
        entry = word[index[1:0]];
        if (!entry.child) return -1;
        chunk = int'(entry.payload);
      end
      return chunk;
    endfunction

    // Double-bit error in a record, with its stored bits scrambled as well so
    // that a design that used them would fail the record check
    function int upset_record(int tbl, logic [63:0] key, int level);
      int id;
      id = chunk_at(tbl, key, level);
      if (id < 0) begin
        fail_check($sformatf("no level-%0d chunk under %h", depth_of(level), key));
        return -1;
      end
      meta_mem[level][id] = meta_mem[level][id] ^ hf_meta_t'({8{$urandom}});
      meta_bad[level][id] = 1;
      err_log.delete();
      return id;
    endfunction

    function void expect_rebuilt(int level, int id, string what);
      bit logged;
      logged = 0;
      foreach (err_log[i]) begin
        if (err_log[i].array == hf_array_e'(int'(ARR_META_L24) + level - 1) &&
            int'(err_log[i].row) == id && err_log[i].double && err_log[i].source == SRC_PLANNER)
          logged = 1;
      end
      if (!logged) fail_check($sformatf("%s: record %0d/%0d not logged", what, level, id));
      if (meta_bad[level].exists(id))
        fail_check($sformatf("%s: record %0d/%0d not rewritten", what, level, id));
      err_log.delete();
    endfunction

    function void expect_pools(string what);
      for (int l = 1; l < NUM_LEVELS; l++) begin
        if (allocated[l].num() != chunks_used[l])
          fail_check($sformatf(
                     "%s: level %0d has %0d chunks allocated, %0d in use",
                     what,
                     l,
                     allocated[l].num(),
                     chunks_used[l]
                     ));
      end
    endfunction

    // Record of the chunk at a level under the base upset, then one command,
    // after which the record must be logged and rewritten
    task upset_and_send(int tbl, logic [63:0] base, int level, hf_opcode_e opcode,
                        logic [63:0] prefix, int length, int nh, string what);
      int id;
      id = upset_record(tbl, base, level);
      void'(prefix_cmd(opcode, tbl, prefix, length, nh));
      wait_quiet();
      expect_rebuilt(level, id, what);
    endtask

    task test_record_rebuild();
      logic [63:0] base;
      $display("[tb] rebuild of uncorrectable chunk records");

      // Push through a level-32 and then a level-24 record
      base = 64'h4e00_0000_0000_0000;
      for (int i = 0; i < 12; i++) begin
        logic [63:0] p;
        p = base | (64'($urandom_range(1)) << 48) | (64'($urandom_range(3)) << 40) |
            (64'(16'($urandom)) << 24);
        if (i == 0) p[48:40] = '0;
        void'(prefix_cmd(OP_ADD, 1, p, 40, 500 + i));
      end
      void'(prefix_cmd(OP_ADD, 1, base, 8, 520));
      wait_quiet();
      upset_and_send(1, base, 2, OP_MODIFY, base, 8, 521, "push at level 32");
      check_lookups(20);
      upset_and_send(1, base, 1, OP_MODIFY, base, 8, 522, "push at level 24");
      check_lookups(20);

      // Range chunk of an add, one word and several words, and of a delete
      base = 64'h4f01_0000_0000_0000;
      void'(prefix_cmd(OP_ADD, 0, base | 64'h0000_0700_0000_0000, 32, 530));
      void'(prefix_cmd(OP_ADD, 0, base | 64'h0000_4000_0000_0000, 24, 531));
      wait_quiet();
      upset_and_send(0, base, 1, OP_ADD,
                     base | 64'h0000_0900_0000_0000, 24, 532, "single-word add");
      upset_and_send(0, base, 1, OP_ADD, base | 64'h0000_8000_0000_0000, 20, 533, "multi-word add");
      upset_and_send(0, base, 1, OP_DELETE, base | 64'h0000_0900_0000_0000, 24, 0, "delete");
      check_lookups(20);

      // Leaf chunk of a split
      upset_and_send(0, base, 1, OP_ADD, base | 64'h0000_4005_0000_0000, 32, 534, "split leaf");
      check_lookups(20);

      // A delete that empties a chunk with a bad record collapses it
      base = 64'h5f02_0000_0000_0000;
      void'(prefix_cmd(OP_ADD, 0, base | 64'h0000_0600_0000_0000, 24, 540));
      wait_quiet();
      upset_and_send(0, base, 1, OP_DELETE,
                     base | 64'h0000_0600_0000_0000, 24, 0, "collapsed range chunk");
      check_lookups(20);

      // Collapse parent with a bad record, itself emptied and collapsed
      base = 64'h6f03_0000_0000_0000;
      void'(prefix_cmd(OP_ADD, 0, base | 64'h0000_0102_0000_0000, 32, 550));
      wait_quiet();
      upset_and_send(0, base, 1, OP_DELETE,
                     base | 64'h0000_0102_0000_0000, 32, 0, "collapse parent");
      check_lookups(20);

      // Collapse parent with a bad record that keeps other routes
      base = 64'h6f04_0000_0000_0000;
      void'(prefix_cmd(OP_ADD, 0, base | 64'h0000_0102_0000_0000, 32, 551));
      void'(prefix_cmd(OP_ADD, 0, base | 64'h0000_0900_0000_0000, 24, 552));
      wait_quiet();
      upset_and_send(0, base, 1, OP_DELETE,
                     base | 64'h0000_0102_0000_0000, 32, 0, "kept collapse parent");
      check_lookups(20);

      while (reclaim_list.size() != 0) @(posedge clk);
      expect_pools("record rebuild");
    endtask

    // Default route change over many inheriting level-24 children
    task test_default_time(int children);
      int start_cycle;
      int done_before;
      $display("[tb] default route with %0d inheriting level-24 children", children);
      for (int i = 0; i < children; i++) begin
        logic [63:0] p;
        p = {16'(i * 7 + 3), 8'($urandom), 40'd0};
        void'(prefix_cmd(OP_ADD, 3, p, 24, 1 + i % 1000));
        if (cmd_fifo.size() > 64) wait_quiet();
      end
      wait_quiet();
      done_before = cpl_log.size();
      start_cycle = cycle;
      void'(prefix_cmd(OP_ADD, 3, 64'd0, 0, 5));
      while (cpl_log.size() == done_before) @(posedge clk);
      $display("[tb] default route change: %0d cycles", cycle - start_cycle);
      if (cycle - start_cycle > 20_000) fail_check("default route change over 20,000 cycles");
      wait_quiet();
      check_lookups(200);
    endtask

    // Change of a /8 over 256 inheriting level-24 children, each with an
    // inheriting pivot to a level-32 chunk
    task test_wide_push();
      int start_cycle;
      int done_before;
      $display("[tb] /8 change over 256 level-24 and 256 level-32 chunks");
      for (int i = 0; i < 256; i++) begin
        void'(prefix_cmd(OP_ADD, 3, {8'h0a, 8'(i), 8'h01, 8'h05, 32'd0}, 32, 1 + i));
        if (cmd_fifo.size() > 64) wait_quiet();
      end
      wait_quiet();
      foreach (status_seen[op, st]) begin
        if (op == int'(OP_ADD) && st != int'(ST_OK)) fail_check("set-up add failed");
      end
      for (int round = 0; round < 2; round++) begin
        done_before = cpl_log.size();
        start_cycle = cycle;
        void'(prefix_cmd(
            round == 0 ? OP_ADD : OP_MODIFY, 3, 64'h0a00_0000_0000_0000, 8, 700 + round
        ));
        while (cpl_log.size() == done_before) @(posedge clk);
        $display("[tb] /8 %s over 512 chunks: %0d cycles", round == 0 ? "add" : "modify",
                 cycle - start_cycle);
        wait_quiet();
        check_lookups(200);
      end
    endtask

    task test_modify_rate(int count);
      logic [63:0] prefixes    [$];
      int          start_cycle;
      int          cpl_start;
      $display("[tb] modify rate over %0d single-entry modifies", count);
      for (int i = 0; i < 64; i++) begin
        logic [63:0] p;
        p = {8'd100 + 8'(i % 4), 8'($urandom), 8'($urandom), 40'd0};
        if (prefix_cmd(OP_ADD, 0, p, 24, i + 1)) prefixes.push_back(mask_prefix(p, 24));
      end
      wait_quiet();
      cpl_start   = cpl_log.size();
      start_cycle = cycle;
      for (int i = 0; i < count; i++) begin
        void'(prefix_cmd(OP_MODIFY, 0, prefixes[$urandom_range(prefixes.size()-1)], 24,
                         $urandom_range(NUM_NH - 1)));
      end
      while (cmd_fifo.size() > 0 || expect_cpl.size() > cpl_log.size()) @(posedge clk);
      $display("[tb] modify rate: %0d commands in %0d cycles, %0.2f cycles each", count,
               cycle - start_cycle, real'(cycle - start_cycle) / count);
      if (cycle - start_cycle > 16 * count) fail_check("modify rate below one per 16 cycles");
      wait_quiet();
    endtask

  endclass

  initial begin
    hf_planner_tests tests;
    int seed;
    bit quick;
    bit full_run;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    quick = $test$plusargs("quick");
    table_cfg = '0;
    table_cfg[1].ipv6 = 1'b1;
    for (int t = 0; t < NUM_TABLES; t++) root_q[t] = CLEAN_HEADER;
    for (int l = 1; l < NUM_LEVELS; l++) begin
      for (int c = 0; c < pool_chunks(l); c++) free_list[l].push_back(CHUNK_W'(c));
      pop_delay[l]    = 0;
      pop_err_next[l] = 0;
      chunks_used[l]  = 0;
    end
    for (int i = 0; i < 3; i++) rsp_pipe[i].valid = 0;
    for (int i = 0; i < 8; i++) bases[i] = {8'($urandom_range(200, 10)), 56'($urandom) << 24};
    meta_rd_valid  = '0;
    meta_rd_double = '0;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      meta_rd_data[l] = '0;
      mrd_p1[l]       = 0;
      reuse_last[l]   = -1;
    end
    pop_valid  = '0;
    pop_err    = '0;
    done_valid = 1'b0;
    done_seq   = '0;
    for (int l = 0; l < NUM_LEVELS; l++) pop_id[l] = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    tests = new();
    if ($test$plusargs("default_time")) begin
      tests.test_default_time(1000);
    end else if ($test$plusargs("wide_push")) begin
      tests.test_wide_push();
    end else begin
      full_run = 1'b1;
      tests.test_resolver_writes();
      tests.test_collapse_reuse();
      tests.test_record_rebuild();
      tests.test_random_prefixes(quick ? 300 : 3000);
      tests.test_deep_push();
      tests.test_errors();
      tests.test_default_route();
      tests.test_modify_rate(quick ? 200 : 2000);
      tests.test_walk_restarts(quick ? 64 : 400);
      tests.check_lookups(500);
    end

    $display("[tb] %0d commands completed, %0d lookups checked", next_cpl, lookups_checked);
    $display("[tb] summaries with pops %0d, with unlinks %0d, idle cycles checked %0d",
             summaries_popped, summaries_unlinked, idle_cycles);
    if (full_run && (summaries_popped == 0 || summaries_unlinked == 0 || idle_cycles == 0)) begin
      fail_check("summaries or idle cycles not exercised");
    end
    $display("[tb] reads granted on consecutive cycles: %0d", back_to_back_grants);
    $display("[tb] level-16 words swept: %0d", sweep_words);
    $display("[tb] front walk reads %0d, pushes hitting records %0d, reads overtaken %0d",
             front_reads, front_stale_pushes, overtaken_reads);
    $display("[tb] walks replayed %0d, restarted %0d, reads overtaken in other lanes %0d",
             replays, restarts, lane_overtaken_reads);
    if (replays == 0) fail_check("no walk read ahead was used");
    if (default_route_cmds != 0 && sweep_words == 0) fail_check("default route without a sweep");
    if (wide_range_cmds != 0 && back_to_back_grants == 0) begin
      fail_check("no planner reads on consecutive cycles");
    end
    foreach (status_seen[op, st]) begin
      $display("[tb]   opcode %0d status %0d: %0d", op, st, status_seen[op][st]);
    end
    $display("[tb]   default-route commands %0d, multi-word ranges %0d", default_route_cmds,
             wide_range_cmds);
    if (errors == 0 && expect_cpl.size() == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "tb_planner failed");
    end
    $finish;
  end

endmodule
