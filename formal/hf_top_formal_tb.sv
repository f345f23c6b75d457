// =============================================================================
// hf_top_formal_tb.sv : random stimulus for the block harness
// =============================================================================

module hf_top_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 60000;
  localparam int unsigned RESET_AT = 31000;

  logic               clk = 1'b0;
  logic               rst_n;
  logic               lookup_valid;
  logic [TABLE_W-1:0] lookup_table;
  logic [  KEY_W-1:0] lookup_key;
  logic [ HASH_W-1:0] lookup_hash;
  logic [  TAG_W-1:0] lookup_tag;
  logic               awvalid;
  logic               wvalid;
  logic [ BEAT_W-1:0] wdata;
  logic               awready;
  logic               wready;
  logic               csr_arvalid;
  logic [CSR_ADDR_W-1:0] csr_araddr;
  logic               csr_arready;
  logic               ar_fire;
  logic               watch;
  logic [TABLE_W-1:0] watch_table;
  logic [  KEY_W-1:0] watch_key;
  logic               result_valid;
  logic [        1:0] result_action;
  logic [  ADJ_W-1:0] result_adj;
  logic [ RLEN_W-1:0] result_length;

  hf_cmd_t            command;
  int unsigned        beat;
  logic               delete_ready;
  int unsigned        since_last = 0;
  logic               aw_done;
  logic               w_done;
  logic               aw_fire;
  logic               w_fire;
  int unsigned        init_cycle = 0;
  int unsigned        checks = 0;
  int unsigned        multi = 0;
  int unsigned        deep = 0;
  int unsigned        resolved = 0;
  int unsigned        unchecked = 0;
  int unsigned        completions = 0;
  int unsigned        failures = 0;
  int unsigned        reclaims = 0;
  int unsigned        stories = 0;
  int unsigned        story_cycle = 0;

  always #5 clk = !clk;

  hf_top_formal u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lookup_valid_i (lookup_valid),
      .lookup_table_i (lookup_table),
      .lookup_key_i   (lookup_key),
      .lookup_hash_i  (lookup_hash),
      .lookup_tag_i   (lookup_tag),
      .cmd_awvalid_i  (awvalid),
      .cmd_wvalid_i   (wvalid),
      .cmd_wdata_i    (wdata),
      .cmd_awready_o  (awready),
      .cmd_wready_o   (wready),
      .csr_arvalid_i  (csr_arvalid),
      .csr_araddr_i   (csr_araddr),
      .csr_arready_o  (csr_arready),
      .watch_i        (watch),
      .watch_table_i  (watch_table),
      .watch_key_i    (watch_key),
      .result_valid_o (result_valid),
      .result_action_o(result_action),
      .result_adj_o   (result_adj),
      .result_length_o(result_length)
  );

  // Route commands on the watched table most of the time, with some bad
  // lengths, next hops and replacements, next-hop, group and bucket writes
  // of every kind, and random ignored fields
  function automatic hf_cmd_t random_command();
    hf_cmd_t c;
    hf_nh_t  next_hop;
    for (int word = 0; word < $bits(hf_cmd_t) / 32; word++) begin
      c[word*32+:32] = $urandom;
    end
    c.opcode      = 8'(($urandom_range(2) == 0) ? OP_DELETE : $urandom_range(3, 1));
    if ($urandom_range(5) == 0) begin
      c.opcode = 8'($urandom_range(OP_BUCKET_WRITE, OP_NH_WRITE));
    end
    c.index = 24'(($urandom_range(15) == 0) ? NUM_BUCKETS : $urandom_range(NUM_BUCKETS - 1));
    if (c.opcode == 8'(OP_NH_WRITE)) begin
      next_hop.kind  = hf_nh_type_e'($urandom_range(3));
      next_hop.value = ADJ_W'($urandom);
      if ((next_hop.kind == NH_ECMP) && ($urandom_range(15) != 0)) begin
        next_hop.value = ADJ_W'($urandom_range(NUM_GROUPS - 1));
      end
      c.data = 32'(next_hop);
    end else if (c.opcode == 8'(OP_GROUP_WRITE)) begin
      // Count 0 empties a group, and 16 buckets from base 0 fill the table
      c.data = ($urandom_range(2) == 0) ? 32'(0) : {3'b0, 11'd16, 18'd0};
      if ($urandom_range(15) == 0) begin
        c.data = $urandom;
      end
    end
    c.tbl         = ($urandom_range(3) != 0) ? watch_table : TABLE_W'($urandom);
    c.tag         = SWTAG_W'($urandom);
    c.length      = PLEN_W'(($urandom_range(15) == 0) ? 5 : $urandom_range(MAX_DEPTH));
    c.prefix[63-:KEY_W] = ($urandom_range(1) == 0) ? watch_key : KEY_W'($urandom);
    c.nh          = NH_IDX_W'(($urandom_range(15) == 0) ? 16 : $urandom_range(15));
    c.repl_valid  = ($urandom_range(3) == 0);
    c.repl_length = PLEN_W'($urandom_range(MAX_DEPTH));
    return c;
  endfunction

  task automatic drive();
    lookup_valid = ($urandom_range(4) != 0);
    lookup_table = ($urandom_range(1) != 0) ? watch_table : TABLE_W'($urandom);
    lookup_key   = ($urandom_range(1) != 0) ? watch_key : KEY_W'($urandom);
    lookup_hash  = HASH_W'($urandom);
    lookup_tag   = TAG_W'($urandom);
    watch        = ($urandom_range(3) == 0);

    since_last++;
    if ((aw_done || aw_fire) && (w_done || w_fire)) begin
      since_last = 0;
      aw_done = 1'b0;
      w_done  = 1'b0;
      beat    = (beat + 1) % CMD_BEATS;
      if (beat == 0) begin
        command      = random_command();
        delete_ready = 1'b0;
      end
    end else begin
      aw_done = aw_done || aw_fire;
      w_done  = w_done || w_fire;
    end
    // Completions are popped by reads of CPL_HI
    if (!csr_arvalid || ar_fire) begin
      csr_arvalid = ($urandom_range(2) == 0);
      csr_araddr  = CSR_CPL_HI;
    end

    // A DELETE leaves once every earlier command has completed, with the
    // replacement taken from the harness reference
    if (beat == 0 && command.opcode == 8'(OP_DELETE) && !delete_ready) begin
      if (since_last < 12 || u_harness.queue_count_q != '0 ||
          u_harness.u_dut.cmd_level != '0 || u_harness.cmd_valid) begin
        awvalid = 1'b0;
        wvalid  = 1'b0;
        return;
      end
      command.repl_valid  = 1'b0;
      command.repl_length = '0;
      for (int length = 0; length < int'(command.length) && length <= MAX_DEPTH; length++) begin
        if (u_harness.routes_q[command.tbl][length][command.prefix[63-:KEY_W] >> (KEY_W - length)]) begin
          command.repl_valid  = 1'b1;
          command.repl_length = PLEN_W'(length);
          command.nh          = NH_IDX_W'(u_harness.route_nh_q[command.tbl][length][
              command.prefix[63-:KEY_W] >> (KEY_W - length)]);
        end
      end
      delete_ready = 1'b1;
    end

    awvalid = !aw_done && ($urandom_range(3) != 0 || awvalid);
    wvalid  = !w_done && ($urandom_range(3) != 0 || wvalid);
    wdata   = BEAT_W'(command >> (BEAT_W * beat));
  endtask

  task automatic restart();
    beat    = 0;
    aw_done = 1'b0;
    w_done  = 1'b0;
    aw_fire = 1'b0;
    w_fire  = 1'b0;
    ar_fire = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    csr_arvalid = 1'b0;
    csr_araddr  = CSR_CPL_HI;
    command = random_command();
    delete_ready = 1'b0;
  endtask

  initial begin
    rst_n        = 1'b0;
    watch_table  = TABLE_W'($urandom);
    watch_key    = KEY_W'($urandom);
    lookup_valid = 1'b0;
    watch        = 1'b0;
    restart();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Handshakes are sampled in the middle of the cycle
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      aw_fire = awvalid && awready;
      w_fire  = wvalid && wready;
      ar_fire = csr_arvalid && csr_arready;
      @(posedge clk);
      if (u_harness.u_dut.init_done && init_cycle == 0) init_cycle = cycle;
      checks      += int'(u_harness.watch_check);
      multi       += int'(u_harness.watch_check &&
                          ($countones(u_harness.watch_allowed_valid_q) > 1));
      resolved    += int'(u_harness.watch_check && (u_harness.watch_adj_q != '0 ||
                          u_harness.watch_action_q inside {2'(ACT_PUNT), 2'(ACT_ERROR)}));
      unchecked   += int'(u_harness.watch_active_q && u_harness.watch_result_q &&
                          (u_harness.watch_left_q == '0) && u_harness.watch_overflow_q);
      deep        += int'(u_harness.watch_check &&
                          (u_harness.watch_length_q > RLEN_W'(ROOT_BITS)));
      completions += int'(u_harness.cpl_push);
      failures    += int'(u_harness.cpl_push && (u_harness.cpl.status != ST_OK));
      reclaims    += int'(u_harness.take);
      if (u_harness.story_done && stories == 0) story_cycle = cycle;
      stories     += int'(u_harness.story_done);
      #1;
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        restart();
        #2 rst_n = 1'b1;
      end
      drive();
    end

    $display("block harness: initialized at cycle %0d, %0d watched lookups checked", init_cycle,
             checks);
    $display("block harness: %0d with several versions, %0d past the first level", multi, deep);
    $display("block harness: %0d resolved to another adjacency, punt or error, %0d not checked",
             resolved, unchecked);
    $display("block harness: %0d completions, %0d failed, %0d chunks drained", completions,
             failures, reclaims);
    $display("block harness: %0d chunk lives from pop to release, the first ending at cycle %0d",
             stories, story_cycle);
    if (checks == 0 || multi == 0 || deep == 0 || resolved == 0 || completions == 0 || failures == 0 ||
        reclaims == 0 || stories == 0) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
