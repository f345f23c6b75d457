// =============================================================================
// hf_ag_walk_formal.sv : lookup walk against a reference walk
// =============================================================================

`include "hf_assert.svh"

module hf_ag_walk_formal
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup port and the state it samples
    input logic                           lookup_valid_i,
    input logic          [   TABLE_W-1:0] lookup_table_i,
    input logic          [     KEY_W-1:0] lookup_key_i,
    input logic          [    HASH_W-1:0] lookup_hash_i,
    input logic          [     TAG_W-1:0] lookup_tag_i,
    input hf_table_cfg_t [NUM_TABLES-1:0] table_cfg_i,
    input logic                           init_done_i,
    input hf_header_t    [NUM_TABLES-1:0] root_hdr_i,

    // Array contents at each read, and the bits flipped in the stored code
    input hf_word_t   [NUM_LEVELS-1:0]                 ent_value_i,
    input logic       [NUM_LEVELS-1:0][    WORD_W-1:0] ent_flip_i,
    input hf_header_t                                  hdr_value_i,
    input logic       [     HDR_W-1:0]                 hdr_flip_i,
    input hf_nh_t                                      nh_value_i,
    input logic       [      NH_W-1:0]                 nh_flip_i,
    input hf_group_t                                   group_value_i,
    input logic       [  GROUPE_W-1:0]                 group_flip_i,
    input hf_bucket_t                                  bucket_value_i,
    input logic       [ BUCKETE_W-1:0]                 bucket_flip_i,

    output hf_result_t result_o
);

  // Ages, in cycles after the front end registers the lookup, at which the
  // stages use each read
  localparam int unsigned AGE_L0 = 2;
  localparam int unsigned AGE_L1 = AGE_L0 + LEVEL_CYCLES;
  localparam int unsigned AGE_RESOLVE = LEVEL_CYCLES * NUM_LEVELS + LEVEL_PAD;
  localparam int unsigned AGE_NH = AGE_RESOLVE + 1;
  localparam int unsigned AGE_GROUP = AGE_RESOLVE + 3;
  localparam int unsigned AGE_BUCKET = AGE_RESOLVE + 8;
  localparam int unsigned AGE_RESULT = LOOKUP_LATENCY - 1;

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic [NUM_LEVELS-1:0][WORD_W-1:0] ent_code;
  logic [NUM_LEVELS-1:0]             ent_double;
  logic [HDR_W-1:0]                  hdr_code;
  logic [NH_W-1:0]                   nh_code;
  logic [GROUPE_W-1:0]               group_code;
  logic [BUCKETE_W-1:0]              bucket_code;

  for (genvar l = 0; l < NUM_LEVELS; l++) begin : g_ent_code
    hf_secded_enc #(
        .DATA_W(WORD_DATA_W)
    ) u_enc (
        .data_i(ent_value_i[l]),
        .code_o(ent_code[l])
    );

    assign ent_double[l] = ($countones(ent_flip_i[l]) == 2);
  end

  hf_secded_enc #(
      .DATA_W(HDR_DATA_W)
  ) u_hdr_enc (
      .data_i(hdr_value_i),
      .code_o(hdr_code)
  );

  hf_secded_enc #(
      .DATA_W(NH_DATA_W)
  ) u_nh_enc (
      .data_i(nh_value_i),
      .code_o(nh_code)
  );

  hf_secded_enc #(
      .DATA_W(GROUPE_DATA_W)
  ) u_group_enc (
      .data_i(group_value_i),
      .code_o(group_code)
  );

  hf_secded_enc #(
      .DATA_W(BUCKETE_DATA_W)
  ) u_bucket_enc (
      .data_i(bucket_value_i),
      .code_o(bucket_code)
  );

  logic hdr_double;
  logic nh_double;
  logic group_double;
  logic bucket_double;
  logic flips_ok;

  assign hdr_double    = ($countones(hdr_flip_i) == 2);
  assign nh_double     = ($countones(nh_flip_i) == 2);
  assign group_double  = ($countones(group_flip_i) == 2);
  assign bucket_double = ($countones(bucket_flip_i) == 2);

  // SECDED reaches two flipped bits per word
  always_comb begin
    flips_ok = ($countones(hdr_flip_i) <= 2) && ($countones(nh_flip_i) <= 2) &&
               ($countones(group_flip_i) <= 2) && ($countones(bucket_flip_i) <= 2);
    for (int l = 0; l < NUM_LEVELS; l++) begin
      flips_ok &= ($countones(ent_flip_i[l]) <= 2);
    end
  end

  // ===========================================================================
  // Lookup pipeline
  // ===========================================================================

  hf_lk_ctx_t   level_ctx[NUM_LEVELS+1];
  hf_bank_acc_t ent_acc  [NUM_LEVELS];
  hf_bank_acc_t hdr_acc  [NUM_LEVELS];
  hf_err_rpt_t  err_ent  [NUM_LEVELS];
  hf_err_rpt_t  err_hdr  [NUM_LEVELS];
  logic         accept;

  hf_lookup_fe u_lookup_fe (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (lookup_valid_i),
      .table_i    (lookup_table_i),
      .key_i      (lookup_key_i),
      .hash_i     (lookup_hash_i),
      .tag_i      (lookup_tag_i),
      .table_cfg_i(table_cfg_i),
      .init_done_i(init_done_i),
      .accept_o   (accept),
      .ctx_o      (level_ctx[0])
  );

  for (genvar l = 0; l < NUM_LEVELS; l++) begin : g_level
    hf_level_stage #(
        .LEVEL(l)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .ctx_i      (level_ctx[l]),
        .ctx_o      (level_ctx[l+1]),
        .root_hdr_i (root_hdr_i),
        .ent_acc_o  (ent_acc[l]),
        .ent_rdata_i(ent_code[l] ^ ent_flip_i[l]),
        .hdr_acc_o  (hdr_acc[l]),
        .hdr_rdata_i((l == 0) ? '0 : hdr_code ^ hdr_flip_i),
        .err_ent_o  (err_ent[l]),
        .err_hdr_o  (err_hdr[l])
    );
  end

  // Delay of the missing levels, as in the block
  hf_lk_ctx_t pad_q[LEVEL_PAD];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_q <= '{default: '0};
    end else begin
      pad_q[0] <= level_ctx[NUM_LEVELS];
      for (int stage = 1; stage < LEVEL_PAD; stage++) begin
        pad_q[stage] <= pad_q[stage-1];
      end
    end
  end

  hf_bank_acc_t nh_acc;
  hf_bank_acc_t group_acc;
  hf_bank_acc_t bucket_acc;
  hf_res_ctx_t  ecmp_req;
  hf_res_ctx_t  ecmp_rsp;
  hf_err_rpt_t  err_nh;
  hf_err_rpt_t  err_group;
  hf_err_rpt_t  err_bucket;

  hf_resolver u_resolver (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ctx_i     (pad_q[LEVEL_PAD-1]),
      .nh_acc_o  (nh_acc),
      .nh_rdata_i(nh_code ^ nh_flip_i),
      .ecmp_req_o(ecmp_req),
      .ecmp_rsp_i(ecmp_rsp),
      .result_o  (result_o),
      .err_o     (err_nh)
  );

  hf_ecmp u_ecmp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctx_i         (ecmp_req),
      .ctx_o         (ecmp_rsp),
      .group_acc_o   (group_acc),
      .group_rdata_i (group_code ^ group_flip_i),
      .bucket_acc_o  (bucket_acc),
      .bucket_rdata_i(bucket_code ^ bucket_flip_i),
      .err_group_o   (err_group),
      .err_bucket_o  (err_bucket)
  );

  // ===========================================================================
  // Reference walk
  // ===========================================================================

  // One record per lookup in flight, indexed by age. The route is the one of
  // the deepest level reached, which the tables keep equal to the longest
  // match.
  typedef struct packed {
    logic               valid;
    logic [TABLE_W-1:0] tbl;
    logic [KEY_W-1:0]   key;
    logic [TAG_W-1:0]   tag;
    logic               bypass;
    logic               miss_punt;
    logic               walking;
    logic [CHUNK_W-1:0] chunk;
    hf_header_t         route;
    logic               error;
    logic [HASH_W-1:0]  hash;
    logic               ecmp;
    logic [GROUP_W-1:0] group;
    logic [BUCKET_W-1:0] bucket;
    hf_action_e         action;
    logic [ADJ_W-1:0]   adj;
    logic [RLEN_W-1:0]  length;
  } walk_t;

  walk_t ref_q[LOOKUP_LATENCY];
  walk_t ref_in;

  always_comb begin
    ref_in           = '0;
    ref_in.valid     = lookup_valid_i;
    ref_in.tbl       = lookup_table_i;
    ref_in.key       = lookup_key_i;
    ref_in.tag       = lookup_tag_i;
    ref_in.hash      = lookup_hash_i;
    ref_in.bypass    = !init_done_i;
    ref_in.miss_punt = table_cfg_i[lookup_table_i].miss_punt;
    ref_in.walking   = lookup_valid_i && init_done_i;
  end

  // Route given by an entry that is not a pivot, from its own fields or from
  // the header it inherits
  function automatic hf_header_t entry_route(hf_entry_t entry, hf_header_t header, int unsigned base);
    hf_header_t route;
    if (entry.inherited) begin
      route = header;
    end else begin
      route.valid  = 1'b1;
      route.length = PLEN_W'(base + entry.length);
      route.nh     = entry.payload;
    end
    return route;
  endfunction

  // One level: a pivot goes on unless it sits at the last level, an
  // uncorrectable word ends the walk with an error
  function automatic walk_t walk_level(walk_t lookup, hf_entry_t entry, logic entry_double,
                                       hf_header_t header, logic header_double, int unsigned base,
                                       logic last);
    walk_t next;
    next         = lookup;
    next.walking = 1'b0;
    next.chunk   = '0;
    if (lookup.walking) begin
      if (entry_double || (entry.child && last) || (!entry.child && entry.inherited && header_double)) begin
        next.error = 1'b1;
      end else if (entry.child) begin
        next.walking = 1'b1;
        next.chunk   = entry.payload;
      end else begin
        next.route = entry_route(entry, header, base);
      end
    end
    return next;
  endfunction

  // Action before the next hop: error, drop while not initialized, miss, or
  // forward pending the next hop
  function automatic walk_t settle(walk_t lookup);
    walk_t next;
    next        = lookup;
    next.ecmp   = 1'b0;
    next.group  = '0;
    next.bucket = '0;
    next.adj    = '0;
    next.length = '0;
    if (lookup.error) begin
      next.action = ACT_ERROR;
    end else if (lookup.bypass) begin
      next.action = ACT_DROP;
    end else if (!lookup.route.valid) begin
      next.action = lookup.miss_punt ? ACT_PUNT : ACT_DROP;
    end else begin
      next.action = ACT_FORWARD;
      next.length = RLEN_W'(lookup.route.length);
    end
    return next;
  endfunction

  function automatic logic reads_nh(walk_t lookup);
    return lookup.valid && !lookup.error && !lookup.bypass && lookup.route.valid;
  endfunction

  function automatic walk_t apply_nh(walk_t lookup, hf_nh_t next_hop, logic nh_bad);
    walk_t next;
    next = lookup;
    if (reads_nh(lookup)) begin
      if (nh_bad) begin
        next.action = ACT_ERROR;
        next.length = '0;
      end else begin
        case (next_hop.kind)
          NH_FORWARD: next.adj = next_hop.value;
          NH_ECMP: begin
            next.ecmp  = 1'b1;
            next.group = next_hop.value[GROUP_W-1:0];
          end
          NH_DROP: next.action = ACT_DROP;
          default: next.action = ACT_PUNT;
        endcase
      end
    end
    return next;
  endfunction

  // The bucket is chosen by multiply-shift of the flow hash over the group.
  // The product is written as its sum of shifted rows, which the solver
  // matches against the carry-save tree far sooner than a multiply.
  function automatic logic [BUCKET_W-1:0] bucket_index(logic [BUCKET_W-1:0] base,
                                                       logic [COUNT_W-1:0] count,
                                                       logic [HASH_W-1:0] hash);
    logic [BUCKET_W+HASH_W-1:0] product;
    product = (BUCKET_W + HASH_W)'(base) << HASH_W;
    for (int i = 0; i < COUNT_W; i++) begin
      if (count[i]) begin
        product = product + ((BUCKET_W + HASH_W)'(hash) << i);
      end
    end
    return product[BUCKET_W+HASH_W-1:HASH_W];
  endfunction

  function automatic walk_t apply_group(walk_t lookup, hf_group_t group, logic group_bad);
    walk_t next;
    next = lookup;
    if (lookup.valid && lookup.ecmp) begin
      if (group_bad || (group.count == '0)) begin
        next.action = ACT_ERROR;
        next.length = '0;
        next.ecmp   = 1'b0;
      end else begin
        next.bucket = bucket_index(group.base, group.count, lookup.hash);
      end
    end
    return next;
  endfunction

  function automatic walk_t apply_bucket(walk_t lookup, hf_bucket_t bucket, logic bucket_bad);
    walk_t next;
    next = lookup;
    if (lookup.valid && lookup.ecmp) begin
      if (bucket_bad) begin
        next.action = ACT_ERROR;
        next.length = '0;
      end else begin
        next.adj = bucket.adj;
      end
    end
    return next;
  endfunction

  walk_t ref_step[LOOKUP_LATENCY];

  always_comb begin
    for (int age = 0; age < LOOKUP_LATENCY; age++) begin
      ref_step[age] = ref_q[age];
    end
    ref_step[AGE_L0] = walk_level(ref_q[AGE_L0], ent_value_i[0][ref_q[AGE_L0].key[KEY_W-1-:LANE_W]],
                                  ent_double[0], root_hdr_i[ref_q[AGE_L0].tbl], 1'b0, 0, 1'b0);
    ref_step[AGE_L1] = walk_level(ref_q[AGE_L1], ent_value_i[1][ref_q[AGE_L1].key[LANE_W-1:0]],
                                  ent_double[1], hdr_value_i, hdr_double, ROOT_BITS, 1'b1);
    ref_step[AGE_RESOLVE] = settle(ref_q[AGE_RESOLVE]);
    ref_step[AGE_NH] = apply_nh(ref_q[AGE_NH], nh_value_i, nh_double);
    ref_step[AGE_GROUP] = apply_group(ref_q[AGE_GROUP], group_value_i, group_double);
    ref_step[AGE_BUCKET] = apply_bucket(ref_q[AGE_BUCKET], bucket_value_i, bucket_double);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int age = 0; age < LOOKUP_LATENCY; age++) begin
        ref_q[age] <= '0;
      end
    end else begin
      ref_q[0] <= ref_in;
      for (int age = 1; age < LOOKUP_LATENCY; age++) begin
        ref_q[age] <= ref_step[age-1];
      end
    end
  end

  // ===========================================================================
  // Expected accesses and result
  // ===========================================================================

  walk_t        at_l0;
  walk_t        at_l1;
  walk_t        at_resolve;
  walk_t        at_group;
  walk_t        at_bucket;
  walk_t        done;
  hf_rd_req_t   l0_addr;
  hf_rd_req_t   l1_addr;
  hf_rd_req_t   l1_hdr_addr;
  hf_result_t   expect_result;
  logic         l0_ok;
  logic         l1_ok;
  logic         nh_ok;
  logic         group_ok;
  logic         bucket_ok;
  logic         result_ok;

  assign at_l0      = ref_q[0];
  assign at_l1      = ref_q[AGE_L1 - 2];
  assign at_resolve = ref_step[AGE_RESOLVE];
  assign at_group   = ref_q[AGE_GROUP - 1];
  assign at_bucket  = ref_q[AGE_GROUP + 3];
  assign done       = ref_q[AGE_RESULT];

  assign l0_addr = entry_addr(LEVEL_W'(0), at_l0.tbl, '0, ROOT_BITS'(at_l0.key[KEY_W-1-:ROOT_BITS]));
  assign l1_addr = entry_addr(LEVEL_W'(1), at_l1.tbl, at_l1.chunk,
                              ROOT_BITS'(at_l1.key[KEY_W-ROOT_BITS-1:0]));
  assign l1_hdr_addr = header_addr(LEVEL_W'(1), at_l1.chunk);

  always_comb begin
    expect_result        = '0;
    expect_result.valid  = done.valid;
    expect_result.tag    = done.tag;
    expect_result.action = done.action;
    if (done.action == ACT_FORWARD) begin
      expect_result.adj = done.adj;
    end
    if (done.action != ACT_ERROR) begin
      expect_result.length = done.length;
    end
  end

  // Every lookup past reset occupies its entry banks, a walking one reads the
  // word on its path and the header of its chunk
  assign l0_ok = (ent_acc[0].req == (at_l0.valid && !at_l0.bypass)) &&
                 (!ent_acc[0].req || ((ent_acc[0].bank == l0_addr.bank) && (ent_acc[0].row == l0_addr.row)));
  assign l1_ok = (ent_acc[1].req == (at_l1.valid && !at_l1.bypass)) &&
                 (hdr_acc[1].req == (at_l1.valid && at_l1.walking)) &&
                 (!at_l1.walking || ((ent_acc[1].bank == l1_addr.bank) && (ent_acc[1].row == l1_addr.row) &&
                                     (hdr_acc[1].bank == l1_hdr_addr.bank) &&
                                     (hdr_acc[1].row == l1_hdr_addr.row)));
  assign nh_ok = (nh_acc.req == reads_nh(at_resolve)) &&
                 (!nh_acc.req || ({nh_acc.row, nh_acc.bank} == (ROW_W + BANK_W)'(at_resolve.route.nh)));
  assign group_ok = (group_acc.req == (at_group.valid && at_group.ecmp)) &&
                    (!group_acc.req || ({group_acc.row, group_acc.bank} == (ROW_W + BANK_W)'(at_group.group)));
  assign bucket_ok = (bucket_acc.req == (at_bucket.valid && at_bucket.ecmp)) &&
                     (!bucket_acc.req ||
                      ({bucket_acc.row, bucket_acc.bank} == (ROW_W + BANK_W)'(at_bucket.bucket)));
  assign result_ok = done.valid ? (result_o == expect_result) : !result_o.valid;

  // ===========================================================================
  // Stage contents against the reference
  // ===========================================================================

  // Each pipeline register holds the lookup of its age in the state the
  // reference gives, which keeps the induction short
  function automatic logic level_match(hf_lk_ctx_t ctx, walk_t lookup);
    logic match;
    match = (ctx.valid == lookup.valid);
    if (lookup.valid) begin
      match &= (ctx.tbl == lookup.tbl) && (ctx.key == lookup.key) && (ctx.tag == lookup.tag) &&
               (ctx.hash == lookup.hash) &&
               (ctx.bypass == lookup.bypass) && (ctx.miss_punt == lookup.miss_punt) &&
               (ctx.walking == lookup.walking) && (ctx.err == lookup.error);
      if (lookup.walking) begin
        match &= (ctx.chunk == lookup.chunk) && !ctx.rt_valid && !lookup.route.valid && !lookup.error;
      end else if (!lookup.error) begin
        match &= (ctx.rt_valid == lookup.route.valid);
        if (lookup.route.valid) begin
          match &= (ctx.rt_length == lookup.route.length) && (ctx.rt_nh == lookup.route.nh);
        end
      end
    end
    return match;
  endfunction

  function automatic logic result_match(hf_res_ctx_t ctx, walk_t lookup, logic adj_known);
    logic match;
    match = (ctx.valid == lookup.valid);
    if (lookup.valid) begin
      match &= (ctx.tag == lookup.tag) && (ctx.hash == lookup.hash) &&
               (ctx.action == lookup.action) && (ctx.ecmp == lookup.ecmp);
      if (lookup.action != ACT_ERROR) begin
        match &= (ctx.length == lookup.length);
      end
      if (lookup.ecmp) begin
        match &= (ctx.group == lookup.group);
      end
      if ((lookup.action == ACT_FORWARD) && (adj_known || !lookup.ecmp)) begin
        match &= (ctx.adj == lookup.adj);
      end
    end
    return match;
  endfunction

  logic stages_ok;

  always_comb begin
    stages_ok = level_match(level_ctx[0], ref_q[0]) &&
                level_match(g_level[0].u_stage.access_q, ref_q[1]) &&
                level_match(g_level[0].u_stage.mux_q, ref_q[2]) &&
                level_match(level_ctx[1], ref_q[3]) &&
                level_match(g_level[1].u_stage.access_q, ref_q[4]) &&
                level_match(g_level[1].u_stage.mux_q, ref_q[5]) &&
                level_match(level_ctx[2], ref_q[6]);
    for (int stage = 0; stage < LEVEL_PAD; stage++) begin
      stages_ok &= level_match(pad_q[stage], ref_q[7+stage]);
    end
    for (int age = AGE_L1 + 1; age < LOOKUP_LATENCY; age++) begin
      stages_ok &= !ref_q[age].walking;
    end
    stages_ok &= (u_resolver.decide_q.res.valid == ref_q[AGE_NH].valid);
    if (ref_q[AGE_NH].valid) begin
      stages_ok &= (u_resolver.decide_q.res.tag == ref_q[AGE_NH].tag) &&
                   (u_resolver.decide_q.res.hash == ref_q[AGE_NH].hash) &&
                   (u_resolver.decide_q.res.action == ref_q[AGE_NH].action) &&
                   (u_resolver.decide_q.read_nh == reads_nh(ref_q[AGE_NH])) &&
                   (!reads_nh(ref_q[AGE_NH]) || (u_resolver.decide_q.nh == ref_q[AGE_NH].route.nh));
      if (ref_q[AGE_NH].action != ACT_ERROR) begin
        stages_ok &= (u_resolver.decide_q.res.length == ref_q[AGE_NH].length);
      end
    end
    stages_ok &= result_match(ecmp_req, ref_q[AGE_NH+1], 1'b0) &&
                 result_match(u_ecmp.group_q, ref_q[AGE_GROUP], 1'b0) &&
                 result_match(u_ecmp.sum_ctx_d, ref_q[AGE_GROUP+1], 1'b0) &&
                 result_match(u_ecmp.sum_ctx_q, ref_q[AGE_GROUP+2], 1'b0) &&
                 result_match(u_ecmp.index_ctx_q, ref_q[AGE_GROUP+3], 1'b0) &&
                 result_match(u_ecmp.bucket_ctx_q[0], ref_q[AGE_GROUP+4], 1'b0) &&
                 result_match(u_ecmp.bucket_ctx_q[1], ref_q[AGE_BUCKET], 1'b0) &&
                 result_match(ecmp_rsp, ref_q[AGE_BUCKET+1], 1'b1);

`ifdef HF_WALK_BUCKET
    // Bucket index through the multiplier stages
    if (u_ecmp.sum_ctx_d.ecmp) begin
      stages_ok &= (ref_q[AGE_GROUP+1].bucket ==
                    bucket_index(u_ecmp.base_q, u_ecmp.count_q, u_ecmp.product_ctx_q.hash));
    end
    if (u_ecmp.sum_ctx_q.ecmp) begin
      stages_ok &= (ref_q[AGE_GROUP+2].bucket == u_ecmp.total[BUCKET_W+HASH_W-1:HASH_W]);
    end
    if (u_ecmp.index_ctx_q.ecmp) begin
      stages_ok &= (ref_q[AGE_GROUP+3].bucket == u_ecmp.index_q);
    end
