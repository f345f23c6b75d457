// =============================================================================
// tb_csr.sv : register interface unit testbench
// =============================================================================

module tb_csr;
  import hf_pkg::*;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int unsigned TIMEOUT = 5000;
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned CPL_DEPTH = 256;

  // Register offsets as software sees them
  localparam int unsigned A_ID = 'h000;
  localparam int unsigned A_CONFIG = 'h004;
  localparam int unsigned A_CTRL = 'h008;
  localparam int unsigned A_STATUS = 'h00c;
  localparam int unsigned A_TABLE_CFG = 'h010;
  localparam int unsigned A_INT_STATUS = 'h014;
  localparam int unsigned A_INT_ENABLE = 'h018;
  localparam int unsigned A_FIFO_LEVEL = 'h01c;
  localparam int unsigned A_CPL_LO = 'h020;
  localparam int unsigned A_CPL_HI = 'h024;
  localparam int unsigned A_ERRLOG_LO = 'h028;
  localparam int unsigned A_ERRLOG_HI = 'h02c;
  localparam int unsigned A_ERR_SINGLE = 'h030;
  localparam int unsigned A_ERR_DOUBLE = 'h034;
  localparam int unsigned A_ERR_OVFL = 'h038;
  localparam int unsigned A_SCRUB_RATE = 'h03c;
  localparam int unsigned A_CMD_DONE = 'h040;
  localparam int unsigned A_CMD_FAILED = 'h044;
  localparam int unsigned A_LOOKUPS = 'h048;
  localparam int unsigned A_PLAN_RESTARTS = 'h04c;
  localparam int unsigned A_POOL_FREE = 'h050;
  localparam int unsigned A_SNAPSHOT = 'h068;
  localparam int unsigned A_CHURN_INTERVAL = 'h06c;
  localparam int unsigned A_PAGE = 'h100;
  localparam int unsigned A_PAGE_END = 'h280;
  localparam int unsigned A_TEL_BLOCK = 'h200;
  localparam int unsigned A_TEL_LEVEL = 'h220;

  // Split counters in the register block, as their parts are named
  localparam int unsigned COUNT_LOW_W = 8;

  // Forces a split counter to a value for one step of the simulation
