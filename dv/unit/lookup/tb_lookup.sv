// =============================================================================
// tb_lookup.sv : lookup pipeline unit test
// =============================================================================

// Testbench processes use blocking assignments, initialized declarations and
// integer arguments of which only the low bits matter
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module tb_lookup;
  import hf_pkg::*;

  // ===========================================================================
  // Test constants
  // ===========================================================================

  localparam int unsigned IPV4_LEVELS = (IPV4_DEPTH - ROOT_BITS) / STRIDE + 1;
  localparam int unsigned HDR_BASE = NUM_LEVELS - 1;
  localparam int unsigned DRAIN_CYCLES = LOOKUP_LATENCY + 8;
  localparam int unsigned RANDOM_LOOKUPS = 4000;
  localparam int unsigned ERROR_LOOKUPS = 300;

  typedef struct {
    bit found;
    int len;
    int nh;
  } route_hit_t;

  typedef struct {
    int          tbl;
    logic [63:0] prefix;
    int          len;
    int          nh;
  } route_t;

  typedef struct {
    bit req;
    int bank;
    int row;
  } access_t;

  typedef struct {
    bit                valid;
    int                tbl;
    logic [KEY_W-1:0]  key;
    logic [HASH_W-1:0] hash;
    logic [TAG_W-1:0]  tag;
    bit                bypass;
    hf_action_e        action;
    logic [ADJ_W-1:0]  adj;
    logic [RLEN_W-1:0] length;
    access_t           acc[NUM_SCHED];
  } lookup_t;

  // ===========================================================================
  // Clock, reset and counters
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  int cycle = 0;
  int errors = 0;
  int checks = 0;

  // Coverage of the interesting cases, required to be hit at the end
  int seen_action[4];
  int seen_bypass = 0;
  int seen_miss[2];
  int seen_count_hash[int];
  int seen_single = 0;
  int seen_double = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Pipeline under test
  // ===========================================================================

  logic                           lookup_valid;
  logic          [   TABLE_W-1:0] lookup_table;
  logic          [     KEY_W-1:0] lookup_key;
  logic          [    HASH_W-1:0] lookup_hash;
  logic          [     TAG_W-1:0] lookup_tag;
  hf_table_cfg_t [NUM_TABLES-1:0] table_cfg;
  logic                           init_done;
  logic                           accept;
  hf_header_t    [NUM_TABLES-1:0] root_hdr;

  hf_lk_ctx_t                     level_ctx    [NUM_LEVELS+1];
  hf_bank_acc_t                   lk_acc       [   NUM_SCHED];
  logic          [    WORD_W-1:0] lk_rdata     [   NUM_SCHED];
  hf_bank_acc_t                   hdr_acc      [  NUM_LEVELS];
  logic          [     HDR_W-1:0] hdr_rdata    [  NUM_LEVELS];
  hf_err_rpt_t                    err_ent      [  NUM_LEVELS];
  hf_err_rpt_t                    err_hdr      [  NUM_LEVELS];
  hf_err_rpt_t                    err_nh;
  hf_err_rpt_t                    err_group;
  hf_err_rpt_t                    err_bucket;
  hf_res_ctx_t                    ecmp_req;
  hf_res_ctx_t                    ecmp_rsp;
  hf_result_t                     result;

  hf_lookup_fe u_lookup_fe (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (lookup_valid),
      .table_i    (lookup_table),
      .key_i      (lookup_key),
      .hash_i     (lookup_hash),
      .tag_i      (lookup_tag),
      .table_cfg_i(table_cfg),
      .init_done_i(init_done),
      .accept_o   (accept),
      .ctx_o      (level_ctx[0])
  );

  for (genvar l = 0; l < NUM_LEVELS; l++) begin : g_level
    hf_level_stage #(
        .LEVEL(l)
    ) u_stage (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .ctx_i      (level_ctx[l]),
        .ctx_o      (level_ctx[l+1]),
        .root_hdr_i (root_hdr),
        .ent_acc_o  (lk_acc[l]),
        .ent_rdata_i(lk_rdata[l]),
        .hdr_acc_o  (hdr_acc[l]),
        .hdr_rdata_i(hdr_rdata[l]),
        .err_ent_o  (err_ent[l]),
        .err_hdr_o  (err_hdr[l])
    );
  end

  assign hdr_rdata[0] = '0;
  for (genvar l = 1; l < NUM_LEVELS; l++) begin : g_hdr_map
    assign lk_acc[HDR_BASE+l] = hdr_acc[l];
    assign hdr_rdata[l]       = lk_rdata[HDR_BASE+l][HDR_W-1:0];
  end

  hf_resolver u_resolver (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ctx_i     (level_ctx[NUM_LEVELS]),
      .nh_acc_o  (lk_acc[SCHED_NH]),
      .nh_rdata_i(lk_rdata[SCHED_NH][NH_W-1:0]),
      .ecmp_req_o(ecmp_req),
      .ecmp_rsp_i(ecmp_rsp),
      .result_o  (result),
      .err_o     (err_nh)
  );

  hf_ecmp u_ecmp (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctx_i         (ecmp_req),
      .ctx_o         (ecmp_rsp),
      .group_acc_o   (lk_acc[SCHED_GROUP]),
      .group_rdata_i (lk_rdata[SCHED_GROUP][GROUPE_W-1:0]),
      .bucket_acc_o  (lk_acc[SCHED_BUCKET]),
      .bucket_rdata_i(lk_rdata[SCHED_BUCKET][BUCKETE_W-1:0]),
      .err_group_o   (err_group),
      .err_bucket_o  (err_bucket)
  );

  // ===========================================================================
  // Array contents
  // ===========================================================================

  // Words are keyed by scheduler index, bank and row. Missing words read as
  // the clean pattern, the state after the initialization sweep.
  logic [WORD_DATA_W-1:0] image      [longint];
  logic [     WORD_W-1:0] code       [longint];
  int                     corrupt    [longint];
  logic [     WORD_W-1:0] saved      [longint];
  logic [     WORD_W-1:0] clean_code;

  function automatic longint word_key(int s, int bank, int row);
    return (longint'(s) << 24) | (longint'(bank) << 16) | longint'(row);
  endfunction

  function automatic int code_width(int s);
    if (s < NUM_LEVELS) return WORD_W;
    if (s < SCHED_NH) return HDR_W;
    if (s == SCHED_NH) return NH_W;
    if (s == SCHED_GROUP) return GROUPE_W;
    return BUCKETE_W;
  endfunction

  function automatic int array_rows(int s);
    if (s < NUM_LEVELS) return entry_rows(s);
    if (s < SCHED_NH) return header_rows(s - HDR_BASE);
    if (s == SCHED_NH) return NH_ROWS;
    if (s == SCHED_GROUP) return GROUP_ROWS;
    return BUCKET_ROWS;
  endfunction

  function automatic hf_array_e array_id(int s);
    if (s < NUM_LEVELS) return entry_array(s);
    if (s < SCHED_NH) return header_array(s - HDR_BASE);
    if (s == SCHED_NH) return ARR_NH;
    if (s == SCHED_GROUP) return ARR_GROUP;
    return ARR_BUCKET;
  endfunction

  function automatic logic [WORD_DATA_W-1:0] image_read(int s, int bank, int row);
    longint key = word_key(s, bank, row);
    if (image.exists(key)) return image[key];
    return (s < NUM_LEVELS) ? WORD_DATA_W'(CLEAN_WORD) : '0;
  endfunction

  function automatic logic [WORD_W-1:0] code_read(int s, int bank, int row);
    longint key = word_key(s, bank, row);
    if (code.exists(key)) return code[key];
    return (s < NUM_LEVELS) ? clean_code : '0;
  endfunction

  function automatic int corrupt_bits(int s, int bank, int row);
    longint key = word_key(s, bank, row);
    if (corrupt.exists(key)) return corrupt[key];
    return 0;
  endfunction

  // ===========================================================================
  // Banked memories
  // ===========================================================================

  // One macro cycle, then a registered bank mux except for the next-hop and
  // group tables, whose mux is combinational
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_mem
    localparam bit OUT_REG = !(s == SCHED_NH || s == SCHED_GROUP);

    logic [WORD_W-1:0] macro_q[NUM_BANKS];
    logic [BANK_W-1:0] select_q = '0;
    logic [WORD_W-1:0] mux_q = '0;

    initial begin
      for (int b = 0; b < NUM_BANKS; b++) macro_q[b] = '0;
    end

    always @(posedge clk) begin
      if (lk_acc[s].req) begin
        macro_q[lk_acc[s].bank] <= code_read(s, int'(lk_acc[s].bank), int'(lk_acc[s].row));
        select_q <= lk_acc[s].bank;
      end
      mux_q <= macro_q[select_q];
    end

    assign lk_rdata[s] = OUT_REG ? mux_q : macro_q[select_q];
  end

  // ===========================================================================
  // Encoders for the preload
  // ===========================================================================

  logic [   WORD_DATA_W-1:0] enc_word_in;
  logic [        WORD_W-1:0] enc_word_out;
  logic [    HDR_DATA_W-1:0] enc_hdr_in;
  logic [         HDR_W-1:0] enc_hdr_out;
  logic [     NH_DATA_W-1:0] enc_nh_in;
  logic [          NH_W-1:0] enc_nh_out;
  logic [ GROUPE_DATA_W-1:0] enc_group_in;
  logic [      GROUPE_W-1:0] enc_group_out;
  logic [BUCKETE_DATA_W-1:0] enc_bucket_in;
  logic [     BUCKETE_W-1:0] enc_bucket_out;

  hf_secded_enc #(
      .DATA_W(WORD_DATA_W)
  ) u_enc_word (
      .data_i(enc_word_in),
      .code_o(enc_word_out)
  );
  hf_secded_enc #(
      .DATA_W(HDR_DATA_W)
  ) u_enc_hdr (
      .data_i(enc_hdr_in),
      .code_o(enc_hdr_out)
  );
  hf_secded_enc #(
      .DATA_W(NH_DATA_W)
  ) u_enc_nh (
      .data_i(enc_nh_in),
      .code_o(enc_nh_out)
  );
  hf_secded_enc #(
      .DATA_W(GROUPE_DATA_W)
  ) u_enc_group (
      .data_i(enc_group_in),
      .code_o(enc_group_out)
  );
  hf_secded_enc #(
      .DATA_W(BUCKETE_DATA_W)
  ) u_enc_bucket (
      .data_i(enc_bucket_in),
      .code_o(enc_bucket_out)
  );

  task automatic encode(input int s, input logic [WORD_DATA_W-1:0] data,
                        output logic [WORD_W-1:0] code_out);
    enc_word_in   = data;
    enc_hdr_in    = data[HDR_DATA_W-1:0];
    enc_nh_in     = data[NH_DATA_W-1:0];
    enc_group_in  = data[GROUPE_DATA_W-1:0];
    enc_bucket_in = data[BUCKETE_DATA_W-1:0];
    #1;
    if (s < NUM_LEVELS) code_out = enc_word_out;
    else if (s < SCHED_NH) code_out = WORD_W'(enc_hdr_out);
    else if (s == SCHED_NH) code_out = WORD_W'(enc_nh_out);
    else if (s == SCHED_GROUP) code_out = WORD_W'(enc_group_out);
    else code_out = WORD_W'(enc_bucket_out);
  endtask

  // ===========================================================================
  // Route model
  // ===========================================================================

  route_t                routes      [         $];
  hf_nh_t                nh_table    [int];
  hf_group_t             group_table [int];
  logic      [ADJ_W-1:0] bucket_table[int];
  logic      [     63:0] error_prefix[         $];
  int                    error_table [         $];
  int                    error_len   [         $];
  bit                    table_ipv6  [NUM_TABLES];
  bit                    table_punt  [NUM_TABLES];
  int                    next_nh = 5;
  int                    next_chunk  [NUM_LEVELS];
  int                    chunk_count [NUM_LEVELS];

  function automatic logic [63:0] top_mask(int len);
    if (len == 0) return '0;
    return ~64'(0) << (64 - len);
  endfunction

  function automatic bit covers(logic [63:0] prefix, int len, logic [63:0] key);
    return ((prefix ^ key) & top_mask(len)) == '0;
  endfunction

  function automatic int add_nh(hf_nh_type_e kind, int value);
    int index = next_nh;
    nh_table[index] = '{kind: kind, value: ADJ_W'(value)};
    image[word_key(SCHED_NH, index%NUM_BANKS, index/NUM_BANKS)] = WORD_DATA_W'(nh_table[index]);
    next_nh = (next_nh + 37) % NUM_NH;
    return index;
  endfunction

  function automatic void add_route(int tbl, logic [63:0] prefix, int len, int nh);
    routes.push_back('{tbl: tbl, prefix: prefix & top_mask(len), len: len, nh: nh});
  endfunction

  function automatic void add_group(int group, int count, int base);
    group_table[group] = '{count: COUNT_W'(count), base: BUCKET_W'(base)};
    image[word_key(SCHED_GROUP, group%NUM_BANKS, group/NUM_BANKS)] =
        WORD_DATA_W'(group_table[group]);
    for (int i = base; i < base + count; i++) begin
      bucket_table[i] = ADJ_W'($urandom());
      image[word_key(SCHED_BUCKET, i%NUM_BANKS, i/NUM_BANKS)] = WORD_DATA_W'(bucket_table[i]);
    end
  endfunction

  // Longest route of the table with a length in [min_len, max_len] covering the key
  function automatic route_hit_t best_route(int tbl, logic [63:0] key, int min_len, int max_len);
    route_hit_t hit = '{found: 1'b0, len: -1, nh: 0};
    foreach (routes[i]) begin
      if (routes[i].tbl == tbl && routes[i].len >= min_len && routes[i].len <= max_len &&
          routes[i].len > hit.len && covers(
              routes[i].prefix, routes[i].len, key
          )) begin
        hit = '{found: 1'b1, len: routes[i].len, nh: routes[i].nh};
      end
    end
    return hit;
  endfunction

  function automatic bit longer_below(int tbl, logic [63:0] key, int depth);
    foreach (routes[i]) begin
      if (routes[i].tbl == tbl && routes[i].len > depth && covers(
              key, depth, routes[i].prefix
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Expected lookup result from the route list alone
  function automatic void reference_result(ref lookup_t lk);
    logic       [63:0] key = lk.key[KEY_W-1-:64];
    route_hit_t        hit;
    hf_nh_t            nh;
    hf_group_t         group;
    longint            index;

    lk.adj    = '0;
    lk.length = '0;
    if (lk.bypass) begin
      lk.action = ACT_DROP;
      return;
    end
    foreach (error_prefix[i]) begin
      if (error_table[i] == lk.tbl && covers(error_prefix[i], error_len[i], key)) begin
        lk.action = ACT_ERROR;
        return;
      end
    end
    hit = best_route(lk.tbl, key, 0, table_ipv6[lk.tbl] ? IPV6_DEPTH : IPV4_DEPTH);
    if (!hit.found) begin
      lk.action = table_punt[lk.tbl] ? ACT_PUNT : ACT_DROP;
      seen_miss[table_punt[lk.tbl]]++;
      return;
    end
    nh = nh_table[hit.nh];
    lk.length = RLEN_W'(hit.len);
    case (nh.kind)
      NH_FORWARD: begin
        lk.action = ACT_FORWARD;
        lk.adj    = nh.value;
      end
      NH_DROP: lk.action = ACT_DROP;
      NH_PUNT: lk.action = ACT_PUNT;
      default: begin
        group = group_table[int'(nh.value)];
        if (group.count == 0) begin
          lk.action = ACT_ERROR;
          lk.length = '0;
        end else begin
          index     = longint'(group.base) + ((longint'(lk.hash) * longint'(group.count)) >> 16);
          lk.action = ACT_FORWARD;
          lk.adj    = bucket_table[int'(index)];
        end
      end
    endcase
  endfunction

  // ===========================================================================
  // Trie image builder
  // ===========================================================================

  function automatic int alloc_chunk(int level);
    int pool = pool_chunks(level);
    int id = (next_chunk[level] + 3 * chunk_count[level]) % pool;
    chunk_count[level]++;
    if (chunk_count[level] > pool) $fatal(1, "test pool at level %0d exhausted", level);
    return id;
  endfunction

  function automatic void image_entry(int s, int bank, int row, int lane, hf_entry_t entry);
    hf_word_t word = hf_word_t'(image_read(s, bank, row));
    word[lane] = entry;
    image[word_key(s, bank, row)] = WORD_DATA_W'(word);
  endfunction

  function automatic logic [63:0] entry_key(logic [63:0] path, int level, int index);
    int width = (level == 0) ? ROOT_BITS : STRIDE;
    int lsb = 64 - level_depth(level);
    return (path & top_mask(level_depth(level) - width)) | (64'(index) << lsb);
  endfunction

  // Entry for the key range of depth level_depth(level), building children as needed
  function automatic hf_entry_t build_entry(int tbl, int level, logic [63:0] key);
    int         depth = level_depth(level);
    int         above = (level == 0) ? 0 : depth - STRIDE;
    route_hit_t own = best_route(tbl, key, above + 1, depth);
    route_hit_t covering;
    hf_entry_t  entry = CLEAN_ENTRY;
    int         chunk;

    if (own.found) begin
      entry = '{
          child: 1'b0,
          inherited: 1'b0,
          length: ELEN_W'(own.len - above),
          payload: PAYLOAD_W'(own.nh)
      };
    end
    if (level + 1 < NUM_LEVELS && longer_below(tbl, key, depth)) begin
      chunk = alloc_chunk(level + 1);
      covering = best_route(tbl, key, 0, depth);
      entry.child = 1'b1;
      entry.payload = PAYLOAD_W'(chunk);
      build_chunk(tbl, level + 1, key, chunk, covering);
    end
    return entry;
  endfunction

  function automatic void build_chunk(int tbl, int level, logic [63:0] path, int chunk,
                                      route_hit_t covering);
    hf_header_t header = '{
        valid: covering.found,
        length: PLEN_W'(covering.found ? covering.len : 0),
        nh: NH_IDX_W'(covering.found ? covering.nh : 0)
    };
    image[word_key(HDR_BASE+level, chunk%NUM_BANKS, chunk/NUM_BANKS)] = WORD_DATA_W'(header);
    for (int j = 0; j < CHUNK_ENTRIES; j++) begin
      image_entry(level, (j >> LANE_W) % NUM_BANKS,
                  chunk * (CHUNK_WORDS / NUM_BANKS) + (j >> (LANE_W + BANK_W)), j % LANES,
                  build_entry(tbl, level, entry_key(path, level, j)));
    end
  endfunction

  function automatic void build_tables();
    int         indices[int];
    route_hit_t root;
    for (int t = 0; t < NUM_TABLES; t++) begin
      indices.delete();
      foreach (routes[i]) begin
        if (routes[i].tbl != t || routes[i].len == 0) continue;
        if (routes[i].len <= ROOT_BITS) begin
          for (int j = 0; j < (1 << (ROOT_BITS - routes[i].len)); j++) begin
            indices[int'(routes[i].prefix[63-:ROOT_BITS])+j] = 1;
          end
        end else begin
          indices[int'(routes[i].prefix[63-:ROOT_BITS])] = 1;
        end
      end
      foreach (indices[index]) begin
        image_entry(0, (index >> LANE_W) % NUM_BANKS,
                    (t << (ROOT_BITS - LANE_W - BANK_W)) | (index >> (LANE_W + BANK_W)),
                    index % LANES, build_entry(t, 0, 64'(index) << (64 - ROOT_BITS)));
      end
      root = best_route(t, '0, 0, 0);
      root_hdr[t] = '{valid: root.found, length: '0, nh: NH_IDX_W'(root.found ? root.nh : 0)};
    end
  endfunction

  // A pivot where the walk must stop: the key range of the entry gives ERROR
  function automatic void force_pivot(int tbl, int level, logic [63:0] key);
    int        chunk = 0;
    int        index;
    hf_word_t  word;
    hf_entry_t entry;

    for (int l = 0; l < level; l++) begin
      index = level_index(key, l);
      word  = hf_word_t'(image_read(l, level_bank(index), level_row(tbl, chunk, l, index)));
      entry = word[index%LANES];
      if (!entry.child) $fatal(1, "forced pivot path broken at level %0d", l);
      chunk = int'(entry.payload);
    end
    index = level_index(key, level);
    entry = '{child: 1'b1, inherited: 1'b0, length: '0, payload: PAYLOAD_W'(1)};
    image_entry(level, level_bank(index), level_row(tbl, chunk, level, index), index % LANES,
                entry);
    error_prefix.push_back(key & top_mask(level_depth(level)));
    error_table.push_back(tbl);
    error_len.push_back(level_depth(level));
  endfunction

  // ===========================================================================
  // Walk model: words accessed and used, errors seen
  // ===========================================================================

  int expected_reports[longint];
  int observed_reports[longint];

  function automatic longint report_key(int s, int bank, int row, bit double);
    return (word_key(s, bank, row) << 1) | longint'(double);
  endfunction

  function automatic void note_access(ref lookup_t lk, input int s, input int bank, input int row);
    int bits = corrupt_bits(s, bank, row);
    lk.acc[s] = '{req: 1'b1, bank: bank, row: row};
    if (bits > 0) expected_reports[report_key(s, bank, row, bits>1)]++;
  endfunction

  function automatic int level_index(logic [63:0] key, int level);
    if (level == 0) return int'(key[63-:ROOT_BITS]);
    return int'(key[63-(level_depth(level)-STRIDE)-:STRIDE]);
  endfunction

  function automatic int level_row(int tbl, int chunk, int level, int index);
    if (level == 0) return (tbl << (ROOT_BITS - LANE_W - BANK_W)) | (index >> (LANE_W + BANK_W));
    return (chunk * (CHUNK_WORDS / NUM_BANKS) + (index >> (LANE_W + BANK_W))) % (1 << ROW_W);
  endfunction

  function automatic int level_bank(int index);
    return (index >> LANE_W) % NUM_BANKS;
  endfunction

  // Follows the image as the pipeline should, noting every word read. The
  // result is checked against the route list, and only a double-bit error in
  // a word that the walk used may change it.
  function automatic void walk_model(ref lookup_t lk);
    logic       [      63:0] key = lk.key[KEY_W-1-:64];
    bit                      ipv6 = table_ipv6[lk.tbl];
    bit                      walking = 1'b1;
    bit                      err = 1'b0;
    bit                      spoiled = 1'b0;
    bit                      rt_valid = 1'b0;
    int                      rt_len = 0;
    int                      rt_nh = 0;
    int                      chunk = 0;
    int                      index;
    int                      bank;
    int                      row;
    hf_word_t                word;
    hf_entry_t               entry;
    hf_header_t              header;
    hf_nh_t                  nh;
    hf_group_t               group;
    longint                  bucket;
    hf_action_e              action;
    logic       [ ADJ_W-1:0] adj;
    logic       [RLEN_W-1:0] length;

    foreach (lk.acc[s]) lk.acc[s] = '{req: 1'b0, bank: 0, row: 0};
    reference_result(lk);
    if (lk.bypass) return;

    // Levels
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if (!ipv6 && l >= IPV4_LEVELS) break;
      index = level_index(key, l);
      bank  = level_bank(index);
      row   = level_row(lk.tbl, chunk, l, index);
      note_access(lk, l, bank, row);
      if (!walking) continue;
      if (l > 0) note_access(lk, HDR_BASE + l, chunk % NUM_BANKS, chunk / NUM_BANKS);

      word    = hf_word_t'(image_read(l, bank, row));
      entry   = word[index%LANES];
      walking = 1'b0;
      if (corrupt_bits(l, bank, row) > 1) begin
        spoiled = 1'b1;
      end else if (entry.child) begin
        if (l == NUM_LEVELS - 1 || (!ipv6 && l == IPV4_LEVELS - 1)) err = 1'b1;
        else walking = 1'b1;
      end else if (!entry.inherited) begin
        rt_valid = 1'b1;
        rt_len   = ((l == 0) ? 0 : level_depth(l) - STRIDE) + int'(entry.length);
        rt_nh    = int'(entry.payload);
      end else if (l > 0 && corrupt_bits(
              HDR_BASE + l, chunk % NUM_BANKS, chunk / NUM_BANKS
          ) > 1) begin
        spoiled = 1'b1;
      end else begin
        header = (l == 0) ? root_hdr[lk.tbl] :
            hf_header_t'(image_read(HDR_BASE + l, chunk % NUM_BANKS, chunk / NUM_BANKS));
        rt_valid = header.valid;
        rt_len = int'(header.length);
        rt_nh = int'(header.nh);
      end
      chunk = walking ? int'(entry.payload) : 0;
    end

    // Resolver tables
    action = ACT_ERROR;
    adj    = '0;
    length = '0;
    if (!spoiled && !err && !rt_valid) begin
      action = table_punt[lk.tbl] ? ACT_PUNT : ACT_DROP;
    end else if (!spoiled && !err) begin
      bank = rt_nh % NUM_BANKS;
      row  = rt_nh / NUM_BANKS;
      note_access(lk, SCHED_NH, bank, row);
      nh = nh_table[rt_nh];
      length = RLEN_W'(rt_len);
      if (corrupt_bits(SCHED_NH, bank, row) > 1) begin
        spoiled = 1'b1;
      end else if (nh.kind == NH_FORWARD) begin
        action = ACT_FORWARD;
        adj    = nh.value;
      end else if (nh.kind == NH_DROP) begin
        action = ACT_DROP;
      end else if (nh.kind == NH_PUNT) begin
        action = ACT_PUNT;
      end else begin
        bank = int'(nh.value) % NUM_BANKS;
        row  = int'(nh.value) / NUM_BANKS;
        note_access(lk, SCHED_GROUP, bank, row);
        group = group_table[int'(nh.value)];
        if (corrupt_bits(SCHED_GROUP, bank, row) > 1) begin
          spoiled = 1'b1;
        end else if (group.count == 0) begin
          length = '0;
        end else begin
          bucket = longint'(group.base) + ((longint'(lk.hash) * longint'(group.count)) >> 16);
          if (lk.hash == '0 || lk.hash == '1)
            seen_count_hash[(int'(group.count)<<1)|int'(lk.hash[0])]++;
          bank = int'(bucket % longint'(NUM_BANKS));
          row  = int'(bucket / longint'(NUM_BANKS));
          note_access(lk, SCHED_BUCKET, bank, row);
          if (corrupt_bits(SCHED_BUCKET, bank, row) > 1) spoiled = 1'b1;
          action = ACT_FORWARD;
          adj    = bucket_table[int'(bucket)];
        end
      end
    end

    if (spoiled) begin
      lk.action = ACT_ERROR;
      lk.adj    = '0;
      lk.length = '0;
    end else if (action != lk.action || adj != lk.adj || length != lk.length) begin
      $error("model: table %0d key %h walks to %s %h %0d, route list gives %s %h %0d", lk.tbl, key,
             action.name(), adj, length, lk.action.name(), lk.adj, lk.length);
      errors++;
    end
  endfunction

  // ===========================================================================
  // Memory image load and error injection
  // ===========================================================================

  task automatic load_code();
    logic [WORD_W-1:0] word_code;
    code.delete();
    encode(0, WORD_DATA_W'(CLEAN_WORD), clean_code);
    foreach (image[key]) begin
      encode(int'(key >> 24), image[key], word_code);
      code[key] = word_code;
    end
  endtask

  task automatic inject(int s, int bank, int row, int bits);
    longint              key = word_key(s, bank, row);
    int                  width = code_width(s);
    int                  first = $urandom_range(width - 1);
    int                  second = (first + 1 + $urandom_range(width - 2)) % width;
    logic   [WORD_W-1:0] word = code_read(s, bank, row);
    saved[key]  = word;
    word[first] = ~word[first];
    if (bits > 1) word[second] = ~word[second];
    code[key] = word;
    corrupt[key] = bits;
  endtask

  task automatic restore_all();
    foreach (saved[key]) code[key] = saved[key];
    saved.delete();
    corrupt.delete();
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  lookup_t             issued        [int];
  logic    [TAG_W-1:0] next_tag = '0;
  logic    [     63:0] focus_keys    [$];
  int                  focus_tables  [$];

  task automatic drive_idle();
    @(negedge clk);
    lookup_valid = 1'b0;
    lookup_table = TABLE_W'($urandom());
    lookup_key   = {$urandom(), $urandom(), $urandom(), $urandom()};
    lookup_hash  = HASH_W'($urandom());
    lookup_tag   = TAG_W'($urandom());
  endtask

  task automatic drive_lookup(int tbl, logic [63:0] key_top, logic [HASH_W-1:0] hash);
    lookup_t lk;
    @(negedge clk);
    lk.valid  = 1'b1;
    lk.tbl    = tbl;
    lk.key    = {key_top, $urandom(), $urandom()};
    lk.hash   = hash;
    lk.tag    = next_tag;
    lk.bypass = !init_done;
    walk_model(lk);
    issued[cycle] = lk;
    next_tag++;
    lookup_valid = 1'b1;
    lookup_table = TABLE_W'(tbl);
    lookup_key   = lk.key;
    lookup_hash  = hash;
    lookup_tag   = lk.tag;
  endtask

  function automatic logic [HASH_W-1:0] pick_hash();
    int choice = $urandom_range(9);
    if (choice == 0) return '0;
    if (choice == 1) return '1;
    return HASH_W'($urandom());
  endfunction

  // Keys near stored routes, near their edges, or anywhere
  task automatic random_lookup();
    int          choice = $urandom_range(99);
    int          pick;
    int          tbl;
    logic [63:0] key = {$urandom(), $urandom()};
    if (choice < 60) begin
      pick = $urandom_range(routes.size() - 1);
      tbl  = routes[pick].tbl;
      key  = routes[pick].prefix | (key & ~top_mask(routes[pick].len));
      if ($urandom_range(3) == 0 && routes[pick].len > 0 && routes[pick].len < 64) begin
        key[64-routes[pick].len-1] = ~key[64-routes[pick].len-1];
      end
    end else if (choice < 85) begin
      pick = $urandom_range(focus_keys.size() - 1);
      tbl = focus_tables[pick];
      key  = focus_keys[pick] | (key & (table_ipv6[tbl] ? 64'h0000_0000_0000_ffff :
                                                           64'h0000_00ff_ffff_ffff));
    end else begin
      tbl = $urandom_range(NUM_TABLES - 1);
    end
    drive_lookup(tbl, key, pick_hash());
  endtask

  task automatic random_traffic(int count, int idle_percent);
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(99) < idle_percent) drive_idle();
      else random_lookup();
    end
  endtask

  // Changes on a clock edge boundary, with an idle slot
  task automatic set_init_done(bit value);
    drive_idle();
    init_done = value;
  endtask

  // Both ends of every route and of every error range, and one address past each
  task automatic directed_lookups();
    logic [63:0] low;
    logic [63:0] high;
    for (int i = 0; i < routes.size() + error_prefix.size(); i++) begin
      automatic int tbl;
      automatic int len;
      if (i < routes.size()) begin
        tbl = routes[i].tbl;
        len = routes[i].len;
        low = routes[i].prefix;
      end else begin
        tbl = error_table[i-routes.size()];
        len = error_len[i-routes.size()];
        low = error_prefix[i-routes.size()];
      end
      high = low | ~top_mask(len);
      drive_lookup(tbl, low, '0);
      drive_lookup(tbl, high, '1);
      if (len > 0) begin
        drive_lookup(tbl, low - 64'(1), '1);
        drive_lookup(tbl, high + 64'(1), '0);
      end
    end
  endtask

  task automatic drain();
    repeat (DRAIN_CYCLES) drive_idle();
  endtask

  // ===========================================================================
  // Checkers
  // ===========================================================================

  function automatic int access_offset(int s);
    if (s < NUM_LEVELS) return 1 + 3 * s;
    if (s < SCHED_NH) return 1 + 3 * (s - HDR_BASE);
    if (s == SCHED_NH) return 22;
    if (s == SCHED_GROUP) return 24;
    return 28;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void record_report(hf_err_rpt_t report, int s);
    if (!report.valid) return;
    checks++;
    if (report.source != SRC_LOOKUP || report.array != array_id(s) || report.syndrome == '0) begin
      fail($sformatf("malformed report %p from array %0d", report, s));
    end
    observed_reports[report_key(s, int'(report.bank), int'(report.row), report.double)]++;
    if (report.double) seen_double++;
    else seen_single++;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      // Accesses against the walk model
      for (int s = 0; s < NUM_SCHED; s++) begin
        automatic int start = cycle - access_offset(s);
        automatic access_t expect_acc = '{req: 1'b0, bank: 0, row: 0};
        if (issued.exists(start)) expect_acc = issued[start].acc[s];
        checks++;
        if (lk_acc[s].req !== expect_acc.req) begin
          fail($sformatf("array %0d access req %b, expected %b", s, lk_acc[s].req, expect_acc.req));
        end else if (expect_acc.req) begin
          if (int'(lk_acc[s].row) >= array_rows(s)) begin
            fail($sformatf("array %0d row %0d out of range", s, lk_acc[s].row));
          end
          if (int'(lk_acc[s].bank) != expect_acc.bank || int'(lk_acc[s].row) != expect_acc.row)
            begin
            fail($sformatf(
                 "array %0d access bank %0d row %0d, expected bank %0d row %0d",
                 s,
                 lk_acc[s].bank,
                 lk_acc[s].row,
                 expect_acc.bank,
                 expect_acc.row
                 ));
          end
        end
      end

      // One accept per lookup, a cycle after the port
      checks++;
      if (accept !== issued.exists(cycle - 1)) fail("accept does not follow the lookup");

      // Results, exactly LOOKUP_LATENCY cycles after the port
      begin
        automatic int start = cycle - LOOKUP_LATENCY;
        checks++;
        if (issued.exists(start)) begin
          automatic lookup_t lk = issued[start];
          if (result.valid !== 1'b1 || result.tag !== lk.tag || result.action !== lk.action ||
              result.adj !== lk.adj || result.length !== lk.length) begin
            fail($sformatf(
                 "table %0d key %h hash %h: got valid %b tag %h %s adj %h len %0d, expected tag %h %s adj %h len %0d",
                 lk.tbl,
                 lk.key[KEY_W-1-:64],
                 lk.hash,
                 result.valid,
                 result.tag,
                 result.action.name(),
                 result.adj,
                 result.length,
                 lk.tag,
                 lk.action.name(),
                 lk.adj,
                 lk.length
                 ));
          end
          seen_action[lk.action]++;
          if (lk.bypass) seen_bypass++;
          issued.delete(start - 40);
        end else if (result.valid !== 1'b0) begin
          fail("result without a lookup");
        end
      end

      // Error reports
      for (int l = 0; l < NUM_LEVELS; l++) begin
        record_report(err_ent[l], l);
        if (l > 0) record_report(err_hdr[l], HDR_BASE + l);
      end
      record_report(err_nh, SCHED_NH);
      record_report(err_group, SCHED_GROUP);
      record_report(err_bucket, SCHED_BUCKET);
    end
  end

  task automatic compare_reports(string phase);
    foreach (expected_reports[key]) begin
      checks++;
      if (!observed_reports.exists(key) || observed_reports[key] != expected_reports[key]) begin
        fail($sformatf(
             "%s: word %h reported %0d times, expected %0d",
             phase,
             key >> 1,
             observed_reports.exists(
                 key
             ) ? observed_reports[key] : 0,
             expected_reports[key]
             ));
      end
    end
    foreach (observed_reports[key]) begin
      if (!expected_reports.exists(key)) begin
        fail($sformatf("%s: unexpected report for word %h double %0d", phase, key >> 1, key & 1));
      end
    end
    expected_reports.delete();
    observed_reports.delete();
  endtask

  // ===========================================================================
  // Tables
  // ===========================================================================

  localparam int unsigned G16 = 3;
  localparam int unsigned G1000 = 10;
  localparam int unsigned G1024 = 21;
  localparam int unsigned GEMPTY = 30;
  localparam int unsigned G17 = 44;

  function automatic logic [63:0] v4(int a, int b, int c, int d);
    return {8'(a), 8'(b), 8'(c), 8'(d), 32'h0};
  endfunction

  function automatic int fwd();
    return add_nh(NH_FORWARD, int'($urandom_range((1 << ADJ_W) - 1)));
  endfunction

  function automatic void setup_tables();
    int ecmp16 = add_nh(NH_ECMP, G16);
    int ecmp1000 = add_nh(NH_ECMP, G1000);
    int ecmp1024 = add_nh(NH_ECMP, G1024);
    int ecmp_empty = add_nh(NH_ECMP, GEMPTY);
    int ecmp17 = add_nh(NH_ECMP, G17);
    int drop = add_nh(NH_DROP, 0);
    int punt = add_nh(NH_PUNT, 0);

    add_group(G16, 16, 40);
    add_group(G1000, 1000, 2000);
    add_group(G1024, 1024, NUM_BUCKETS - 1024);
    add_group(GEMPTY, 0, 0);
    add_group(G17, 17, 7001);

    for (int t = 0; t < NUM_LEVELS; t++) begin
      next_chunk[t]  = 1 + 2 * t;
      chunk_count[t] = 0;
    end

    // Table 0: IPv4, no default, misses drop
    table_ipv6[0] = 1'b0;
    table_punt[0] = 1'b0;
    add_route(0, v4(10, 0, 0, 0), 8, fwd());
    add_route(0, v4(10, 1, 0, 0), 16, fwd());
    add_route(0, v4(10, 1, 5, 0), 24, fwd());
    add_route(0, v4(10, 1, 5, 128), 25, drop);
    add_route(0, v4(10, 1, 5, 7), 32, fwd());
    add_route(0, v4(10, 1, 6, 0), 23, ecmp1000);
    add_route(0, v4(10, 2, 0, 0), 15, punt);
    add_route(0, v4(10, 3, 128, 0), 17, fwd());
    add_route(0, v4(10, 4, 0, 0), 24, ecmp16);
    add_route(0, v4(10, 4, 0, 64), 26, ecmp1024);
    add_route(0, v4(172, 16, 0, 0), 12, fwd());
    add_route(0, v4(172, 16, 4, 0), 22, ecmp_empty);
    add_route(0, v4(192, 168, 1, 1), 32, fwd());
    add_route(0, v4(192, 168, 1, 0), 31, punt);

    // Table 1: IPv4, default route, misses punt
    table_ipv6[1] = 1'b0;
    table_punt[1] = 1'b1;
    add_route(1, v4(0, 0, 0, 0), 0, fwd());
    add_route(1, v4(20, 0, 0, 0), 9, drop);
    add_route(1, v4(20, 0, 64, 0), 18, fwd());
    add_route(1, v4(20, 0, 64, 1), 32, ecmp1024);
    add_route(1, v4(20, 0, 64, 128), 25, drop);
    add_route(1, v4(30, 30, 30, 30), 32, fwd());
    add_route(1, v4(30, 30, 30, 0), 28, ecmp17);

    // Table 2: IPv6, default route, misses drop
    table_ipv6[2] = 1'b1;
    table_punt[2] = 1'b0;
    add_route(2, 64'h0, 0, fwd());
    add_route(2, 64'h2001_0db8_0000_0000, 32, fwd());
    add_route(2, 64'h2001_0db8_0000_0000, 33, ecmp16);
    add_route(2, 64'h2001_0db8_0001_0000, 48, fwd());
    add_route(2, 64'h2001_0db8_0001_0002, 64, fwd());
    add_route(2, 64'h2001_0db8_0001_0002, 63, punt);
    add_route(2, 64'h2001_0db8_0001_0100, 56, drop);
    add_route(2, 64'h2001_0db8_0001_0180, 57, punt);
    add_route(2, 64'h2001_0db8_8000_0000, 41, ecmp1000);
    add_route(2, 64'h2400_cb00_2048_0001, 64, fwd());

    // Table 3: IPv6, no default, misses punt
    table_ipv6[3] = 1'b1;
    table_punt[3] = 1'b1;
    add_route(3, 64'h2400_0000_0000_0000, 12, fwd());
    add_route(3, 64'h2400_cb00_0000_0000, 32, ecmp1024);
    add_route(3, 64'h2400_cb00_2048_0000, 48, punt);
    add_route(3, 64'h2a00_1450_4000_0000, 37, fwd());
    add_route(3, 64'h3000_0000_0000_0000, 16, fwd());
    add_route(3, 64'h3001_0000_0000_0000, 17, drop);
    add_route(3, 64'h3001_0000_0000_0000, 40, ecmp17);

    for (int t = 0; t < NUM_TABLES; t++) begin
      table_cfg[t] = '{ipv6: table_ipv6[t], miss_punt: table_punt[t]};
    end
  endfunction

  function automatic void add_focus(int tbl, logic [63:0] key);
    focus_tables.push_back(tbl);
    focus_keys.push_back(key);
  endfunction

  // ===========================================================================
  // Error injection scenarios
  // ===========================================================================

  // Corrupt one word that the given lookup uses, then mix it into traffic
  task automatic error_case(string name, int tbl, logic [63:0] key, logic [HASH_W-1:0] hash, int s,
                            int bits);
    lookup_t probe;
    probe.valid  = 1'b1;
    probe.tbl    = tbl;
    probe.key    = {key, 64'h0};
    probe.hash   = hash;
    probe.bypass = 1'b0;
    walk_model(probe);
    expected_reports.delete();
    if (!probe.acc[s].req) $fatal(1, "%s: probe does not read array %0d", name, s);
    inject(s, probe.acc[s].bank, probe.acc[s].row, bits);

    for (int i = 0; i < ERROR_LOOKUPS; i++) begin
      case ($urandom_range(
          3
      ))
        0: drive_idle();
        1: random_lookup();
        default: drive_lookup(tbl, key | 64'($urandom_range(3)), hash);
      endcase
    end
    drain();
    compare_reports($sformatf("%s, %0d bit", name, bits));
    restore_all();
  endtask

  task automatic error_cases();
    logic [63:0] key;
    for (int bits = 1; bits <= 2; bits++) begin
      // Chunk ID entries at levels 16 and 24 on the path to a /32
      error_case("level-16 chunk ID", 0, v4(10, 1, 5, 7), '0, 0, bits);
      error_case("level-24 chunk ID", 0, v4(10, 1, 5, 7), '0, 1, bits);
      error_case("level-56 chunk ID", 2, 64'h2001_0db8_0001_0002, '0, 5, bits);

      // Inherited routes taken from chunk headers
      error_case("level-24 header", 0, v4(10, 1, 9, 1), '0, HDR_BASE + 1, bits);
      error_case("level-64 header", 2, 64'h2001_0db8_0001_0077 + 64'h10, '0, HDR_BASE + 6, bits);

      // Resolver tables
      error_case("next hop", 0, v4(10, 0, 0, 1), '0, SCHED_NH, bits);
      key = v4(10, 1, 6, 5);
      error_case("group", 0, key, 16'h8000, SCHED_GROUP, bits);
      error_case("bucket", 0, key, 16'hffff, SCHED_BUCKET, bits);
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    rst_n        = 1'b0;
    init_done    = 1'b0;
    lookup_valid = 1'b0;
    lookup_table = '0;
    lookup_key   = '0;
    lookup_hash  = '0;
    lookup_tag   = '0;
    table_cfg    = '0;
    root_hdr     = '0;

    setup_tables();
    build_tables();
    force_pivot(1, IPV4_LEVELS - 1, v4(30, 30, 30, 31));
    force_pivot(2, NUM_LEVELS - 1, 64'h2001_0db8_0001_0077);
    load_code();
    $display("tb_lookup: %0d routes, %0d image words", routes.size(), image.size());

    add_focus(0, v4(10, 1, 5, 0));
    add_focus(0, v4(10, 1, 6, 0));
    add_focus(0, v4(10, 4, 0, 0));
    add_focus(0, v4(172, 16, 4, 0));
    add_focus(0, v4(192, 168, 1, 0));
    add_focus(1, v4(30, 30, 30, 0));
    add_focus(1, v4(20, 0, 64, 0));
    add_focus(2, 64'h2001_0db8_0001_0000);
    add_focus(2, 64'h2001_0db8_0001_0100);
    add_focus(2, 64'h2001_0db8_0001_0000);
    add_focus(3, 64'h2400_cb00_2048_0000);
    add_focus(3, 64'h3001_0000_0000_0000);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Lookups before the arrays are initialized
    random_traffic(200, 20);
    set_init_done(1'b1);
    directed_lookups();
    random_traffic(RANDOM_LOOKUPS / 2, 0);
    random_traffic(RANDOM_LOOKUPS / 2, 30);
    drain();
    compare_reports("clean traffic");

    error_cases();

    // Bypass again across a change of init_done while lookups are in flight
    set_init_done(1'b0);
    random_traffic(100, 10);
    set_init_done(1'b1);
    random_traffic(300, 10);
    drain();
    compare_reports("final traffic");

    // Coverage floor
    foreach (seen_action[a]) begin
      if (seen_action[a] == 0) fail($sformatf("no %s result checked", hf_action_e'(a)));
    end
    if (seen_bypass == 0) fail("no bypassed lookup checked");
    if (seen_miss[0] == 0 || seen_miss[1] == 0) fail("a miss action was never taken");
    if (seen_single == 0 || seen_double == 0) fail("no single or no double error reported");
    foreach (group_table[g]) begin
      if (group_table[g].count == 0) continue;
      for (int h = 0; h < 2; h++) begin
        if (!seen_count_hash.exists((int'(group_table[g].count) << 1) | h)) begin
          fail($sformatf(
               "group of %0d buckets never hit with hash %s",
               group_table[g].count,
               h != 0 ? "ffff" : "0000"
               ));
        end
      end
    end
    $display("tb_lookup: results forward %0d drop %0d punt %0d error %0d, bypassed %0d",
             seen_action[ACT_FORWARD], seen_action[ACT_DROP], seen_action[ACT_PUNT],
             seen_action[ACT_ERROR], seen_bypass);
    $display("tb_lookup: error reports single %0d double %0d", seen_single, seen_double);
    $display("tb_lookup: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1, "tb_lookup failed");
    end
    $finish;
  end

endmodule
