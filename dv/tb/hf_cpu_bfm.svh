// =============================================================================
// hf_cpu_bfm.svh : Control CPU model on the command window and registers
// =============================================================================

class hf_cpu_bfm;

  typedef struct {
    bit [63:0] data;
    bit [7:0]  strb;
    hf_cmd     cmd;
  } beat_t;

  typedef struct {
    bit [3:0] id;
    bit [1:0] resp;
  } bresp_t;

  virtual hf_dut_if vif;
  hf_ref_model model;
  hf_coverage cov;
  std::semaphore csr_lock;

  // Window traffic
  beat_t beat_q[$];
  hf_cmd outstanding[$];
  bresp_t bresp_q[$];
  int unsigned min_burst_beats = 4;
  int unsigned max_burst_beats = 32;
  int unsigned max_gap = 3;
  int unsigned bready_pct = 100;
  bit [2:0] awsize = 3;
  bit [3:0] next_id;
  bit window_busy;
  bit [3:0] last_bid;
  bit [1:0] last_bresp;
  int unsigned bursts_sent;
  int unsigned slverr_seen;

  // With hold_at_barrier set, a burst ends with a barrier's last beat, and
  // the window sends nothing more until the env clears held_barrier
  bit hold_at_barrier;
  hf_cmd held_barrier;

  // No burst is presented before the edge of this index
  longint unsigned start_edge;

  // Completions
  int unsigned poll_interval = 16;
  int unsigned completions;
  int unsigned failed_completions;
  longint unsigned last_cpl_time;

  int unsigned errors;
  int unsigned reset_seen;

  function new(virtual hf_dut_if vif, hf_ref_model model);
    this.vif   = vif;
    this.model = model;
    csr_lock   = new(1);
  endfunction

  function void report(string text);
    errors++;
    $error("cpu: %s", text);
  endfunction

  function bit reset_hit(int unsigned count);
    return vif.reset_count != count || vif.rst_n !== 1'b1;
  endfunction

  // Drop everything that the block lost in a reset
  function void flush();
    beat_q.delete();
    outstanding.delete();
    bresp_q.delete();
    held_barrier = null;
  endfunction

  task idle_outputs();
    vif.cmd_awvalid <= 0;
    vif.cmd_wvalid  <= 0;
    vif.cmd_arvalid <= 0;
    vif.csr_awvalid <= 0;
    vif.csr_wvalid  <= 0;
    vif.csr_arvalid <= 0;
  endtask

  // ===========================================================================
  // Command window
  // ===========================================================================

  function void push(hf_cmd cmd);
    bit [63:0] beat[4];
    cmd.beats(beat);
    for (int i = 0; i < 4; i++) begin
      beat_t b;
      b.data = beat[i];
      b.strb = 8'hff;
      b.cmd  = i == 3 ? cmd : null;
      beat_q.push_back(b);
    end
  endfunction

  // A beat that the window must drop, for the protocol tests
  function void push_junk(bit [7:0] strb);
    beat_t b;
    b.data = {$urandom, $urandom};
    b.strb = strb;
    b.cmd  = null;
    beat_q.push_back(b);
  endfunction

  function bit idle();
    return beat_q.size() == 0 && outstanding.size() == 0 && !window_busy && held_barrier == null;
  endfunction

  task window_run();
    forever begin
      int unsigned count;
      int unsigned start_resets;
      hf_cmd last;
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1 || vif.cycle + 1 < start_edge || beat_q.size() == 0 ||
          held_barrier != null)
        continue;
      count = min_burst_beats + $urandom_range(max_burst_beats - min_burst_beats);
      if (count > beat_q.size()) count = beat_q.size();
      if (count > 256) count = 256;
      if (hold_at_barrier) begin
        for (int i = 0; i < count; i++) begin
          if (beat_q[i].cmd != null && beat_q[i].cmd.opcode == hf_regs::OP_BARRIER) begin
            count = i + 1;
            break;
          end
        end
      end
      last = beat_q[count-1].cmd;
      start_resets = vif.reset_count;
      window_busy  = 1;
      send_burst(count, start_resets);
      window_busy = 0;
      if (reset_hit(start_resets)) begin
        reset_seen++;
        continue;
      end
      if (hold_at_barrier && last != null && last.opcode == hf_regs::OP_BARRIER &&
          last.accept_time >= 0)
        held_barrier = last;
      repeat ($urandom_range(max_gap)) @(posedge vif.clk);
    end
  endtask

  // One burst of count beats from the head of the beat queue
  task send_burst(int unsigned count, int unsigned start_resets);
    bresp_t expect_b;
    bit aw_done = 0;
    int unsigned sent = 0;
    bit stalled = 0;
    bit bad = awsize != 3;
    expect_b.id = next_id;
    for (int i = 0; i < count; i++) if (beat_q[i].strb != 8'hff) bad = 1;
    expect_b.resp = bad ? 2'b10 : 2'b00;
    if (bad) model.raise(hf_regs::INT_WIN_ERROR);
    bresp_q.push_back(expect_b);
    vif.cmd_awid <= next_id;
    vif.cmd_awaddr <= 12'($urandom);
    vif.cmd_awlen <= 8'(count - 1);
    vif.cmd_awsize <= awsize;
    vif.cmd_awburst <= 2'($urandom_range(2));
    vif.cmd_awvalid <= 1;
    vif.cmd_wdata <= beat_q[0].data;
    vif.cmd_wstrb <= beat_q[0].strb;
    vif.cmd_wlast <= count == 1;
    vif.cmd_wvalid <= 1;
    next_id++;
    while (!aw_done || sent < count) begin
      @(posedge vif.clk);
      if (reset_hit(start_resets)) begin
        idle_outputs();
        return;
      end
      if (vif.cmd_awvalid && vif.cmd_awready) begin
        aw_done = 1;
        vif.cmd_awvalid <= 0;
        if (bresp_q.size() > 1) report("write address accepted before the previous write response");
      end
      if (vif.cmd_wvalid && !vif.cmd_wready && vif.up_edges > 3) stalled = 1;
      if (vif.cmd_wvalid && vif.cmd_wready) begin
        beat_t b = beat_q.pop_front();
        if (b.cmd != null && awsize == 3) begin
          b.cmd.accept_time = vif.cycle;
          outstanding.push_back(b.cmd);
        end
        sent++;
        if (sent < count) begin
          vif.cmd_wdata <= beat_q[0].data;
          vif.cmd_wstrb <= beat_q[0].strb;
          vif.cmd_wlast <= sent == count - 1;
        end else begin
          vif.cmd_wvalid <= 0;
          vif.cmd_wlast  <= 0;
        end
      end
    end
    bursts_sent++;
    if (cov != null) cov.window_burst(count, bad, stalled, 0);
  endtask

  task b_run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.cmd_bready <= 0;
        continue;
      end
      if (vif.cmd_bvalid && vif.cmd_bready) begin
        int found = -1;
        last_bid   = vif.cmd_bid;
        last_bresp = vif.cmd_bresp;
        if (vif.cmd_bresp == 2'b10) slverr_seen++;
        foreach (bresp_q[i]) begin
          if (bresp_q[i].id == vif.cmd_bid) begin
            found = i;
            break;
          end
        end
        if (found < 0) report($sformatf("write response with unknown ID %0d", vif.cmd_bid));
        else begin
          if (bresp_q[found].resp != vif.cmd_bresp) begin
            report($sformatf(
                   "burst ID %0d got response %0d, expected %0d",
                   vif.cmd_bid,
                   vif.cmd_bresp,
                   bresp_q[found].resp
                   ));
          end
          bresp_q.delete(found);
        end
      end
      vif.cmd_bready <= ($urandom_range(99) < bready_pct);
    end
  endtask

  // Read burst on the window, answered with SLVERR beats
  task window_read(bit [3:0] id, bit [7:0] length);
    int unsigned beats = 0;
    int unsigned start_resets = vif.reset_count;
    int unsigned guard = 0;
    vif.cmd_arid <= id;
    vif.cmd_araddr <= 12'($urandom);
    vif.cmd_arlen <= length;
    vif.cmd_arsize <= 3;
    vif.cmd_arburst <= 1;
    vif.cmd_arvalid <= 1;
    model.raise(hf_regs::INT_WIN_ERROR);
    vif.cmd_rready <= 1;
    do begin
      @(posedge vif.clk);
      if (reset_hit(start_resets)) return;
      if (vif.cmd_arvalid && vif.cmd_arready) vif.cmd_arvalid <= 0;
      if (vif.cmd_rvalid && vif.cmd_rready) begin
        if (vif.cmd_rid != id) report($sformatf("read beat ID %0d, expected %0d", vif.cmd_rid, id));
        if (vif.cmd_rresp != 2'b10 || vif.cmd_rdata != 0)
          report("read beat not SLVERR with data 0");
        if (vif.cmd_rlast != (beats == length))
          report($sformatf("rlast %0d on beat %0d of %0d", vif.cmd_rlast, beats, length + 1));
        beats++;
      end
      vif.cmd_rready <= $urandom_range(3) != 0;
      guard++;
    end while (beats < length + 1 && guard < 5000);
    vif.cmd_rready <= 0;
    if (beats != length + 1)
      report($sformatf("read burst gave %0d of %0d beats", beats, length + 1));
    else if (cov != null) cov.window_burst(beats, 1, 0, 1);
  endtask

  // ===========================================================================
  // Register port
  // ===========================================================================

  // order: 0 together, 1 address first, 2 data first. The second channel
  // follows a few cycles later without waiting for the first handshake.
  task csr_write(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp,
                 input bit [3:0] strb = 4'hf, input int order = -1,
                 output longint unsigned resp_time);
    bit aw_done = 0;
    bit w_done = 0;
    int unsigned start_resets = vif.reset_count;
    int unsigned guard = 0;
    int unsigned lag;
    longint unsigned both_time = 0;
    resp = 2'b11;
    resp_time = 0;
    csr_lock.get();
    if (order < 0) order = $urandom_range(2);
    lag = order == 0 ? 0 : 1 + $urandom_range(3);
    vif.csr_awaddr <= addr;
    vif.csr_wdata  <= data;
    vif.csr_wstrb  <= strb;
    vif.csr_bready <= 1;
    if (order != 2) vif.csr_awvalid <= 1;
    if (order != 1) vif.csr_wvalid <= 1;
    forever begin
      @(posedge vif.clk);
      if (reset_hit(start_resets)) break;
      if (vif.csr_awvalid && vif.csr_awready) begin
        aw_done = 1;
        vif.csr_awvalid <= 0;
      end
      if (vif.csr_wvalid && vif.csr_wready) begin
        w_done = 1;
        vif.csr_wvalid <= 0;
      end
      if (aw_done && w_done && both_time == 0) both_time = vif.cycle;
      if (guard + 1 == lag) begin
        if (order == 1 && !w_done) vif.csr_wvalid <= 1;
        if (order == 2 && !aw_done) vif.csr_awvalid <= 1;
      end
      if (vif.csr_bvalid && vif.csr_bready) begin
        if (!aw_done || !w_done) report("csr write response before address and data");
        else if (vif.cycle > both_time + 2) begin
          report($sformatf(
                 "write to %h answered at %0d, accepted at %0d", addr, vif.cycle, both_time));
        end
        resp = vif.csr_bresp;
        resp_time = vif.cycle;
        if (cov != null) cov.register_access(addr, 1, resp, data);
        model_write(addr, data, strb);
        break;
      end
      if (++guard > 2000) begin
        report($sformatf("csr write to %h never answered", addr));
        break;
      end
    end
    vif.csr_awvalid <= 0;
    vif.csr_wvalid  <= 0;
    vif.csr_bready  <= 0;
    csr_lock.put();
  endtask

  // Register writes that the reference model follows
  function void model_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [11:0] word = addr & 12'hffc;
    if (word == hf_regs::INT_STATUS) model.int_status_write(data, strb);
    if (word == hf_regs::INT_ENABLE) model.int_enable_write(data, strb);
    if (word == hf_regs::CTRL && strb[0]) begin
      if (data & hf_regs::CTRL_ERRLOG_CLEAR) model.errlog_clear();
      if (data & hf_regs::CTRL_COUNTER_CLEAR) begin
        model.counters_clear();
        model.tel_clear(outstanding.size());
      end
    end
  endfunction

  task csr_read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp,
                output longint unsigned resp_time);
    int unsigned start_resets = vif.reset_count;
    int unsigned guard = 0;
    longint unsigned ar_time = 0;
    data = 0;
    resp = 2'b11;
    resp_time = 0;
    csr_lock.get();
    vif.csr_araddr  <= addr;
    vif.csr_arvalid <= 1;
    vif.csr_rready  <= 1;
    forever begin
      @(posedge vif.clk);
      if (reset_hit(start_resets)) break;
      if (vif.csr_arvalid && vif.csr_arready) begin
        vif.csr_arvalid <= 0;
        ar_time = vif.cycle;
      end
      if (vif.csr_rvalid && vif.csr_rready) begin
        if (ar_time == 0 || vif.cycle != ar_time + 1) begin
          report($sformatf(
                 "read of %h answered at %0d, address accepted at %0d", addr, vif.cycle, ar_time));
        end
        data = vif.csr_rdata;
        resp = vif.csr_rresp;
        resp_time = vif.cycle;
        if (cov != null) cov.register_access(addr, 0, resp, data);
        break;
      end
      if (++guard > 2000) begin
        report($sformatf("csr read of %h never answered", addr));
        break;
      end
    end
    vif.csr_arvalid <= 0;
    vif.csr_rready  <= 0;
    csr_lock.put();
  endtask

  task rd(bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    longint unsigned t;
    csr_read(addr, data, resp, t);
    if (resp != 0 && vif.rst_n === 1'b1)
      report($sformatf("read of %h gave response %0d", addr, resp));
  endtask

  task wr(bit [11:0] addr, bit [31:0] data);
    bit [1:0] resp;
    longint unsigned t;
    csr_write(addr, data, resp, 4'hf, -1, t);
    if (resp != 0 && vif.rst_n === 1'b1)
      report($sformatf("write of %h gave response %0d", addr, resp));
  endtask

  // ===========================================================================
  // Completions
  // ===========================================================================

  // Pop records until CPL_LO reads empty
  task drain_once();
    forever begin
      bit [31:0] lo;
      bit [31:0] hi;
      bit [1:0] resp;
      longint unsigned t;
      int unsigned start_resets = vif.reset_count;
      csr_read(hf_regs::CPL_LO, lo, resp, t);
      if (reset_hit(start_resets)) return;
      if ((lo & hf_regs::CPL_VALID) == 0) return;
      csr_read(hf_regs::CPL_HI, hi, resp, t);
      if (reset_hit(start_resets)) return;
      check_completion(lo, hi, t);
    end
  endtask

  function void check_completion(bit [31:0] lo, bit [31:0] hi, longint unsigned t);
    hf_cmd cmd;
    int unsigned status = hf_dpi_cpl_status(lo);
    completions++;
    last_cpl_time = t;
    if (status != hf_regs::S_OK) failed_completions++;
    if (outstanding.size() == 0) begin
      report($sformatf("completion %h %h with no command outstanding", lo, hi));
      return;
    end
    cmd = outstanding.pop_front();
    cmd.cpl_lo = lo;
    cmd.cpl_hi = hi;
    cmd.cpl_time = t;
    cmd.done = 1;
    model.tel_complete(cmd, status);
    if (hf_dpi_cpl_tag(lo) != cmd.tag || hf_dpi_cpl_opcode(lo) != cmd.opcode) begin
      report($sformatf(
             "completion tag %h opcode %h, expected %s",
             hf_dpi_cpl_tag(
                 lo
             ),
             hf_dpi_cpl_opcode(
                 lo
             ),
             cmd.describe()
             ));
      return;
    end
    if (status != cmd.exp_status && !(cmd.ecc_any_status && status == hf_regs::S_ECC_ERROR)) begin
      report($sformatf(
             "status %s, expected %s for %s",
             hf_regs::status_name(
                 status
             ),
             hf_regs::status_name(
                 cmd.exp_status
             ),
             cmd.describe()
             ));
    end
    if (cov != null) begin
      cov.command_done(cmd, status, (model.table_cfg & hf_dpi_cfg_ipv6(cmd.table_id)) != 0);
    end
    if (((hi ^ cmd.exp_data) & cmd.data_mask) != 0) begin
      report(
          $sformatf(
          "data %h, expected %h (mask %h) for %s", hi, cmd.exp_data, cmd.data_mask, cmd.describe()
          ));
    end
  endfunction

endclass
