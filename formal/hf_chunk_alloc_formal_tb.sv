// =============================================================================
// hf_chunk_alloc_formal_tb.sv : random stimulus for the allocator harness
// =============================================================================

module hf_chunk_alloc_formal_tb;

  import hf_pkg::*;

  localparam int unsigned POOL = 4;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_AT = 21000;

  logic               clk = 1'b0;
  logic               rst_n;
  logic               pop_req;
  logic               push;
  logic [CHUNK_W-1:0] push_id;
  logic               meta_rd_req;
  logic [CHUNK_W-1:0] meta_rd_id;
  logic               meta_wr;
  logic [CHUNK_W-1:0] meta_wr_id;
  logic               meta_wr_dirty;
  logic               reclaim;
  logic [CHUNK_W-1:0] reclaim_id;
  logic [  SEQ_W-1:0] reclaim_seq;
  logic               done_valid;
  logic               clean_ent_gnt;
  logic               clean_hdr_gnt;
  hf_bank_acc_t       scrub[2];
  int unsigned        scrub_age[2];
  logic               scrub_was[2];

  logic               init_done;
  logic               pop_valid;
  logic [CHUNK_W-1:0] pop_id;
  logic [       15:0] free_count;
  logic               clean_ent_req;
  logic               clean_hdr_req;

  int unsigned        pops = 0;
  int unsigned        reuses = 0;
  int unsigned        found_free = 0;

  always #5 clk = !clk;

  hf_chunk_alloc_formal u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pop_req_i      (pop_req),
      .push_i         (push),
      .push_id_i      (push_id),
      .meta_rd_req_i  (meta_rd_req),
      .meta_rd_id_i   (meta_rd_id),
      .meta_wr_i      (meta_wr),
      .meta_wr_id_i   (meta_wr_id),
      .meta_wr_dirty_i(meta_wr_dirty),
      .reclaim_i      (reclaim),
      .reclaim_id_i   (reclaim_id),
      .reclaim_seq_i  (reclaim_seq),
      .done_valid_i   (done_valid),
      .clean_ent_gnt_i(clean_ent_gnt),
      .clean_hdr_gnt_i(clean_hdr_gnt),
      .scrub_ent_i    (scrub[0]),
      .scrub_hdr_i    (scrub[1]),
      .init_done_o    (init_done),
      .pop_valid_o    (pop_valid),
      .pop_id_o       (pop_id),
      .free_count_o   (free_count),
      .clean_ent_req_o(clean_ent_req),
      .clean_hdr_req_o(clean_hdr_req)
  );

  function automatic logic owned(logic [CHUNK_W-1:0] id);
    return u_harness.state_q[id[1:0]] == u_harness.CHUNK_OWNED;
  endfunction

  // Scrub read-modify-writes of the entry and header arrays, each shown for
  // three or more cycles on one chunk, with a gap before the next
  task automatic drive_scrub(int k);
    if (scrub[k].req) begin
      scrub_age[k]++;
      if (scrub_age[k] >= 3 && ($urandom_range(2) == 0)) begin
        scrub[k].req = 1'b0;
      end
    end else if (!scrub_was[k] && init_done && ($urandom_range(3) == 0)) begin
      scrub[k].req  = 1'b1;
      scrub[k].bank = BANK_W'($urandom_range(POOL - 1));
      scrub[k].row  = '0;
      scrub_age[k]  = 0;
    end
  endtask

  // Legal planner and array moves, drawn after each rising edge
  task automatic drive();
    int offset;
    for (int k = 0; k < 2; k++) begin
      scrub_was[k] = scrub[k].req;
      drive_scrub(k);
    end
    pop_req       = 1'b0;
    push          = 1'b0;
    push_id       = CHUNK_W'($urandom_range(POOL - 1));
    meta_rd_req   = init_done && ($urandom_range(7) == 0);
    meta_rd_id    = CHUNK_W'($urandom_range(POOL - 1));
    meta_wr       = 1'b0;
    meta_wr_id    = CHUNK_W'($urandom_range(POOL - 1));
    meta_wr_dirty = 1'($urandom);
    reclaim       = 1'b0;
    reclaim_id    = CHUNK_W'($urandom_range(POOL - 1));
    offset        = $urandom_range(6) - 3;
    reclaim_seq   = u_harness.next_done_q + SEQ_W'(offset);
    done_valid    = ($urandom_range(9) == 0);
    clean_ent_gnt = clean_ent_req && ($urandom_range(2) == 0);
    clean_hdr_gnt = clean_hdr_req && ($urandom_range(2) == 0);

    if (init_done) begin
      pop_req = !u_harness.pop_pending_q && (free_count != '0) && ($urandom_range(3) == 0);
      if (owned(meta_wr_id) && ($urandom_range(3) == 0)) begin
        meta_wr = 1'b1;
      end else if (owned(push_id) && !u_harness.written_q[push_id[1:0]] &&
                   ($urandom_range(5) == 0)) begin
        push = 1'b1;
      end
      if (owned(reclaim_id) && ($urandom_range(4) == 0) &&
          ((offset >= 0) || (-offset - 1 < int'(u_harness.done_count_q))) &&
          !(push && (push_id == reclaim_id)) && !(meta_wr && (meta_wr_id == reclaim_id))) begin
        reclaim = 1'b1;
      end
    end
  endtask

  initial begin
    rst_n         = 1'b0;
    pop_req       = 1'b0;
    push          = 1'b0;
    push_id       = '0;
    meta_rd_req   = 1'b0;
    meta_rd_id    = '0;
    meta_wr       = 1'b0;
    meta_wr_id    = '0;
    meta_wr_dirty = 1'b0;
    reclaim       = 1'b0;
    reclaim_id    = '0;
    reclaim_seq   = '0;
    done_valid    = 1'b0;
    clean_ent_gnt = 1'b0;
    clean_hdr_gnt = 1'b0;
    scrub         = '{default: '0};
    scrub_was     = '{default: 1'b0};
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      pops   += int'(pop_valid);
      reuses += int'(pop_valid && u_harness.reused_q[pop_id[1:0]]);
      found_free += int'(u_harness.scrub_sample[0] && u_harness.scrub_free[0]);
      #1;
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        scrub = '{default: '0};
        #2 rst_n = 1'b1;
      end
      drive();
    end

    $display("allocator harness: %0d pops, %0d of them reused chunks, %0d scrubs found free",
             pops, reuses, found_free);
    if (pops == 0 || reuses == 0 || found_free == 0) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