`endif
  end

  // ===========================================================================
  // Decoders
  // ===========================================================================

  // The decoders give the stored data and flag one or two flipped bits, as
  // the SECDED proof shows for every width. The walk proof cuts their outputs
  // and takes this instead.
  function automatic logic decoded(logic [127:0] data, logic [127:0] value, logic single,
                                   logic double, logic [7:0] flips);
    return (data == value) && (single == (flips == 8'd1)) && (double == (flips == 8'd2)) ||
           (flips == 8'd2) && double && !single;
  endfunction

  logic decoders_ok;

  assign decoders_ok =
      decoded(128'(g_level[0].u_stage.ent_data), 128'(ent_value_i[0]), g_level[0].u_stage.ent_single,
              g_level[0].u_stage.ent_double, 8'($countones(ent_flip_i[0]))) &&
      decoded(128'(g_level[1].u_stage.ent_data), 128'(ent_value_i[1]), g_level[1].u_stage.ent_single,
              g_level[1].u_stage.ent_double, 8'($countones(ent_flip_i[1]))) &&
      decoded(128'(g_level[1].u_stage.g_chunk_header.hdr_data), 128'(hdr_value_i),
              g_level[1].u_stage.hdr_single, g_level[1].u_stage.hdr_double, 8'($countones(hdr_flip_i))) &&
      decoded(128'(u_resolver.nh_data), 128'(nh_value_i), u_resolver.nh_single, u_resolver.nh_double,
              8'($countones(nh_flip_i))) &&
      decoded(128'(u_ecmp.group_data), 128'(group_value_i), u_ecmp.group_single, u_ecmp.group_double,
              8'($countones(group_flip_i))) &&
      decoded(128'(u_ecmp.bucket_data), 128'(bucket_value_i), u_ecmp.bucket_single, u_ecmp.bucket_double,
              8'($countones(bucket_flip_i)));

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
    assume (flips_ok);
    assume (decoders_ok);
  end

  always_comb begin
    if (rst_ni) begin
      p_walk_l0 : assert (l0_ok);
      p_walk_l1 : assert (l1_ok);
      p_walk_nh : assert (nh_ok);
      p_walk_group : assert (group_ok);
`ifdef HF_WALK_BUCKET
      p_walk_bucket : assert (bucket_ok);
