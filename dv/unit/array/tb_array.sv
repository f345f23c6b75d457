// =============================================================================
// tb_array.sv : arrays, write queues and sequencer unit test
// =============================================================================

module tb_array;

  import hf_pkg::*;

  // ===========================================================================
  // Shape
  // ===========================================================================

  localparam int unsigned ENT_ROWS = 64;
  localparam int unsigned HDR_ROWS = 16;
  localparam int unsigned NH_ROWS_TB = 16;
  localparam int unsigned Q_LEVEL = 1;
  localparam int unsigned Q_SHARED = WQ_SHARED;
  localparam int unsigned NUM_COMMANDS = 400;
  localparam int unsigned HAMMER_BANK = 5;
  localparam int unsigned DRAIN = LOOKUP_LATENCY;

  localparam hf_array_e ENT = ARR_ENT_L24;
  localparam hf_array_e HDR = ARR_HDR_L24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void fail(string what);
    errors++;
    if (errors < 30) $error("[%0d] %s", cycle, what);
  endfunction

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  // ===========================================================================
  // Reference SECDED: odd-weight data columns of weight three and up, taken by
  // weight then value, and unit columns for the check bits
  // ===========================================================================

  function automatic logic [7:0] ref_check(logic [WORD_DATA_W-1:0] data, int unsigned data_w);
    int unsigned check_w;
    int unsigned next;
    logic [7:0] check;
    logic [7:0] column[WORD_DATA_W];
    check_w = secded_check_w(data_w);
    next = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if (next < data_w && $countones(value) == weight) begin
          column[next] = 8'(value);
          next++;
        end
      end
    end
    check = '0;
    for (int unsigned i = 0; i < data_w; i++) begin
      if (data[i]) check ^= column[i];
    end
    return check;
  endfunction

  function automatic logic [127:0] ref_code(logic [WORD_DATA_W-1:0] data, int unsigned data_w);
    logic [127:0] code;
    logic [WORD_DATA_W-1:0] masked;
    masked = data & ((WORD_DATA_W'(1) << data_w) - 1);
    code   = 128'(masked) | (128'(ref_check(masked, data_w)) << data_w);
    return code;
  endfunction

  function automatic int unsigned data_width(hf_array_e array);
    case (array)
      ENT: return WORD_DATA_W;
      ARR_NH: return NH_DATA_W;
      default: return HDR_DATA_W;
    endcase
  endfunction

  function automatic int unsigned array_rows(hf_array_e array);
    case (array)
      ENT: return ENT_ROWS;
      ARR_NH: return NH_ROWS_TB;
      default: return HDR_ROWS;
    endcase
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic [NUM_WQ-1:0] wq_push;
  hf_wq_op_t wq_op;
  logic [NUM_WQ-1:0] wq_full;
  logic [NUM_WQ-1:0] head_valid;
  hf_wq_op_t head[NUM_WQ];
  logic [NUM_WQ-1:0] next_valid;
  hf_wq_op_t next[NUM_WQ];
  logic [NUM_WQ-1:0] eligible;
  logic [NUM_WQ-1:0] head_eligible;
  logic [NUM_WQ-1:0] pop;
  logic seq_commit;
  logic seq_abort;
  logic [SEQ_W-1:0] seq_id;
  logic cmd_end;
  logic [SEQ_W-1:0] cmd_end_seq;
  hf_cpl_t cmd_end_cpl;
  hf_cmd_sum_t cmd_end_sum;
  logic take;
  logic [SEQ_W-1:0] take_seq;
  logic [TEL_W-1:0] tel_cycle;
  hf_tel_rec_t tel_rec;
  logic cpl_push;
  hf_cpl_t cpl;
  logic [2:0] inflight;
  logic done_valid;
  logic [SEQ_W-1:0] done_seq;
  logic drained;
  hf_rd_req_t hz_req;
  logic [NUM_WQ-1:0] hz_hit;

  logic rd_valid;
  hf_rd_req_t rd_req;
  logic rd_next_valid;
  hf_rd_req_t rd_next_req;

  // No array here is the level-16 entry array, so none sweeps
  logic [2:0] sw_busy;
  logic [2:0] sw_valid;
  hf_rd_rsp_t sw_rsp[3];
  logic [ROOT_BITS-1:0] sw_index[3];
  hf_header_t [NUM_TABLES-1:0] root_hdr;
  logic root_done;

  // Per array: 0 entries, 1 headers, 2 next hop
  localparam int unsigned NUM_ARR = 3;
  localparam hf_array_e ARR_ID[NUM_ARR] = '{ENT, HDR, ARR_NH};

  hf_bank_acc_t lk_acc[NUM_ARR];
  hf_bank_acc_t clean_acc[NUM_ARR];
  hf_bank_acc_t scrub_acc[NUM_ARR];
  logic [NUM_ARR-1:0] done;
  logic [NUM_ARR-1:0] rd_gnt;
  logic [NUM_ARR-1:0] rd_rsp_valid;
  hf_rd_rsp_t rd_rsp[NUM_ARR];
  logic [NUM_ARR-1:0] clean_gnt;
  logic [NUM_ARR-1:0] scrub_gnt;
  hf_bank_acc_t scrub_rmw[NUM_ARR];
  logic [NUM_ARR-1:0] scrub_free = '0;
  logic [NUM_ARR-1:0] init_done;
  hf_err_rpt_t err[NUM_ARR];
  logic [WORD_W-1:0] ent_lk_rdata;
  logic [HDR_W-1:0] hdr_lk_rdata;
  logic [NH_W-1:0] nh_lk_rdata;

  for (genvar q = 0; q < NUM_WQ; q++) begin : g_wq
    if (q == Q_LEVEL || q == Q_SHARED) begin : g_used
      hf_write_queue #(
          .DEPTH(WQ_DEPTH)
      ) u_wq (
          .clk_i       (clk),
          .rst_ni      (rst_n),
          .push_i      (wq_push[q]),
          .push_op_i   (wq_op),
          .full_o      (wq_full[q]),
          .abort_i     (seq_abort),
          .abort_seq_i (seq_id),
          .head_valid_o(head_valid[q]),
          .head_o      (head[q]),
          .pop_i       (pop[q]),
          .next_valid_o(next_valid[q]),
          .next_o      (next[q]),
          .eligible_i  (eligible[q]),
          .head_eligible_o(head_eligible[q]),
          .hz_req_i    (hz_req),
          .hz_hit_o    (hz_hit[q])
      );
    end else begin : g_unused
      assign wq_full[q] = 1'b0;
      assign head_valid[q] = 1'b0;
      assign head[q] = '0;
      assign next_valid[q] = 1'b0;
      assign next[q] = '0;
      assign head_eligible[q] = 1'b0;
      assign hz_hit[q] = 1'b0;
    end
  end

  always_comb begin
    pop = '0;
    pop[Q_LEVEL] = done[0] | done[1] | root_done;
    pop[Q_SHARED] = done[2];
  end

  // The testbench planner takes a command with its first push, commit, abort
  // or end. The cycle count starts near its wrap, so stamps cross it.
  localparam logic [TEL_W-1:0] CYCLE_START = TEL_W'(32'hffff_f800);

  logic [SEQ_W-1:0] take_next;

  assign take_seq  = take_next;
  assign tel_cycle = CYCLE_START + TEL_W'(cycle);
  assign take = rst_n && (((|wq_push) && (wq_op.seq == take_next)) ||
                          ((seq_commit || seq_abort) && (seq_id == take_next)) ||
                          (cmd_end && (cmd_end_seq == take_next)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) take_next <= '0;
    else if (take) take_next <= take_next + 1'b1;
  end

  hf_sequencer u_sequencer (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .wq_push_i      (wq_push),
      .wq_op_i        (wq_op),
      .head_valid_i   (head_valid),
      .head_i         (head),
      .head_eligible_o(eligible),
      .head_pop_i     (pop),
      .commit_i       (seq_commit),
      .abort_i        (seq_abort),
      .seq_i          (seq_id),
      .cmd_end_i      (cmd_end),
      .cmd_end_seq_i  (cmd_end_seq),
      .cmd_end_cpl_i  (cmd_end_cpl),
      .take_i         (take),
      .take_seq_i     (take_seq),
      .cmd_end_sum_i  (cmd_end_sum),
      .cycle_i        (tel_cycle),
      .tel_rec_o      (tel_rec),
      .cpl_push_o     (cpl_push),
      .cpl_o          (cpl),
      .inflight_o     (inflight),
      .done_valid_o   (done_valid),
      .done_seq_o     (done_seq),
      .drained_o      (drained)
  );

  hf_root_hdr u_root_hdr (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .op_valid_i   (head_valid[Q_LEVEL]),
      .op_i         (head[Q_LEVEL]),
      .op_eligible_i(head_eligible[Q_LEVEL]),
      .op_done_o    (root_done),
      .root_hdr_o   (root_hdr)
  );

  hf_array #(
      .ARRAY     (ENT),
      .DATA_W    (WORD_DATA_W),
      .CODE_W    (WORD_W),
      .ROWS      (ENT_ROWS),
      .LANES     (LANES),
      .LK_OUT_REG(1'b1)
  ) u_ent (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lk_acc_i      (lk_acc[0]),
      .lk_rdata_o    (ent_lk_rdata),
      .op_valid_i    (head_valid[Q_LEVEL]),
      .op_i          (head[Q_LEVEL]),
      .op_eligible_i (head_eligible[Q_LEVEL]),
      .op_done_o     (done[0]),
      .op_next_valid_i(next_valid[Q_LEVEL]),
      .op_next_i     (next[Q_LEVEL]),
      .rd_valid_i    (rd_valid),
      .rd_req_i      (rd_req),
      .rd_next_valid_i(rd_next_valid),
      .rd_next_req_i (rd_next_req),
      .rd_gnt_o      (rd_gnt[0]),
      .rd_rsp_valid_o(rd_rsp_valid[0]),
      .rd_rsp_o      (rd_rsp[0]),
      .sw_start_i     (1'b0),
      .sw_tbl_i       ('0),
      .sw_busy_o      (sw_busy[0]),
      .sw_valid_o     (sw_valid[0]),
      .sw_rsp_o       (sw_rsp[0]),
      .sw_index_o     (sw_index[0]),
      .sw_pop_i       (1'b0),
      .sw_err_o       (),
      .clean_i       (clean_acc[0]),
      .clean_gnt_o   (clean_gnt[0]),
      .scrub_i       (scrub_acc[0]),
      .scrub_gnt_o   (scrub_gnt[0]),
      .scrub_rmw_o   (scrub_rmw[0]),
      .scrub_free_i  (scrub_free[0]),
      .init_done_o   (init_done[0]),
      .err_o         (err[0])
  );

  hf_array #(
      .ARRAY     (HDR),
      .DATA_W    (HDR_DATA_W),
      .CODE_W    (HDR_W),
      .ROWS      (HDR_ROWS),
      .LANES     (1),
      .LK_OUT_REG(1'b1)
  ) u_hdr (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lk_acc_i      (lk_acc[1]),
      .lk_rdata_o    (hdr_lk_rdata),
      .op_valid_i    (head_valid[Q_LEVEL]),
      .op_i          (head[Q_LEVEL]),
      .op_eligible_i (head_eligible[Q_LEVEL]),
      .op_done_o     (done[1]),
      .op_next_valid_i(next_valid[Q_LEVEL]),
      .op_next_i     (next[Q_LEVEL]),
      .rd_valid_i    (rd_valid),
      .rd_req_i      (rd_req),
      .rd_next_valid_i(rd_next_valid),
      .rd_next_req_i (rd_next_req),
      .rd_gnt_o      (rd_gnt[1]),
      .rd_rsp_valid_o(rd_rsp_valid[1]),
      .rd_rsp_o      (rd_rsp[1]),
      .sw_start_i     (1'b0),
      .sw_tbl_i       ('0),
      .sw_busy_o      (sw_busy[1]),
      .sw_valid_o     (sw_valid[1]),
      .sw_rsp_o       (sw_rsp[1]),
      .sw_index_o     (sw_index[1]),
      .sw_pop_i       (1'b0),
      .sw_err_o       (),
      .clean_i       (clean_acc[1]),
      .clean_gnt_o   (clean_gnt[1]),
      .scrub_i       (scrub_acc[1]),
      .scrub_gnt_o   (scrub_gnt[1]),
      .scrub_rmw_o   (scrub_rmw[1]),
      .scrub_free_i  (scrub_free[1]),
      .init_done_o   (init_done[1]),
      .err_o         (err[1])
  );

  hf_array #(
      .ARRAY     (ARR_NH),
      .DATA_W    (NH_DATA_W),
      .CODE_W    (NH_W),
      .ROWS      (NH_ROWS_TB),
      .LANES     (1),
      .LK_OUT_REG(1'b0)
  ) u_nh (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lk_acc_i      (lk_acc[2]),
      .lk_rdata_o    (nh_lk_rdata),
      .op_valid_i    (head_valid[Q_SHARED]),
      .op_i          (head[Q_SHARED]),
      .op_eligible_i (head_eligible[Q_SHARED]),
      .op_done_o     (done[2]),
      .op_next_valid_i(next_valid[Q_SHARED]),
      .op_next_i     (next[Q_SHARED]),
      .rd_valid_i    (rd_valid),
      .rd_req_i      (rd_req),
      .rd_next_valid_i(rd_next_valid),
      .rd_next_req_i (rd_next_req),
      .rd_gnt_o      (rd_gnt[2]),
      .rd_rsp_valid_o(rd_rsp_valid[2]),
      .rd_rsp_o      (rd_rsp[2]),
      .sw_start_i     (1'b0),
      .sw_tbl_i       ('0),
      .sw_busy_o      (sw_busy[2]),
      .sw_valid_o     (sw_valid[2]),
      .sw_rsp_o       (sw_rsp[2]),
      .sw_index_o     (sw_index[2]),
      .sw_pop_i       (1'b0),
      .sw_err_o       (),
      .clean_i       (clean_acc[2]),
      .clean_gnt_o   (clean_gnt[2]),
      .scrub_i       (scrub_acc[2]),
      .scrub_gnt_o   (scrub_gnt[2]),
      .scrub_rmw_o   (scrub_rmw[2]),
      .scrub_free_i  (scrub_free[2]),
      .init_done_o   (init_done[2]),
      .err_o         (err[2])
  );

  // Update ports as the banks see them
  hf_bank_acc_t up_acc[NUM_ARR];
  logic [NUM_ARR-1:0] up_we;

  assign up_acc[0] = u_ent.up_acc;
  assign up_acc[1] = u_hdr.up_acc;
  assign up_acc[2] = u_nh.up_acc;
  assign up_we[0]  = u_ent.up_we;
  assign up_we[1]  = u_hdr.up_we;
  assign up_we[2]  = u_nh.up_we;

  // ===========================================================================
  // Reference word model
  // ===========================================================================

  logic [WORD_DATA_W-1:0] model[NUM_ARR][NUM_BANKS][];
  logic [HDR_DATA_W-1:0] root_model[NUM_TABLES];

  // Words whose stored code was upset by the testbench and not yet rewritten
  bit upset[NUM_ARR][NUM_BANKS][];

  function automatic int unsigned index_of(hf_array_e array);
    case (array)
      ENT: return 0;
      HDR: return 1;
      default: return 2;
    endcase
  endfunction

  function automatic logic [WORD_DATA_W-1:0] clean_data(int unsigned a);
    return (a == 0) ? WORD_DATA_W'(CLEAN_WORD) : '0;
  endfunction

  function automatic logic [WORD_DATA_W-1:0] merge(logic [WORD_DATA_W-1:0] old, hf_wq_op_t op);
    logic [WORD_DATA_W-1:0] word;
    if (op.array != ENT) return op.data & ((WORD_DATA_W'(1) << data_width(op.array)) - 1);
    word = old;
    for (int lane = 0; lane < LANES; lane++) begin
      if (op.lanes[lane]) word[lane*ENTRY_W+:ENTRY_W] = op.data[lane*ENTRY_W+:ENTRY_W];
    end
    return word;
  endfunction

  // ===========================================================================
  // Command and op logs
  // ===========================================================================

  typedef struct {
    hf_wq_op_t       op;
    longint unsigned push_time;
    longint signed   perf_time;
  } op_log_t;

  typedef struct {
    bit              started;
    bit              aborted;
    bit              committed;
    bit              ended;
    longint unsigned commit_time;
    longint unsigned end_time;
    longint signed   done_time;
    hf_cpl_t         cpl;
    int unsigned     op_ids[$];
  } cmd_log_t;

  op_log_t ops[$];
  cmd_log_t cmds[NUM_COMMANDS + 64];
  hf_cpl_t expected_cpl[NUM_COMMANDS + 64];

  // Queue contents as the testbench expects them, by op index
  int unsigned level_fifo[$];
  int unsigned shared_fifo[$];

  int unsigned completions = 0;
  int unsigned expect_done = 0;

  // Telemetry expected per command
  logic [TEL_W-1:0] tel_stamp[int unsigned];
  int unsigned tel_entry[int unsigned];
  int unsigned tel_header[int unsigned];
  hf_cmd_sum_t tel_sum[int unsigned];
  int unsigned tel_records = 0;

  // ===========================================================================
  // Stimulus state
  // ===========================================================================

  int unsigned lookup_mode = 0;  // 0 idle, 1 random, 2 hammer
  bit background_on = 1'b0;
  bit rd_wait_rsp = 1'b0;

  // Granted planner reads awaiting their responses, oldest first
  typedef struct {
    int unsigned            a;
    longint unsigned        grant_time;
    logic [WORD_DATA_W-1:0] expect_data;
    bit                     upset;
  } rd_pend_t;

  rd_pend_t rd_pend[$];

  // Expected error reports, consumed as they arrive
  typedef struct {
    int unsigned a;
    hf_err_src_e source;
    bit          double;
    int unsigned bank;
    int unsigned row;
  } err_expect_t;

  err_expect_t err_expected[$];

  // ===========================================================================
  // Lookups
  // ===========================================================================

  int unsigned lk_idle_count = 0;

  typedef struct {
    bit                     valid;
    int unsigned            bank;
    int unsigned            row;
    logic [WORD_DATA_W-1:0] data;
    bit                     skip;
  } lk_expect_t;

  lk_expect_t lk_pipe[NUM_ARR][$];

  task automatic drive_lookups();
    for (int a = 0; a < NUM_ARR; a++) begin
      hf_bank_acc_t acc;
      acc = '0;
      case (lookup_mode)
        1: acc.req = ($urandom_range(99) < 60);
        2: begin
          // Hammer one bank, leaving one idle slot in 128
          lk_idle_count = (lk_idle_count + 1) % 128;
          acc.req = (a != 0) ? ($urandom_range(99) < 50) : (lk_idle_count != 0);
        end
        default: acc.req = 1'b0;
      endcase
      acc.bank = (lookup_mode == 2 && a == 0) ? BANK_W'(HAMMER_BANK) : BANK_W'($urandom);
      acc.row = ($urandom_range(1) != 0) ? ROW_W'($urandom_range(7)) :
          ROW_W'($urandom_range(array_rows(ARR_ID[a]) - 1));
      lk_acc[a] <= acc;
    end
  endtask

  // Grants as sampled at the last clock edge, for the drivers
  logic [NUM_ARR-1:0] clean_gnt_q = '0;
  logic [NUM_ARR-1:0] scrub_gnt_q = '0;
  logic [NUM_ARR-1:0] rd_gnt_q = '0;

  always @(posedge clk) begin
    clean_gnt_q <= clean_gnt;
    scrub_gnt_q <= scrub_gnt;
    rd_gnt_q <= rd_gnt;
  end

  // Allocator stand-in: every chunk of an array is free while chunk_free is set,
  // answered from a register as the allocator does
  bit [NUM_ARR-1:0] chunk_free = '0;

  always @(posedge clk) begin
    for (int a = 0; a < NUM_ARR; a++) begin
      scrub_free[a] <= chunk_free[a];
    end
  end

  // A scrub grant shows its word as under read-modify-write from the next edge
  always @(posedge clk) begin
    for (int a = 0; a < NUM_ARR; a++) begin
      if (scrub_gnt_q[a]) begin
        expect_true(scrub_rmw[a].req, "scrub read-modify-write not shown after its grant");
      end
    end
  end

  // ===========================================================================
  // Background traffic: cleaning, scrub, hazard probes
  // ===========================================================================

  task automatic drive_background();
    for (int a = 0; a < NUM_ARR; a++) begin
      if (!background_on) begin
        if (clean_gnt_q[a]) clean_acc[a] <= '0;
        if (scrub_gnt_q[a]) scrub_acc[a] <= '0;
        continue;
      end
      if (!clean_acc[a].req || clean_gnt_q[a]) begin
        hf_bank_acc_t acc;
        acc.req  = ($urandom_range(99) < 5);
        acc.bank = BANK_W'($urandom);
        acc.row  = ROW_W'($urandom_range(7));
        clean_acc[a] <= acc;
      end
      if (!scrub_acc[a].req || scrub_gnt_q[a]) begin
        hf_bank_acc_t acc;
        acc.req = ($urandom_range(99) < 8);
        acc.bank = BANK_W'($urandom);
        acc.row = ($urandom_range(1) != 0) ? ROW_W'($urandom_range(7)) :
            ROW_W'($urandom_range(array_rows(ARR_ID[a]) - 1));
        scrub_acc[a] <= acc;
      end
    end
    hz_req.array <= ARR_ID[$urandom_range(NUM_ARR-1)];
    hz_req.bank  <= BANK_W'($urandom);
    hz_req.row   <= ROW_W'($urandom_range(7));
  endtask

  // ===========================================================================
  // Monitor: checks in every cycle, sampled at the clock edge
  // ===========================================================================

  longint signed last_live_time = -1000;
  int unsigned   inflight_model = 0;

  // Sequence numbers wrap; every one in flight lies within four of the oldest
  function automatic int unsigned full_seq(logic [SEQ_W-1:0] seq);
    return expect_done + int'(SEQ_W'(seq - SEQ_W'(expect_done)));
  endfunction

  function automatic void note_start(int unsigned seq);
    if (!cmds[seq].started) begin
      cmds[seq].started = 1'b1;
      inflight_model++;
    end
  endfunction

  function automatic bit queued_match(int unsigned fifo_ids[$], hf_rd_req_t req);
    foreach (fifo_ids[i]) begin
      hf_wq_op_t op;
      op = ops[fifo_ids[i]].op;
      if (op.array == req.array && op.bank == req.bank && op.row == req.row) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit next_expected(int unsigned fifo_ids[$]);
    hf_wq_op_t first;
    hf_wq_op_t second;
    if (fifo_ids.size() < 2) return 1'b0;
    first  = ops[fifo_ids[0]].op;
    second = ops[fifo_ids[1]].op;
    return first.seq == second.seq && first.cls == second.cls && first.array == second.array;
  endfunction

  function automatic bit push_match(hf_wq_op_t op, hf_rd_req_t req);
    return op.array == req.array && op.bank == req.bank && op.row == req.row;
  endfunction

  task automatic perform(int unsigned fifo_sel, int unsigned performer);
    int unsigned id;
    hf_wq_op_t   op;
    if (fifo_sel == 0) begin
      if (level_fifo.size() == 0) begin
        fail("level queue popped while the model queue is empty");
        return;
      end
      id = level_fifo.pop_front();
    end else begin
      if (shared_fifo.size() == 0) begin
        fail("shared queue popped while the model queue is empty");
        return;
      end
      id = shared_fifo.pop_front();
    end
    op = ops[id].op;
    ops[id].perf_time = longint'(cycle);
    if (op.cls == WQ_LIVE) last_live_time = longint'(cycle);
    if (performer == 3) begin
      expect_true(op.array == ARR_HDR_ROOT, "root header unit performed a non-root op");
      root_model[op.row[TABLE_W-1:0]] = op.data[HDR_DATA_W-1:0];
    end else begin
      int unsigned a;
      a = performer;
      expect_true(op.array == ARR_ID[a], $sformatf(
                  "array %0d performed an op for %s", a, op.array.name()));
      expect_true(up_acc[a].req && up_we[a] && up_acc[a].bank == op.bank && up_acc[a].row == op.row,
                  "op done without its write on the update port");
      model[a][op.bank][op.row] = merge(model[a][op.bank][op.row], op);
      if (op.lanes == '1 || a != 0) upset[a][op.bank][op.row] = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && (&init_done)) begin
      // Lookups never share a bank with an update access
      for (int a = 0; a < NUM_ARR; a++) begin
        if (lk_acc[a].req && up_acc[a].req) begin
          expect_true(lk_acc[a].bank != up_acc[a].bank, $sformatf(
                      "array %0d update and lookup in bank %0d", a, lk_acc[a].bank));
        end
      end

      // Queue heads match the model queues
      if (level_fifo.size() != 0) begin
        expect_true(head_valid[Q_LEVEL] && head[Q_LEVEL] == ops[level_fifo[0]].op,
                    "level queue head differs from the model");
      end else begin
        expect_true(!head_valid[Q_LEVEL], "level queue has a head the model lacks");
      end
      if (shared_fifo.size() != 0) begin
        expect_true(head_valid[Q_SHARED] && head[Q_SHARED] == ops[shared_fifo[0]].op,
                    "shared queue head differs from the model");
      end else begin
        expect_true(!head_valid[Q_SHARED], "shared queue has a head the model lacks");
      end

      // The entry behind each head is offered exactly when it shares the
      // head's command, class and array
      expect_true(next_valid[Q_LEVEL] == next_expected(level_fifo),
                  "level queue next entry offer differs from the model");
      expect_true(next_valid[Q_SHARED] == next_expected(shared_fifo),
                  "shared queue next entry offer differs from the model");
      if (next_valid[Q_LEVEL]) begin
        expect_true(next[Q_LEVEL] == ops[level_fifo[1]].op, "level queue next entry differs");
      end
      if (next_valid[Q_SHARED]) begin
        expect_true(next[Q_SHARED] == ops[shared_fifo[1]].op, "shared queue next entry differs");
      end

      // Hazard CAM against the model queues, with the op pushed this cycle
      expect_true(hz_hit[Q_LEVEL] == (queued_match(level_fifo, hz_req) ||
                                      (wq_push[Q_LEVEL] && push_match(wq_op, hz_req))),
                  "level queue hazard");
      expect_true(hz_hit[Q_SHARED] == (queued_match(shared_fifo, hz_req) ||
                                       (wq_push[Q_SHARED] && push_match(wq_op, hz_req))),
                  "shared queue hazard");

      // Drained: no LIVE write for 32 cycles and nothing queued
      expect_true(
          drained == ((longint'(cycle) - last_live_time >= DRAIN) &&
                              level_fifo.size() == 0 && shared_fifo.size() == 0),
          "drained flag");

      // Lookup data, one or two cycles after the access
      for (int a = 0; a < NUM_ARR; a++) begin
        lk_expect_t entry;
        entry.valid = lk_acc[a].req;
        entry.bank  = lk_acc[a].bank;
        entry.row   = lk_acc[a].row;
        entry.data  = model[a][lk_acc[a].bank][lk_acc[a].row];
        entry.skip  = upset[a][lk_acc[a].bank][lk_acc[a].row];
        lk_pipe[a].push_back(entry);
      end
      for (int a = 0; a < NUM_ARR; a++) begin
        int unsigned latency;
        latency = (a == 2) ? 1 : 2;
        if (lk_pipe[a].size() > latency) begin
          lk_expect_t entry;
          logic [127:0] got;
          entry = lk_pipe[a].pop_front();
          case (a)
            0: got = 128'(ent_lk_rdata);
            1: got = 128'(hdr_lk_rdata);
            default: got = 128'(nh_lk_rdata);
          endcase
          if (entry.valid && !entry.skip) begin
            expect_true(got == ref_code(entry.data, data_width(ARR_ID[a])), $sformatf(
                        "array %0d lookup bank %0d row %0d: got %h want %h",
                        a,
                        entry.bank,
                        entry.row,
                        got,
                        ref_code(
                            entry.data, data_width(ARR_ID[a])
                        )
                        ));
          end
        end
      end

      // Error reports
      for (int a = 0; a < NUM_ARR; a++) begin
        if (err[a].valid) begin
          bit found;
          found = 1'b0;
          foreach (err_expected[i]) begin
            if (!found && err_expected[i].a == a && err_expected[i].source == err[a].source &&
                err_expected[i].double == err[a].double && err_expected[i].bank == err[a].bank &&
                err_expected[i].row == err[a].row) begin
              found = 1'b1;
              err_expected.delete(i);
            end
          end
          expect_true(found, $sformatf(
                      "unexpected error report array %0d source %s bank %0d row %0d",
                      a,
                      err[a].source.name(),
                      err[a].bank,
                      err[a].row
                      ));
          expect_true(err[a].array == ARR_ID[a], "error report names the wrong array");
          expect_true(err[a].syndrome != '0, "error report without a syndrome");
        end
      end

      // Planner read responses, three cycles after their grants
      for (int a = 0; a < NUM_ARR; a++) begin
        bit due;
        due = (rd_pend.size() != 0) && (rd_pend[0].a == a) &&
            (longint'(cycle) == longint'(rd_pend[0].grant_time) + 3);
        if (due) begin
          expect_true(rd_rsp_valid[a], "planner read response missing");
          if (!rd_pend[0].upset) begin
            expect_true(rd_rsp[a].data == WORD_DATA_W'(rd_pend[0].expect_data) &&
                            !rd_rsp[a].single && !rd_rsp[a].double, $sformatf(
                        "planner read of array %0d: got %h want %h",
                        a,
                        rd_rsp[a].data,
                        rd_pend[0].expect_data
                        ));
          end
          void'(rd_pend.pop_front());
        end else if (rd_rsp_valid[a]) begin
          fail($sformatf("unexpected read response from array %0d", a));
        end
      end
      if (rd_pend.size() != 0 && longint'(cycle) > longint'(rd_pend[0].grant_time) + 3) begin
        fail("planner read response overdue");
        void'(rd_pend.pop_front());
      end
      rd_wait_rsp = (rd_pend.size() != 0);
      if (rd_valid && (|rd_gnt)) begin
        rd_pend_t entry;
        entry.a = index_of(rd_req.array);
        expect_true($onehot(rd_gnt) && rd_gnt[entry.a], "read granted by the wrong array");
        entry.grant_time = cycle;
        entry.expect_data = model[entry.a][rd_req.bank][rd_req.row];
        entry.upset = upset[entry.a][rd_req.bank][rd_req.row];
        rd_pend.push_back(entry);
        rd_wait_rsp = 1'b1;
      end

      if (sw_busy != '0 || sw_valid != '0) fail("sweep active outside the level-16 array");

      // Cleaning writes and scrub grants
      for (int a = 0; a < NUM_ARR; a++) begin
        if (clean_gnt[a]) begin
          expect_true(
              clean_acc[a].req && up_acc[a].req && up_we[a] &&
                      up_acc[a].bank == clean_acc[a].bank && up_acc[a].row == clean_acc[a].row,
              "cleaning grant without its write");
          model[a][clean_acc[a].bank][clean_acc[a].row] = clean_data(a);
          upset[a][clean_acc[a].bank][clean_acc[a].row] = 1'b0;
        end
        if (scrub_gnt[a]) begin
          expect_true(
              scrub_acc[a].req && up_acc[a].req && !up_we[a] &&
                      up_acc[a].bank == scrub_acc[a].bank && up_acc[a].row == scrub_acc[a].row,
              "scrub grant without its read");
        end
      end

      // Root headers hold every write performed before this cycle
      for (int t = 0; t < NUM_TABLES; t++) begin
        expect_true(root_hdr[t] == hf_header_t'(root_model[t]), "root header register");
      end

      // Performed ops; one array at most pops a queue in a cycle
      expect_true($countones({done[0], done[1], root_done}) <= 1, "two pops of one queue");
      if (done[0]) perform(0, 0);
      if (done[1]) perform(0, 1);
      if (root_done) perform(0, 3);
      if (done[2]) perform(1, 2);

      // Telemetry record: stamp, summary and write counts of the command
      if (done_valid && expect_done < NUM_COMMANDS + 64) begin
        expect_true(tel_rec.stamp == tel_stamp[expect_done], $sformatf(
                    "record stamp %h, taken at %h", tel_rec.stamp, tel_stamp[expect_done]));
        expect_true(tel_rec.summary == tel_sum[expect_done], "record summary");
        expect_true(tel_rec.entry_writes == TEL_WRITES_W'(tel_entry[expect_done]), $sformatf(
                    "record entry writes %0d, pushed %0d", tel_rec.entry_writes,
                    tel_entry[expect_done]));
        expect_true(tel_rec.header_writes == TEL_WRITES_W'(tel_header[expect_done]), $sformatf(
                    "record header writes %0d, pushed %0d", tel_rec.header_writes,
                    tel_header[expect_done]));
        expect_true(!tel_rec.stamp_over, "record stamp over");
        tel_records++;
      end
      // Completions
      if (done_valid) begin
        expect_true(cpl_push, "completion pushed without done");
        expect_true(done_seq == SEQ_W'(expect_done), $sformatf(
                    "completion for %0d, expected %0d", done_seq, expect_done));
        if (expect_done < NUM_COMMANDS + 64) begin
          cmds[expect_done].done_time = longint'(cycle);
          expect_true(cpl == expected_cpl[expect_done], "completion record");
          expect_true(cmds[expect_done].ended, "completion before the end");
        end
        expect_done++;
        completions++;
        inflight_model--;
      end
      expect_true(cpl_push == done_valid, "completion push and done differ");

      // In flight: started in an earlier cycle and not yet completed; a
      // completion counts until the cycle it is pushed has passed
      expect_true(int'(inflight) == int'(inflight_model) + int'(done_valid), $sformatf(
                  "inflight %0d, model %0d", inflight, inflight_model));

      if (take) begin
        int unsigned seq;
        seq = full_seq(take_seq);
        tel_stamp[seq]  = tel_cycle;
        tel_entry[seq]  = 0;
        tel_header[seq] = 0;
      end

      // Command events of this cycle
      if (|wq_push) begin
        int unsigned seq;
        op_log_t entry;
        seq = full_seq(wq_op.seq);
        note_start(seq);
        entry.op = wq_op;
        entry.push_time = cycle;
        entry.perf_time = -1;
        ops.push_back(entry);
        cmds[seq].op_ids.push_back(ops.size() - 1);
        if (wq_op.array inside {ARR_ENT_L16, ENT}) tel_entry[seq]++;
        if (wq_op.array inside {ARR_HDR_ROOT, HDR}) tel_header[seq]++;
        if (wq_push[Q_LEVEL]) level_fifo.push_back(ops.size() - 1);
        else shared_fifo.push_back(ops.size() - 1);
        expect_true($onehot(wq_push) && (wq_push[Q_LEVEL] || wq_push[Q_SHARED]), "push select");
      end
      if (seq_commit || seq_abort) begin
        int unsigned seq;
        seq = full_seq(seq_id);
        note_start(seq);
        if (seq_commit) begin
          cmds[seq].committed   = 1'b1;
          cmds[seq].commit_time = cycle;
        end
        if (seq_abort) begin
          cmds[seq].aborted = 1'b1;
          tel_entry[seq] = 0;
          tel_header[seq] = 0;
          // The queues drop the command's ops, which sit at the tail
          while (level_fifo.size() != 0 && ops[level_fifo[$]].op.seq == seq_id)
          void'(level_fifo.pop_back());
          while (shared_fifo.size() != 0 && ops[shared_fifo[$]].op.seq == seq_id)
          void'(shared_fifo.pop_back());
        end
      end
      if (cmd_end) begin
        int unsigned seq;
        seq = full_seq(cmd_end_seq);
        note_start(seq);
        cmds[seq].ended = 1'b1;
        cmds[seq].end_time = cycle;
        cmds[seq].cpl = cmd_end_cpl;
        tel_sum[seq] = cmd_end_sum;
      end
    end
  end

  // ===========================================================================
  // Testbench planner
  // ===========================================================================

  task automatic tick();
    @(negedge clk);
  endtask

  task automatic idle_planner();
    wq_push = '0;
    seq_commit = 1'b0;
    seq_abort = 1'b0;
    cmd_end = 1'b0;
  endtask

  task automatic push_op(int unsigned seq, hf_wq_op_t op);
    int unsigned q;
    q = (op.array == ARR_NH) ? Q_SHARED : Q_LEVEL;
    op.seq = SEQ_W'(seq);
    while (wq_full[q]) begin
      idle_planner();
      tick();
    end
    wq_push = NUM_WQ'(1) << q;
    wq_op   = op;
    tick();
    wq_push = '0;
  endtask

  task automatic lifecycle(int unsigned seq, bit commit, bit abort);
    seq_commit = commit;
    seq_abort = abort;
    seq_id = SEQ_W'(seq);
    tick();
    seq_commit = 1'b0;
    seq_abort  = 1'b0;
  endtask

  task automatic end_command(int unsigned seq, hf_status_e status);
    hf_cpl_t record;
    record = '0;
    record.tag = SWTAG_W'(seq * 7 + 1);
    record.opcode = 8'(OP_MODIFY);
    record.status = status;
    expected_cpl[seq] = record;
    cmd_end = 1'b1;
    cmd_end_seq = SEQ_W'(seq);
    cmd_end_cpl = record;
    cmd_end_sum = hf_cmd_sum_t'($bits(hf_cmd_sum_t)'(seq * 2_654_435_761));
    tick();
    cmd_end = 1'b0;
  endtask

  function automatic hf_wq_op_t random_op(int unsigned seq, hf_wq_class_e cls, bit nh_command);
    hf_wq_op_t   op;
    int unsigned pick;
    op = '0;
    op.seq = SEQ_W'(seq);
    op.cls = cls;
    op.bank = BANK_W'($urandom);
    op.row = ROW_W'($urandom_range(7));
    op.data = {$urandom, $urandom, $urandom};
    pick = $urandom_range(99);
    if (nh_command || pick < 10) begin
      op.array = ARR_NH;
      op.lanes = '1;
    end else if (pick < 60) begin
      op.array = ENT;
      op.lanes = ($urandom_range(1)) ? 4'hf : LANES'($urandom_range(1, 14));
    end else if (pick < 90) begin
      op.array = HDR;
      op.lanes = '1;
    end else begin
      op.array = ARR_HDR_ROOT;
      op.bank  = '0;
      op.row   = ROW_W'($urandom_range(NUM_TABLES - 1));
      op.lanes = '1;
    end
    if (op.array == HDR) op.row = ROW_W'($urandom_range(HDR_ROWS - 1) % 8);
    return op;
  endfunction

  // A command's last LIVE op and its end can be held back until the next
  // command has pushed once, as a second write pass would be
  bit deferred_valid = 1'b0;
  bit deferred_has_op = 1'b0;
  int unsigned deferred_seq;
  hf_status_e deferred_status;
  hf_wq_op_t deferred_op;

  task automatic flush_deferred();
    if (deferred_valid) begin
      deferred_valid = 1'b0;
      if (deferred_has_op) push_op(deferred_seq, deferred_op);
      end_command(deferred_seq, deferred_status);
    end
  endtask

  task automatic finish_command(int unsigned seq, hf_status_e status, bit may_defer, bit has_op,
                                hf_wq_op_t op);
    flush_deferred();
    if (may_defer && $urandom_range(99) < 30) begin
      deferred_valid = 1'b1;
      deferred_seq = seq;
      deferred_status = status;
      deferred_has_op = has_op;
      deferred_op = op;
    end else begin
      if (has_op) push_op(seq, op);
      end_command(seq, status);
    end
  endtask

  // One command: FRESH ops, LIVE ops, commit somewhere, end later
  task automatic run_command(int unsigned seq, bit abort);
    int unsigned fresh_count;
    int unsigned live_count;
    int unsigned commit_at;
    bit nh_command;
    bit committed;
    bit last_late;
    hf_wq_op_t late_op;
    hf_wq_op_t op;
    fresh_count = $urandom_range(3);
    live_count  = $urandom_range(4);
    nh_command  = ($urandom_range(99) < 25);
    commit_at   = $urandom_range(fresh_count + live_count);
    committed   = 1'b0;

    // Aborted ops must stay at the tail of every queue
    if (abort) flush_deferred();

    // Wait for room: four commands in flight at most
    while (inflight_model >= 4 || (deferred_valid && inflight_model >= 3)) begin
      if (deferred_valid && inflight_model >= 4) flush_deferred();
      idle_planner();
      tick();
    end

    // The last LIVE op may go out late
    last_late = !abort && live_count != 0 && commit_at < fresh_count + live_count &&
        ($urandom_range(99) < 50);
    if (last_late) begin
      late_op = random_op(seq, WQ_LIVE, nh_command);
      live_count--;
    end

    for (int unsigned i = 0; i < fresh_count + live_count; i++) begin
      if (!abort && !committed && i == commit_at) begin
        lifecycle(seq, 1'b1, 1'b0);
        committed = 1'b1;
      end
      op = random_op(seq, (i < fresh_count) ? WQ_FRESH : WQ_LIVE, nh_command);

      // LIVE ops enter each queue in command order, or the queue deadlocks
      if (deferred_valid && deferred_has_op && op.cls == WQ_LIVE &&
          (op.array == ARR_NH) == (deferred_op.array == ARR_NH)) begin
        flush_deferred();
      end
      push_op(seq, op);
      if (!abort && $urandom_range(99) < 30) begin
        repeat ($urandom_range(6)) tick();
        flush_deferred();
      end
      repeat ($urandom_range(2)) tick();
    end
    if (abort) begin
      lifecycle(seq, 1'b0, 1'b1);
      finish_command(seq, ST_NO_SPACE, 1'b1, 1'b0, late_op);
      return;
    end
    if (!committed) lifecycle(seq, 1'b1, 1'b0);
    finish_command(seq, ST_OK, 1'b1, last_late, late_op);
  endtask

  // Holds a planner read until it is granted
  task automatic planner_read(hf_array_e array, int unsigned bank, int unsigned row);
    rd_valid <= 1'b1;
    rd_req.array <= array;
    rd_req.bank <= BANK_W'(bank);
    rd_req.row <= ROW_W'(row);
    tick();
    while (!(|rd_gnt_q)) tick();
    rd_valid <= 1'b0;
  endtask

  // A stream of planner reads offered as the planner read port does: the
  // head until its grant, and the read behind it as the next read. A mixed
  // stream takes the arrays in turn, or at random.
  task automatic planner_read_stream(hf_array_e array, int unsigned count,
                                     output int unsigned cycles, input int unsigned mix = 0);
    hf_rd_req_t stream[$];
    for (int i = 0; i < count; i++) begin
      hf_rd_req_t req;
      case (mix)
        1: req.array = ARR_ID[i%NUM_ARR];
        2: req.array = ARR_ID[$urandom_range(NUM_ARR-1)];
        default: req.array = array;
      endcase
      req.bank  = BANK_W'(i % NUM_BANKS);
      req.row   = ROW_W'($urandom_range(array_rows(req.array) - 1));
      stream.push_back(req);
    end
    cycles = 0;
    while (stream.size() != 0) begin
      rd_valid      <= 1'b1;
      rd_req        <= stream[0];
      rd_next_valid <= (stream.size() > 1);
      rd_next_req   <= (stream.size() > 1) ? stream[1] : '0;
      tick();
      cycles++;
      if (|rd_gnt_q) void'(stream.pop_front());
    end
    rd_valid      <= 1'b0;
    rd_next_valid <= 1'b0;
  endtask

  // Back-to-back planner reads: one grant per cycle with the banks free,
  // correct data in grant order under random lookups
  task automatic read_stream_cases(ref int unsigned seq);
    int unsigned cycles;
    for (int a = 0; a < NUM_ARR; a++) begin
      lookup_mode = 0;
      wait_quiet();
      planner_read_stream(ARR_ID[a], 64, cycles);
      $display("tb_array: 64 streamed reads of array %0d in %0d cycles", a, cycles);
      expect_true(cycles <= 64 + 1, $sformatf(
                  "64 reads of array %0d took %0d cycles with free banks", a, cycles));
      lookup_mode = 1;
      planner_read_stream(ARR_ID[a], 256, cycles);
      $display("tb_array: 256 streamed reads of array %0d under lookups in %0d cycles", a, cycles);
      expect_true(cycles <= 256 + 256 / 4, $sformatf(
                  "256 reads of array %0d took %0d cycles under lookups", a, cycles));
    end
    lookup_mode = 0;
    wait_quiet();

    // Reads of the arrays in turn: each array takes its read from the next
    // offer while another array holds the head, so the grants follow each
    // other as for one array
    planner_read_stream(ENT, 96, cycles, 1);
    $display("tb_array: 96 streamed reads of the arrays in turn in %0d cycles", cycles);
    expect_true(cycles <= 96 + 1, $sformatf(
                "96 reads of the arrays in turn took %0d cycles with free banks", cycles));
    lookup_mode = 1;
    planner_read_stream(ENT, 256, cycles, 1);
    $display("tb_array: 256 streamed reads of the arrays in turn under lookups in %0d cycles",
             cycles);
    expect_true(cycles <= 256 + 256 / 4, $sformatf(
                "256 reads of the arrays in turn took %0d cycles under lookups", cycles));
    lookup_mode = 0;
    wait_quiet();

    // Random arrays beside queued commands, under random lookups and then
    // with the entry array's bank hammered, so a head waits while the read
    // behind it is held for another array
    for (int mode = 1; mode <= 2; mode++) begin
      lookup_mode = mode;
      background_on = 1'b1;
      fork
        begin
          for (int c = 0; c < 24; c++) begin
            run_command(seq, $urandom_range(99) < 8);
            seq++;
          end
          flush_deferred();
        end
        begin
          planner_read_stream(ENT, 192, cycles, 2);
          $display("tb_array: 192 streamed reads of random arrays beside commands (lookups %0d) in %0d cycles",
                   mode, cycles);
        end
      join
      background_on = 1'b0;
      lookup_mode = 0;
      wait_quiet();
    end
  endtask

  // Random planner reads in the background
  bit reads_on = 1'b0;

  initial begin
    rd_valid      = 1'b0;
    rd_req        = '0;
    rd_next_valid = 1'b0;
    rd_next_req   = '0;
    forever begin
      @(negedge clk);
      if (reads_on && !rd_valid && $urandom_range(99) < 20) begin
        int unsigned a;
        a = $urandom_range(NUM_ARR - 1);
        planner_read(ARR_ID[a], $urandom_range(NUM_BANKS - 1), $urandom_range(
                     array_rows(ARR_ID[a]) - 1));
      end
    end
  end

  always @(negedge clk) begin
    drive_lookups();
    drive_background();
  end

  // ===========================================================================
  // Final ordering checks from the logs
  // ===========================================================================

  function automatic bit is_level(hf_array_e array);
    return array != ARR_NH && array != ARR_GROUP && array != ARR_BUCKET;
  endfunction

  task automatic check_ordering(int unsigned count);
    for (int unsigned c = 0; c < count; c++) begin
      if (!cmds[c].ended) begin
        fail($sformatf("command %0d never ended", c));
        continue;
      end
      expect_true(cmds[c].done_time >= 0, $sformatf("command %0d never completed", c));
      foreach (cmds[c].op_ids[i]) begin
        op_log_t entry;
        entry = ops[cmds[c].op_ids[i]];
        if (cmds[c].aborted) begin
          expect_true(entry.perf_time < 0, $sformatf("aborted command %0d had an op performed", c));
          continue;
        end
        expect_true(entry.perf_time >= 0, $sformatf("op of command %0d never performed", c));

        // Rule 2: committed first
        expect_true(entry.perf_time > longint'(cmds[c].commit_time), $sformatf(
                    "command %0d op performed before commit", c));

        // Rule 6: completion after every op
        expect_true(cmds[c].done_time > entry.perf_time, $sformatf(
                    "command %0d completed before its op", c));

        if (entry.op.cls != WQ_LIVE) continue;

        // Rule 3: own FRESH ops first
        foreach (cmds[c].op_ids[j]) begin
          op_log_t other;
          other = ops[cmds[c].op_ids[j]];
          if (other.op.cls == WQ_FRESH) begin
            expect_true(other.perf_time < entry.perf_time, $sformatf(
                        "command %0d LIVE op before its FRESH op", c));
          end
        end

        // Rule 4 and R1 against every earlier command
        for (int unsigned e = 0; e < c; e++) begin
          if (cmds[e].aborted) continue;
          foreach (cmds[e].op_ids[j]) begin
            op_log_t other;
            other = ops[cmds[e].op_ids[j]];
            if (other.op.cls != WQ_LIVE) continue;
            expect_true(other.perf_time < entry.perf_time, $sformatf(
                        "LIVE op of %0d before LIVE op of earlier %0d", c, e));
            if (entry.op.array == ARR_NH && is_level(other.op.array)) begin
              expect_true(entry.perf_time - other.perf_time >= DRAIN, $sformatf(
                          "R1: next hop of %0d %0d cycles after level write of %0d",
                          c,
                          entry.perf_time - other.perf_time,
                          e
                          ));
            end
          end
        end
      end
    end

    // Rule 1: one word sees its ops in push order
    for (int unsigned i = 0; i < ops.size(); i++) begin
      if (ops[i].perf_time < 0) continue;
      for (int unsigned j = i + 1; j < ops.size(); j++) begin
        if (ops[j].perf_time < 0) continue;
        if (ops[i].op.array == ops[j].op.array && ops[i].op.bank == ops[j].op.bank &&
            ops[i].op.row == ops[j].op.row) begin
          expect_true(ops[i].perf_time < ops[j].perf_time, "one word written out of order");
        end
      end
    end
  endtask

  // Every stored word equals the model's code, and shows no error
  task automatic check_stored(string when);
    for (int a = 0; a < NUM_ARR; a++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        for (int unsigned r = 0; r < array_rows(ARR_ID[a]); r++) begin
          logic [127:0] got;
          if (upset[a][b][r]) continue;
          got = 128'(hf_mem_backdoor_pkg::peek(ARR_ID[a], b, r));
          expect_true(got == ref_code(model[a][b][r], data_width(ARR_ID[a])), $sformatf(
                      "%s: array %0d bank %0d row %0d holds %h want %h",
                      when,
                      a,
                      b,
                      r,
                      got,
                      ref_code(
                          model[a][b][r], data_width(ARR_ID[a])
                      )
                      ));
        end
      end
    end
  endtask

  task automatic wait_quiet();
    int unsigned guard;
    guard = 0;
    while ((level_fifo.size() != 0 || shared_fifo.size() != 0 || inflight_model != 0 ||
            clean_acc[0].req || clean_acc[1].req || clean_acc[2].req || scrub_acc[0].req ||
            scrub_acc[1].req || scrub_acc[2].req || rd_valid || rd_wait_rsp) && guard < 20000) begin
      tick();
      guard++;
    end
    expect_true(guard < 20000, "design did not go quiet");
    repeat (8) tick();
  endtask

  // ===========================================================================
  // Queued writes of one array
  // ===========================================================================

  // Whole-word writes of one command to one array are performed in
  // consecutive cycles when no lookup takes their banks
  task automatic back_to_back_case(ref int unsigned seq);
    localparam int unsigned WRITES = 16;
    hf_wq_op_t   op;
    int unsigned first_id;
    longint      span;
    lookup_mode = 0;
    first_id = ops.size();
    for (int unsigned i = 0; i < WRITES; i++) begin
      op = random_op(seq, WQ_LIVE, 1'b0);
      op.array = ENT;
      op.lanes = '1;
      op.bank = BANK_W'(i);
      op.row = ROW_W'(i / NUM_BANKS);
      push_op(seq, op);
    end
    lifecycle(seq, 1'b1, 1'b0);
    end_command(seq, ST_OK);
    seq++;
    wait_quiet();
    span = ops[first_id+WRITES-1].perf_time - ops[first_id].perf_time;
    $display("tb_array: %0d queued writes of one array performed over %0d cycles", WRITES,
             span + 1);
    expect_true(ops[first_id].op.array == ENT && span == longint'(WRITES - 1), $sformatf(
                "%0d queued writes of one array took %0d cycles", WRITES, span + 1));
  endtask

  // With the entry array's bank hammered and a stream of reads of that
  // array in other banks, a head in the hammered bank takes the bank's
  // next idle slot. With the reads in the hammered bank, the head loses at
  // most one idle slot to them and takes the next.
  task automatic idle_slot_case(ref int unsigned seq, input bit same_bank);
    int unsigned reads;
    int unsigned slots;
    hf_rd_req_t  stream        [$];
    hf_wq_op_t   op;
    int unsigned id;
    longint      eligible_time;
    string       where;
    reads = same_bank ? 64 : 800;
    slots = same_bank ? 2 : 1;
    where = same_bank ? "in its own bank" : "in other banks";
    for (int unsigned i = 0; i < reads; i++) begin
      hf_rd_req_t req;
      req.array = ENT;
      req.bank  = same_bank ? BANK_W'(HAMMER_BANK) :
          BANK_W'((HAMMER_BANK + 1 + i % (NUM_BANKS - 1)) % NUM_BANKS);
      req.row   = ROW_W'($urandom_range(ENT_ROWS - 1));
      stream.push_back(req);
    end
    lookup_mode = 2;
    repeat (8) tick();
    fork
      begin
        while (stream.size() != 0) begin
          rd_valid      <= 1'b1;
          rd_req        <= stream[0];
          rd_next_valid <= (stream.size() > 1);
          rd_next_req   <= (stream.size() > 1) ? stream[1] : '0;
          tick();
          if (|rd_gnt_q) void'(stream.pop_front());
        end
        rd_valid      <= 1'b0;
        rd_next_valid <= 1'b0;
      end
      begin
        repeat (20) tick();
        op = random_op(seq, WQ_LIVE, 1'b0);
        op.array = ENT;
        op.lanes = '1;
        op.bank = BANK_W'(HAMMER_BANK);
        lifecycle(seq, 1'b1, 1'b0);
        id = ops.size();
        push_op(seq, op);
        end_command(seq, ST_OK);
        eligible_time = longint'(cycle);
        seq++;
        while (ops[id].perf_time < 0) tick();
      end
    join
    lookup_mode = 0;
    wait_quiet();
    $display("tb_array: head in the hammered bank waited %0d cycles beside a read stream %s",
             ops[id].perf_time - eligible_time, where);
    expect_true(ops[id].op.bank == BANK_W'(HAMMER_BANK) &&
                    ops[id].perf_time - eligible_time <= 128 * slots + 8, $sformatf(
                "head in the hammered bank waited %0d cycles beside a read stream %s",
                ops[id].perf_time - eligible_time, where));
  endtask

  // ===========================================================================
  // Second write pass of an older command
  // ===========================================================================

  // A younger command's LIVE op waits while an older command that has not
  // ended may still queue LIVE ops, even in another queue
  task automatic late_pass_case(ref int unsigned seq);
    hf_wq_op_t   op;
    int unsigned older;
    older = seq;
    op = random_op(older, WQ_LIVE, 1'b1);
    lifecycle(older, 1'b1, 1'b0);
    push_op(older, op);
    seq++;

    op = random_op(seq, WQ_LIVE, 1'b0);
    op.array = ENT;
    op.lanes = '1;
    lifecycle(seq, 1'b1, 1'b0);
    push_op(seq, op);
    end_command(seq, ST_OK);
    seq++;

    repeat (60) tick();
    op = random_op(older, WQ_LIVE, 1'b1);
    push_op(older, op);
    end_command(older, ST_OK);
    wait_quiet();
  endtask

  // ===========================================================================
  // Error correction cases
  // ===========================================================================

  task automatic ecc_cases(ref int unsigned seq);
    int unsigned bank;
    int unsigned row;
    int unsigned bit_index;
    hf_wq_op_t op;
    logic [127:0] stored;

    // Single-bit upset: a planner read corrects and reports it
    bank = 2;
    row = 40;
    bit_index = $urandom_range(WORD_W - 1);
    hf_mem_backdoor_pkg::flip(ENT, bank, row, bit_index);
    upset[0][bank][row] = 1'b1;
    err_expected.push_back('{0, SRC_PLANNER, 1'b0, bank, row});
    planner_read(ENT, bank, row);
    repeat (4) tick();
    expect_true(rd_rsp[0].data == model[0][bank][row] && rd_rsp[0].single && !rd_rsp[0].double,
                "single-bit upset not corrected by a planner read");

    // The scrubber reads, reports and writes back the corrected word
    err_expected.push_back('{0, SRC_SCRUB, 1'b0, bank, row});
    scrub_acc[0] <= '{req: 1'b1, bank: BANK_W'(bank), row: ROW_W'(row)};
    tick();
    while (!scrub_gnt_q[0]) tick();
    scrub_acc[0] <= '0;
    repeat (12) tick();
    upset[0][bank][row] = 1'b0;
    stored = 128'(hf_mem_backdoor_pkg::peek(ENT, bank, row));
    expect_true(stored == ref_code(model[0][bank][row], WORD_DATA_W),
                "scrub did not write the corrected word back");
    planner_read(ENT, bank, row);
    repeat (4) tick();
    expect_true(!rd_rsp[0].single && !rd_rsp[0].double, "word still in error after scrub");

    // Single-bit upset in a header, found by scrub
    hf_mem_backdoor_pkg::flip(HDR, 6, 3, 4);
    upset[1][6][3] = 1'b1;
    err_expected.push_back('{1, SRC_SCRUB, 1'b0, 6, 3});
    scrub_acc[1] <= '{req: 1'b1, bank: BANK_W'(6), row: ROW_W'(3)};
    tick();
    while (!scrub_gnt_q[1]) tick();
    scrub_acc[1] <= '0;
    repeat (12) tick();
    upset[1][6][3] = 1'b0;
    expect_true(128'(hf_mem_backdoor_pkg::peek(HDR, 6, 3)) == ref_code(model[1][6][3], HDR_DATA_W),
                "header scrub did not correct the word");

    // Double-bit upsets in free chunks: the scrub writes the clean pattern
    chunk_free[1:0] = 2'b11;
    hf_mem_backdoor_pkg::flip2(ENT, 4, 42, 7, 70);
    upset[0][4][42] = 1'b1;
    err_expected.push_back('{0, SRC_SCRUB, 1'b1, 4, 42});
    scrub_acc[0] <= '{req: 1'b1, bank: BANK_W'(4), row: ROW_W'(42)};
    tick();
    while (!scrub_gnt_q[0]) tick();
    scrub_acc[0] <= '0;
    hf_mem_backdoor_pkg::flip2(HDR, 5, 2, 1, 20);
    upset[1][5][2] = 1'b1;
    err_expected.push_back('{1, SRC_SCRUB, 1'b1, 5, 2});
    scrub_acc[1] <= '{req: 1'b1, bank: BANK_W'(5), row: ROW_W'(2)};
    tick();
    while (!scrub_gnt_q[1]) tick();
    scrub_acc[1] <= '0;
    repeat (12) tick();
    chunk_free[1:0] = 2'b00;
    model[0][4][42] = WORD_DATA_W'(CLEAN_WORD);
    upset[0][4][42] = 1'b0;
    model[1][5][2] = '0;
    upset[1][5][2] = 1'b0;
    expect_true(128'(hf_mem_backdoor_pkg::peek(ENT, 4, 42)) == ref_code(WORD_DATA_W'(CLEAN_WORD),
                WORD_DATA_W), "free entry word not rewritten clean");
    expect_true(128'(hf_mem_backdoor_pkg::peek(HDR, 5, 2)) == ref_code('0, HDR_DATA_W),
                "free header word not rewritten clean");
    planner_read(ENT, 4, 42);
    repeat (4) tick();
    expect_true(!rd_rsp[0].single && !rd_rsp[0].double && rd_rsp[0].data == model[0][4][42],
                "rewritten entry word does not read clean");

    // Double-bit upset: a partial write keeps the word failing and reports it
    bank = 3;
    row  = 41;
    hf_mem_backdoor_pkg::flip2(ENT, bank, row, 5, 60);
    upset[0][bank][row] = 1'b1;
    err_expected.push_back('{0, SRC_SCRUB, 1'b1, bank, row});
    scrub_acc[0] <= '{req: 1'b1, bank: BANK_W'(bank), row: ROW_W'(row)};
    tick();
    while (!scrub_gnt_q[0]) tick();
    scrub_acc[0] <= '0;
    repeat (12) tick();
    stored = 128'(hf_mem_backdoor_pkg::peek(ENT, bank, row));
    expect_true(stored == (ref_code(model[0][bank][row], WORD_DATA_W
                ) ^ (128'(1) << 5) ^ (128'(1) << 60)), "scrub changed a double-bit word");

    err_expected.push_back('{0, SRC_UPDATE, 1'b1, bank, row});
    op = '0;
    op.seq = SEQ_W'(seq);
    op.cls = WQ_LIVE;
    op.array = ENT;
    op.bank = BANK_W'(bank);
    op.row = ROW_W'(row);
    op.lanes = 4'b0100;
    op.data = {$urandom, $urandom, $urandom};
    push_op(seq, op);
    lifecycle(seq, 1'b1, 1'b0);
    end_command(seq, ST_OK);
    seq++;
    wait_quiet();

    // The merged lane landed; the other lanes keep the upset data bits
    stored = 128'(hf_mem_backdoor_pkg::peek(ENT, bank, row));
    begin
      logic [WORD_DATA_W-1:0] want_data;
      logic [7:0] syndrome;
      want_data = model[0][bank][row];
      want_data[5] = ~want_data[5];
      want_data[60] = ~want_data[60];
      want_data[2*ENTRY_W+:ENTRY_W] = op.data[2*ENTRY_W+:ENTRY_W];
      expect_true(stored[WORD_DATA_W-1:0] == want_data, "double-bit merge data");
      syndrome = stored[WORD_W-1:WORD_DATA_W] ^ ref_check(stored[WORD_DATA_W-1:0], WORD_DATA_W);
      expect_true(syndrome != '0 && ($countones(syndrome) % 2) == 0, $sformatf(
                  "double-bit word does not fail as double: syndrome %h", syndrome));
    end
    err_expected.push_back('{0, SRC_PLANNER, 1'b1, bank, row});
    planner_read(ENT, bank, row);
    repeat (4) tick();
    expect_true(rd_rsp[0].double && !rd_rsp[0].single, "double-bit word reads without the flag");

    // A full write repairs the word
    op.lanes = 4'hf;
    op.seq   = SEQ_W'(seq);
    push_op(seq, op);
    lifecycle(seq, 1'b1, 1'b0);
    end_command(seq, ST_OK);
    seq++;
    wait_quiet();
    expect_true(!upset[0][bank][row], "full write did not clear the upset");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    longint unsigned init_start;
    int unsigned seq;

    for (int a = 0; a < NUM_ARR; a++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        model[a][b] = new[array_rows(ARR_ID[a])];
        upset[a][b] = new[array_rows(ARR_ID[a])];
        foreach (model[a][b][r]) begin
          model[a][b][r] = clean_data(a);
          upset[a][b][r] = 1'b0;
        end
      end
      lk_acc[a] = '0;
      clean_acc[a] = '0;
      scrub_acc[a] = '0;
    end
    foreach (root_model[t]) root_model[t] = '0;
    foreach (cmds[c]) cmds[c].done_time = -1;
    wq_push = '0;
    wq_op = '0;
    seq_commit = 1'b0;
    seq_abort = 1'b0;
    seq_id = '0;
    cmd_end = 1'b0;
    cmd_end_seq = '0;
    cmd_end_cpl = '0;
    cmd_end_sum = '0;
    hz_req = '0;

    // Initialization sweep covers every row of every bank
    repeat (4) tick();
    rst_n = 1'b1;
    init_start = cycle;
    while (!(&init_done)) tick();
    expect_true(cycle - init_start <= ENT_ROWS * NUM_BANKS + 4, $sformatf(
                "initialization took %0d cycles", cycle - init_start));
    check_stored("after init");

    // Random commands under random lookups, then under a hammered bank
    seq = 0;
    background_on = 1'b1;
    reads_on = 1'b1;
    for (int unsigned c = 0; c < NUM_COMMANDS; c++) begin
      if (c % 100 == 0) lookup_mode = (c / 100) % 3;
      run_command(seq, $urandom_range(99) < 8);
      seq++;
      // Now and then a late end overlaps the next command
      repeat ($urandom_range(3)) tick();
    end
    flush_deferred();
    background_on = 1'b0;
    reads_on = 1'b0;
    wait_quiet();
    check_stored("after random commands");

    late_pass_case(seq);

    read_stream_cases(seq);

    back_to_back_case(seq);
    idle_slot_case(seq, 1'b0);
    idle_slot_case(seq, 1'b1);

    // Error correction cases
    lookup_mode = 1;
    ecc_cases(seq);
    lookup_mode = 0;
    wait_quiet();
    check_stored("after error cases");

    check_ordering(seq);
    expect_true(tel_records == completions, $sformatf("%0d telemetry records for %0d completions",
                tel_records, completions));
    expect_true(completions == seq, $sformatf("%0d completions for %0d commands", completions, seq
                ));
    expect_true(err_expected.size() == 0, $sformatf(
                "%0d expected error reports missing", err_expected.size()));

    $display("tb_array: %0d checks, %0d errors, %0d commands, %0d ops", checks, errors, seq,
             ops.size());
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1, "tb_array failed");
    end
    $finish;
  end

  // Overall time limit
  initial begin
    #4000000;
    $display("FAIL");
    $fatal(1, "tb_array timed out");
  end

endmodule
