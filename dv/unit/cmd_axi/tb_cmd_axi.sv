// =============================================================================
// tb_cmd_axi.sv : command window unit testbench
// =============================================================================

module tb_cmd_axi;
  import hf_pkg::*;

  localparam int unsigned DEPTH = CMD_FIFO_DEPTH;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int unsigned TIMEOUT = 200000;

  // Level may trail the fourth beat by this many cycles
  localparam int unsigned LEVEL_LAG = 3;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;

  logic        [  AXI_ID_W-1:0] awid;
  logic        [AXI_ADDR_W-1:0] awaddr;
  logic        [           7:0] awlen;
  logic        [           2:0] awsize;
  logic        [           1:0] awburst;
  logic                         awvalid;
  logic                         awready;
  logic        [    BEAT_W-1:0] wdata;
  logic        [  BEAT_W/8-1:0] wstrb;
  logic                         wlast;
  logic                         wvalid;
  logic                         wready;
  logic        [  AXI_ID_W-1:0] bid;
  logic        [           1:0] bresp;
  logic                         bvalid;
  logic                         bready;
  logic        [  AXI_ID_W-1:0] arid;
  logic        [AXI_ADDR_W-1:0] araddr;
  logic        [           7:0] arlen;
  logic        [           2:0] arsize;
  logic        [           1:0] arburst;
  logic                         arvalid;
  logic                         arready;
  logic        [  AXI_ID_W-1:0] rid;
  logic        [    BEAT_W-1:0] rdata;
  logic        [           1:0] rresp;
  logic                         rlast;
  logic                         rvalid;
  logic                         rready;
  logic                         cmd_valid;
  hf_cmd_t                      cmd;
  logic                         cmd_ready;
  logic        [           9:0] level;
  logic                         win_err;
  hf_err_rpt_t                  err;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hf_cmd_axi dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .awid_i     (awid),
      .awaddr_i   (awaddr),
      .awlen_i    (awlen),
      .awsize_i   (awsize),
      .awburst_i  (awburst),
      .awvalid_i  (awvalid),
      .awready_o  (awready),
      .wdata_i    (wdata),
      .wstrb_i    (wstrb),
      .wlast_i    (wlast),
      .wvalid_i   (wvalid),
      .wready_o   (wready),
      .bid_o      (bid),
      .bresp_o    (bresp),
      .bvalid_o   (bvalid),
      .bready_i   (bready),
      .arid_i     (arid),
      .araddr_i   (araddr),
      .arlen_i    (arlen),
      .arsize_i   (arsize),
      .arburst_i  (arburst),
      .arvalid_i  (arvalid),
      .arready_o  (arready),
      .rid_o      (rid),
      .rdata_o    (rdata),
      .rresp_o    (rresp),
      .rlast_o    (rlast),
      .rvalid_o   (rvalid),
      .rready_i   (rready),
      .cmd_valid_o(cmd_valid),
      .cmd_o      (cmd),
      .cmd_ready_i(cmd_ready),
      .level_o    (level),
      .win_err_o  (win_err),
      .err_o      (err)
  );

  // ===========================================================================
  // Stimulus descriptions
  // ===========================================================================

  class burst_c;
    logic        [AXI_ID_W-1:0] id;
    logic        [         7:0] len;
    logic        [         2:0] size;
    logic        [         1:0] kind;
    int unsigned                aw_gap;
    logic        [        63:0] data   [];
    logic        [         7:0] strb   [];
    int unsigned                gap    [];

    function new(int unsigned beats, bit allow_errors, bit allow_gaps);
      id   = AXI_ID_W'($urandom);
      len  = 8'(beats - 1);
      kind = 2'($urandom_range(2));
      size = 3'd3;
      if (allow_errors && $urandom_range(19) == 0) begin
        size = 3'($urandom_range(2));
      end
      aw_gap = allow_gaps ? $urandom_range(3) : 0;
      data   = new[beats];
      strb   = new[beats];
      gap    = new[beats];
      foreach (data[i]) begin
        data[i] = {$urandom, $urandom};
        strb[i] = 8'hff;
        if (allow_errors && $urandom_range(15) == 0) begin
          strb[i] = 8'($urandom_range(254));
        end
        gap[i] = (allow_gaps && $urandom_range(3) == 0) ? $urandom_range(4) : 0;
      end
    endfunction
  endclass

  function automatic int unsigned random_beats();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 60) return $urandom_range(1, 8);
    if (pick < 90) return $urandom_range(9, 32);
    return $urandom_range(33, 256);
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    int unsigned         beats;
    bit                  size_bad;
  } aw_rec_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } b_rec_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    int unsigned         beats;
  } r_rec_t;

  typedef struct {
    bit          double;
    int unsigned row;
  } err_rec_t;

  aw_rec_t                       aw_model          [          $];
  logic        [     63:0]       w_data_model      [          $];
  logic        [      7:0]       w_strb_model      [          $];
  int unsigned                   beat_in_burst;
  bit                            burst_err;
  b_rec_t                        b_model           [          $];
  r_rec_t                        r_model           [          $];
  int unsigned                   r_beat;
  logic        [CMD_W-1:0]       cmd_model         [          $];
  logic        [      3:0][63:0] asm_model;
  int unsigned                   asm_pos;
  err_rec_t                      err_model         [          $];

  // Counts since the last reset
  int unsigned                   cmds_accepted;
  int unsigned                   cmds_popped;
  int unsigned                   accepted_hist     [LEVEL_LAG+1];

  // Totals for the report
  int unsigned                   errors;
  int unsigned                   total_cmds;
  int unsigned                   total_bursts;
  int unsigned                   total_slverr;
  int unsigned                   total_reads;
  int unsigned                   total_partial;
  int unsigned                   full_stall_cycles;
  int unsigned                   win_err_count;
  logic                          win_err_next;

  // Handshakes seen by the monitor, which the drivers wait on
  int unsigned                   aw_handshakes;
  int unsigned                   w_handshakes;
  int unsigned                   ar_handshakes;

  logic                          cmd_valid_prev;
  logic                          cmd_ready_prev;
  hf_cmd_t                       cmd_prev;

  function automatic void fail(string message);
    errors++;
    $error("%t: %s", $time, message);
  endfunction

  function automatic void clear_model();
    aw_model.delete();
    w_data_model.delete();
    w_strb_model.delete();
    b_model.delete();
    r_model.delete();
    cmd_model.delete();
    err_model.delete();
    beat_in_burst = 0;
    burst_err     = 0;
    r_beat        = 0;
    asm_pos       = 0;
    cmds_accepted = 0;
    cmds_popped   = 0;
    foreach (accepted_hist[i]) accepted_hist[i] = 0;
  endfunction

  // Pair accepted beats with accepted bursts, in order
  function automatic void apply_beats();
    while (aw_model.size() != 0 && w_data_model.size() != 0) begin
      logic [63:0] beat;
      logic [ 7:0] strobes;
      beat    = w_data_model.pop_front();
      strobes = w_strb_model.pop_front();
      if (strobes == 8'hff && !aw_model[0].size_bad) begin
        asm_model[asm_pos] = beat;
        asm_pos++;
        if (asm_pos == 4) begin
          cmd_model.push_back(asm_model);
          asm_pos = 0;
          cmds_accepted++;
          total_cmds++;
        end
      end else begin
        burst_err = 1'b1;
        total_partial++;
      end
      beat_in_burst++;
      if (beat_in_burst == aw_model[0].beats) begin
        b_model.push_back('{id: aw_model[0].id, resp: burst_err ? SLVERR : OKAY});
        void'(aw_model.pop_front());
        beat_in_burst = 0;
        burst_err     = 1'b0;
      end
    end
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid || cmd_valid || win_err) begin
        fail("port active in reset");
      end
      if (level != '0) begin
        fail($sformatf("level %0d in reset", level));
      end
      clear_model();
      cmd_valid_prev <= 1'b0;
      win_err_next = 1'b0;
    end else begin
      // Level, against the counts first_count this edge
      begin
        int high;
        int low;
        high = int'(cmds_accepted) - int'(cmds_popped);
        low  = int'(accepted_hist[LEVEL_LAG]) - int'(cmds_popped);
        if (int'(level) > high || int'(level) < low) begin
          fail($sformatf("level %0d outside %0d..%0d", level, low, high));
        end
        if (level > DEPTH) begin
          fail($sformatf("level %0d above depth", level));
        end
      end

      // Head stable while not taken
      if (cmd_valid_prev && !cmd_ready_prev) begin
        if (!cmd_valid || cmd != cmd_prev) begin
          fail("head command changed first_count it was taken");
        end
      end
      cmd_valid_prev <= cmd_valid;
      cmd_ready_prev <= cmd_ready;
      cmd_prev       <= cmd;

      // Responses first_count requests, so that a same-cycle answer fails
      if (bvalid && bready) begin
        if (b_model.size() == 0) begin
          fail("B response without a finished burst");
        end else begin
          b_rec_t expected;
          expected = b_model.pop_front();
          if (bid != expected.id || bresp != expected.resp) begin
            fail($sformatf(
                 "B id %0h resp %0d, expected id %0h resp %0d",
                 bid,
                 bresp,
                 expected.id,
                 expected.resp
                 ));
          end
          if (bresp == SLVERR) total_slverr++;
        end
      end
      // A window error follows its SLVERR write response or last read beat
      if (win_err !== win_err_next) begin
        fail("win_err does not follow the SLVERR response of the cycle before");
      end
      if (win_err) win_err_count++;
      win_err_next = (bvalid && bready && bresp == SLVERR) || (rvalid && rready && rlast);

      if (rvalid && rready) begin
        if (r_model.size() == 0) begin
          fail("R beat without a read burst");
        end else begin
          if (rid != r_model[0].id || rdata != '0 || rresp != SLVERR ||
              rlast != (r_beat + 1 == r_model[0].beats)) begin
            fail($sformatf(
                 "R beat %0d id %0h data %0h resp %0d last %0d", r_beat, rid, rdata, rresp, rlast));
          end
          r_beat++;
          if (r_beat == r_model[0].beats) begin
            void'(r_model.pop_front());
            r_beat = 0;
          end
        end
      end

      if (cmd_valid && cmd_ready) begin
        if (cmd_model.size() == 0) begin
          fail("command popped that was never written");
        end else begin
          logic [CMD_W-1:0] expected;
          expected = cmd_model.pop_front();
          if (CMD_W'(cmd) !== expected) begin
            fail($sformatf("command %0d: got %h expected %h", cmds_popped, cmd, expected));
          end
        end
        cmds_popped++;
      end

      if (err.valid) begin
        if (err_model.size() == 0) begin
          fail($sformatf("unexpected FIFO error report row %0d", err.row));
        end else begin
          err_rec_t expected;
          expected = err_model.pop_front();
          if (err.array != ARR_CMD_FIFO || err.double != expected.double ||
              err.row != ROW_W'(expected.row) || err.syndrome == '0) begin
            fail($sformatf(
                 "error report array %s double %0d row %0d syndrome %0h",
                 err.array.name(),
                 err.double,
                 err.row,
                 err.syndrome
                 ));
          end
        end
      end

      if (wvalid && !wready && cmds_accepted - cmds_popped == DEPTH && asm_pos == 3) begin
        full_stall_cycles++;
      end

      if (awvalid && awready) begin
        aw_handshakes++;
        aw_model.push_back('{id: awid, beats: int'(awlen) + 1, size_bad: awsize != 3'd3});
        total_bursts++;
      end
      if (wvalid && wready) begin
        w_handshakes++;
        w_data_model.push_back(wdata);
        w_strb_model.push_back(wstrb);
      end
      apply_beats();

      if (arvalid && arready) begin
        ar_handshakes++;
        r_model.push_back('{id: arid, beats: int'(arlen) + 1});
        total_reads++;
      end

      for (int i = LEVEL_LAG; i > 0; i--) accepted_hist[i] = accepted_hist[i-1];
      accepted_hist[0] = cmds_accepted;
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  int unsigned bready_pct;
  int unsigned rready_pct;
  int unsigned pop_pct;

  // Ready signals change at the falling edge
  initial begin
    bready    = 1'b0;
    rready    = 1'b0;
    cmd_ready = 1'b0;
    forever begin
      @(negedge clk);
      bready    = ($urandom_range(99) < bready_pct);
      rready    = ($urandom_range(99) < rready_pct);
      cmd_ready = ($urandom_range(99) < pop_pct);
    end
  end

  task automatic idle_manager();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    awid    = '0;
    awaddr  = '0;
    awlen   = '0;
    awsize  = 3'd3;
    awburst = 2'd1;
    wdata   = '0;
    wstrb   = '0;
    wlast   = 1'b0;
    arid    = '0;
    araddr  = '0;
    arlen   = '0;
    arsize  = 3'd3;
    arburst = 2'd1;
  endtask

  // Waits for the monitor to count the handshake, then for the falling edge.
  // Ready is not sampled here at the rising edge, because the simulators
  // differ in whether a process resumed at that edge sees the design's new
  // register values.
  task automatic wait_handshake(ref int unsigned count);
    int unsigned start;
    start = count;
    wait (count != start);
    @(negedge clk);
  endtask

  task automatic drive_aw(burst_c plan[$]);
    foreach (plan[i]) begin
      repeat (plan[i].aw_gap) @(negedge clk);
      awvalid = 1'b1;
      awid    = plan[i].id;
      awaddr  = AXI_ADDR_W'($urandom);
      awlen   = plan[i].len;
      awsize  = plan[i].size;
      awburst = plan[i].kind;
      wait_handshake(aw_handshakes);
      awvalid = 1'b0;
    end
  endtask

  task automatic drive_w(burst_c plan[$]);
    foreach (plan[i]) begin
      foreach (plan[i].data[j]) begin
        repeat (plan[i].gap[j]) @(negedge clk);
        wvalid = 1'b1;
        wdata  = plan[i].data[j];
        wstrb  = plan[i].strb[j];
        wlast  = (j == plan[i].data.size() - 1);
        wait_handshake(w_handshakes);
        wvalid = 1'b0;
      end
    end
  endtask

  task automatic drive_ar(int unsigned count);
    repeat (count) begin
      repeat ($urandom_range(40)) @(negedge clk);
      arvalid = 1'b1;
      arid    = AXI_ID_W'($urandom);
      araddr  = AXI_ADDR_W'($urandom);
      arlen   = ($urandom_range(3) == 0) ? 8'($urandom) : 8'($urandom_range(7));
      arsize  = 3'($urandom);
      arburst = 2'($urandom_range(2));
      wait_handshake(ar_handshakes);
      arvalid = 1'b0;
    end
  endtask

  function automatic void make_plan(ref burst_c plan[$], input int unsigned count,
                                    input bit allow_errors, input bit allow_gaps,
                                    input int unsigned fixed_beats);
    plan.delete();
    repeat (count) begin
      burst_c burst;
      burst = new(fixed_beats != 0 ? fixed_beats : random_beats(), allow_errors, allow_gaps);
      plan.push_back(burst);
    end
  endfunction

  // Waits until every request has been answered and, when popping, every
  // command delivered
  task automatic wait_quiet(bit expect_empty);
    int unsigned cycles;
    cycles = 0;
    while (aw_model.size() != 0 || b_model.size() != 0 || r_model.size() != 0 ||
           w_data_model.size() != 0 || (expect_empty && cmd_model.size() != 0)) begin
      @(posedge clk);
      cycles++;
      if (cycles > TIMEOUT) begin
        fail("timeout waiting for traffic to drain");
        return;
      end
    end
    repeat (8) @(posedge clk);
    if (expect_empty && (level != '0 || cmd_valid)) begin
      fail($sformatf("FIFO not empty at rest: level %0d", level));
    end
    if (!expect_empty && level != 10'(cmds_accepted - cmds_popped)) begin
      fail($sformatf("level %0d at rest, expected %0d", level, cmds_accepted - cmds_popped));
    end
  endtask

  task automatic run_traffic(int unsigned bursts, int unsigned reads, bit allow_errors,
                             bit allow_gaps);
    burst_c plan[$];
    make_plan(plan, bursts, allow_errors, allow_gaps, 0);
    fork
      drive_aw(plan);
      drive_w(plan);
      drive_ar(reads);
    join
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic test_random(string name, int unsigned bursts, int unsigned pop, int unsigned b,
                             int unsigned r, bit gaps);
    int unsigned first_count;
    first_count = total_cmds;
    pop_pct     = pop;
    bready_pct  = b;
    rready_pct  = r;
    run_traffic(bursts, bursts / 4, 1'b1, gaps);
    pop_pct = 100;
    wait_quiet(1'b1);
    $display("%t: %s: %0d commands", $time, name, total_cmds - first_count);
  endtask

  // Fills the FIFO, then checks that the fourth beat of the next command
  // waits with WREADY low until a command is taken
  task automatic test_fill();
    burst_c plan[$];
    int unsigned cycles;
    pop_pct    = 0;
    bready_pct = 100;
    make_plan(plan, (DEPTH + 4) / 4, 1'b0, 1'b0, 16);
    full_stall_cycles = 0;
    fork
      begin
        drive_aw(plan);
      end
      begin
        drive_w(plan);
      end
      begin
        cycles = 0;
        while (!(cmds_accepted - cmds_popped == DEPTH && asm_pos == 3) && cycles < TIMEOUT) begin
          @(posedge clk);
          cycles++;
        end
        repeat (64) @(posedge clk);
        if (level != 10'(DEPTH)) fail($sformatf("level %0d when full", level));
        if (full_stall_cycles < 60) fail($sformatf("WREADY stall %0d cycles", full_stall_cycles));
        if (cmds_accepted - cmds_popped != DEPTH || asm_pos != 3) begin
          fail("a beat was taken while the FIFO was full");
        end
        $display("%t: fill: level %0d, WREADY held low %0d cycles", $time, level,
                 full_stall_cycles);
        pop_pct = 100;
        repeat (4) @(posedge clk);
        pop_pct = 30;
      end
    join
    pop_pct = 100;
    wait_quiet(1'b1);
  endtask

  // Pops at full rate behind back-to-back commands
  task automatic test_throughput();
    burst_c plan[$];
    int unsigned start;
    int unsigned first_count;
    pop_pct    = 100;
    bready_pct = 100;
    make_plan(plan, 8, 1'b0, 1'b0, 256);
    first_count = cmds_popped;
    start = $time;
    fork
      drive_aw(plan);
      drive_w(plan);
    join
    wait_quiet(1'b1);
    $display("%t: throughput: %0d commands in %0d cycles", $time, cmds_popped - first_count,
             ($time - start) / 10);
  endtask

  // Upsets in commands waiting in the RAM. The first commands sit in the
  // head slots, so later ones are hit.
  task automatic test_ecc();
    burst_c plan[$];
    int unsigned base_row;
    int unsigned single_bit;
    int unsigned double_bits[2];
    pop_pct    = 0;
    bready_pct = 100;
    base_row   = cmds_accepted % DEPTH;
    make_plan(plan, 4, 1'b0, 1'b0, 8);
    fork
      drive_aw(plan);
      drive_w(plan);
    join
    wait_quiet(1'b0);
    if (!hf_mem_backdoor_pkg::exists(ARR_CMD_FIFO, 0)) begin
      fail("command FIFO RAM not reachable through the backdoor");
      pop_pct = 100;
      wait_quiet(1'b1);
      return;
    end

    single_bit = $urandom_range(CMD_W + secded_check_w(CMD_W) - 1);
    hf_mem_backdoor_pkg::flip(ARR_CMD_FIFO, 0, (base_row + 4) % DEPTH, single_bit);
    err_model.push_back('{double: 1'b0, row: (base_row + 4) % DEPTH});

    // Two data bits outside the opcode byte
    double_bits[0] = $urandom_range(8, 127);
    double_bits[1] = $urandom_range(128, CMD_W - 1);
    hf_mem_backdoor_pkg::flip2(ARR_CMD_FIFO, 0, (base_row + 6) % DEPTH, double_bits[0],
                               double_bits[1]);
    err_model.push_back('{double: 1'b1, row: (base_row + 6) % DEPTH});
    cmd_model[6][double_bits[0]] = ~cmd_model[6][double_bits[0]];
    cmd_model[6][double_bits[1]] = ~cmd_model[6][double_bits[1]];
    cmd_model[6][7:0] = 8'hff;

    pop_pct = 50;
    wait_quiet(1'b1);
    if (err_model.size() != 0) fail("FIFO upset not reported");
    $display("%t: ecc: single bit %0d, double bits %0d %0d", $time, single_bit, double_bits[0],
             double_bits[1]);
  endtask

  // Reset lands in the middle of bursts, with requests still presented,
  // and a burst starts in the first cycle after reset ends
  task automatic test_reset();
    burst_c plan [$];
    burst_c first[$];
    pop_pct    = 40;
    bready_pct = 70;
    rready_pct = 70;
    make_plan(plan, 40, 1'b1, 1'b1, 0);
    fork
      begin
        fork
          drive_aw(plan);
          drive_w(plan);
          drive_ar(20);
        join
      end
      begin
        repeat ($urandom_range(30, 300)) @(posedge clk);
      end
    join_any
    disable fork;

    #2;
    rst_n   = 1'b0;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    arvalid = 1'b1;
    wstrb   = 8'hff;
    repeat (4) @(negedge clk);

    make_plan(first, 1, 1'b0, 1'b0, 4);
    idle_manager();
    rst_n = 1'b1;
    fork
      drive_aw(first);
      drive_w(first);
    join
    pop_pct = 100;
    wait_quiet(1'b1);
    if (total_cmds == 0) fail("no command after reset");
    $display("%t: reset in mid-burst, first access after reset done", $time);
  endtask

  initial begin
    errors = 0;
    total_cmds = 0;
    total_bursts = 0;
    total_slverr = 0;
    total_reads = 0;
    total_partial = 0;
    win_err_count = 0;
    bready_pct = 100;
    rready_pct = 100;
    pop_pct = 100;
    idle_manager();
    clear_model();
    rst_n = 1'b0;
    apply_reset(4);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_random("random, free flow", 300, 100, 100, 100, 1'b0);
    test_random("random, backpressure", 300, 30, 40, 40, 1'b1);
    test_random("random, slow pop", 150, 5, 20, 20, 1'b1);
    test_throughput();
    test_fill();
    test_ecc();
    test_reset();
    test_random("random after reset", 200, 60, 60, 60, 1'b1);

    $display("bursts %0d, commands %0d, SLVERR %0d, unused beats %0d, reads %0d, win_err %0d",
             total_bursts, total_cmds, total_slverr, total_partial, total_reads, win_err_count);
    if (total_slverr == 0 || total_reads == 0 || total_partial == 0) begin
      fail("random traffic missed error bursts or reads");
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "tb_cmd_axi failed");
    end
    $finish;
  end

  initial begin
    #(TIMEOUT * 40);
    $display("FAIL: global timeout");
    $fatal(1, "tb_cmd_axi timed out");
  end

endmodule