`endif
      p_walk_result : assert (result_ok);
      p_walk_stages : assert (stages_ok);

      c_walk_deep : cover (done.valid && !done.error && done.route.valid && (done.route.length > PLEN_W'(ROOT_BITS)));
      c_walk_ecmp : cover (done.valid && done.ecmp && (done.action == ACT_FORWARD));
      c_walk_error : cover (done.valid && done.error);
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_env : assume property (@(posedge clk_i) disable iff (!rst_ni) flips_ok);
  a_decoders : assume property (@(posedge clk_i) disable iff (!rst_ni) decoders_ok);

  `HF_ASSERT(s_walk_l0, l0_ok)
  `HF_ASSERT(s_walk_l1, l1_ok)
  `HF_ASSERT(s_walk_nh, nh_ok)
  `HF_ASSERT(s_walk_group, group_ok)
  `HF_ASSERT(s_walk_bucket, bucket_ok)
  `HF_ASSERT(s_walk_result, result_ok)
  `HF_ASSERT(s_walk_stages, stages_ok)

  c_walk_deep : cover property (@(posedge clk_i) disable iff (!rst_ni)
      done.valid && !done.error && done.route.valid && (done.route.length > PLEN_W'(ROOT_BITS)));
  c_walk_ecmp : cover property (@(posedge clk_i) disable iff (!rst_ni)
      done.valid && done.ecmp && (done.action == ACT_FORWARD));
`endif

endmodule
