// =============================================================================
// hf_pkg.sv : Henna-FIB shared types and constants
// =============================================================================

package hf_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // One build selects one configuration with a define. HF_CFG_REDUCED shrinks
  // the chunk pools and the resolver tables for layout. HF_CFG_FORMAL is the
  // small shape used by the proofs.
  typedef enum logic [1:0] {
    CFG_FULL    = 2'd0,
    CFG_REDUCED = 2'd1,
    CFG_FORMAL  = 2'd2
  } hf_cfg_e;

`ifdef HF_CFG_FORMAL
  localparam hf_cfg_e CFG = CFG_FORMAL;
`elsif HF_CFG_REDUCED
  localparam hf_cfg_e CFG = CFG_REDUCED;
`else
  localparam hf_cfg_e CFG = CFG_FULL;
`endif

  localparam bit IS_FORMAL = (CFG == CFG_FORMAL);
  localparam bit IS_REDUCED = (CFG == CFG_REDUCED);

  // A formal build has two levels unless HF_FORMAL_LEVELS gives more, which
  // part proofs use to reach a split or a header push over several levels
`ifdef HF_FORMAL_LEVELS
  localparam int unsigned FORMAL_LEVELS = `HF_FORMAL_LEVELS;
`else
  localparam int unsigned FORMAL_LEVELS = 2;
`endif

  // Key and level shape
  localparam int unsigned ROOT_BITS = IS_FORMAL ? 2 : 16;
  localparam int unsigned STRIDE = IS_FORMAL ? 2 : 8;
  localparam int unsigned NUM_LEVELS = IS_FORMAL ? FORMAL_LEVELS : 7;
  localparam int unsigned MAX_DEPTH = ROOT_BITS + (NUM_LEVELS - 1) * STRIDE;
  localparam int unsigned KEY_W = IS_FORMAL ? MAX_DEPTH : 128;
  localparam int unsigned IPV4_DEPTH = IS_FORMAL ? 4 : 32;
  localparam int unsigned IPV6_DEPTH = MAX_DEPTH;
  localparam int unsigned LEVEL_W = 3;

  localparam int unsigned NUM_TABLES = 4;
  localparam int unsigned TABLE_W = 2;

  // Words, lanes and banks
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned CHUNK_ENTRIES = 1 << STRIDE;
  localparam int unsigned CHUNK_WORDS = CHUNK_ENTRIES / LANES;
  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned ROW_W = 16;

  // Chunk pools per level; level 0 is direct and has none
  function automatic int unsigned pool_chunks(int unsigned level);
    int unsigned full;
    if (IS_FORMAL) begin
      return (level == 0) ? 0 : 4;
    end
    case (level)
      1: full = 8192;
      2: full = 4096;
      3: full = 2048;
      4: full = 4096;
      5: full = 512;
      6: full = 512;
      default: full = 0;
    endcase
    return IS_REDUCED ? full / 16 : full;
  endfunction

  // Resolver tables
  localparam int unsigned NUM_NH = IS_FORMAL ? 16 : (IS_REDUCED ? 4096 : 32768);
  localparam int unsigned NUM_GROUPS = IS_FORMAL ? 8 : (IS_REDUCED ? 512 : 4096);
  localparam int unsigned NUM_BUCKETS = IS_FORMAL ? 16 : (IS_REDUCED ? 16384 : 262144);

  // Level depth in bits, and the absolute length of a level's first step
  function automatic int unsigned level_depth(int unsigned level);
    return ROOT_BITS + level * STRIDE;
  endfunction

  // Rows per bank of each lookup-visible array. An array of fewer words than
  // banks still gets one row in every bank.
  function automatic int unsigned bank_rows(int unsigned words);
    return (words + NUM_BANKS - 1) / NUM_BANKS;
  endfunction

  function automatic int unsigned entry_words(int unsigned level);
    if (level == 0) begin
      return (NUM_TABLES << ROOT_BITS) / LANES;
    end
    return pool_chunks(level) * CHUNK_WORDS;
  endfunction

  function automatic int unsigned entry_rows(int unsigned level);
    return bank_rows(entry_words(level));
  endfunction

  function automatic int unsigned header_rows(int unsigned level);
    return bank_rows(pool_chunks(level));
  endfunction

  localparam int unsigned NH_ROWS = NUM_NH / NUM_BANKS;
  localparam int unsigned GROUP_ROWS = NUM_GROUPS / NUM_BANKS;
  localparam int unsigned BUCKET_ROWS = NUM_BUCKETS / NUM_BANKS;

  // ===========================================================================
  // Field widths
  // ===========================================================================

  localparam int unsigned PAYLOAD_W = 15;
  localparam int unsigned CHUNK_W = 15;
  localparam int unsigned NH_IDX_W = 15;
  localparam int unsigned ELEN_W = 5;
  localparam int unsigned PLEN_W = 7;
  localparam int unsigned ADJ_W = 18;
  localparam int unsigned GROUP_W = 12;
  localparam int unsigned COUNT_W = 11;
  localparam int unsigned BUCKET_W = 18;
  localparam int unsigned HASH_W = 16;
  localparam int unsigned TAG_W = 12;
  localparam int unsigned SWTAG_W = 16;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned RLEN_W = 8;

  // SECDED check bits for a data width: Hamming bits plus overall parity
  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) begin
      r++;
    end
    return r + 1;
  endfunction

  localparam int unsigned ENTRY_W = 22;
  localparam int unsigned WORD_DATA_W = LANES * ENTRY_W;
  localparam int unsigned WORD_CHECK_W = secded_check_w(WORD_DATA_W);
  localparam int unsigned WORD_W = WORD_DATA_W + WORD_CHECK_W;

  localparam int unsigned HDR_DATA_W = 23;
  localparam int unsigned HDR_W = HDR_DATA_W + secded_check_w(HDR_DATA_W);

  localparam int unsigned NH_DATA_W = 20;
  localparam int unsigned NH_W = NH_DATA_W + secded_check_w(NH_DATA_W);

  localparam int unsigned GROUPE_DATA_W = 29;
  localparam int unsigned GROUPE_W = GROUPE_DATA_W + secded_check_w(GROUPE_DATA_W);

  localparam int unsigned BUCKETE_DATA_W = 18;
  localparam int unsigned BUCKETE_W = BUCKETE_DATA_W + secded_check_w(BUCKETE_DATA_W);

  localparam int unsigned SYND_W = 8;

  // ===========================================================================
  // Lookup-visible data formats
  // ===========================================================================

  typedef struct packed {
    logic                 child;
    logic                 inherited;
    logic [ELEN_W-1:0]    length;
    logic [PAYLOAD_W-1:0] payload;
  } hf_entry_t;

  // Lane 0 sits in the low bits
  typedef hf_entry_t [LANES-1:0] hf_word_t;

  typedef struct packed {
    logic                valid;
    logic [PLEN_W-1:0]   length;
    logic [NH_IDX_W-1:0] nh;
  } hf_header_t;

  typedef enum logic [1:0] {
    NH_FORWARD = 2'd0,
    NH_ECMP    = 2'd1,
    NH_DROP    = 2'd2,
    NH_PUNT    = 2'd3
  } hf_nh_type_e;

  typedef struct packed {
    hf_nh_type_e      kind;
    logic [ADJ_W-1:0] value;
  } hf_nh_t;

  typedef struct packed {
    logic [COUNT_W-1:0]  count;
    logic [BUCKET_W-1:0] base;
  } hf_group_t;

  typedef struct packed {logic [ADJ_W-1:0] adj;} hf_bucket_t;

  // Freshly cleaned chunk contents
  localparam hf_entry_t CLEAN_ENTRY = '{child: 1'b0, inherited: 1'b1, length: '0, payload: '0};
  localparam hf_word_t CLEAN_WORD = {LANES{CLEAN_ENTRY}};
  localparam hf_header_t CLEAN_HEADER = '0;

  typedef enum logic [1:0] {
    ACT_FORWARD = 2'd0,
    ACT_DROP    = 2'd1,
    ACT_PUNT    = 2'd2,
    ACT_ERROR   = 2'd3
  } hf_action_e;

  // ===========================================================================
  // Array identifiers
  // ===========================================================================

  // Used in write-queue operations, planner reads, readback and the error log
  typedef enum logic [5:0] {
    ARR_ENT_L16  = 6'h00,
    ARR_ENT_L24  = 6'h01,
    ARR_ENT_L32  = 6'h02,
    ARR_ENT_L40  = 6'h03,
    ARR_ENT_L48  = 6'h04,
    ARR_ENT_L56  = 6'h05,
    ARR_ENT_L64  = 6'h06,
    ARR_HDR_ROOT = 6'h08,
    ARR_HDR_L24  = 6'h09,
    ARR_HDR_L32  = 6'h0a,
    ARR_HDR_L40  = 6'h0b,
    ARR_HDR_L48  = 6'h0c,
    ARR_HDR_L56  = 6'h0d,
    ARR_HDR_L64  = 6'h0e,
    ARR_NH       = 6'h10,
    ARR_GROUP    = 6'h11,
    ARR_BUCKET   = 6'h12,
    ARR_CMD_FIFO = 6'h14,
    ARR_CPL_FIFO = 6'h15,
    ARR_FREE_L24 = 6'h19,
    ARR_FREE_L32 = 6'h1a,
    ARR_FREE_L40 = 6'h1b,
    ARR_FREE_L48 = 6'h1c,
    ARR_FREE_L56 = 6'h1d,
    ARR_FREE_L64 = 6'h1e,
    ARR_META_L24 = 6'h21,
    ARR_META_L32 = 6'h22,
    ARR_META_L40 = 6'h23,
    ARR_META_L48 = 6'h24,
    ARR_META_L56 = 6'h25,
    ARR_META_L64 = 6'h26,
    ARR_NONE     = 6'h3f
  } hf_array_e;

  function automatic hf_array_e entry_array(int unsigned level);
    return hf_array_e'(6'(level));
  endfunction

  function automatic hf_array_e header_array(int unsigned level);
    return hf_array_e'(6'(8 + level));
  endfunction

  // Write queues: one per level, then one shared by next hop, group and bucket
  localparam int unsigned NUM_WQ = NUM_LEVELS + 1;
  localparam int unsigned WQ_SHARED = NUM_LEVELS;
  localparam int unsigned WQ_DEPTH = IS_FORMAL ? 4 : 32;

  // Banked arrays behind the schedulers: entries, headers, then resolver tables
  localparam int unsigned NUM_HDR_ARRAYS = NUM_LEVELS - 1;
  localparam int unsigned NUM_SCHED = NUM_LEVELS + NUM_HDR_ARRAYS + 3;
  localparam int unsigned SCHED_NH = NUM_LEVELS + NUM_HDR_ARRAYS;
  localparam int unsigned SCHED_GROUP = SCHED_NH + 1;
  localparam int unsigned SCHED_BUCKET = SCHED_NH + 2;

  // ===========================================================================
  // Commands and completions
  // ===========================================================================

  typedef enum logic [7:0] {
    OP_ADD          = 8'h01,
    OP_DELETE       = 8'h02,
    OP_MODIFY       = 8'h03,
    OP_NH_WRITE     = 8'h04,
    OP_GROUP_WRITE  = 8'h05,
    OP_BUCKET_WRITE = 8'h06,
    OP_READBACK     = 8'h07,
    OP_BARRIER      = 8'h08
  } hf_opcode_e;

  typedef enum logic [3:0] {
    ST_OK         = 4'd0,
    ST_EXISTS     = 4'd1,
    ST_NOT_FOUND  = 4'd2,
    ST_NO_SPACE   = 4'd3,
    ST_BAD_ARG    = 4'd4,
    ST_ECC_ERROR  = 4'd5,
    ST_BAD_OPCODE = 4'd6
  } hf_status_e;

  localparam int unsigned BEAT_W = 64;
  localparam int unsigned CMD_BEATS = 4;
  localparam int unsigned CMD_W = BEAT_W * CMD_BEATS;

  // Four beats, beat 0 in the low bits. The opcode is a plain byte here so
  // that undefined codes survive to the planner, which rejects them.
  typedef struct packed {
    // beat 3
    logic [31:0]         data;
    logic [7:0]          rsvd3;
    logic [23:0]         index;
    // beat 2
    logic [40:0]         rsvd2;
    logic [PLEN_W-1:0]   repl_length;
    logic                repl_valid;
    logic [NH_IDX_W-1:0] nh;
    // beat 1: key bits 127:64
    logic [63:0]         prefix;
    // beat 0
    logic [17:0]         rsvd0_hi;
    logic [5:0]          array;
    logic                rsvd0_mid;
    logic [PLEN_W-1:0]   length;
    logic [SWTAG_W-1:0]  tag;
    logic [5:0]          rsvd0_lo;
    logic [TABLE_W-1:0]  tbl;
    logic [7:0]          opcode;
  } hf_cmd_t;

  localparam int unsigned CPL_W = 64;

  typedef struct packed {
    logic [31:0]        data;
    logic [3:0]         rsvd;
    hf_status_e         status;
    logic [7:0]         opcode;
    logic [SWTAG_W-1:0] tag;
  } hf_cpl_t;

  // ===========================================================================
  // Update engine
  // ===========================================================================

  typedef enum logic {
    WQ_FRESH = 1'b0,
    WQ_LIVE  = 1'b1
  } hf_wq_class_e;

  // One word write. Entry words name the lanes to change; every other array
  // takes the whole word from the low bits of data.
  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    hf_wq_class_e           cls;
    hf_array_e              array;
    logic [BANK_W-1:0]      bank;
    logic [ROW_W-1:0]       row;
    logic [LANES-1:0]       lanes;
    logic [WORD_DATA_W-1:0] data;
  } hf_wq_op_t;

  // One bank access, as seen by a banked array and its scheduler
  typedef struct packed {
    logic              req;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } hf_bank_acc_t;

  // Planner read of one word of one array
  typedef struct packed {
    hf_array_e         array;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } hf_rd_req_t;

  typedef struct packed {
    logic [WORD_DATA_W-1:0] data;
    logic                   single;
    logic                   double;
  } hf_rd_rsp_t;

  // Chunk metadata record, one per chunk of a pool
  localparam int unsigned PATH_W = MAX_DEPTH - STRIDE;
  localparam int unsigned CNT_W = STRIDE + 1;

  typedef struct packed {
    logic                   allocated;
    logic [TABLE_W-1:0]     tbl;
    logic [PATH_W-1:0]      path;
    hf_header_t             header;
    logic [CNT_W-1:0]       pivots;
    logic [CNT_W-1:0]       owns;
    logic [CHUNK_WORDS-1:0] inherit_mask;
    logic [CHUNK_WORDS-1:0] dirty_mask;
  } hf_meta_t;

  // ===========================================================================
  // Telemetry
  // ===========================================================================

  localparam int unsigned TEL_W = 32;
  localparam int unsigned TEL_WRITES_W = 16;
  localparam int unsigned POOL_COUNT_W = 16;

  // Summary of one command, handed over by the planner with its completion
  // record. Bit 0 of each mask stands for level 16 and is never set.
  typedef struct packed {
    logic [TABLE_W-1:0]    tbl;
    logic [NUM_LEVELS-1:0] popped;
    logic [NUM_LEVELS-1:0] unlinked;
  } hf_cmd_sum_t;

  // What the sequencer releases with a completion: the planner's summary,
  // the writes the command pushed and the cycle the planner took it
  typedef struct packed {
    hf_cmd_sum_t             summary;
    logic [TEL_WRITES_W-1:0] entry_writes;
    logic [TEL_WRITES_W-1:0] header_writes;
    logic [TEL_W-1:0]        stamp;
    logic                    stamp_over;
  } hf_tel_rec_t;

  // ===========================================================================
  // Planner
  // ===========================================================================

  // Absolute length below the first entry of a level
  function automatic logic [PLEN_W-1:0] level_base(logic [LEVEL_W-1:0] level);
    return (level == '0) ? '0 : PLEN_W'(ROOT_BITS - STRIDE) + PLEN_W'(STRIDE) * PLEN_W'(level);
  endfunction

  // Entry index of the key at a level: 16 bits at level 16, one byte below
  function automatic logic [ROOT_BITS-1:0] key_index(logic [63:0] prefix,
                                                     logic [LEVEL_W-1:0] level);
    if (level == '0) begin
      return prefix[63-:ROOT_BITS];
    end
    return ROOT_BITS'(8'(prefix >> (7'd64 - 7'(ROOT_BITS) - 7'(STRIDE) * 7'(level))));
  endfunction

  // Key bits above the chunks of a level
  function automatic logic [63:0] chunk_path(logic [63:0] prefix, logic [LEVEL_W-1:0] level);
    return prefix & ~(64'hffff_ffff_ffff_ffff >> level_base(level));
  endfunction

  // ===========================================================================
  // Planner back phases
  // ===========================================================================

  // Idle must stay the first phase, because the proofs count a command as
  // held by the back whenever the phase is not zero
  typedef enum logic [4:0] {
    BACK_IDLE,
    BACK_DECODE,
    BACK_WALK,
    BACK_RANGE_ONE,
    BACK_CHECK,
    BACK_WRITE,
    BACK_ROOT,
    BACK_DRAIN,
    BACK_SWEEP,
    BACK_SPLIT_HDR,
    BACK_POOL,
    BACK_POP,
    BACK_SPLIT_EMIT,
    BACK_READBACK,
    BACK_BARRIER,
    BACK_META_WB,
    BACK_COL_HDR,
    BACK_COL_WAIT,
    BACK_COLLAPSE,
    BACK_RECLAIM,
    BACK_COL_META,
    BACK_REBUILD,
    BACK_END
  } hf_back_state_e;

  localparam int unsigned BACK_QUEUE_W = $clog2(NUM_WQ);

  // Decision of one back cycle, made by the part that owns the phase
  typedef struct packed {
    hf_back_state_e          state;
    logic                    commit;
    logic                    fail;
    hf_status_e              fail_status;
    logic                    readback;
    logic                    finish;
    logic                    word_err;
    logic                    rsp_pop;
    logic                    one_now;
    hf_rd_req_t              one_req;
    logic                    walk_step;
    logic                    range_start;
    logic [CHUNK_W-1:0]      range_chunk;
    logic                    range_single;
    logic                    scan_start;
    logic                    write_start;
    logic                    eval_pop;
    logic                    check;
    logic                    emit_load;
    logic                    emit_op;
    hf_wq_op_t               emit_op_data;
    logic [BACK_QUEUE_W-1:0] emit_queue;
    logic                    leaf_capture;
    logic                    header_load;
    logic                    pop_start;
    logic                    pop_return;
    logic                    chunk_write;
    logic                    emit_start;
    logic                    emit_advance;
    logic                    rec_read;
    logic [LEVEL_W-1:0]      rec_read_level;
    logic [CHUNK_W-1:0]      rec_read_id;
    logic                    rec_want_set;
    logic                    range_update;
    logic                    range_close;
    logic                    leaf_close;
    logic                    parent_close;
    logic                    rebuilt_close;
    logic                    reclaim_fire;
  } hf_back_step_t;

  // ===========================================================================
  // Bank mapping
  // ===========================================================================

  // Every entry word has a linear number: the table (level 16) or the chunk
  // ID above the word's index in its table or chunk. The low BANK_W bits of
  // that number select the bank and the rest the row. A chunk of eight or
  // more words spreads its words across the banks. A chunk of fewer words
  // than banks (one word in the formal configuration) takes its bank from
  // the low chunk-ID bits, as a header does.
  localparam int unsigned WORD_ADDR_W = CHUNK_W + ROOT_BITS;
  localparam int unsigned CHUNK_WORD_BITS = $clog2(CHUNK_WORDS);
  localparam int unsigned WORD_INDEX_W = (CHUNK_WORDS > 1) ? CHUNK_WORD_BITS : 1;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BANK_W-1:0] word_bank(logic [WORD_ADDR_W-1:0] word);
    return word[BANK_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [ROW_W-1:0] word_row(logic [WORD_ADDR_W-1:0] word);
    return ROW_W'(word >> BANK_W);
  endfunction

  // Chunk that holds the word in a bank and row
  function automatic logic [CHUNK_W-1:0] word_chunk(logic [BANK_W-1:0] bank, logic [ROW_W-1:0] row);
    return CHUNK_W'({row, bank} >> CHUNK_WORD_BITS);
  endfunction

  // Word of a chunk that holds an entry index
  function automatic logic [WORD_INDEX_W-1:0] index_word(logic [ROOT_BITS-1:0] index);
    return WORD_INDEX_W'(32'(index) >> LANE_W);
  endfunction

  // Linear number of a word of a chunk
  function automatic logic [WORD_ADDR_W-1:0] chunk_word(logic [CHUNK_W-1:0] chunk,
                                                        logic [WORD_ADDR_W-1:0] word);
    return (WORD_ADDR_W'(chunk) << CHUNK_WORD_BITS) | word;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic hf_rd_req_t entry_addr(logic [LEVEL_W-1:0] level, logic [TABLE_W-1:0] tbl,
                                            logic [CHUNK_W-1:0] chunk, logic [ROOT_BITS-1:0] index);
    hf_rd_req_t addr;
    logic [WORD_ADDR_W-1:0] word;
    if (level == '0) begin
      word = WORD_ADDR_W'({tbl, index} >> LANE_W);
    end else begin
      word = chunk_word(chunk, WORD_ADDR_W'(index[STRIDE-1:0] >> LANE_W));
    end
    addr.array = entry_array(int'(level));
    addr.bank  = word_bank(word);
    addr.row   = word_row(word);
    return addr;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic hf_rd_req_t header_addr(logic [LEVEL_W-1:0] level, logic [CHUNK_W-1:0] chunk);
    hf_rd_req_t addr;
    addr.array = header_array(int'(level));
    addr.bank  = chunk[BANK_W-1:0];
    addr.row   = ROW_W'(chunk >> BANK_W);
    return addr;
  endfunction

  function automatic hf_wq_op_t make_op(logic [SEQ_W-1:0] seq, hf_wq_class_e cls, hf_rd_req_t addr,
                                        logic [LANES-1:0] lanes, logic [WORD_DATA_W-1:0] data);
    hf_wq_op_t op;
    op.seq   = seq;
    op.cls   = cls;
    op.array = addr.array;
    op.bank  = addr.bank;
    op.row   = addr.row;
    op.lanes = lanes;
    op.data  = data;
    return op;
  endfunction

  // Own routes of a word
  function automatic logic [CNT_W-1:0] count_owns(hf_word_t word);
    logic [CNT_W-1:0] count;
    count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count = count + CNT_W'(!word[lane].child && !word[lane].inherited);
    end
    return count;
  endfunction

  // Word holds an inheriting pivot
  function automatic logic inherit_word(hf_word_t word);
    logic any;
    any = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      any = any | (word[lane].child && word[lane].inherited);
    end
    return any;
  endfunction

  // ===========================================================================
  // Lookup pipeline
  // ===========================================================================

  // Carried from stage to stage down the levels
  typedef struct packed {
    logic                valid;
    logic [TABLE_W-1:0]  tbl;
    logic [KEY_W-1:0]    key;
    logic [HASH_W-1:0]   hash;
    logic [TAG_W-1:0]    tag;
    logic                bypass;
    logic                ipv6;
    logic                miss_punt;
    logic                walking;
    logic [CHUNK_W-1:0]  chunk;
    logic                rt_valid;
    logic [PLEN_W-1:0]   rt_length;
    logic [NH_IDX_W-1:0] rt_nh;
    logic                err;
  } hf_lk_ctx_t;

  // Carried from the resolver through the ECMP stages and back
  typedef struct packed {
    logic               valid;
    logic [TAG_W-1:0]   tag;
    logic [HASH_W-1:0]  hash;
    hf_action_e         action;
    logic [ADJ_W-1:0]   adj;
    logic [RLEN_W-1:0]  length;
    logic               ecmp;
    logic [GROUP_W-1:0] group;
  } hf_res_ctx_t;

  typedef struct packed {
    logic              valid;
    logic [TAG_W-1:0]  tag;
    hf_action_e        action;
    logic [ADJ_W-1:0]  adj;
    logic [RLEN_W-1:0] length;
  } hf_result_t;

  // ===========================================================================
  // Errors and configuration
  // ===========================================================================

  typedef enum logic [1:0] {
    SRC_LOOKUP  = 2'd0,
    SRC_PLANNER = 2'd1,
    SRC_SCRUB   = 2'd2,
    SRC_UPDATE  = 2'd3
  } hf_err_src_e;

  typedef struct packed {
    logic              valid;
    hf_err_src_e       source;
    logic              double;
    hf_array_e         array;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [SYND_W-1:0] syndrome;
  } hf_err_rpt_t;

  typedef struct packed {
    logic ipv6;
    logic miss_punt;
  } hf_table_cfg_t;

  // Error report slots gathered by the scrubber
  localparam int unsigned ERR_LK_ENT = 0;
  localparam int unsigned ERR_LK_HDR = ERR_LK_ENT + NUM_LEVELS;
  localparam int unsigned ERR_LK_NH = ERR_LK_HDR + NUM_HDR_ARRAYS;
  localparam int unsigned ERR_LK_GROUP = ERR_LK_NH + 1;
  localparam int unsigned ERR_LK_BUCKET = ERR_LK_NH + 2;
  localparam int unsigned ERR_SCHED = ERR_LK_NH + 3;
  localparam int unsigned ERR_ALLOC = ERR_SCHED + NUM_SCHED;
  localparam int unsigned ERR_CMD_FIFO = ERR_ALLOC + 2 * NUM_HDR_ARRAYS;
  localparam int unsigned ERR_CPL_FIFO = ERR_CMD_FIFO + 1;
  localparam int unsigned ERR_PLANNER = ERR_CMD_FIFO + 2;
  localparam int unsigned ERR_SWEEP = ERR_PLANNER + 1;
  localparam int unsigned NUM_ERR = ERR_SWEEP + 1;
  localparam int unsigned LOST_W = $clog2(NUM_ERR + 1);

  // Cycle at which the result leaves the pipeline
  localparam int unsigned LOOKUP_LATENCY = 32;

  // A configuration with fewer levels delays the lookup by the cycles of the
  // missing level stages, so that the resolver and the result keep the
  // full-size timing
  localparam int unsigned FULL_LEVELS = 7;
  localparam int unsigned LEVEL_CYCLES = 3;
  localparam int unsigned LEVEL_PAD = LEVEL_CYCLES * (FULL_LEVELS - NUM_LEVELS);

  // ===========================================================================
  // Register map (byte offsets on the register port)
  // ===========================================================================

  localparam int unsigned CSR_ADDR_W = 12;
  localparam int unsigned CSR_DATA_W = 32;

  // Command window
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = 12;

  localparam logic [CSR_ADDR_W-1:0] CSR_ID = 12'h000;
  localparam logic [CSR_ADDR_W-1:0] CSR_CONFIG = 12'h004;
  localparam logic [CSR_ADDR_W-1:0] CSR_CTRL = 12'h008;
  localparam logic [CSR_ADDR_W-1:0] CSR_STATUS = 12'h00c;
  localparam logic [CSR_ADDR_W-1:0] CSR_TABLE_CFG = 12'h010;
  localparam logic [CSR_ADDR_W-1:0] CSR_INT_STATUS = 12'h014;
  localparam logic [CSR_ADDR_W-1:0] CSR_INT_ENABLE = 12'h018;
  localparam logic [CSR_ADDR_W-1:0] CSR_FIFO_LEVEL = 12'h01c;
  localparam logic [CSR_ADDR_W-1:0] CSR_CPL_LO = 12'h020;
  localparam logic [CSR_ADDR_W-1:0] CSR_CPL_HI = 12'h024;
  localparam logic [CSR_ADDR_W-1:0] CSR_ERRLOG_LO = 12'h028;
  localparam logic [CSR_ADDR_W-1:0] CSR_ERRLOG_HI = 12'h02c;
  localparam logic [CSR_ADDR_W-1:0] CSR_ERR_SINGLE = 12'h030;
  localparam logic [CSR_ADDR_W-1:0] CSR_ERR_DOUBLE = 12'h034;
  localparam logic [CSR_ADDR_W-1:0] CSR_ERR_OVFL = 12'h038;
  localparam logic [CSR_ADDR_W-1:0] CSR_SCRUB_RATE = 12'h03c;
  localparam logic [CSR_ADDR_W-1:0] CSR_CMD_DONE = 12'h040;
  localparam logic [CSR_ADDR_W-1:0] CSR_CMD_FAILED = 12'h044;
  localparam logic [CSR_ADDR_W-1:0] CSR_LOOKUPS = 12'h048;
  localparam logic [CSR_ADDR_W-1:0] CSR_POOL_FREE0 = 12'h050;
  localparam logic [CSR_ADDR_W-1:0] CSR_SNAPSHOT = 12'h068;
  localparam logic [CSR_ADDR_W-1:0] CSR_CHURN_INTERVAL = 12'h06c;

  // Telemetry page: one window per table, block-wide figures, then one
  // window per pooled level
  localparam logic [CSR_ADDR_W-1:0] CSR_TEL_TABLE0 = 12'h100;
  localparam int unsigned TEL_TABLE_STRIDE = 'h40;
  localparam logic [CSR_ADDR_W-1:0] CSR_TEL_BLOCK = 12'h200;
  localparam logic [CSR_ADDR_W-1:0] CSR_TEL_LEVEL0 = 12'h220;
  localparam int unsigned TEL_LEVEL_STRIDE = 'h10;

  // Offsets in a table window
  localparam int unsigned TEL_ROUTES = 'h00;
  localparam int unsigned TEL_ADDS = 'h04;
  localparam int unsigned TEL_DELETES = 'h08;
  localparam int unsigned TEL_MODIFIES = 'h0c;
  localparam int unsigned TEL_FAILED = 'h10;
  localparam int unsigned TEL_ENTRY_WRITES = 'h14;
  localparam int unsigned TEL_HEADER_WRITES = 'h18;
  localparam int unsigned TEL_LATENCY_MAX = 'h1c;
  localparam int unsigned TEL_CHURN_LAST = 'h20;
  localparam int unsigned TEL_CHURN_MAX = 'h24;
  localparam int unsigned TEL_CHUNKS_L24 = 'h28;

  // Offsets in the block-wide window
  localparam int unsigned TEL_CMD_DONE = 'h00;
  localparam int unsigned TEL_CMD_FAILED = 'h04;
  localparam int unsigned TEL_NH_WRITES = 'h08;
  localparam int unsigned TEL_GROUP_WRITES = 'h0c;
  localparam int unsigned TEL_BUCKET_WRITES = 'h10;

  // Offsets in a level window
  localparam int unsigned TEL_FREE = 'h0;
  localparam int unsigned TEL_AWAITING = 'h4;
  localparam int unsigned TEL_RETIRED = 'h8;
  localparam int unsigned TEL_LOW_WATER = 'hc;

  // Churn intervals are counted in steps of this many cycles
  localparam int unsigned CHURN_STEP = 1024;

  localparam logic [31:0] HF_ID_VALUE = 32'h4846_0100;

  // Interrupt causes, bit positions in INT_STATUS and INT_ENABLE
  localparam int unsigned IRQ_CPL_AVAIL = 0;
  localparam int unsigned IRQ_ERRLOG = 1;
  localparam int unsigned IRQ_CMD_ERROR = 2;
  localparam int unsigned IRQ_INIT_DONE = 3;
  localparam int unsigned IRQ_WIN_ERROR = 4;
  localparam int unsigned NUM_IRQ = 5;

  // The formal configuration keeps its queues short for the solver
  localparam int unsigned CMD_FIFO_DEPTH = IS_FORMAL ? 4 : 512;
  localparam int unsigned CPL_FIFO_DEPTH = IS_FORMAL ? 4 : 256;
  localparam int unsigned ERRLOG_DEPTH = 16;

  // ===========================================================================
  // Shared elaboration functions
  // ===========================================================================

  // Memory macro families behind the RAM wrappers
  typedef enum logic {
    MACRO_RAM,
    MACRO_REGFILE
  } hf_macro_family_e;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } hf_macro_t;

  // Memories of at most this many bits are built from flops
  localparam int unsigned RAM_FLOP_LIMIT = 4096;

  function automatic int unsigned macro_kinds(hf_macro_family_e family);
    return (family == MACRO_REGFILE) ? 3 : 9;
  endfunction

  // Area in thousandths of a square micron, from the Liberty files. A kind
  // number must select the same macro in the case statement of its wrapper.
  function automatic hf_macro_t macro_info(hf_macro_family_e family, int unsigned kind);
    if (family == MACRO_REGFILE) begin
      case (kind)
        0:       return '{depth: 128, width: 64, area: 275188};
        1:       return '{depth: 64, width: 64, area: 229324};
        default: return '{depth: 32, width: 46, area: 82413};
      endcase
    end
    case (kind)
      0:       return '{depth: 2048, width: 39, area: 3353857};
      1:       return '{depth: 256, width: 256, area: 2751883};
      2:       return '{depth: 256, width: 34, area: 365484};
      3:       return '{depth: 256, width: 32, area: 343985};
      4:       return '{depth: 128, width: 64, area: 343985};
      5:       return '{depth: 64, width: 256, area: 1517411};
      6:       return '{depth: 64, width: 28, area: 75247};
      7:       return '{depth: 64, width: 25, area: 67185};
      default: return '{depth: 64, width: 21, area: 56435};
    endcase
  endfunction

  function automatic int unsigned macro_tiles(hf_macro_family_e family, int unsigned kind,
                                              int unsigned depth, int unsigned width);
    int unsigned macro_depth;
    int unsigned macro_width;
    macro_depth = macro_info(family, kind).depth;
    macro_width = macro_info(family, kind).width;
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  // Fewest macros, then least area
  function automatic int unsigned macro_kind(hf_macro_family_e family, int unsigned depth,
                                             int unsigned width);
    int unsigned best;
    int unsigned best_count;
    int unsigned best_area;
    int unsigned count;
    int unsigned area;
    best = 0;
    best_count = macro_tiles(family, 0, depth, width);
    best_area = best_count * macro_info(family, 0).area;
    for (int unsigned kind = 1; kind < macro_kinds(family); kind++) begin
      count = macro_tiles(family, kind, depth, width);
      area  = count * macro_info(family, kind).area;
      if (count < best_count || (count == best_count && area < best_area)) begin
        best = kind;
        best_count = count;
        best_area = area;
      end
    end
    return best;
  endfunction

  // SECDED parity-check matrix, sized for the widest protected word
  localparam int unsigned SECDED_DATA_MAX = CMD_W;
  localparam int unsigned SECDED_CHECK_MAX = secded_check_w(SECDED_DATA_MAX);

  typedef logic [SECDED_DATA_MAX-1:0][SECDED_CHECK_MAX-1:0] hf_secded_columns_t;
  typedef logic [SECDED_CHECK_MAX-1:0][SECDED_DATA_MAX-1:0] hf_secded_rows_t;

  // Data bit i gets the i-th column of odd weight three or more, taken by
  // weight and then by value. Check bit j has the unit column j.
  function automatic hf_secded_columns_t secded_columns(int unsigned data_w, int unsigned check_w);
    hf_secded_columns_t columns;
    int unsigned next;
    columns = '0;
    next = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if (next < data_w && $countones(value) == weight) begin
          columns[next] = SECDED_CHECK_MAX'(value);
          next++;
        end
      end
    end
    return columns;
  endfunction

  function automatic hf_secded_rows_t secded_rows(int unsigned data_w, int unsigned check_w);
    hf_secded_columns_t columns;
    hf_secded_rows_t rows;
    columns = secded_columns(data_w, check_w);
    rows = '0;
    for (int unsigned row = 0; row < check_w; row++) begin
      for (int unsigned bit_index = 0; bit_index < data_w; bit_index++) begin
        rows[row][bit_index] = columns[bit_index][row];
      end
    end
    return rows;
  endfunction

endpackage
