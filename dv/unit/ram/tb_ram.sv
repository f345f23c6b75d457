// =============================================================================
// tb_ram.sv : banked RAM, RAM wrappers and backdoor unit test
// =============================================================================

module tb_ram;

  import hf_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic check(string what, logic [511:0] got, logic [511:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors < 20) $error("%s: got %h want %h", what, got, want);
    end
  endtask

  // ===========================================================================
  // Banked RAM shapes: flops, deep and wide macro tiles, padded columns
  // ===========================================================================

  for (genvar g = 0; g < 4; g++) begin : g_banked
    localparam hf_array_e ARRAYS[4] = '{ARR_ENT_L24, ARR_HDR_L56, ARR_NH, ARR_GROUP};
    localparam int unsigned WIDTHS[4] = '{96, 29, 26, 300};
    localparam int unsigned DEPTHS[4] = '{4096, 4, 512, 64};
    localparam bit OUT_REG[4] = '{1'b1, 1'b1, 1'b0, 1'b1};
    localparam hf_array_e ARRAY = ARRAYS[g];
    localparam int unsigned WIDTH = WIDTHS[g];
    localparam int unsigned ROWS = DEPTHS[g];
    localparam int unsigned LK_LATENCY = OUT_REG[g] ? 2 : 1;
    localparam bit SWEEP = (g == 0);

    hf_bank_acc_t lk_acc;
    hf_bank_acc_t up_acc;
    logic up_we;
    logic [WIDTH-1:0] up_wdata;
    logic [WIDTH-1:0] lk_rdata;
    logic [WIDTH-1:0] up_rdata;
    logic [NUM_BANKS-1:0] sw_req;
    logic [NUM_BANKS-1:0][ROW_W-1:0] sw_row;
    logic [NUM_BANKS-1:0] sw_gnt;
    logic [NUM_BANKS-1:0][WIDTH-1:0] sw_rdata;

    logic [NUM_BANKS-1:0] up_hit;

    always_comb begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        up_hit[b] = up_acc.req && (up_acc.bank == BANK_W'(b));
      end
    end

    hf_banked_ram #(
        .ARRAY     (ARRAY),
        .WIDTH     (WIDTH),
        .ROWS      (ROWS),
        .LK_OUT_REG(OUT_REG[g]),
        .SWEEP     (SWEEP)
    ) u_dut (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .lk_acc_i  (lk_acc),
        .lk_rdata_o(lk_rdata),
        .up_acc_i  (up_acc),
        .up_hit_i  (up_hit),
        .up_we_i   (up_we),
        .up_all_i  (1'b0),
        .up_wdata_i(up_wdata),
        .up_rdata_o(up_rdata),
        .sw_req_i  (sw_req),
        .sw_row_i  (sw_row),
        .sw_gnt_o  (sw_gnt),
        .sw_rdata_o(sw_rdata)
    );

    // Reference contents; a missing row reads as X
    logic [WIDTH-1:0] model[int unsigned];

    function automatic logic [WIDTH-1:0] expected(int unsigned bank, int unsigned row);
      int unsigned key = bank * ROWS + row;
      return model.exists(key) ? model[key] : 'x;
    endfunction

    // A two-state simulator turns the unknown word of an unwritten row into an
    // arbitrary constant, so only written rows are compared there
    function automatic bit compared(int unsigned bank, int unsigned row);
`ifdef HF_TWO_STATE
      return model.exists(bank * ROWS + row);
`else
      return 1'b1;
`endif
    endfunction

    function automatic void written_rows(ref int unsigned keys[$]);
      int unsigned key;
      keys.delete();
      if (model.first(key)) begin
        do keys.push_back(key); while (model.next(key));
      end
    endfunction

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      for (int unsigned b = 0; b < WIDTH; b++) word[b] = 1'($urandom());
      return word;
    endfunction

    // Expected read data by cycle
    logic [WIDTH-1:0] lk_expect[$];
    logic [WIDTH-1:0] up_expect[$];
    bit lk_pending[$];
    bit up_pending[$];

    // Sweep reads: grants of the last cycle and expected data by cycle
    logic [NUM_BANKS-1:0] sw_expect_gnt;
    logic [NUM_BANKS-1:0] sw_pending[$];
    logic [NUM_BANKS-1:0][WIDTH-1:0] sw_expect[$];
    logic [NUM_BANKS-1:0] sw_compare[$];
    int unsigned sw_reads = 0;
    int unsigned sw_compared = 0;

    task automatic run(int unsigned cycles, int unsigned write_percent);
      int unsigned lk_bank;
      int unsigned up_bank;
      int unsigned row;
      lk_pending = '{LK_LATENCY{1'b0}};
      lk_expect  = '{LK_LATENCY{'0}};
      up_pending = '{2{1'b0}};
      up_expect  = '{2{'0}};
      sw_pending = '{2{'0}};
      sw_expect  = '{2{'0}};
      sw_compare = '{2{'0}};
      sw_req = '0;
      sw_row = '0;
      sw_expect_gnt = '0;
      for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
        logic [NUM_BANKS-1:0][WIDTH-1:0] sw_words;
        logic [NUM_BANKS-1:0] sw_done;
        logic [NUM_BANKS-1:0] sw_known;
        @(negedge clk);

        // Sweep grants of the accesses still applied, then their data
        check($sformatf("%s sweep grants", ARRAY.name()), sw_gnt, sw_expect_gnt);
        sw_done = sw_pending.pop_front();
        sw_words = sw_expect.pop_front();
        sw_known = sw_compare.pop_front();
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (sw_done[b]) sw_reads++;
          if (sw_done[b] && sw_known[b]) begin
            check($sformatf("%s sweep read bank %0d", ARRAY.name(), b), sw_rdata[b], sw_words[b]);
            sw_compared++;
          end
        end

        // Compare reads issued earlier
        if (lk_pending.pop_front())
          check($sformatf("%s lookup read", ARRAY.name()), lk_rdata, lk_expect.pop_front());
        else void'(lk_expect.pop_front());
        if (up_pending.pop_front())
          check($sformatf("%s update read", ARRAY.name()), up_rdata, up_expect.pop_front());
        else void'(up_expect.pop_front());

        // New accesses on different banks
        lk_acc = '0;
        up_acc = '0;
        up_we = 1'b0;
        up_wdata = 'x;
        lk_bank = $urandom_range(NUM_BANKS - 1);
        up_bank = (lk_bank + $urandom_range(1, NUM_BANKS - 1)) % NUM_BANKS;
        if ($urandom_range(99) < 70) begin
          row = $urandom_range(ROWS - 1);
          lk_acc = '{req: 1'b1, bank: BANK_W'(lk_bank), row: ROW_W'(row)};
          lk_expect.push_back(expected(lk_bank, row));
          lk_pending.push_back(compared(lk_bank, row));
        end else begin
          lk_expect.push_back('0);
          lk_pending.push_back(1'b0);
        end
        if ($urandom_range(99) < 70) begin
          row = $urandom_range(ROWS - 1);
          up_acc = '{req: 1'b1, bank: BANK_W'(up_bank), row: ROW_W'(row)};
          if ($urandom_range(99) < write_percent) begin
            up_we = 1'b1;
            up_wdata = random_word();
            model[up_bank*ROWS+row] = up_wdata;
            up_expect.push_back('0);
            up_pending.push_back(1'b0);
          end else begin
            up_expect.push_back(expected(up_bank, row));
            up_pending.push_back(compared(up_bank, row));
          end
        end else begin
          up_expect.push_back('0);
          up_pending.push_back(1'b0);
        end

        // Sweep reads in every bank that neither access uses
        sw_req = NUM_BANKS'($urandom());
        sw_expect_gnt = '0;
        sw_words = '0;
        sw_known = '0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          sw_row[b] = ROW_W'($urandom_range(ROWS - 1));
          if (SWEEP && sw_req[b] && !(lk_acc.req && lk_bank == b) &&
              !(up_acc.req && up_bank == b)) begin
            sw_expect_gnt[b] = 1'b1;
            sw_words[b] = expected(b, sw_row[b]);
            sw_known[b] = compared(b, sw_row[b]);
          end
        end
        sw_pending.push_back(sw_expect_gnt);
        sw_expect.push_back(sw_words);
        sw_compare.push_back(sw_known);
      end
      @(negedge clk);
      check($sformatf("%s sweep grants", ARRAY.name()), sw_gnt, sw_expect_gnt);
      lk_acc = '0;
      up_acc = '0;
      up_we  = 1'b0;
      sw_req = '0;
      repeat (3) @(negedge clk);
    endtask

    // Reads one word through the lookup path
    task automatic lookup_read(int unsigned bank, int unsigned row, output logic [WIDTH-1:0] word);
      @(negedge clk);
      lk_acc = '{req: 1'b1, bank: BANK_W'(bank), row: ROW_W'(row)};
      @(negedge clk);
      lk_acc = '0;
      if (LK_LATENCY == 2) @(negedge clk);
      word = lk_rdata;
    endtask

    task automatic backdoor();
      int unsigned keys[$];
      int unsigned bank;
      int unsigned row;
      int unsigned bits[$];
      logic [WIDTH-1:0] word;
      logic [WIDTH-1:0] want;
      check($sformatf("%s registered", ARRAY.name()), hf_mem_backdoor_pkg::exists(ARRAY, 0), 1);
      check($sformatf("%s rows", ARRAY.name()), hf_mem_backdoor_pkg::rows(ARRAY, 7), ROWS);
      check($sformatf("%s width", ARRAY.name()), hf_mem_backdoor_pkg::width(ARRAY, 3), WIDTH);
      written_rows(keys);
      keys.shuffle();
      for (int k = 0; k < 40 && k < keys.size(); k++) begin
        bank = keys[k] / ROWS;
        row  = keys[k] % ROWS;
        check($sformatf("%s peek", ARRAY.name()), hf_mem_backdoor_pkg::peek(ARRAY, bank, row),
              model[keys[k]]);

        // One or two flipped bits, seen by the next read
        hf_mem_backdoor_pkg::flip_random(ARRAY, bank, row, 1 + k % 2, bits);
        want = model[keys[k]];
        for (int i = 0; i < bits.size(); i++) want[bits[i]] = ~want[bits[i]];
        model[keys[k]] = want;
        lookup_read(bank, row, word);
        check($sformatf("%s read after flip", ARRAY.name()), word, want);
        check($sformatf("%s bits flipped", ARRAY.name()), $countones(word ^ expected(bank, row)),
              0);
        check($sformatf("%s flip count", ARRAY.name()), bits.size(), 1 + k % 2);
      end

      // Unwritten rows read as unknown, which a two-state simulator cannot show
`ifndef HF_TWO_STATE
      for (int unsigned r = 0; r < ROWS; r++) begin
        if (!model.exists(r)) begin
          check($sformatf("%s unwritten", ARRAY.name()), $isunknown(
                hf_mem_backdoor_pkg::peek(ARRAY, 0, r)), 1);
          break;
        end
      end
`endif
    endtask
  end

  // ===========================================================================
  // One-read one-write shapes
  // ===========================================================================

  for (genvar g = 0; g < 3; g++) begin : g_rf
    localparam hf_array_e ARRAYS[3] = '{ARR_CPL_FIFO, ARR_FREE_L24, ARR_META_L32};
    localparam int unsigned WIDTHS[3] = '{72, 46, 100};
    localparam int unsigned DEPTHS[3] = '{256, 32, 64};
    localparam hf_array_e ARRAY = ARRAYS[g];
    localparam int unsigned WIDTH = WIDTHS[g];
    localparam int unsigned DEPTH = DEPTHS[g];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic we;
    logic re;
    logic [ADDR_W-1:0] waddr;
    logic [ADDR_W-1:0] raddr;
    logic [WIDTH-1:0] wdata;
    logic [WIDTH-1:0] rdata;

    hf_ram_1r1w #(
        .ARRAY(ARRAY),
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk_i  (clk),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );

    logic [WIDTH-1:0] model[int unsigned];

    function automatic void written_rows(ref int unsigned keys[$]);
      int unsigned key;
      keys.delete();
      if (model.first(key)) begin
        do keys.push_back(key); while (model.next(key));
      end
    endfunction

    task automatic run(int unsigned cycles);
      int unsigned keys[$];
      bit pending = 1'b0;
      logic [WIDTH-1:0] want;
      we = 1'b0;
      re = 1'b0;
      for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
        @(negedge clk);
        if (pending) check($sformatf("%s read", ARRAY.name()), rdata, want);
        pending = 1'b0;
        we = $urandom_range(99) < 50;
        re = $urandom_range(99) < 60;
        waddr = ADDR_W'($urandom_range(DEPTH - 1));
        do raddr = ADDR_W'($urandom_range(DEPTH - 1)); while (we && raddr == waddr);
        for (int unsigned b = 0; b < WIDTH; b++) wdata[b] = 1'($urandom());
        if (re) begin
`ifdef HF_TWO_STATE
          pending = model.exists(raddr);
`else
          pending = 1'b1;
`endif
          want = model.exists(raddr) ? model[raddr] : 'x;
        end
        if (we) model[waddr] = wdata;
      end
      @(negedge clk);
      if (pending) check($sformatf("%s read", ARRAY.name()), rdata, want);
      we = 1'b0;
      re = 1'b0;

      // Backdoor on the update-side memory
      written_rows(keys);
      for (int i = 0; i < keys.size(); i++) begin
        check($sformatf("%s peek", ARRAY.name()), hf_mem_backdoor_pkg::peek(ARRAY, 0, keys[i]),
              model[keys[i]]);
      end
      for (int i = 0; i < 8 && i < keys.size(); i++) begin
        hf_mem_backdoor_pkg::flip(ARRAY, 0, keys[i], keys[i] % WIDTH);
        model[keys[i]][keys[i]%WIDTH] = ~model[keys[i]][keys[i]%WIDTH];
        @(negedge clk);
        re = 1'b1;
        raddr = ADDR_W'(keys[i]);
        @(negedge clk);
        re = 1'b0;
        @(negedge clk);
        check($sformatf("%s read after flip", ARRAY.name()), rdata, model[keys[i]]);
      end
    endtask
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    g_banked[0].lk_acc = '0;
    g_banked[0].up_acc = '0;
    g_banked[1].lk_acc = '0;
    g_banked[1].up_acc = '0;
    g_banked[2].lk_acc = '0;
    g_banked[2].up_acc = '0;
    g_banked[3].lk_acc = '0;
    g_banked[3].up_acc = '0;
    g_rf[0].we = 1'b0;
    g_rf[0].re = 1'b0;
    g_rf[1].we = 1'b0;
    g_rf[1].re = 1'b0;
    g_rf[2].we = 1'b0;
    g_rf[2].re = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    fork
      g_banked[0].run(3000, 60);
      g_banked[1].run(600, 40);
      g_banked[2].run(3000, 50);
      g_banked[3].run(2000, 50);
      g_rf[0].run(2000);
      g_rf[1].run(500);
      g_rf[2].run(1000);
    join
    $display("tb_ram: %0d sweep reads, %0d of them compared", g_banked[0].sw_reads,
             g_banked[0].sw_compared);
    check("sweep reads made", g_banked[0].sw_reads > 1000, 1);
    g_banked[0].backdoor();
    g_banked[1].backdoor();
    g_banked[2].backdoor();
    g_banked[3].backdoor();

    if (errors == 0 && checks > 1000) begin
      $display("tb_ram: %0d checks", checks);
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1, "tb_ram: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
