// =============================================================================
// hf_ag_walk_formal_tb.sv : random stimulus for the walk harness
// =============================================================================

module hf_ag_walk_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_AT = 22000;

  logic                                 clk = 1'b0;
  logic                                 rst_n;
  logic                                 lookup_valid;
  logic          [       TABLE_W-1:0]   lookup_table;
  logic          [         KEY_W-1:0]   lookup_key;
  logic          [        HASH_W-1:0]   lookup_hash;
  logic          [         TAG_W-1:0]   lookup_tag;
  hf_table_cfg_t [    NUM_TABLES-1:0]   table_cfg;
  logic                                 init_done;
  hf_header_t    [    NUM_TABLES-1:0]   root_hdr;
  hf_word_t      [    NUM_LEVELS-1:0]   ent_value;
  logic          [    NUM_LEVELS-1:0][WORD_W-1:0] ent_flip;
  hf_header_t                           hdr_value;
  logic          [         HDR_W-1:0]   hdr_flip;
  hf_nh_t                               nh_value;
  logic          [          NH_W-1:0]   nh_flip;
  hf_group_t                            group_value;
  logic          [      GROUPE_W-1:0]   group_flip;
  hf_bucket_t                           bucket_value;
  logic          [     BUCKETE_W-1:0]   bucket_flip;
  hf_result_t                           result;

  int unsigned results = 0;
  int unsigned forwards = 0;
  int unsigned errors = 0;
  int unsigned deep = 0;
  int unsigned ecmp = 0;

  always #5 clk = !clk;

  hf_ag_walk_formal u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lookup_valid_i(lookup_valid),
      .lookup_table_i(lookup_table),
      .lookup_key_i  (lookup_key),
      .lookup_hash_i (lookup_hash),
      .lookup_tag_i  (lookup_tag),
      .table_cfg_i   (table_cfg),
      .init_done_i   (init_done),
      .root_hdr_i    (root_hdr),
      .ent_value_i   (ent_value),
      .ent_flip_i    (ent_flip),
      .hdr_value_i   (hdr_value),
      .hdr_flip_i    (hdr_flip),
      .nh_value_i    (nh_value),
      .nh_flip_i     (nh_flip),
      .group_value_i (group_value),
      .group_flip_i  (group_flip),
      .bucket_value_i(bucket_value),
      .bucket_flip_i (bucket_flip),
      .result_o      (result)
  );

  // None, one or two flipped bits, mostly none
  function automatic logic [127:0] flip(int unsigned width);
    logic [127:0] bits;
    int unsigned  pick;
    bits = '0;
    pick = $urandom_range(15);
    if (pick < 2) begin
      bits[$urandom_range(width-1)] = 1'b1;
    end
    if (pick == 0) begin
      bits[$urandom_range(width-1)] ^= 1'b1;
    end
    return bits;
  endfunction

  // Entries mostly with small payloads, so walks and next hops stay in range
  function automatic hf_entry_t entry();
    hf_entry_t value;
    value.child     = ($urandom_range(2) == 0);
    value.inherited = $urandom_range(1);
    value.length    = ELEN_W'($urandom_range(3));
    value.payload   = PAYLOAD_W'($urandom_range(15));
    return value;
  endfunction

  task automatic drive();
    lookup_valid = ($urandom_range(3) != 0);
    lookup_table = TABLE_W'($urandom);
    lookup_key   = KEY_W'($urandom);
    lookup_hash  = HASH_W'($urandom);
    lookup_tag   = TAG_W'($urandom);
    table_cfg    = (2 * NUM_TABLES)'($urandom);
    init_done    = ($urandom_range(15) != 0);
    for (int t = 0; t < NUM_TABLES; t++) begin
      root_hdr[t] = '{valid: $urandom_range(1), length: '0, nh: NH_IDX_W'($urandom_range(15))};
    end
    for (int l = 0; l < NUM_LEVELS; l++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        ent_value[l][lane] = entry();
      end
      ent_flip[l] = WORD_W'(flip(WORD_W));
    end
    hdr_value    = '{valid: $urandom_range(1), length: PLEN_W'($urandom_range(4)),
                     nh: NH_IDX_W'($urandom_range(15))};
    hdr_flip     = HDR_W'(flip(HDR_W));
    nh_value     = '{kind: hf_nh_type_e'($urandom_range(3)), value: ADJ_W'($urandom_range(1023))};
    nh_flip      = NH_W'(flip(NH_W));
    group_value  = '{count: ($urandom_range(7) == 0) ? '0 : COUNT_W'(16), base: BUCKET_W'($urandom_range(15))};
    group_flip   = GROUPE_W'(flip(GROUPE_W));
    bucket_value = '{adj: ADJ_W'($urandom)};
    bucket_flip  = BUCKETE_W'(flip(BUCKETE_W));
  endtask

  initial begin
    rst_n = 1'b0;
    drive();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (rst_n && result.valid) begin
        results += 1;
        forwards += int'(result.action == ACT_FORWARD);
        errors += int'(result.action == ACT_ERROR);
        deep += int'(u_harness.done.route.valid && !u_harness.done.error &&
                     (u_harness.done.route.length > PLEN_W'(ROOT_BITS)));
        ecmp += int'(u_harness.done.ecmp && (result.action == ACT_FORWARD));
      end
      #1;
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        #2 rst_n = 1'b1;
      end
      drive();
    end

    $display("walk harness: %0d results, %0d forward, %0d error, %0d from level 1, %0d by ECMP",
             results, forwards, errors, deep, ecmp);
    if (deep == 0 || ecmp == 0 || errors == 0 || forwards == 0) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