`define FORCE_COUNT(path, value, saturate) \
  force path.low_q = value[COUNT_LOW_W-1:0]; \
  force path.high_q = value[31:COUNT_LOW_W]; \
  force path.low_ones_q = &value[COUNT_LOW_W-1:0]; \
  force path.high_ones_q = &value[31:COUNT_LOW_W]; \
  force path.full_q = saturate && (&value); \
  #1; \
  release path.low_q; \
  release path.high_q; \
  release path.low_ones_q; \
  release path.high_ones_q; \
  release path.full_q;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                                 clk;
  logic                                 rst_n;

  logic          [CSR_ADDR_W-1:0]       awaddr;
  logic                                 awvalid;
  logic                                 awready;
  logic          [CSR_DATA_W-1:0]       wdata;
  logic          [           3:0]       wstrb;
  logic                                 wvalid;
  logic                                 wready;
  logic          [           1:0]       bresp;
  logic                                 bvalid;
  logic                                 bready;
  logic          [CSR_ADDR_W-1:0]       araddr;
  logic                                 arvalid;
  logic                                 arready;
  logic          [CSR_DATA_W-1:0]       rdata;
  logic          [           1:0]       rresp;
  logic                                 rvalid;
  logic                                 rready;
  logic                                 irq;
  logic                                 init_done;
  logic          [           9:0]       cmd_level;
  logic                                 win_err;
  logic                                 cpl_push;
  hf_cpl_t                              cpl;
  logic          [           8:0]       cpl_free;
  logic                                 log_push;
  hf_err_rpt_t                          log_rec;
  logic                                 err_single;
  logic                                 err_double;
  logic        [LOST_W-1:0]             err_lost;
  logic          [NUM_LEVELS-1:0][15:0] pool_free;
  logic                                 lookup_accept;
  logic                                 plan_restart;
  hf_table_cfg_t [NUM_TABLES-1:0]       table_cfg;
  logic          [          15:0]       scrub_rate;
  hf_err_rpt_t                          err;
  logic                                 tel_clear;
  logic                                 tel_snapshot;
  logic          [          15:0]       churn_interval;
  logic                                 churn_write;
  logic          [CSR_ADDR_W-3:0]       tel_rd_index;
  logic          [CSR_DATA_W-1:0]       tel_rd_data;
  logic                                 tel_rd_mapped;
  logic          [CSR_ADDR_W-3:0]       tel_wr_index;
  logic                                 tel_wr_mapped;
  logic          [     TEL_W-1:0]       cmd_done;
  logic          [     TEL_W-1:0]       cmd_failed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hf_csr dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .awaddr_i       (awaddr),
      .awvalid_i      (awvalid),
      .awready_o      (awready),
      .wdata_i        (wdata),
      .wstrb_i        (wstrb),
      .wvalid_i       (wvalid),
      .wready_o       (wready),
      .bresp_o        (bresp),
      .bvalid_o       (bvalid),
      .bready_i       (bready),
      .araddr_i       (araddr),
      .arvalid_i      (arvalid),
      .arready_o      (arready),
      .rdata_o        (rdata),
      .rresp_o        (rresp),
      .rvalid_o       (rvalid),
      .rready_i       (rready),
      .irq_o          (irq),
      .init_done_i    (init_done),
      .cmd_level_i    (cmd_level),
      .win_err_i      (win_err),
      .cpl_push_i     (cpl_push),
      .cpl_i          (cpl),
      .cpl_free_o     (cpl_free),
      .log_push_i     (log_push),
      .log_i          (log_rec),
      .err_single_i   (err_single),
      .err_double_i   (err_double),
      .err_lost_i     (err_lost),
      .pool_free_i    (pool_free),
      .lookup_accept_i(lookup_accept),
      .plan_restart_i (plan_restart),
      .table_cfg_o    (table_cfg),
      .scrub_rate_o   (scrub_rate),
      .err_o          (err),
      .tel_clear_o      (tel_clear),
      .tel_snapshot_o   (tel_snapshot),
      .churn_interval_o (churn_interval),
      .churn_write_o    (churn_write),
      .tel_rd_index_o   (tel_rd_index),
      .tel_rd_data_i    (tel_rd_data),
      .tel_rd_mapped_i  (tel_rd_mapped),
      .tel_wr_index_o   (tel_wr_index),
      .tel_wr_mapped_i  (tel_wr_mapped),
      .cmd_done_i       (cmd_done),
      .cmd_failed_i     (cmd_failed)
  );

  // ===========================================================================
  // Telemetry page stand-in
  // ===========================================================================

  // Words of the page as the Telemetry section lists them: a table window of
  // ten counts and one CHUNKS word per pooled level, the block-wide words and
  // four words per pooled level
  function automatic bit page_mapped(int unsigned addr);
    int unsigned offset;
    int unsigned word;
    offset = addr & 'hffc;
    if (offset >= A_PAGE && offset < A_TEL_BLOCK) begin
      word = (offset - A_PAGE) % 'h40;
      return word <= 'h24 || (word - 'h28) / 4 + 1 < NUM_LEVELS;
    end
    if (offset >= A_TEL_BLOCK && offset <= A_TEL_BLOCK + 'h10) return 1'b1;
    return offset >= A_TEL_LEVEL && offset < A_TEL_LEVEL + 'h10 * (NUM_LEVELS - 1);
  endfunction

  // Each word shows its own address, so that a wrong word is seen
  function automatic logic [31:0] page_value(int unsigned addr);
    return 32'h5a00_0000 ^ (32'(addr & 'hffc) * 32'h9e37_79b1);
  endfunction

  assign tel_rd_data   = page_value(32'(tel_rd_index) << 2);
  assign tel_rd_mapped = page_mapped(32'(tel_rd_index) << 2);
  assign tel_wr_mapped = page_mapped(32'(tel_wr_index) << 2);

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Everything seen at one clock edge
  typedef struct {
    bit                          aw_fire;
    logic [CSR_ADDR_W-1:0]       awaddr;
    bit                          w_fire;
    logic [31:0]                 wdata;
    logic [3:0]                  wstrb;
    bit                          ar_fire;
    logic [CSR_ADDR_W-1:0]       araddr;
    bit                          bvalid;
    bit                          init_done;
    logic [9:0]                  cmd_level;
    bit                          win_err;
    bit                          cpl_push;
    hf_cpl_t                     cpl;
    bit                          log_push;
    hf_err_rpt_t                 log_rec;
    bit                          err_single;
    bit                          err_double;
    int unsigned                 err_lost;
    logic [NUM_LEVELS-1:0][15:0] pool_free;
    bit                          lookup_accept;
    bit                          plan_restart;
    logic [31:0]                 cmd_done;
    logic [31:0]                 cmd_failed;
    bit                          tel_clear;
    bit                          tel_snapshot;
    bit                          churn_write;
  } edge_t;

  typedef struct {
    logic [31:0] data;
    logic [1:0]  resp;
    int unsigned addr;
  } read_t;

  typedef struct {
    logic [CSR_ADDR_W-1:0] addr;
    logic [31:0]           data;
    logic [3:0]            strb;
  } write_t;

  // Register state
  bit          [           1:0] m_table           [NUM_TABLES];
  logic        [           4:0] m_enable;
  logic        [           4:0] m_sticky;
  logic        [          15:0] m_scrub;
  logic        [          31:0] m_single;
  logic        [          31:0] m_double;
  logic        [          31:0] m_ovfl;
  int unsigned                  m_ovfl_pend;
  logic        [          15:0] m_churn;
  logic        [          31:0] m_lookups;
  bit                           m_lookup_pend;
  bit                           m_single_pend;
  bit                           m_double_pend;
  int unsigned                  snapshots_seen;
  int unsigned                  churn_writes_seen;
  int unsigned                  page_holes_seen;
  logic        [          31:0] m_restarts;
  bit                           m_restart_pend;
  hf_cpl_t                      m_cpl             [         $];
  bit                           m_cpl_pop_pend;
  hf_err_rpt_t                  m_log             [         $];
  bit                           m_init_last;

  // Channel bookkeeping
  logic        [CSR_ADDR_W-1:0] aw_pending        [         $];
  logic        [          31:0] w_data_pending    [         $];
  logic        [           3:0] w_strb_pending    [         $];
  read_t                        r_expected        [         $];
  logic        [           1:0] b_expected        [         $];

  edge_t                        previous;
  int unsigned                  edges_since_reset;
  int unsigned                  errors;
  int unsigned                  reads_checked;
  int unsigned                  writes_checked;
  logic        [           4:0] irq_causes_seen;
  hf_err_rpt_t                  err_seen          [         $];

  function automatic void fail(string message);
    errors++;
    $error("%t: %s", $time, message);
  endfunction

  function automatic bit is_mapped(int unsigned addr);
    int unsigned offset;
    offset = addr & 'hffc;
    if (offset <= A_PLAN_RESTARTS) return 1'b1;
    if (offset == A_SNAPSHOT || offset == A_CHURN_INTERVAL) return 1'b1;
    if (offset >= A_PAGE && offset < A_PAGE_END) return page_mapped(offset);
    return offset >= A_POOL_FREE && offset < A_POOL_FREE + 4 * (NUM_LEVELS - 1);
  endfunction

  function automatic void reset_model();
    clear_delay    = 1'b0;
    snapshot_delay = 1'b0;
    foreach (m_table[t]) m_table[t] = '0;
    m_enable    = '0;
    m_sticky    = '0;
    m_scrub     = '0;
    m_single    = '0;
    m_double    = '0;
    m_ovfl      = '0;
    m_ovfl_pend = 0;
    m_churn     = '0;
    m_lookups   = '0;
    m_lookup_pend = 1'b0;
    m_single_pend = 1'b0;
    m_double_pend = 1'b0;
    m_restarts  = '0;
    m_restart_pend = 1'b0;
    m_init_last = 1'b0;
    m_cpl.delete();
    m_cpl_pop_pend = 1'b0;
    m_log.delete();
    aw_pending.delete();
    w_data_pending.delete();
    w_strb_pending.delete();
    r_expected.delete();
    b_expected.delete();
    edges_since_reset = 0;
  endfunction

  function automatic logic [4:0] model_int_status();
    logic [4:0] status;
    status    = m_sticky & 5'b11100;
    status[0] = (m_cpl.size() != 0);
    status[1] = (m_log.size() != 0);
    return status;
  endfunction

  function automatic read_t model_read(int unsigned addr, edge_t inputs);
    read_t result;
    int unsigned offset;
    offset      = addr & 'hffc;
    result.data = '0;
    result.resp = is_mapped(addr) ? OKAY : SLVERR;
    result.addr = addr;
    case (offset)
      A_ID:         result.data = 32'h4846_0100;
      A_CONFIG:     result.data = {24'h0, 4'(NUM_LEVELS), 2'b00, 2'(CFG)};
      A_CTRL:       result.data = '0;
      A_STATUS: begin
        result.data[0] = inputs.init_done;
        result.data[1] = (inputs.cmd_level == 10'd512);
        result.data[2] = (inputs.cmd_level == 10'd0);
        result.data[3] = (m_cpl.size() == 0);
        result.data[4] = (m_cpl.size() == CPL_DEPTH);
        result.data[5] = (m_log.size() == 0);
      end
      A_TABLE_CFG: begin
        foreach (m_table[t]) result.data[8*t+:2] = m_table[t];
      end
      A_INT_STATUS: result.data[4:0] = model_int_status();
      A_INT_ENABLE: result.data[4:0] = m_enable;
      A_FIFO_LEVEL: begin
        result.data[9:0]   = inputs.cmd_level;
        result.data[24:16] = 9'(m_cpl.size());
      end
      A_CPL_LO: begin
        if (m_cpl.size() != 0) begin
          result.data = {1'b1, 3'b0, 4'(m_cpl[0].status), m_cpl[0].opcode, m_cpl[0].tag};
        end
      end
      A_CPL_HI: begin
        if (m_cpl.size() != 0) result.data = m_cpl[0].data;
      end
      A_ERRLOG_LO: begin
        if (m_log.size() != 0) begin
          result.data = {
            1'b1,
            3'b0,
            m_log[0].double,
            2'(m_log[0].source),
            6'(m_log[0].array),
            m_log[0].bank,
            m_log[0].row
          };
        end
      end
      A_ERRLOG_HI: begin
        if (m_log.size() != 0) result.data[7:0] = m_log[0].syndrome;
      end
      A_ERR_SINGLE: result.data = m_single;
      A_ERR_DOUBLE: result.data = m_double;
      A_ERR_OVFL:   result.data = m_ovfl;
      A_SCRUB_RATE: result.data[15:0] = m_scrub;
      A_CMD_DONE:   result.data = inputs.cmd_done;
      A_CMD_FAILED: result.data = inputs.cmd_failed;
      A_LOOKUPS:    result.data = m_lookups;
      A_PLAN_RESTARTS: result.data = m_restarts;
      A_SNAPSHOT:   result.data = '0;
      A_CHURN_INTERVAL: result.data[15:0] = m_churn;
      default: begin
        if (offset >= A_PAGE) begin
          if (result.resp == OKAY) result.data = page_value(offset);
        end else if (result.resp == OKAY) begin
          result.data[15:0] = inputs.pool_free[(offset-A_POOL_FREE)/4+1];
        end
      end
    endcase
    return result;
  endfunction

  function automatic logic [31:0] saturating(logic [31:0] value, bit inc);
    return (value == '1) ? value : value + 32'(inc);
  endfunction

  // A clear or snapshot written at one edge, acting at the next
  bit clear_delay = 1'b0;
  bit snapshot_delay = 1'b0;

  // Applies the events of one edge to the model
  function automatic void apply_edge(edge_t ev, bit write_done);
    bit log_full;
    bit clear_act;
    bit snapshot_act;
    bit counter_clear;
    bit log_clear;
    bit snapshot;
    bit churn_write;
    log_full      = (m_log.size() == LOG_DEPTH);
    snapshot      = 1'b0;
    churn_write   = 1'b0;
    counter_clear = 1'b0;
    log_clear     = 1'b0;

    // A completion read pops the FIFO in the cycle after it is accepted
    if (m_cpl_pop_pend) begin
      void'(m_cpl.pop_front());
      m_cpl_pop_pend = 1'b0;
    end

    if (ev.ar_fire) begin
      r_expected.push_back(model_read(ev.araddr, ev));
    end

    if (write_done) begin
      write_t access;
      int unsigned offset;
      if (aw_pending.size() == 0 || w_data_pending.size() == 0) begin
        fail("write response before both address and data");
      end else begin
        access.addr = aw_pending.pop_front();
        access.data = w_data_pending.pop_front();
        access.strb = w_strb_pending.pop_front();
        offset      = access.addr & 'hffc;
        b_expected.push_back(is_mapped(access.addr) ? OKAY : SLVERR);
        case (offset)
          A_CTRL: begin
            if (access.strb[0]) begin
              counter_clear = access.data[0];
              log_clear     = access.data[1];
            end
          end
          A_TABLE_CFG: begin
            foreach (m_table[t]) begin
              if (access.strb[t]) m_table[t] = access.data[8*t+:2];
            end
          end
          A_INT_STATUS: begin
            if (access.strb[0]) m_sticky &= ~(access.data[4:0] & 5'b11100);
          end
          A_INT_ENABLE: begin
            if (access.strb[0]) m_enable = access.data[4:0];
          end
          A_SCRUB_RATE: begin
            if (access.strb[0]) m_scrub[7:0] = access.data[7:0];
            if (access.strb[1]) m_scrub[15:8] = access.data[15:8];
          end
          A_SNAPSHOT: snapshot = access.strb[0] && access.data[0];
          A_CHURN_INTERVAL: begin
            churn_write = 1'b1;
            if (access.strb[0]) m_churn[7:0] = access.data[7:0];
            if (access.strb[1]) m_churn[15:8] = access.data[15:8];
          end
          default: ;
        endcase
      end
    end

    // A clear and a snapshot act at the edge after their write, and an
    // interval write at the edge of the write
    clear_act       = clear_delay;
    snapshot_act    = snapshot_delay;
    clear_delay     = counter_clear;
    snapshot_delay  = snapshot;
    if (ev.tel_clear !== clear_act) begin
      fail($sformatf("tel_clear %0b, expected %0b", ev.tel_clear, clear_act));
    end
    if (ev.tel_snapshot !== snapshot_act) begin
      fail($sformatf("tel_snapshot %0b, expected %0b", ev.tel_snapshot, snapshot_act));
    end
    if (ev.churn_write !== churn_write) begin
      fail($sformatf("churn_write %0b, expected %0b", ev.churn_write, churn_write));
    end
    snapshots_seen += 32'(snapshot_act);
    churn_writes_seen += 32'(churn_write);

    // The counters clear first, and the events they register one edge late
    // are counted after the clear
    if (clear_act) begin
      m_single  = '0;
      m_double  = '0;
      m_ovfl    = '0;
      m_lookups = '0;
      m_restarts = '0;
    end

    // Lost records reach ERR_OVFL one edge after they are lost
    for (int unsigned count = 0; count < m_ovfl_pend; count++) begin
      m_ovfl = saturating(m_ovfl, 1'b1);
    end
    m_ovfl_pend = 0;

    // Restarts, lookups and single and double errors likewise
    m_restarts += 32'(m_restart_pend);
    m_lookups += 32'(m_lookup_pend);
    m_single = saturating(m_single, m_single_pend);
    m_double = saturating(m_double, m_double_pend);
    m_restart_pend = 1'b0;
    m_lookup_pend  = 1'b0;
    m_single_pend  = 1'b0;
    m_double_pend  = 1'b0;
    if (log_clear) begin
      m_log.delete();
    end

    // Reads that pop
    if (ev.ar_fire && (ev.araddr & 'hffc) == A_CPL_HI && m_cpl.size() != 0) begin
      m_cpl_pop_pend = 1'b1;
    end
    if (ev.ar_fire && (ev.araddr & 'hffc) == A_ERRLOG_HI && m_log.size() != 0 && !log_clear) begin
      void'(m_log.pop_front());
    end

    // Engine events
    if (ev.cpl_push) begin
      m_cpl.push_back(ev.cpl);
      if (ev.cpl.status != ST_OK) begin
        m_sticky[2] = 1'b1;
      end
    end
    if (ev.log_push) begin
      if (log_clear || !log_full) begin
        m_log.push_back(ev.log_rec);
      end else begin
        m_ovfl_pend++;
      end
    end
    m_single_pend = ev.err_single;
    m_double_pend = ev.err_double;
    m_ovfl_pend += ev.err_lost;
    m_lookup_pend = ev.lookup_accept;
    m_restart_pend = ev.plan_restart;
    if (ev.win_err) m_sticky[4] = 1'b1;
    if (ev.init_done && !m_init_last) m_sticky[3] = 1'b1;
    m_init_last = ev.init_done;
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================

  // Events are applied one edge late, once B shows whether a write was
  // performed at that edge. The model then holds the state of the cycle
  // before the previous edge, which is what irq_o shows now.
  always @(posedge clk) begin
    edge_t current;
    current.aw_fire       = awvalid && awready;
    current.awaddr        = awaddr;
    current.w_fire        = wvalid && wready;
    current.wdata         = wdata;
    current.wstrb         = wstrb;
    current.ar_fire       = arvalid && arready;
    current.araddr        = araddr;
    current.bvalid        = bvalid;
    current.init_done     = init_done;
    current.cmd_level     = cmd_level;
    current.win_err       = win_err;
    current.cpl_push      = cpl_push;
    current.cpl           = cpl;
    current.log_push      = log_push;
    current.log_rec       = log_rec;
    current.err_single    = err_single;
    current.err_double    = err_double;
    current.err_lost      = err_lost;
    current.pool_free     = pool_free;
    current.lookup_accept = lookup_accept;
    current.plan_restart  = plan_restart;
    current.cmd_done      = cmd_done;
    current.cmd_failed    = cmd_failed;
    current.tel_clear     = tel_clear;
    current.tel_snapshot  = tel_snapshot;
    current.churn_write   = churn_write;

    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid || irq) begin
        fail("port active in reset");
      end
      reset_model();
    end else begin
      if (edges_since_reset > 0) begin
        logic expected_irq;
        expected_irq = |(model_int_status() & m_enable);
        if (irq !== expected_irq) begin
          fail($sformatf(
               "irq %0b, expected %0b (status %b enable %b)",
               irq,
               expected_irq,
               model_int_status(),
               m_enable
               ));
        end

        if (previous.aw_fire) aw_pending.push_back(previous.awaddr);
        if (previous.w_fire) begin
          w_data_pending.push_back(previous.wdata);
          w_strb_pending.push_back(previous.wstrb);
        end
        apply_edge(previous, current.bvalid && !previous.bvalid);

        // Outputs of the register state after that edge
        foreach (m_table[t]) begin
          if ({table_cfg[t].ipv6, table_cfg[t].miss_punt} !== {m_table[t][0], m_table[t][1]}) begin
            fail($sformatf("table %0d configuration output", t));
          end
        end
        if (scrub_rate !== m_scrub) fail("scrub rate output");
        if (churn_interval !== m_churn) fail("churn interval output");
        if (cpl_free !== 9'(CPL_DEPTH - m_cpl.size())) begin
          fail($sformatf("cpl_free %0d, expected %0d", cpl_free, CPL_DEPTH - m_cpl.size()));
        end
      end

      if (irq) irq_causes_seen |= model_int_status() & m_enable;

      if (rvalid && rready) begin
        if (r_expected.size() == 0) begin
          fail("read data without a request");
        end else begin
          read_t expected;
          expected = r_expected.pop_front();
          if (rdata !== expected.data || rresp !== expected.resp) begin
            fail($sformatf(
                 "read %h: %h resp %0d, expected %h resp %0d",
                 expected.addr,
                 rdata,
                 rresp,
                 expected.data,
                 expected.resp
                 ));
          end
          reads_checked++;
        end
      end

      if (bvalid && bready) begin
        if (b_expected.size() == 0) begin
          fail("write response without a write");
        end else begin
          logic [1:0] expected;
          expected = b_expected.pop_front();
          if (bresp !== expected) fail($sformatf("bresp %0d, expected %0d", bresp, expected));
          writes_checked++;
        end
      end

      if (err.valid) err_seen.push_back(err);
      edges_since_reset++;
    end
    previous = current;
  end

  // ===========================================================================
  // Register port driver
  // ===========================================================================

  int unsigned bready_pct;
  int unsigned rready_pct;

  initial begin
    bready = 1'b0;
    rready = 1'b0;
    forever begin
      @(negedge clk);
      bready = ($urandom_range(99) < bready_pct);
      rready = ($urandom_range(99) < rready_pct);
    end
  end

  // Order 0: address first, 1: data first, 2: together
  task automatic csr_write(int unsigned addr, logic [31:0] data, logic [3:0] strb = 4'hf,
                           int order = -1, output logic [1:0] resp);
    int unsigned delay;
    if (order < 0) order = $urandom_range(2);
    delay = (order == 2) ? 0 : $urandom_range(1, 4);
    fork
      begin
        if (order == 1) repeat (delay) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = CSR_ADDR_W'(addr | $urandom_range(3));
        do @(posedge clk); while (!awready);
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = CSR_ADDR_W'($urandom);
      end
      begin
        if (order == 0) repeat (delay) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        do @(posedge clk); while (!wready);
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = $urandom;
      end
    join
    do @(posedge clk); while (!(bvalid && bready));
    resp = bresp;
    @(negedge clk);
  endtask

  task automatic csr_read(int unsigned addr, output logic [31:0] data, output logic [1:0] resp);
    arvalid = 1'b1;
    araddr  = CSR_ADDR_W'(addr | $urandom_range(3));
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    do @(posedge clk); while (!(rvalid && rready));
    data = rdata;
    resp = rresp;
    @(negedge clk);
  endtask

  task automatic write_ok(int unsigned addr, logic [31:0] data, logic [3:0] strb = 4'hf);
    logic [1:0] resp;
    csr_write(addr, data, strb, -1, resp);
  endtask

  task automatic read_expect(int unsigned addr, logic [31:0] expected, string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    csr_read(addr, data, resp);
    if (data !== expected || resp !== OKAY) begin
      fail($sformatf("%s: read %h resp %0d, expected %h", what, data, resp, expected));
    end
  endtask

  // ===========================================================================
  // Engine-side stimulus
  // ===========================================================================

  function automatic hf_cpl_t random_cpl(bit allow_fail);
    hf_cpl_t record;
    record.tag    = $urandom;
    record.opcode = $urandom;
    record.status = hf_status_e'(allow_fail && $urandom_range(3) == 0 ? $urandom_range(1, 6) : 0);
    record.rsvd   = '0;
    record.data   = $urandom;
    return record;
  endfunction

  function automatic hf_err_rpt_t random_log();
    hf_err_rpt_t record;
    record.valid    = 1'b1;
    record.source   = hf_err_src_e'($urandom_range(3));
    record.double   = $urandom;
    record.array    = hf_array_e'($urandom_range(18));
    record.bank     = $urandom;
    record.row      = $urandom;
    record.syndrome = $urandom;
    return record;
  endfunction

  task automatic idle_engine();
    win_err       = 1'b0;
    cpl_push      = 1'b0;
    cpl           = '0;
    log_push      = 1'b0;
    log_rec       = '0;
    err_single    = 1'b0;
    err_double    = 1'b0;
    err_lost      = '0;
    lookup_accept = 1'b0;
    plan_restart  = 1'b0;
  endtask

  task automatic push_cpl(hf_cpl_t record);
    @(negedge clk);
    if (cpl_free == 0) fail("completion push would overflow");
    cpl_push = 1'b1;
    cpl      = record;
    @(negedge clk);
    cpl_push = 1'b0;
  endtask

  task automatic push_log(hf_err_rpt_t record);
    @(negedge clk);
    log_push = 1'b1;
    log_rec  = record;
    @(negedge clk);
    log_push = 1'b0;
  endtask

  int unsigned event_pct;

  // Random engine events at event_pct percent per cycle and kind
  task automatic engine_events(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      win_err       = ($urandom_range(999) < event_pct);
      cpl_push      = ($urandom_range(99) < event_pct) && (cpl_free > 1);
      cpl           = random_cpl(1'b1);
      log_push      = ($urandom_range(99) < event_pct);
      log_rec       = random_log();
      err_single    = ($urandom_range(99) < event_pct);
      err_double    = ($urandom_range(99) < event_pct);
      err_lost      = ($urandom_range(99) < event_pct) ? LOST_W'($urandom_range(3)) : '0;
      lookup_accept = $urandom;
      plan_restart  = ($urandom_range(99) < event_pct);
      if ($urandom_range(15) == 0)
        cmd_level = ($urandom_range(3) == 0) ? 10'd512 : $urandom_range(512);
      if ($urandom_range(31) == 0) pool_free[$urandom_range(NUM_LEVELS-1)] = $urandom;
      if ($urandom_range(199) == 0) init_done = ~init_done;
      cmd_done   = $urandom;
      cmd_failed = $urandom;
    end
    @(negedge clk);
    idle_engine();
  endtask

  function automatic int unsigned random_addr();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 70) return 4 * $urandom_range(18);
    if (pick < 78) return A_POOL_FREE + 4 * $urandom_range(NUM_LEVELS - 2);
    if (pick < 81) return 'h04c;
    if (pick < 84) return A_SNAPSHOT;
    if (pick < 87) return A_CHURN_INTERVAL;
    if (pick < 95) return $urandom_range(A_PAGE, A_PAGE_END - 1);
    return $urandom_range('hfff);
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  int unsigned unmapped_list[] = '{'h070, 'h0fc, 'h214, 'h21c, 'h280, 'hffc};
  int unsigned ro_list[] = '{
      A_ID,
      A_CONFIG,
      A_STATUS,
      A_FIFO_LEVEL,
      A_CPL_LO,
      A_CPL_HI,
      A_ERRLOG_LO,
      A_ERRLOG_HI,
      A_ERR_SINGLE,
      A_CMD_DONE,
      A_LOOKUPS,
      A_PLAN_RESTARTS,
      A_POOL_FREE,
      A_PAGE,
      A_TEL_BLOCK,
      A_TEL_LEVEL
  };
  logic [31:0] data_unused;
  logic [31:0] forced_count;
  logic [1:0] resp_unused;

  task automatic test_reset_values();
    logic [31:0] data;
    logic [ 1:0] resp;
    read_expect(A_ID, 32'h4846_0100, "ID");
    read_expect(A_CONFIG, {24'h0, 4'(NUM_LEVELS), 2'b00, 2'(CFG)}, "CONFIG");
    read_expect(A_CTRL, '0, "CTRL");
    read_expect(A_STATUS, 32'h2c, "STATUS");
    for (int unsigned addr = A_TABLE_CFG; addr <= A_PLAN_RESTARTS; addr += 4) begin
      if (addr != A_STATUS && addr != A_FIFO_LEVEL) read_expect(addr, '0, "reset value");
    end
    for (int unsigned l = 1; l < NUM_LEVELS; l++) begin
      read_expect(A_POOL_FREE + 4 * (l - 1), 32'(pool_free[l]), "POOL_FREE");
    end
    read_expect(A_SNAPSHOT, '0, "SNAPSHOT");
    read_expect(A_CHURN_INTERVAL, '0, "CHURN_INTERVAL");
    foreach (unmapped_list[i]) begin
      csr_read(unmapped_list[i], data, resp);
      if (data !== '0 || resp !== SLVERR) begin
        fail($sformatf("unmapped %h: read %h resp %0d", unmapped_list[i], data, resp));
      end
    end
  endtask

  task automatic test_rw();
    logic [31:0] data;
    logic [ 1:0] resp;

    // Byte strobes on each RW register
    write_ok(A_TABLE_CFG, 32'h0303_0303, 4'b0101);
    read_expect(A_TABLE_CFG, 32'h0003_0003, "TABLE_CFG strobes");
    write_ok(A_TABLE_CFG, 32'hffff_ffff, 4'b1010);
    read_expect(A_TABLE_CFG, 32'h0303_0303, "TABLE_CFG reserved bits");
    write_ok(A_SCRUB_RATE, 32'hdead_beef, 4'b0010);
    read_expect(A_SCRUB_RATE, 32'h0000_be00, "SCRUB_RATE strobes");
    write_ok(A_INT_ENABLE, 32'hffff_ffff, 4'b1110);
    read_expect(A_INT_ENABLE, 32'h0, "INT_ENABLE strobes");

    // Read-only registers ignore writes with OKAY
    foreach (ro_list[i]) begin
      csr_write(ro_list[i], $urandom, 4'hf, -1, resp);
      if (resp !== OKAY) fail($sformatf("write to read-only %h: resp %0d", ro_list[i], resp));
    end
    read_expect(A_ID, 32'h4846_0100, "ID after write");

    // Unmapped writes fail and change nothing
    foreach (unmapped_list[i]) begin
      csr_write(unmapped_list[i], $urandom, 4'hf, -1, resp);
      if (resp !== SLVERR)
        fail($sformatf("write to unmapped %h: resp %0d", unmapped_list[i], resp));
    end

    // Random accesses, checked by the monitor
    repeat (300) begin
      if ($urandom_range(1)) begin
        csr_write(random_addr(), $urandom, 4'($urandom), -1, resp);
      end else begin
        csr_read(random_addr(), data, resp);
      end
    end
  endtask

  task automatic test_orders();
    logic [1:0] resp;
    for (int order = 0; order < 3; order++) begin
      for (int unsigned n = 0; n < 8; n++) begin
        logic [15:0] value;
        value = $urandom;
        csr_write(A_SCRUB_RATE, {16'h0, value}, 4'hf, order, resp);
        read_expect(A_SCRUB_RATE, {16'h0, value}, $sformatf("write order %0d", order));
      end
    end
  endtask

  task automatic test_cpl_fifo();
    hf_cpl_t sent[$];
    logic [31:0] lo;
    logic [31:0] hi;
    logic [1:0] resp;

    // Empty pops return zero and pop nothing
    read_expect(A_CPL_HI, '0, "empty CPL_HI");
    read_expect(A_CPL_LO, '0, "empty CPL_LO");
    read_expect(A_FIFO_LEVEL, {7'h0, 9'h0, 6'h0, cmd_level}, "empty level");

    // Fill to the top
    repeat (CPL_DEPTH) begin
      hf_cpl_t record;
      record = random_cpl(1'b1);
      sent.push_back(record);
      push_cpl(record);
    end
    repeat (4) @(negedge clk);
    read_expect(A_FIFO_LEVEL, {7'h0, 9'd256, 6'h0, cmd_level}, "full level");
    csr_read(A_STATUS, lo, resp);
    if (!lo[4] || lo[3]) fail("STATUS does not show the completion FIFO full");
    if (cpl_free != 0) fail("cpl_free not zero when full");

    // Drain, checking order; CPL_LO twice to see that it does not pop
    while (sent.size() != 0) begin
      hf_cpl_t record;
      record = sent.pop_front();
      read_expect(A_CPL_LO, {1'b1, 3'b0, 4'(record.status), record.opcode, record.tag}, "CPL_LO");
      read_expect(A_CPL_LO, {1'b1, 3'b0, 4'(record.status), record.opcode, record.tag}, "CPL_LO");
      read_expect(A_CPL_HI, record.data, "CPL_HI");
    end
    read_expect(A_CPL_HI, '0, "CPL_HI after drain");

    // Pushes and pops at once
    fork
      repeat (200) begin
        hf_cpl_t record;
        record = random_cpl(1'b1);
        repeat ($urandom_range(3)) @(negedge clk);
        if (cpl_free > 1) push_cpl(record);
      end
      repeat (300) begin
        csr_read(($urandom_range(1) ? A_CPL_HI : A_CPL_LO), hi, resp);
      end
    join
    repeat (CPL_DEPTH) csr_read(A_CPL_HI, hi, resp);
    read_expect(A_FIFO_LEVEL, {7'h0, 9'h0, 6'h0, cmd_level}, "level after drain");
  endtask

  task automatic test_cpl_ecc();
    hf_cpl_t records[8];
    int unsigned rows[8];
    int unsigned banks[8];
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned single_bit;
    int unsigned found;

    err_seen.delete();
    foreach (records[i]) begin
      records[i] = random_cpl(1'b0);
      records[i].status = ST_OK;
      push_cpl(records[i]);
    end
    repeat (4) @(negedge clk);
    if (!hf_mem_backdoor_pkg::exists(ARR_CPL_FIFO, 0) ||
        !hf_mem_backdoor_pkg::exists(ARR_CPL_FIFO, 1)) begin
      fail("completion FIFO RAM not reachable through the backdoor");
      repeat (8) csr_read(A_CPL_HI, data, resp);
      return;
    end

    // Find where records 5 and 6 are stored; the first four wait in the head
    // slots, and the FIFO has two banks
    found = 0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned row = 0; row < CPL_DEPTH / 2; row++) begin
        hf_mem_backdoor_pkg::word_t word;
        word = hf_mem_backdoor_pkg::peek(ARR_CPL_FIFO, bank, row);
        if (!$isunknown(word[CPL_W-1:0])) begin
          if (word[CPL_W-1:0] == records[5]) begin
            banks[5] = bank;
            rows[5]  = row;
            found++;
          end
          if (word[CPL_W-1:0] == records[6]) begin
            banks[6] = bank;
            rows[6]  = row;
            found++;
          end
        end
      end
    end
    if (found != 2) begin
      fail("completion records not found in the RAM");
      repeat (8) csr_read(A_CPL_HI, data, resp);
      return;
    end

    single_bit = $urandom_range(CPL_W + secded_check_w(CPL_W) - 1);
    hf_mem_backdoor_pkg::flip(ARR_CPL_FIFO, banks[5], rows[5], single_bit);

    // Data and check bits only, so that tag and opcode read back as written
    hf_mem_backdoor_pkg::flip2(ARR_CPL_FIFO, banks[6], rows[6], $urandom_range(32, 63), $urandom_range(
                               64, CPL_W + secded_check_w(CPL_W) - 1));
    m_cpl[6].status = ST_ECC_ERROR;
    m_cpl[6].data   = '0;

    foreach (records[i]) begin
      logic [31:0] lo;
      csr_read(A_CPL_LO, lo, resp);
      csr_read(A_CPL_HI, data, resp);
      if (i == 6 && (lo[27:24] != 4'(ST_ECC_ERROR) || data != '0)) begin
        fail("uncorrectable completion not shown as ECC_ERROR");
      end
      if (i != 6 && data != records[i].data) fail("corrected completion data");
    end

    if (err_seen.size() != 2 || err_seen[0].double || !err_seen[1].double ||
        err_seen[0].array != ARR_CPL_FIFO || err_seen[0].row != ROW_W'(rows[5]) ||
        err_seen[0].bank != BANK_W'(banks[5]) || err_seen[1].row != ROW_W'(rows[6]) ||
        err_seen[1].bank != BANK_W'(banks[6])) begin
      fail($sformatf("completion FIFO error reports: %0d", err_seen.size()));
    end
    err_seen.delete();
  endtask

  task automatic test_errlog();
    hf_err_rpt_t sent[$];
    logic [1:0] resp;

    write_ok(A_CTRL, 32'h3);
    for (int unsigned n = 0; n < LOG_DEPTH + 4; n++) begin
      hf_err_rpt_t record;
      record = random_log();
      if (n < LOG_DEPTH) sent.push_back(record);
      push_log(record);
    end
    // A lost record reaches ERR_OVFL at the second edge after it is lost
    @(negedge clk);
    read_expect(A_ERR_OVFL, 32'd4, "ERR_OVFL after overflow");
    while (sent.size() != 0) begin
      hf_err_rpt_t record;
      record = sent.pop_front();
      read_expect(
          A_ERRLOG_LO, {
          1'b1, 3'b0, record.double, 2'(record.source), 6'(record.array), record.bank, record.row},
          "ERRLOG_LO");
      read_expect(A_ERRLOG_HI, {24'h0, record.syndrome}, "ERRLOG_HI");
    end
    read_expect(A_ERRLOG_LO, '0, "empty ERRLOG_LO");
    read_expect(A_ERRLOG_HI, '0, "empty ERRLOG_HI");

    repeat (5) push_log(random_log());
    write_ok(A_CTRL, 32'h2);
    read_expect(A_ERRLOG_LO, '0, "ERRLOG_LO after clear");
    read_expect(A_ERR_OVFL, 32'd4, "ERR_OVFL kept by log clear");
    write_ok(A_CTRL, 32'h1);
    read_expect(A_ERR_OVFL, 32'd0, "ERR_OVFL after counter clear");
  endtask

  // Three records lost in each of the given number of cycles
  task automatic lose_records(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      err_lost = LOST_W'(3);
    end
    @(negedge clk);
    idle_engine();
    @(negedge clk);
  endtask

  task automatic test_counters();
    int unsigned singles;
    singles = 0;
    write_ok(A_CTRL, 32'h1);
    repeat (50) begin
      @(negedge clk);
      err_single    = $urandom;
      err_double    = $urandom;
      lookup_accept = $urandom;
      singles += err_single;
    end
    @(negedge clk);
    idle_engine();
    @(negedge clk);
    read_expect(A_ERR_SINGLE, singles, "ERR_SINGLE count");

    // Saturation and wrap, from values forced into the counters for one
    // cycle, which they keep after release until the next edge
    @(negedge clk);
    forced_count = 32'hffff_fffe;
    `FORCE_COUNT(dut.u_err_single, forced_count, 1'b1)
    `FORCE_COUNT(dut.u_err_double, forced_count, 1'b1)
    `FORCE_COUNT(dut.u_lookups, forced_count, 1'b0)
    m_single  = 32'hffff_fffe;
    m_double  = 32'hffff_fffe;
    m_lookups = 32'hffff_fffe;
    repeat (3) begin
      @(negedge clk);
      err_single    = 1'b1;
      err_double    = 1'b1;
      lookup_accept = 1'b1;
      cpl_push      = 1'b1;
      cpl           = random_cpl(1'b0);
      cpl.status    = ST_OK;
    end
    @(negedge clk);
    idle_engine();
    @(negedge clk);
    read_expect(A_ERR_SINGLE, 32'hffff_ffff, "ERR_SINGLE saturates");
    read_expect(A_ERR_DOUBLE, 32'hffff_ffff, "ERR_DOUBLE saturates");
    read_expect(A_LOOKUPS, 32'h1, "LOOKUPS wraps");
    repeat (3) csr_read(A_CPL_HI, data_unused, resp_unused);
    write_ok(A_CTRL, 32'h1);

    // Lost records carried into the high half of ERR_OVFL, then saturating
    @(negedge clk);
    force dut.err_ovfl_q = 32'h0fff_fffe;
    #1;
    release dut.err_ovfl_q;
    m_ovfl = 32'h0fff_fffe;
    lose_records(3);
    read_expect(A_ERR_OVFL, 32'h1000_0007, "ERR_OVFL carry into the high bits");
    @(negedge clk);
    force dut.err_ovfl_q = 32'hffff_fffa;
    #1;
    release dut.err_ovfl_q;
    m_ovfl = 32'hffff_fffa;
    lose_records(3);
    read_expect(A_ERR_OVFL, 32'hffff_ffff, "ERR_OVFL saturates");
    write_ok(A_CTRL, 32'h1);
  endtask

  // SNAPSHOT and CHURN_INTERVAL access, and the page answered through the
  // telemetry port
  task automatic test_telemetry_regs();
    logic [31:0] data;
    logic [ 1:0] resp;
    int unsigned snapshots;
    int unsigned churn_writes;

    snapshots = snapshots_seen;
    write_ok(A_SNAPSHOT, 32'h1);
    write_ok(A_SNAPSHOT, 32'h1, 4'b1110);
    write_ok(A_SNAPSHOT, 32'hffff_fffe);
    write_ok(A_SNAPSHOT, 32'hffff_ffff, 4'b0001);
    read_expect(A_SNAPSHOT, '0, "SNAPSHOT reads 0");
    if (snapshots_seen != snapshots + 2) begin
      fail($sformatf("%0d snapshots, expected 2", snapshots_seen - snapshots));
    end

    churn_writes = churn_writes_seen;
    write_ok(A_CHURN_INTERVAL, 32'h0);
    write_ok(A_CHURN_INTERVAL, 32'hdead_beef, 4'b0010);
    read_expect(A_CHURN_INTERVAL, 32'h0000_be00, "CHURN_INTERVAL strobes");
    write_ok(A_CHURN_INTERVAL, 32'h1234_5678, 4'b1101);
    read_expect(A_CHURN_INTERVAL, 32'h0000_be78, "CHURN_INTERVAL low strobe");
    write_ok(A_CHURN_INTERVAL, 32'hffff_0000);
    read_expect(A_CHURN_INTERVAL, 32'h0, "CHURN_INTERVAL cleared");
    if (churn_writes_seen != churn_writes + 4) begin
      fail($sformatf("%0d interval writes, expected 4", churn_writes_seen - churn_writes));
    end

    // Every word of the page, read and written
    for (int unsigned addr = A_PAGE; addr < A_PAGE_END; addr += 4) begin
      csr_read(addr, data, resp);
      if (resp !== (page_mapped(addr) ? OKAY : SLVERR)) begin
        fail($sformatf("page read %h: resp %0d", addr, resp));
      end
      if (resp === SLVERR) page_holes_seen++;
      csr_write(addr, $urandom, 4'hf, -1, resp);
      if (resp !== (page_mapped(addr) ? OKAY : SLVERR)) begin
        fail($sformatf("page write %h: resp %0d", addr, resp));
      end
    end
    read_expect(A_TEL_BLOCK, page_value(A_TEL_BLOCK), "CMD_DONE window word");
    read_expect(A_SCRUB_RATE, {16'h0, m_scrub}, "SCRUB_RATE after page writes");
  endtask

  // Each cause alone with only its enable, then with its enable off
  task automatic test_irq();
    for (int cause = 0; cause < 5; cause++) begin
      for (int enabled = 1; enabled >= 0; enabled--) begin
        int unsigned waited;
        write_ok(A_INT_STATUS, 32'h1f);
        write_ok(A_INT_ENABLE, enabled ? (32'h1 << cause) : (32'h1f & ~(32'h1 << cause)));
        if (irq) fail($sformatf("irq high before cause %0d", cause));
        case (cause)
          0: push_cpl(random_cpl(1'b0));
          1: push_log(random_log());
          2: begin
            hf_cpl_t record;
            record        = random_cpl(1'b0);
            record.status = ST_NOT_FOUND;
            write_ok(A_INT_ENABLE, enabled ? 32'h4 : 32'h18);
            push_cpl(record);
          end
          3: begin
            @(negedge clk);
            init_done = 1'b0;
            repeat (3) @(negedge clk);
            init_done = 1'b1;
          end
          default: begin
            @(negedge clk);
            win_err = 1'b1;
            @(negedge clk);
            win_err = 1'b0;
          end
        endcase
        waited = 0;
        while (!irq && waited < 4) begin
          @(negedge clk);
          waited++;
        end
        if (irq != enabled)
          fail($sformatf("irq %0b for cause %0d enable %0d", irq, cause, enabled));

        // Clear the cause
        case (cause)
          0: read_expect(A_INT_STATUS, 32'h1, "INT_STATUS with a completion");
          1: read_expect(A_INT_STATUS, 32'h2, "INT_STATUS with a log record");
          2: read_expect(A_INT_STATUS, 32'h5, "INT_STATUS with a failed completion");
          default: read_expect(A_INT_STATUS, 32'h1 << cause, "INT_STATUS sticky cause");
        endcase
        case (cause)
          0: csr_read(A_CPL_HI, data_unused, resp_unused);
          1: csr_read(A_ERRLOG_HI, data_unused, resp_unused);
          2: begin
            csr_read(A_CPL_HI, data_unused, resp_unused);
            write_ok(A_INT_STATUS, 32'h4);
          end
          default: write_ok(A_INT_STATUS, 32'h1 << cause);
        endcase
        repeat (3) @(negedge clk);
        if (irq) fail($sformatf("irq stays high after cause %0d is cleared", cause));
        read_expect(A_INT_STATUS, 32'h0, "INT_STATUS after clear");
      end
    end
  endtask

  // Engine events in every cycle around a W1C and a log clear, so that one
  // of them meets the write in its own cycle
  task automatic test_same_cycle();
    write_ok(A_INT_ENABLE, 32'h10);
    write_ok(A_INT_STATUS, 32'h1f);
    write_ok(A_CTRL, 32'h3);
    fork
      begin
        @(negedge clk);
        win_err  = 1'b1;
        log_push = 1'b1;
        repeat (12) begin
          log_rec = random_log();
          @(negedge clk);
        end
        win_err  = 1'b0;
        log_push = 1'b0;
      end
      begin
        repeat (3) @(negedge clk);
        write_ok(A_INT_STATUS, 32'h10);
      end
    join
    read_expect(A_INT_STATUS, 32'h12, "WIN_ERROR set while cleared");

    fork
      begin
        @(negedge clk);
        log_push = 1'b1;
        repeat (10) begin
          log_rec = random_log();
          @(negedge clk);
        end
        log_push = 1'b0;
      end
      begin
        repeat (2) @(negedge clk);
        write_ok(A_CTRL, 32'h2);
      end
    join
    while (m_log.size() != 0) csr_read(A_ERRLOG_HI, data_unused, resp_unused);
    read_expect(A_ERRLOG_LO, '0, "log drained after clear");
    write_ok(A_INT_STATUS, 32'h1f);
  endtask

  // Random traffic on both channels against random engine events
  task automatic test_random(int unsigned accesses, int unsigned pct);
    event_pct  = pct;
    bready_pct = 60;
    rready_pct = 60;
    fork
      engine_events(accesses * 6);
      repeat (accesses) begin
        logic [1:0] resp;
        int unsigned addr;
        addr = ($urandom_range(3) == 0) ? A_INT_STATUS : random_addr();
        if (addr == A_CTRL && $urandom_range(3) != 0) addr = A_INT_ENABLE;
        csr_write(addr, $urandom, 4'($urandom), -1, resp);
      end
      repeat (accesses) begin
        logic [31:0] data;
        logic [1:0] resp;
        int unsigned addr;
        addr = ($urandom_range(2) == 0) ? A_CPL_HI : random_addr();
        csr_read(addr, data, resp);
      end
    join
    bready_pct = 100;
    rready_pct = 100;
    repeat (CPL_DEPTH) begin
      logic [31:0] data;
      csr_read(A_CPL_HI, data, resp_unused);
    end
  endtask

  // Reset in the middle of accesses; a read and a write are presented in
  // the first cycle after reset ends
  task automatic test_reset();
    logic [31:0] data;
    logic [ 1:0] resp;
    write_ok(A_TABLE_CFG, 32'h0101_0101);
    write_ok(A_INT_ENABLE, 32'h1f);
    event_pct = 20;
    fork
      begin
        fork
          test_random(200, 20);
        join
      end
      begin
        repeat ($urandom_range(20, 200)) @(posedge clk);
      end
    join_any
    disable fork;
    #2;
    rst_n   = 1'b0;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    arvalid = 1'b1;
    repeat (4) @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    idle_engine();
    bready_pct = 100;
    rready_pct = 100;
    rst_n      = 1'b1;
    fork
      read_expect(A_TABLE_CFG, 32'h0, "TABLE_CFG after reset");
      csr_write(A_SCRUB_RATE, 32'h1234, 4'hf, 2, resp);
    join
    if (resp !== OKAY) fail("first write after reset");
    read_expect(A_SCRUB_RATE, 32'h1234, "SCRUB_RATE written after reset");
    read_expect(A_INT_ENABLE, 32'h0, "INT_ENABLE after reset");
  endtask

  initial begin
    logic [1:0] resp;
    errors          = 0;
    reads_checked   = 0;
    writes_checked  = 0;
    irq_causes_seen = '0;
    bready_pct      = 100;
    rready_pct      = 100;
    event_pct       = 0;
    awvalid         = 1'b0;
    wvalid          = 1'b0;
    arvalid         = 1'b0;
    awaddr          = '0;
    araddr          = '0;
    wdata           = '0;
    wstrb           = '0;
    init_done       = 1'b0;
    cmd_level       = '0;
    foreach (pool_free[l]) pool_free[l] = $urandom;
    cmd_done          = '0;
    cmd_failed        = '0;
    snapshots_seen    = 0;
    churn_writes_seen = 0;
    page_holes_seen   = 0;
    idle_engine();
    reset_model();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_reset_values();
    $display("%t: reset values done", $time);
    init_done = 1'b1;
    test_rw();
    $display("%t: register access done", $time);
    test_orders();
    $display("%t: write channel orders done", $time);
    test_cpl_fifo();
    $display("%t: completion FIFO done", $time);
    test_cpl_ecc();
    $display("%t: completion FIFO ECC done", $time);
    test_errlog();
    $display("%t: error log done", $time);
    test_counters();
    $display("%t: counters done", $time);
    test_telemetry_regs();
    $display("%t: telemetry registers done, %0d page holes", $time, page_holes_seen);
    test_irq();
    test_same_cycle();
    $display("%t: interrupts done, causes seen %b", $time, irq_causes_seen);
    test_random(600, 10);
    $display("%t: random traffic done", $time);
    test_reset();
    $display("%t: reset in mid-traffic done", $time);

    $display("reads checked %0d, writes checked %0d", reads_checked, writes_checked);
    if (irq_causes_seen != 5'h1f) fail("not every interrupt cause was seen");
    if (page_holes_seen < 3) fail("too few page holes read");
    if (reads_checked < 1000 || writes_checked < 300) fail("too few accesses checked");
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "tb_csr failed");
    end
    $finish;
  end

  initial begin
    #50000000;
    $display("FAIL: global timeout");
    $fatal(1, "tb_csr timed out");
  end

endmodule
