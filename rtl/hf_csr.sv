// =============================================================================
// hf_csr.sv : AXI4-Lite registers, completions, error log, interrupt
// =============================================================================

`include "hf_assert.svh"

module hf_csr
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register port
    input  logic [CSR_ADDR_W-1:0] awaddr_i,
    input  logic                  awvalid_i,
    output logic                  awready_o,
    input  logic [CSR_DATA_W-1:0] wdata_i,
    input  logic [           3:0] wstrb_i,
    input  logic                  wvalid_i,
    output logic                  wready_o,
    output logic [           1:0] bresp_o,
    output logic                  bvalid_o,
    input  logic                  bready_i,
    input  logic [CSR_ADDR_W-1:0] araddr_i,
    input  logic                  arvalid_i,
    output logic                  arready_o,
    output logic [CSR_DATA_W-1:0] rdata_o,
    output logic [           1:0] rresp_o,
    output logic                  rvalid_o,
    input  logic                  rready_i,
    output logic                  irq_o,

    // Status from the engine
    input  logic                               init_done_i,
    input  logic        [           9:0]       cmd_level_i,
    input  logic                               win_err_i,
    input  logic                               cpl_push_i,
    input  hf_cpl_t                            cpl_i,
    output logic        [           8:0]       cpl_free_o,
    input  logic                               log_push_i,
    input  hf_err_rpt_t                        log_i,
    input  logic                               err_single_i,
    input  logic                               err_double_i,
    input  logic        [    LOST_W-1:0]       err_lost_i,
    input  logic        [NUM_LEVELS-1:0][15:0] pool_free_i,
    input  logic                               lookup_accept_i,
    input  logic                               plan_restart_i,

    // Configuration
    output hf_table_cfg_t [NUM_TABLES-1:0] table_cfg_o,
    output logic          [          15:0] scrub_rate_o,
    output hf_err_rpt_t                    err_o,

    // Telemetry
    output logic                  tel_clear_o,
    output logic                  tel_snapshot_o,
    output logic [          15:0] churn_interval_o,
    output logic                  churn_write_o,
    output logic [CSR_ADDR_W-3:0] tel_rd_index_o,
    input  logic [CSR_DATA_W-1:0] tel_rd_data_i,
    input  logic                  tel_rd_mapped_i,
    output logic [CSR_ADDR_W-3:0] tel_wr_index_o,
    input  logic                  tel_wr_mapped_i,
    input  logic [     TEL_W-1:0] cmd_done_i,
    input  logic [     TEL_W-1:0] cmd_failed_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam int unsigned INDEX_W = CSR_ADDR_W - 2;
  localparam int unsigned CPL_COUNT_W = $clog2(CPL_FIFO_DEPTH + 1);
  localparam int unsigned LOG_COUNT_W = $clog2(ERRLOG_DEPTH + 1);
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned COUNTER_LOW_W = 8;
  localparam logic [CSR_ADDR_W-1:0] CSR_PAGE_END = 12'h27c;
  localparam logic [CSR_ADDR_W-1:0] CSR_PLAN_RESTARTS = 12'h04C;

  typedef logic [INDEX_W-1:0] index_t;

  localparam index_t IDX_ID = index_t'(CSR_ID >> 2);
  localparam index_t IDX_CONFIG = index_t'(CSR_CONFIG >> 2);
  localparam index_t IDX_CTRL = index_t'(CSR_CTRL >> 2);
  localparam index_t IDX_STATUS = index_t'(CSR_STATUS >> 2);
  localparam index_t IDX_TABLE_CFG = index_t'(CSR_TABLE_CFG >> 2);
  localparam index_t IDX_INT_STATUS = index_t'(CSR_INT_STATUS >> 2);
  localparam index_t IDX_INT_ENABLE = index_t'(CSR_INT_ENABLE >> 2);
  localparam index_t IDX_FIFO_LEVEL = index_t'(CSR_FIFO_LEVEL >> 2);
  localparam index_t IDX_CPL_LO = index_t'(CSR_CPL_LO >> 2);
  localparam index_t IDX_CPL_HI = index_t'(CSR_CPL_HI >> 2);
  localparam index_t IDX_ERRLOG_LO = index_t'(CSR_ERRLOG_LO >> 2);
  localparam index_t IDX_ERRLOG_HI = index_t'(CSR_ERRLOG_HI >> 2);
  localparam index_t IDX_ERR_SINGLE = index_t'(CSR_ERR_SINGLE >> 2);
  localparam index_t IDX_ERR_DOUBLE = index_t'(CSR_ERR_DOUBLE >> 2);
  localparam index_t IDX_ERR_OVFL = index_t'(CSR_ERR_OVFL >> 2);
  localparam index_t IDX_SCRUB_RATE = index_t'(CSR_SCRUB_RATE >> 2);
  localparam index_t IDX_CMD_DONE = index_t'(CSR_CMD_DONE >> 2);
  localparam index_t IDX_CMD_FAILED = index_t'(CSR_CMD_FAILED >> 2);
  localparam index_t IDX_LOOKUPS = index_t'(CSR_LOOKUPS >> 2);
  localparam index_t IDX_PLAN_RESTARTS = index_t'(CSR_PLAN_RESTARTS >> 2);
  localparam index_t IDX_POOL_FREE = index_t'(CSR_POOL_FREE0 >> 2);
  localparam index_t IDX_POOL_LAST = index_t'(IDX_POOL_FREE + index_t'(NUM_LEVELS - 2));
  localparam index_t IDX_SNAPSHOT = index_t'(CSR_SNAPSHOT >> 2);
  localparam index_t IDX_CHURN_INTERVAL = index_t'(CSR_CHURN_INTERVAL >> 2);
  localparam index_t IDX_PAGE_FIRST = index_t'(CSR_TEL_TABLE0 >> 2);
  localparam index_t IDX_PAGE_LAST = index_t'(CSR_PAGE_END >> 2);

  // Pool registers start at level 24, pool_free_i[1]. The telemetry page
  // is mapped word by word by the telemetry unit.
  function automatic logic is_mapped(index_t index);
    if (index >= IDX_POOL_FREE && index <= IDX_POOL_LAST) begin
      return 1'b1;
    end
    if (index == IDX_SNAPSHOT || index == IDX_CHURN_INTERVAL) begin
      return 1'b1;
    end
    return index <= IDX_PLAN_RESTARTS;
  endfunction

  function automatic logic in_page(index_t index);
    return index >= IDX_PAGE_FIRST && index <= IDX_PAGE_LAST;
  endfunction

  // ===========================================================================
  // Port enable
  // ===========================================================================

  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Write channel
  // ===========================================================================

  // Address and data are held separately, and the write is performed once
  // both are in. B follows in the next cycle.
  logic                    aw_held_q;
  index_t                  aw_index_q;
  logic                    w_held_q;
  logic   [CSR_DATA_W-1:0] w_data_q;
  logic   [           3:0] w_strb_q;
  logic                    bvalid_q;
  logic   [           1:0] bresp_q;
  logic                    do_write;
  logic   [CSR_DATA_W-1:0] bit_enable;
  logic                    write_page_mapped;

  assign awready_o = open_q && !aw_held_q && !bvalid_q;
  assign wready_o = open_q && !w_held_q && !bvalid_q;
  assign do_write = aw_held_q && w_held_q;
  assign bvalid_o = bvalid_q;
  assign bresp_o = bresp_q;

  // Page writes are ignored, and answer OKAY where the page has a register
  assign tel_wr_index_o = aw_index_q;
  assign write_page_mapped = in_page(aw_index_q) && tel_wr_mapped_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q  <= 1'b0;
      aw_index_q <= '0;
      w_held_q   <= 1'b0;
      w_data_q   <= '0;
      w_strb_q   <= '0;
      bvalid_q   <= 1'b0;
      bresp_q    <= RESP_OKAY;
    end else begin
      if (awvalid_i && awready_o) begin
        aw_held_q  <= 1'b1;
        aw_index_q <= awaddr_i[CSR_ADDR_W-1:2];
      end
      if (wvalid_i && wready_o) begin
        w_held_q <= 1'b1;
        w_data_q <= wdata_i;
        w_strb_q <= wstrb_i;
      end
      if (do_write) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        bvalid_q  <= 1'b1;
        bresp_q   <= (is_mapped(aw_index_q) || write_page_mapped) ? RESP_OKAY : RESP_SLVERR;
      end else if (bvalid_q && bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < CSR_DATA_W / 8; b++) begin
      bit_enable[8*b+:8] = {8{w_strb_q[b]}};
    end
  end

  // Per-register write strobes
  logic                  write_ctrl;
  logic                  write_table_cfg;
  logic                  write_int_status;
  logic                  write_int_enable;
  logic                  write_scrub_rate;
  logic                  write_snapshot;
  logic                  write_churn;
  logic [CSR_DATA_W-1:0] write_bits;

  assign write_ctrl       = do_write && (aw_index_q == IDX_CTRL);
  assign write_table_cfg  = do_write && (aw_index_q == IDX_TABLE_CFG);
  assign write_int_status = do_write && (aw_index_q == IDX_INT_STATUS);
  assign write_int_enable = do_write && (aw_index_q == IDX_INT_ENABLE);
  assign write_scrub_rate = do_write && (aw_index_q == IDX_SCRUB_RATE);
  assign write_snapshot   = do_write && (aw_index_q == IDX_SNAPSHOT);
  assign write_churn      = do_write && (aw_index_q == IDX_CHURN_INTERVAL);
  assign write_bits       = w_data_q & bit_enable;

  logic counter_clear;
  logic counter_clear_q;
  logic snapshot_q;
  logic errlog_clear;

  assign counter_clear = write_ctrl && write_bits[0];
  assign errlog_clear  = write_ctrl && write_bits[1];

  // The counter clear and the snapshot act an edge after their write, so
  // that the write decode does not reach the many counter and shadow bits in
  // the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_clear_q <= 1'b0;
    end else begin
      counter_clear_q <= counter_clear;
    end
  end

  // A write to CHURN_INTERVAL restarts the interval timer whatever its
  // strobes, at the edge that stores the value
  assign tel_clear_o = counter_clear_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q <= 1'b0;
    end else begin
      snapshot_q <= write_snapshot && write_bits[0];
    end
  end

  assign tel_snapshot_o = snapshot_q;
  assign churn_write_o  = write_churn;

  // ===========================================================================
  // Control registers
  // ===========================================================================

  hf_table_cfg_t [NUM_TABLES-1:0] table_cfg_q;
  logic          [   NUM_IRQ-1:0] int_enable_q;
  logic          [          15:0] scrub_rate_q;
  logic          [          15:0] churn_interval_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_cfg_q <= '0;
      int_enable_q <= '0;
      scrub_rate_q <= '0;
      churn_interval_q <= '0;
    end else begin
      if (write_table_cfg) begin
        for (int unsigned t = 0; t < NUM_TABLES; t++) begin
          if (w_strb_q[t]) begin
            table_cfg_q[t].ipv6      <= w_data_q[8*t];
            table_cfg_q[t].miss_punt <= w_data_q[8*t+1];
          end
        end
      end
      if (write_int_enable && w_strb_q[0]) begin
        int_enable_q <= w_data_q[NUM_IRQ-1:0];
      end
      if (write_scrub_rate) begin
        scrub_rate_q <= (scrub_rate_q & ~bit_enable[15:0]) | write_bits[15:0];
      end
      if (write_churn) begin
        churn_interval_q <= (churn_interval_q & ~bit_enable[15:0]) | write_bits[15:0];
      end
    end
  end

  assign table_cfg_o = table_cfg_q;
  assign scrub_rate_o = scrub_rate_q;
  assign churn_interval_o = churn_interval_q;

  // ===========================================================================
  // Completion FIFO and error log
  // ===========================================================================

  logic                          cpl_read;
  logic                          cpl_pop_q;
  logic                          cpl_head_valid;
  hf_cpl_t                       cpl_head;
  logic        [CPL_COUNT_W-1:0] cpl_level;
  logic                          log_pop;
  logic                          log_drop;
  logic                          log_head_valid;
  hf_err_rpt_t                   log_head;
  logic        [LOG_COUNT_W-1:0] log_level;

  hf_cpl_fifo #(
      .DEPTH(CPL_FIFO_DEPTH),
      .LEVEL_WIDTH(CPL_COUNT_W)
  ) u_cpl_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (cpl_push_i),
      .push_cpl_i  (cpl_i),
      .pop_i       (cpl_pop_q),
      .head_valid_o(cpl_head_valid),
      .head_o      (cpl_head),
      .level_o     (cpl_level),
      .err_o       (err_o)
  );

  hf_errlog #(
      .DEPTH(ERRLOG_DEPTH),
      .LEVEL_WIDTH(LOG_COUNT_W)
  ) u_errlog (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (log_push_i),
      .rec_i       (log_i),
      .drop_o      (log_drop),
      .pop_i       (log_pop),
      .clear_i     (errlog_clear),
      .head_valid_o(log_head_valid),
      .head_o      (log_head),
      .level_o     (log_level)
  );

  // The planner reads the free count from a register of its own
  logic [8:0] cpl_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_free_q <= 9'(CPL_FIFO_DEPTH);
    end else begin
      cpl_free_q <= cpl_free_q - 9'(cpl_push_i) + 9'(cpl_pop_q);
    end
  end

  assign cpl_free_o = cpl_free_q;

  // Reserved completion bits and the log's own valid flag are not shown
  logic unused_ok;
  assign unused_ok = ^{cpl_head.rsvd, log_head.valid, log_level};

  logic cpl_empty;
  logic cpl_full;
  logic cmd_empty;
  logic cmd_full;

  assign cpl_empty = (cpl_level == '0);
  assign cpl_full  = (cpl_level == CPL_COUNT_W'(CPL_FIFO_DEPTH));
  assign cmd_empty = (cmd_level_i == '0);
  assign cmd_full  = (cmd_level_i == 10'(CMD_FIFO_DEPTH));

  // ===========================================================================
  // Counters
  // ===========================================================================

  // Single-step events are registered at the border and counted in the
  // next cycle by split counters. A clear drops the registered event of the
  // cycle before it and keeps its own.
  logic                 lookup_q;
  logic                 single_q;
  logic                 double_q;
  logic                 plan_restart_q;
  logic [COUNTER_W-1:0] err_single;
  logic [COUNTER_W-1:0] err_double;
  logic [COUNTER_W-1:0] lookups;
  logic [COUNTER_W-1:0] plan_restarts;
  logic [COUNTER_W-1:0] err_ovfl_q;
  logic                 cpl_failed;

  assign cpl_failed = cpl_push_i && (cpl_i.status != ST_OK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q       <= 1'b0;
      single_q       <= 1'b0;
      double_q       <= 1'b0;
      plan_restart_q <= 1'b0;
    end else begin
      lookup_q       <= lookup_accept_i;
      single_q       <= err_single_i;
      double_q       <= err_double_i;
      plan_restart_q <= plan_restart_i;
    end
  end

  hf_event_counter #(
      .WIDTH   (COUNTER_W),
      .LOW_W   (COUNTER_LOW_W),
      .SATURATE(1'b1)
  ) u_err_single (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(counter_clear_q),
      .inc_i  (single_q),
      .value_o(err_single)
  );

  hf_event_counter #(
      .WIDTH   (COUNTER_W),
      .LOW_W   (COUNTER_LOW_W),
      .SATURATE(1'b1)
  ) u_err_double (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(counter_clear_q),
      .inc_i  (double_q),
      .value_o(err_double)
  );

  hf_event_counter #(
      .WIDTH   (COUNTER_W),
      .LOW_W   (COUNTER_LOW_W),
      .SATURATE(1'b0)
  ) u_lookups (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(counter_clear_q),
      .inc_i  (lookup_q),
      .value_o(lookups)
  );

  hf_event_counter #(
      .WIDTH   (COUNTER_W),
      .LOW_W   (COUNTER_LOW_W),
      .SATURATE(1'b0)
  ) u_plan_restarts (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(counter_clear_q),
      .inc_i  (plan_restart_q),
      .value_o(plan_restarts)
  );

  // Reports the scrubber could not take count as lost records too. The
  // increment of a cycle is registered and added in the next one, because the
  // scrubber forms its lost count from its registers in the same cycle. The
  // increment of the clear's write cycle is counted after the clear.
  // The increment is added to the low bits only, and their carry selects the
  // high bits or their increment, which is formed from the register alone.
  localparam int unsigned OVFL_LOW_W = LOST_W + 1;
  localparam int unsigned OVFL_HIGH_W = COUNTER_W - OVFL_LOW_W;

  logic [ OVFL_LOW_W-1:0] ovfl_add_q;
  logic [   OVFL_LOW_W:0] ovfl_low;
  logic [OVFL_HIGH_W-1:0] ovfl_high;
  logic [OVFL_HIGH_W-1:0] ovfl_high_inc;
  logic                   ovfl_high_full;
  logic [  COUNTER_W-1:0] ovfl_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovfl_add_q <= '0;
    end else begin
      ovfl_add_q <= OVFL_LOW_W'(log_drop) + OVFL_LOW_W'(err_lost_i);
    end
  end

  assign ovfl_low = (OVFL_LOW_W + 1)'(err_ovfl_q[OVFL_LOW_W-1:0]) + (OVFL_LOW_W + 1)'(ovfl_add_q);
  assign ovfl_high = err_ovfl_q[COUNTER_W-1:OVFL_LOW_W];
  assign ovfl_high_inc = ovfl_high + 1'b1;
  assign ovfl_high_full = &ovfl_high;

  always_comb begin
    if (counter_clear_q) begin
      ovfl_next = COUNTER_W'(ovfl_add_q);
    end else if (!ovfl_low[OVFL_LOW_W]) begin
      ovfl_next = {ovfl_high, ovfl_low[OVFL_LOW_W-1:0]};
    end else if (ovfl_high_full) begin
      ovfl_next = '1;
    end else begin
      ovfl_next = {ovfl_high_inc, ovfl_low[OVFL_LOW_W-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_ovfl_q <= '0;
    end else begin
      err_ovfl_q <= ovfl_next;
    end
  end

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  logic [NUM_IRQ-1:0] int_sticky_q;
  logic [NUM_IRQ-1:0] int_set;
  logic [NUM_IRQ-1:0] int_clear;
  logic [NUM_IRQ-1:0] int_status;
  logic               init_done_q;
  logic               irq_q;

  // Only the W1C causes are held here. A set wins over a clear in the same cycle.
  always_comb begin
    int_set                   = '0;
    int_set[IRQ_CMD_ERROR]    = cpl_failed;
    int_set[IRQ_INIT_DONE]    = init_done_i && !init_done_q;
    int_set[IRQ_WIN_ERROR]    = win_err_i;

    int_clear                 = '0;
    int_clear[IRQ_CMD_ERROR]  = write_int_status && write_bits[IRQ_CMD_ERROR];
    int_clear[IRQ_INIT_DONE]  = write_int_status && write_bits[IRQ_INIT_DONE];
    int_clear[IRQ_WIN_ERROR]  = write_int_status && write_bits[IRQ_WIN_ERROR];

    int_status                = int_sticky_q;
    int_status[IRQ_CPL_AVAIL] = !cpl_empty;
    int_status[IRQ_ERRLOG]    = log_head_valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_sticky_q <= '0;
      init_done_q  <= 1'b0;
      irq_q        <= 1'b0;
    end else begin
      int_sticky_q <= (int_sticky_q & ~int_clear) | int_set;
      init_done_q  <= init_done_i;
      irq_q        <= |(int_status & int_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Read channel
  // ===========================================================================

  logic                    rvalid_q;
  logic   [CSR_DATA_W-1:0] rdata_q;
  logic   [           1:0] rresp_q;
  logic                    ar_fire;
  index_t                  rd_index;
  logic   [CSR_DATA_W-1:0] rd_value;
  logic                    read_page_mapped;

  assign arready_o = open_q && !rvalid_q;
  assign ar_fire = arvalid_i && arready_o;
  assign rd_index = araddr_i[CSR_ADDR_W-1:2];
  assign tel_rd_index_o = rd_index;
  assign read_page_mapped = in_page(rd_index) && tel_rd_mapped_i;

  assign cpl_read = ar_fire && (rd_index == IDX_CPL_HI) && cpl_head_valid;
  assign log_pop = ar_fire && (rd_index == IDX_ERRLOG_HI) && log_head_valid;

  // The completion pop is registered, so the read address reaches no
  // counter of the FIFO. It lands before the next read is accepted, because
  // a read is taken only once its response has left.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_pop_q <= 1'b0;
    end else begin
      cpl_pop_q <= cpl_read;
    end
  end

  always_comb begin
    rd_value = '0;
    case (rd_index)
      IDX_ID: rd_value = HF_ID_VALUE;
      IDX_CONFIG: begin
        rd_value[1:0] = CFG;
        rd_value[7:4] = 4'(NUM_LEVELS);
      end
      IDX_STATUS: begin
        rd_value[0] = init_done_i;
        rd_value[1] = cmd_full;
        rd_value[2] = cmd_empty;
        rd_value[3] = cpl_empty;
        rd_value[4] = cpl_full;
        rd_value[5] = !log_head_valid;
      end
      IDX_TABLE_CFG: begin
        for (int unsigned t = 0; t < NUM_TABLES; t++) begin
          rd_value[8*t]   = table_cfg_q[t].ipv6;
          rd_value[8*t+1] = table_cfg_q[t].miss_punt;
        end
      end
      IDX_INT_STATUS: rd_value[NUM_IRQ-1:0] = int_status;
      IDX_INT_ENABLE: rd_value[NUM_IRQ-1:0] = int_enable_q;
      IDX_FIFO_LEVEL: begin
        rd_value[9:0]   = cmd_level_i;
        rd_value[24:16] = 9'(cpl_level);
      end
      IDX_CPL_LO: begin
        if (cpl_head_valid) begin
          rd_value[31]    = 1'b1;
          rd_value[27:24] = cpl_head.status;
          rd_value[23:16] = cpl_head.opcode;
          rd_value[15:0]  = cpl_head.tag;
        end
      end
      IDX_CPL_HI: begin
        if (cpl_head_valid) begin
          rd_value = cpl_head.data;
        end
      end
      IDX_ERRLOG_LO: begin
        if (log_head_valid) begin
          rd_value[31]    = 1'b1;
          rd_value[27]    = log_head.double;
          rd_value[26:25] = log_head.source;
          rd_value[24:19] = log_head.array;
          rd_value[18:16] = log_head.bank;
          rd_value[15:0]  = log_head.row;
        end
      end
      IDX_ERRLOG_HI: begin
        if (log_head_valid) begin
          rd_value[SYND_W-1:0] = log_head.syndrome;
        end
      end
      IDX_ERR_SINGLE: rd_value = err_single;
      IDX_ERR_DOUBLE: rd_value = err_double;
      IDX_ERR_OVFL:   rd_value = err_ovfl_q;
      IDX_SCRUB_RATE: rd_value[15:0] = scrub_rate_q;
      IDX_CMD_DONE:   rd_value = cmd_done_i;
      IDX_CMD_FAILED: rd_value = cmd_failed_i;
      IDX_LOOKUPS:    rd_value = lookups;
      IDX_PLAN_RESTARTS: rd_value = plan_restarts;
      IDX_CHURN_INTERVAL: rd_value[15:0] = churn_interval_q;
      default: begin
        if (read_page_mapped) begin
          rd_value = tel_rd_data_i;
        end
        for (int unsigned l = 1; l < NUM_LEVELS; l++) begin
          if (rd_index == IDX_POOL_FREE + index_t'(l - 1)) begin
            rd_value[15:0] = pool_free_i[l];
          end
        end
      end
    endcase
  end

  // A read is taken only while no response is held
  logic rvalid_d;
  assign rvalid_d = ar_fire || (rvalid_q && !rready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
      rresp_q  <= RESP_OKAY;
    end else begin
      rvalid_q <= rvalid_d;
      if (ar_fire) begin
        rdata_q <= rd_value;
        rresp_q <= (is_mapped(rd_index) || read_page_mapped) ? RESP_OKAY : RESP_SLVERR;
      end
    end
  end

  assign rvalid_o = rvalid_q;
  assign rdata_o  = rdata_q;
  assign rresp_o  = rresp_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_pool_regs_fit, NUM_LEVELS >= 2 && NUM_LEVELS <= 7)
  `HF_ASSERT_STATIC(a_pool_below_snapshot, IDX_POOL_LAST < IDX_SNAPSHOT)

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // Manager side
  `HF_ASSERT(a_aw_hold, awvalid_i && !awready_o |=> awvalid_i && $stable(awaddr_i))
  `HF_ASSERT(a_w_hold, wvalid_i && !wready_o |=> wvalid_i && $stable({wdata_i, wstrb_i}))
  `HF_ASSERT(a_ar_hold, arvalid_i && !arready_o |=> arvalid_i && $stable(araddr_i))

  // Subordinate side
  `HF_ASSERT(a_b_hold, bvalid_o && !bready_i |=> bvalid_o && $stable(bresp_o))
  `HF_ASSERT(a_r_hold, rvalid_o && !rready_i |=> rvalid_o && $stable({rdata_o, rresp_o}))
  `HF_ASSERT(a_ar_one, ar_fire |-> !rvalid_q)
  `HF_ASSERT(a_one_write, bvalid_o |-> !aw_held_q && !w_held_q)
  `HF_ASSERT(a_unmapped_zero, rvalid_o && rresp_o == RESP_SLVERR |-> rdata_o == '0)
  `HF_ASSERT(a_cpl_room, cpl_push_i |-> !cpl_full)
  `HF_ASSERT(a_cpl_pop_valid, cpl_pop_q |-> cpl_head_valid)
  `HF_ASSERT(a_cpl_pop_settled, cpl_pop_q |-> !ar_fire)
  `HF_ASSERT(a_cpl_free, cpl_free_q == 9'(CPL_FIFO_DEPTH) - 9'(cpl_level))
  `HF_ASSERT(a_page_write_ignored, do_write && in_page(aw_index_q) |=> $stable
                                   ({table_cfg_q, int_enable_q, scrub_rate_q, churn_interval_q}))

  `HF_ASSERT_KNOWN(a_awready_known, awready_o)
  `HF_ASSERT_KNOWN(a_wready_known, wready_o)
  `HF_ASSERT_KNOWN(a_bvalid_known, bvalid_o)
  `HF_ASSERT_KNOWN(a_arready_known, arready_o)
  `HF_ASSERT_KNOWN(a_rvalid_known, rvalid_o)
  `HF_ASSERT_KNOWN(a_rdata_known, rvalid_o ? rdata_o : '0)
  `HF_ASSERT_KNOWN(a_irq_known, irq_o)
  `HF_ASSERT_KNOWN(a_cfg_known, table_cfg_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
