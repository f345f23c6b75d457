// =============================================================================
// tb_telemetry.sv : telemetry unit testbench
// =============================================================================

module tb_telemetry;
  import hf_pkg::*;

  localparam int unsigned PAGE_FIRST = 'h100 >> 2;
  localparam int unsigned PAGE_END = 'h280 >> 2;
  localparam int unsigned BLOCK_FIRST = 'h200 >> 2;
  localparam int unsigned LEVEL_FIRST = 'h220 >> 2;
  localparam int unsigned WRAP_RUN = 65_600;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                                                   clk;
  logic                                                   rst_n;
  logic                                                   init_done;
  logic                                                   cpl_push;
  hf_cpl_t                                                cpl;
  hf_tel_rec_t                                            rec;
  logic          [NUM_LEVELS-1:0][    POOL_COUNT_W-1:0]   pool_free;
  logic          [NUM_LEVELS-1:0][    POOL_COUNT_W-1:0]   pool_awaiting;
  logic          [NUM_LEVELS-1:0][    POOL_COUNT_W-1:0]   pool_retired;
  logic                                                   clear;
  logic                                                   snapshot;
  logic          [          15:0]                         interval;
  logic                                                   interval_write;
  logic          [CSR_ADDR_W-3:0]                         rd_index;
  logic          [CSR_DATA_W-1:0]                         rd_data;
  logic                                                   rd_mapped;
  logic          [CSR_ADDR_W-3:0]                         wr_index;
  logic                                                   wr_mapped;
  logic          [     TEL_W-1:0]                         cmd_done;
  logic          [     TEL_W-1:0]                         cmd_failed;
  logic          [     TEL_W-1:0]                         cycle;
  logic                                                   idle;
  logic          [NUM_TABLES-1:0][NUM_LEVELS-1:0][POOL_COUNT_W-1:0] held;

  initial clk = 1'b0;
  always #100 clk = ~clk;

  hf_telemetry dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
      .cpl_push_i      (cpl_push),
      .cpl_i           (cpl),
      .rec_i           (rec),
      .pool_free_i     (pool_free),
      .pool_awaiting_i (pool_awaiting),
      .pool_retired_i  (pool_retired),
      .clear_i         (clear),
      .snapshot_i      (snapshot),
      .interval_i      (interval),
      .interval_write_i(interval_write),
      .rd_index_i      (rd_index),
      .rd_data_o       (rd_data),
      .rd_mapped_o     (rd_mapped),
      .wr_index_i      (wr_index),
      .wr_mapped_o     (wr_mapped),
      .cmd_done_o      (cmd_done),
      .cmd_failed_o    (cmd_failed),
      .cycle_o         (cycle),
      .idle_o          (idle),
      .held_o          (held)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    bit [31:0] routes;
    bit [31:0] adds;
    bit [31:0] deletes;
    bit [31:0] modifies;
    bit [31:0] failed;
    bit [31:0] entry_writes;
    bit [31:0] header_writes;
    bit [31:0] latency_max;
    bit [31:0] churn_last;
    bit [31:0] churn_max;
    bit [15:0] chunks[NUM_LEVELS];
  } table_t;

  typedef struct {
    table_t    tables[NUM_TABLES];
    bit [31:0] cmd_done;
    bit [31:0] cmd_failed;
    bit [31:0] nh_writes;
    bit [31:0] group_writes;
    bit [31:0] bucket_writes;
    bit [15:0] free[NUM_LEVELS];
    bit [15:0] awaiting[NUM_LEVELS];
    bit [15:0] retired[NUM_LEVELS];
    bit [15:0] low_water[NUM_LEVELS];
  } figures_t;

  figures_t                 live;
  figures_t                 shadow;
  bit          [31:0]       running          [NUM_TABLES];
  bit          [15:0]       churn_length;
  longint unsigned          timer_start;
  longint unsigned          edges;

  // Completion sampled at the last edge, whose figures change at the next
  bit                       pending;
  hf_cpl_t                  pending_cpl;
  hf_tel_rec_t              pending_rec;
  bit          [31:0]       pending_latency;

  // cycle_o's value is learnt once after each reset and then followed
  bit          [31:0]       model_cycle;
  bit                       cycle_known;

  // Interval value that the next write puts into the register
  bit          [15:0]       interval_next;

  // Chunks that the generated completions will leave, so releases never
  // take a count below zero
  int                       planned_chunks   [NUM_TABLES][NUM_LEVELS];

  int unsigned              errors;
  int unsigned              checks;

  // Cases reached
  int unsigned              snap_on_change;
  int unsigned              clear_on_change;
  int unsigned              snap_on_clear;
  int unsigned              write_on_change;
  int unsigned              clear_on_end;
  int unsigned              write_on_end;
  int unsigned              interval_ends;
  int unsigned              stopped_changes;
  int unsigned              entry_wraps;
  int unsigned              latency_saturated;
  int unsigned              routes_negative;
  int unsigned              chunks_up;
  int unsigned              chunks_down;
  int unsigned              cycle_wraps16;
  int unsigned              reads_checked;
  bit                       page_read_seen   [PAGE_END];

  function automatic void fail(string message);
    errors++;
    $error("%t: %s", $time, message);
  endfunction

  function automatic void expect_equal(longint unsigned seen, longint unsigned expected,
                                       string what);
    checks++;
    if (seen != expected) fail($sformatf("%s is %0h, expected %0h", what, seen, expected));
  endfunction

  function automatic int unsigned pool_size(int unsigned level);
    return pool_chunks(level);
  endfunction

  function automatic void zero_counts();
    foreach (live.tables[t]) begin
      live.tables[t].adds          = 0;
      live.tables[t].deletes       = 0;
      live.tables[t].modifies      = 0;
      live.tables[t].failed        = 0;
      live.tables[t].entry_writes  = 0;
      live.tables[t].header_writes = 0;
      live.tables[t].latency_max   = 0;
      live.tables[t].churn_last    = 0;
      live.tables[t].churn_max     = 0;
      running[t]                   = 0;
    end
    live.cmd_done      = 0;
    live.cmd_failed    = 0;
    live.nh_writes     = 0;
    live.group_writes  = 0;
    live.bucket_writes = 0;
  endfunction

  function automatic void reset_model();
    zero_counts();
    foreach (live.tables[t]) begin
      live.tables[t].routes = 0;
      foreach (live.tables[t].chunks[l]) begin
        live.tables[t].chunks[l] = 0;
        planned_chunks[t][l] = 0;
      end
    end
    foreach (live.free[l]) begin
      live.free[l]      = 0;
      live.awaiting[l]  = 0;
      live.retired[l]   = 0;
      live.low_water[l] = 16'(pool_size(l));
    end
    shadow = live;
    foreach (shadow.low_water[l]) shadow.low_water[l] = 0;
    churn_length  = 0;
    interval_next = 0;
    timer_start   = 0;
    edges         = 0;
    pending       = 0;
    cycle_known   = 0;
  endfunction

  function automatic bit interval_end_at(longint unsigned edge_number);
    longint unsigned span = longint'(churn_length) * CHURN_STEP;
    if (churn_length == 0 || edge_number <= timer_start) return 0;
    return ((edge_number - timer_start) % span) == 0;
  endfunction

  function automatic void apply_completion(hf_cpl_t c, hf_tel_rec_t r, bit [31:0] latency);
    int unsigned t = r.summary.tbl;
    bit ok = c.status == ST_OK;
    bit route = c.opcode inside {OP_ADD, OP_DELETE, OP_MODIFY};
    bit known = c.opcode >= 8'h01 && c.opcode <= 8'h08;
    live.cmd_done++;
    if (!ok) live.cmd_failed++;
    if (route || !known) begin
      if (!ok) begin
        live.tables[t].failed++;
        return;
      end
      case (c.opcode)
        OP_ADD: begin
          live.tables[t].routes++;
          live.tables[t].adds++;
        end
        OP_DELETE: begin
          live.tables[t].routes--;
          live.tables[t].deletes++;
        end
        default: live.tables[t].modifies++;
      endcase
      if (churn_length != 0) running[t]++;
      else stopped_changes++;
      if (live.tables[t].entry_writes + r.entry_writes < live.tables[t].entry_writes) entry_wraps++;
      live.tables[t].entry_writes += r.entry_writes;
      live.tables[t].header_writes += r.header_writes;
      for (int l = 1; l < NUM_LEVELS; l++) begin
        if (r.summary.popped[l]) begin
          live.tables[t].chunks[l]++;
          chunks_up++;
        end
        if (r.summary.unlinked[l]) begin
          live.tables[t].chunks[l]--;
          chunks_down++;
        end
      end
      if (latency > live.tables[t].latency_max) live.tables[t].latency_max = latency;
      if (latency == 32'hffff_ffff) latency_saturated++;
      if ($signed(live.tables[t].routes) < 0) routes_negative++;
    end else if (ok) begin
      case (c.opcode)
        OP_NH_WRITE: live.nh_writes++;
        OP_GROUP_WRITE: live.group_writes++;
        OP_BUCKET_WRITE: live.bucket_writes++;
        default: ;
      endcase
    end
  endfunction

  // One rising edge, with the inputs that it samples
  function automatic void model_edge();
    figures_t prior = live;
    bit change = pending;
    edges++;

    if (clear) begin
      zero_counts();
      if (change) clear_on_change++;
    end
    if (interval_end_at(edges)) begin
      interval_ends++;
      if (clear) clear_on_end++;
      if (interval_write) write_on_end++;
      foreach (running[t]) begin
        live.tables[t].churn_last = running[t];
        if (running[t] > live.tables[t].churn_max) live.tables[t].churn_max = running[t];
        running[t] = 0;
      end
    end
    if (interval_write) begin
      timer_start  = edges;
      churn_length = interval_next;
      foreach (running[t]) running[t] = 0;
      if (change) write_on_change++;
    end
    if (pending) apply_completion(pending_cpl, pending_rec, pending_latency);

    for (int l = 1; l < NUM_LEVELS; l++) begin
      live.free[l]     = pool_free[l];
      live.awaiting[l] = pool_awaiting[l];
      live.retired[l]  = pool_retired[l];
      if (!init_done) live.low_water[l] = 16'(pool_size(l));
      else if (clear) live.low_water[l] = pool_free[l];
      else if (pool_free[l] < live.low_water[l]) live.low_water[l] = pool_free[l];
    end

    if (snapshot) begin
      shadow = prior;
      if (change) snap_on_change++;
      if (clear) snap_on_clear++;
    end

    pending = cpl_push;
    if (cpl_push) begin
      pending_cpl     = cpl;
      pending_rec     = rec;
      pending_latency = rec.stamp_over ? 32'hffff_ffff : model_cycle - rec.stamp;
    end
    if (model_cycle[15:0] == 16'hffff) cycle_wraps16++;
    model_cycle++;
  endfunction

  // ===========================================================================
  // Page map
  // ===========================================================================

  function automatic bit [31:0] page_word(figures_t f, int unsigned index, output bit mapped);
    mapped = 0;
    if (index >= PAGE_FIRST && index < BLOCK_FIRST) begin
      int unsigned t = (index - PAGE_FIRST) / 16;
      int unsigned offset = (index - PAGE_FIRST) % 16;
      mapped = 1;
      case (offset)
        0: return f.tables[t].routes;
        1: return f.tables[t].adds;
        2: return f.tables[t].deletes;
        3: return f.tables[t].modifies;
        4: return f.tables[t].failed;
        5: return f.tables[t].entry_writes;
        6: return f.tables[t].header_writes;
        7: return f.tables[t].latency_max;
        8: return f.tables[t].churn_last;
        9: return f.tables[t].churn_max;
        default: begin
          mapped = offset - 9 < NUM_LEVELS;
          return mapped ? 32'(f.tables[t].chunks[offset-9]) : 0;
        end
      endcase
    end
    if (index >= BLOCK_FIRST && index < BLOCK_FIRST + 5) begin
      mapped = 1;
      case (index - BLOCK_FIRST)
        0: return f.cmd_done;
        1: return f.cmd_failed;
        2: return f.nh_writes;
        3: return f.group_writes;
        default: return f.bucket_writes;
      endcase
    end
    if (index >= LEVEL_FIRST && index < LEVEL_FIRST + 4 * (NUM_LEVELS - 1)) begin
      int unsigned level = 1 + (index - LEVEL_FIRST) / 4;
      mapped = 1;
      case ((index - LEVEL_FIRST) % 4)
        0: return f.free[level];
        1: return f.awaiting[level];
        2: return f.retired[level];
        default: return f.low_water[level];
      endcase
    end
    return 0;
  endfunction

  // Registered outputs against the model, and the page word at rd_index
  function automatic void check_outputs();
    bit mapped;
    bit [31:0] expected;
    expect_equal(cmd_done, live.cmd_done, "cmd_done_o");
    expect_equal(cmd_failed, live.cmd_failed, "cmd_failed_o");
    if (!cycle_known) begin
      model_cycle = cycle;
      cycle_known = 1;
    end
    expect_equal(cycle, model_cycle, "cycle_o");
    for (int t = 0; t < NUM_TABLES; t++) begin
      for (int l = 0; l < NUM_LEVELS; l++) begin
        expect_equal(held[t][l], l == 0 ? 0 : live.tables[t].chunks[l],
                     $sformatf("held_o table %0d level %0d", t, l));
      end
    end
    if (pending) expect_equal(idle, 0, "idle_o with a completion between push and figures");
    else if (!cpl_push) expect_equal(idle, 1, "idle_o with no completion");
    check_read();
    if (wr_index >= PAGE_FIRST && wr_index < PAGE_END) begin
      void'(page_word(shadow, wr_index, mapped));
      expect_equal(wr_mapped, mapped, $sformatf("wr_mapped_o at word %h", wr_index));
    end
  endfunction

  function automatic void check_read();
    bit mapped;
    bit [31:0] expected;
    if (rd_index < PAGE_FIRST || rd_index >= PAGE_END) return;
    expected = page_word(shadow, rd_index, mapped);
    expect_equal(rd_mapped, mapped, $sformatf("rd_mapped_o at word %h", rd_index));
    expect_equal(rd_data, expected, $sformatf("page word %h", rd_index << 2));
    page_read_seen[rd_index] = 1;
    reads_checked++;
  endfunction

  // Every page word through rd_index within one half cycle, one time unit
  // each, which is why the clock period is 200 units
  task automatic sweep_page();
    for (int index = PAGE_FIRST; index < PAGE_END; index++) begin
      rd_index = CSR_ADDR_W'(index);
      wr_index = CSR_ADDR_W'(index);
      #1;
      check_read();
      begin
        bit mapped;
        void'(page_word(shadow, index, mapped));
        expect_equal(wr_mapped, mapped, $sformatf("wr_mapped_o at word %h", index));
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned push_pct;
  int unsigned snap_pct;
  int unsigned clear_per_mille;
  int unsigned interval_per_10k;
  int unsigned pool_pct;

  function automatic void idle_inputs();
    cpl_push       = 0;
    cpl            = '0;
    rec            = '0;
    clear          = 0;
    snapshot       = 0;
    interval_write = 0;
  endfunction

  function automatic void random_completion();
    int unsigned pick = $urandom_range(99);
    int unsigned t = $urandom_range(NUM_TABLES - 1);
    hf_status_e failures[5] = '{ST_EXISTS, ST_NOT_FOUND, ST_NO_SPACE, ST_BAD_ARG, ST_ECC_ERROR};
    cpl      = '0;
    rec      = '0;
    cpl.tag  = 16'($urandom);
    cpl.data = $urandom_range(3) == 0 ? $urandom : 0;
    rec.summary.tbl = 2'(t);
    rec.entry_writes = 16'($urandom_range(300));
    rec.header_writes = 16'($urandom_range(20));
    if (model_cycle > 0) rec.stamp = model_cycle - $urandom_range(model_cycle < 5000 ?
                                                                   model_cycle : 5000);
    rec.stamp_over = $urandom_range(199) == 0;
    if (pick < 50) begin
      // Route command with OK; table 3 deletes more than it adds
      int unsigned op = $urandom_range(t == 3 ? 5 : 2);
      cpl.opcode = op == 0 ? OP_ADD : (op == 2 ? OP_MODIFY : OP_DELETE);
      cpl.status = ST_OK;
      for (int l = 1; l < NUM_LEVELS; l++) begin
        if (cpl.opcode == OP_ADD && $urandom_range(3) == 0 &&
            planned_chunks[t][l] < pool_size(l)) begin
          rec.summary.popped[l] = 1;
          planned_chunks[t][l]++;
        end
        if (cpl.opcode == OP_DELETE && planned_chunks[t][l] > 0 && $urandom_range(2) == 0) begin
          rec.summary.unlinked[l] = 1;
          planned_chunks[t][l]--;
        end
      end
    end else if (pick < 70) begin
      // Failed route command; its summary must be ignored
      cpl.opcode = 8'($urandom_range(1, 3));
      cpl.status = failures[$urandom_range(4)];
      rec.summary.popped = NUM_LEVELS'($urandom) & ~NUM_LEVELS'(1);
      rec.summary.unlinked = NUM_LEVELS'($urandom) & ~NUM_LEVELS'(1);
    end else if (pick < 75) begin
      cpl.opcode = $urandom_range(1) ? 8'($urandom_range(9, 255)) : 8'h00;
      cpl.status = ST_BAD_OPCODE;
      rec.summary.popped = NUM_LEVELS'($urandom) & ~NUM_LEVELS'(1);
    end else if (pick < 92) begin
      cpl.opcode = 8'($urandom_range(4, 6));
      cpl.status = $urandom_range(4) == 0 ? ST_BAD_ARG : ST_OK;
    end else begin
      cpl.opcode = $urandom_range(1) ? OP_READBACK : OP_BARRIER;
      cpl.status = cpl.opcode == OP_READBACK && $urandom_range(3) == 0 ?
          ($urandom_range(1) ? ST_ECC_ERROR : ST_BAD_ARG) : ST_OK;
    end
  endfunction

  // Pools wander within their sizes
  function automatic void random_pools();
    for (int l = 1; l < NUM_LEVELS; l++) begin
      if ($urandom_range(99) < pool_pct) begin
        pool_free[l]     = POOL_COUNT_W'($urandom_range(pool_size(l)));
        pool_awaiting[l] = POOL_COUNT_W'($urandom_range(pool_size(l) - pool_free[l]));
        pool_retired[l]  = POOL_COUNT_W'($urandom_range(3));
      end
    end
  endfunction

  // Inputs for the next edge; clears and interval writes are drawn more
  // often at the edges that change figures or end an interval
  function automatic void random_inputs();
    bit busy = pending || interval_end_at(edges + 1);
    idle_inputs();
    if ($urandom_range(99) < push_pct) begin
      cpl_push = 1;
      random_completion();
    end
    snapshot = $urandom_range(99) < (pending ? 3 * snap_pct : snap_pct);
    clear = $urandom_range(999) < (busy ? 20 * clear_per_mille : clear_per_mille);
    if ($urandom_range(9999) < (busy ? 10 * interval_per_10k : interval_per_10k)) begin
      int unsigned pick = $urandom_range(9);
      interval_write = 1;
      interval_next  = pick < 2 ? 0 : (pick < 7 ? 1 : 2);
    end
    random_pools();
    rd_index = CSR_ADDR_W'($urandom_range(PAGE_FIRST, PAGE_END - 1));
    wr_index = CSR_ADDR_W'($urandom_range(PAGE_FIRST, PAGE_END - 1));
  endfunction

  // Rest of a cycle whose inputs were set after its falling edge: checks,
  // then the rising edge
  task automatic finish_cycle();
    #1;
    check_outputs();
    @(posedge clk);
    if (rst_n === 1'b1) model_edge();
    if (interval_write) interval <= interval_next;
  endtask

  task automatic step();
    @(negedge clk);
    random_inputs();
    finish_cycle();
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  // Reset with the pools empty, released with a snapshot at the first edge;
  // the page reads 0 before it and the reset values after it
  task automatic reset_block(int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    init_done = 0;
    interval  = 0;
    foreach (pool_free[l]) begin
      pool_free[l]     = '0;
      pool_awaiting[l] = '0;
      pool_retired[l]  = '0;
    end
    reset_model();
    repeat (length) @(negedge clk);
    #1;
    check_outputs();
    sweep_page();
    snapshot = 1;
    rst_n = 1'b1;
    @(posedge clk);
    model_edge();
    @(negedge clk);
    idle_inputs();
    #1;
    check_outputs();
    sweep_page();
    for (int l = 1; l < NUM_LEVELS; l++) begin
      expect_equal(shadow.low_water[l], pool_size(l), $sformatf("LOW_WATER shadow level %0d", l));
    end
    @(posedge clk);
    model_edge();
  endtask

  // Free lists fill, then INIT_DONE rises with every pool full
  task automatic initialize();
    for (int k = 0; k < 40; k++) begin
      @(negedge clk);
      idle_inputs();
      snapshot = $urandom_range(4) == 0;
      for (int l = 1; l < NUM_LEVELS; l++) begin
        pool_free[l] = POOL_COUNT_W'(pool_size(l) * k / 40);
        pool_awaiting[l] = 0;
        pool_retired[l] = 0;
      end
      rd_index = CSR_ADDR_W'($urandom_range(PAGE_FIRST, PAGE_END - 1));
      finish_cycle();
    end
    for (int k = 0; k < 6; k++) begin
      @(negedge clk);
      idle_inputs();
      for (int l = 1; l < NUM_LEVELS; l++) pool_free[l] = POOL_COUNT_W'(pool_size(l));
      if (k == 3) init_done = 1;
      finish_cycle();
    end
  endtask

  // One idle cycle with the whole page read and checked
  task automatic quiet_sweep();
    @(negedge clk);
    idle_inputs();
    #1;
    sweep_page();
    @(posedge clk);
    model_edge();
  endtask

  task automatic random_phase(int unsigned cycles);
    for (int i = 0; i < cycles; i++) begin
      step();
      if (i % 5000 == 4999) begin
        quiet_sweep();
      end
    end
  endtask

  // ENTRY_WRITES and HEADER_WRITES of table 2 wrap under back-to-back
  // completions of 0xFFFF writes each
  task automatic wrap_phase();
    int unsigned wraps_before = entry_wraps;
    for (int i = 0; i < WRAP_RUN; i++) begin
      @(negedge clk);
      idle_inputs();
      cpl_push = 1;
      cpl.opcode = OP_MODIFY;
      cpl.status = ST_OK;
      cpl.tag = 16'(i);
      rec.summary.tbl = 2'd2;
      rec.entry_writes = 16'hffff;
      rec.header_writes = 16'hffff;
      rec.stamp = model_cycle - 16'(i % 1000);
      snapshot = i % 97 == 0;
      rd_index = CSR_ADDR_W'($urandom_range(PAGE_FIRST, PAGE_END - 1));
      finish_cycle();
    end
    if (entry_wraps == wraps_before) fail("ENTRY_WRITES did not wrap in the wrap run");
  endtask

  // LATENCY_MAX saturates, holds against shorter latencies and clears
  task automatic latency_phase();
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      idle_inputs();
      cpl_push = i % 2 == 0;
      cpl.opcode = OP_MODIFY;
      cpl.status = ST_OK;
      rec.summary.tbl = 2'd1;
      rec.stamp = model_cycle - $urandom_range(50);
      rec.stamp_over = i == 10;
      clear = i == 30;
      snapshot = i % 3 == 0;
      rd_index = CSR_ADDR_W'(PAGE_FIRST + 16 + 7);
      finish_cycle();
    end
  endtask

  // Clears and interval writes at the edges that end an interval, with
  // completions landing there too
  task automatic interval_edge_phase();
    @(negedge clk);
    idle_inputs();
    interval_write = 1;
    interval_next  = 1;
    finish_cycle();
    for (int round = 0; round < 9; round++) begin
      while (!interval_end_at(edges + 1)) begin
        @(negedge clk);
        idle_inputs();
        cpl_push = $urandom_range(3) == 0 || interval_end_at(edges + 2);
        if (cpl_push) random_completion();
        snapshot = $urandom_range(9) == 0;
        rd_index = CSR_ADDR_W'($urandom_range(PAGE_FIRST, PAGE_END - 1));
        finish_cycle();
      end
      @(negedge clk);
      idle_inputs();
      clear = round % 3 != 1;
      interval_write = round % 3 != 0;
      interval_next = 16'(1 + round % 2);
      snapshot = round % 2 == 0;
      finish_cycle();
      @(negedge clk);
      idle_inputs();
      snapshot = 1;
      finish_cycle();
      quiet_sweep();
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    errors = 0;
    checks = 0;
    rst_n  = 1'b0;
    rd_index = CSR_ADDR_W'(PAGE_FIRST);
    wr_index = CSR_ADDR_W'(PAGE_FIRST);
    foreach (pool_free[l]) begin
      pool_free[l]     = '0;
      pool_awaiting[l] = '0;
      pool_retired[l]  = '0;
    end
    idle_inputs();
    init_done = 0;
    interval = 0;
    push_pct = 40;
    snap_pct = 10;
    clear_per_mille = 3;
    interval_per_10k = 6;
    pool_pct = 10;

    reset_block(4);
    initialize();
    $display("%t: initialization done", $time);

    random_phase(30_000);
    $display("%t: random traffic done, %0d interval ends", $time, interval_ends);
    interval_edge_phase();
    latency_phase();

    // The wrap run also passes cycle_o over a multiple of 2^16
    push_pct = 0;
    wrap_phase();
    $display("%t: wrap run done", $time);

    // Dense completions with snapshots and clears on most of them
    push_pct = 80;
    snap_pct = 30;
    clear_per_mille = 10;
    interval_per_10k = 20;
    random_phase(20_000);

    // Reset in mid-traffic, then a snapshot at the first edge
    push_pct = 40;
    snap_pct = 10;
    clear_per_mille = 3;
    interval_per_10k = 6;
    random_phase(500);
    reset_block(3);
    initialize();
    random_phase(12_000);
    $display("%t: reset in mid-traffic done", $time);

    @(negedge clk);
    idle_inputs();
    #1;
    sweep_page();

    $display("checks %0d, page reads %0d", checks, reads_checked);
    $display("snapshot with a change %0d, clear with a change %0d, snapshot with a clear %0d",
             snap_on_change, clear_on_change, snap_on_clear);
    $display("interval writes with a change %0d, interval ends %0d, changes while stopped %0d",
             write_on_change, interval_ends, stopped_changes);
    $display("interval ends with a clear %0d, with an interval write %0d", clear_on_end,
             write_on_end);
    $display("entry wraps %0d, saturated latencies %0d, negative routes %0d",
             entry_wraps, latency_saturated, routes_negative);
    $display("chunks up %0d down %0d, cycle_o 16-bit wraps %0d", chunks_up, chunks_down,
             cycle_wraps16);
    if (snap_on_change == 0 || clear_on_change == 0 || snap_on_clear == 0)
      fail("a snapshot or clear never met a figure change");
    if (write_on_change == 0 || interval_ends < 10 || stopped_changes == 0 || clear_on_end == 0 ||
        write_on_end == 0)
      fail("churn intervals not exercised");
    if (entry_wraps == 0 || latency_saturated == 0 || routes_negative == 0)
      fail("wrap, saturation or a negative route count not reached");
    if (chunks_up == 0 || chunks_down == 0 || cycle_wraps16 == 0)
      fail("chunk changes or the cycle count's 16-bit boundary not reached");
    for (int index = PAGE_FIRST; index < PAGE_END; index++) begin
      if (!page_read_seen[index]) fail($sformatf("page word %h never read", index << 2));
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "tb_telemetry failed");
    end
    $finish;
  end

  initial begin
    #100_000_000;
    $display("FAIL: global timeout");
    $fatal(1, "tb_telemetry timed out");
  end

endmodule
