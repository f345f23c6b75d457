// =============================================================================
// tb_secded.sv : SECDED encoder and decoder unit test
// =============================================================================

module tb_secded;

  int unsigned errors = 0;
  int unsigned checks = 0;

  // ===========================================================================
  // One checker per data width
  // ===========================================================================

  for (genvar g = 0; g < 8; g++) begin : g_width
    localparam int unsigned WIDTHS[8] = '{88, 23, 20, 29, 18, 8, 64, 247};
    localparam int unsigned DATA_W = WIDTHS[g];
    localparam int unsigned CHECK_W = hf_pkg::secded_check_w(DATA_W);
    localparam int unsigned CODE_W = DATA_W + CHECK_W;

    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] code;
    logic [CODE_W-1:0] received;
    logic [DATA_W-1:0] corrected;
    logic [hf_pkg::SYND_W-1:0] syndrome;
    logic single;
    logic double;

    hf_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_i(data),
        .code_o(code)
    );

    hf_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .code_i    (received),
        .data_o    (corrected),
        .syndrome_o(syndrome),
        .single_o  (single),
        .double_o  (double)
    );

    // Reference columns: odd weight of three or more, sorted by weight then value
    int unsigned column[CODE_W];

    function automatic void build_columns();
      int unsigned candidates[$];
      for (int unsigned value = 1; value < (1 << CHECK_W); value++) begin
        if ($countones(value) >= 3 && $countones(value) % 2 == 1) begin
          candidates.push_back(value);
        end
      end
      candidates.sort() with ($countones(item) * (1 << 16) + item);
      for (int unsigned i = 0; i < DATA_W; i++) begin
        column[i] = candidates[i];
      end
      for (int unsigned j = 0; j < CHECK_W; j++) begin
        column[DATA_W+j] = 1 << j;
      end
    endfunction

    function automatic logic [CODE_W-1:0] reference_code(logic [DATA_W-1:0] value);
      logic [CHECK_W-1:0] check = '0;
      for (int unsigned i = 0; i < DATA_W; i++) begin
        if (value[i]) check ^= CHECK_W'(column[i]);
      end
      return {check, value};
    endfunction

    task automatic expect_equal(string what, logic [255:0] got, logic [255:0] want);
      checks++;
      if (got !== want) begin
        errors++;
        if (errors < 20) $error("width %0d %s: got %h want %h", DATA_W, what, got, want);
      end
    endtask

    task automatic run();
      logic [CODE_W-1:0] good;
      int unsigned first;
      int unsigned second;
      build_columns();
      for (int trial = 0; trial < 200; trial++) begin
        for (int unsigned w = 0; w < DATA_W; w++) data[w] = 1'($urandom());
        if (trial == 0) data = '0;
        if (trial == 1) data = '1;
        #1;
        good = reference_code(data);
        expect_equal("code", code, good);

        received = code;
        #1;
        expect_equal("clean data", corrected, data);
        expect_equal("clean flags", {single, double, syndrome}, '0);

        // Every single-bit upset, data or check
        for (int unsigned b = 0; b < CODE_W; b++) begin
          received = good;
          received[b] ^= 1'b1;
          #1;
          expect_equal("single data", corrected, data);
          expect_equal("single flags", {single, double}, 2'b10);
          expect_equal("single syndrome", syndrome, hf_pkg::SYND_W'(column[b]));
        end

        // Random double-bit upsets
        for (int k = 0; k < 40; k++) begin
          first = $urandom_range(CODE_W - 1);
          do second = $urandom_range(CODE_W - 1); while (second == first);
          received = good;
          received[first] ^= 1'b1;
          received[second] ^= 1'b1;
          #1;
          expect_equal("double flags", {single, double}, 2'b01);
          expect_equal("double syndrome", syndrome,
                       hf_pkg::SYND_W'(column[first] ^ column[second]));
        end
      end
    endtask
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    g_width[0].run();
    g_width[1].run();
    g_width[2].run();
    g_width[3].run();
    g_width[4].run();
    g_width[5].run();
    g_width[6].run();
    g_width[7].run();
    if (errors == 0 && checks > 0) begin
      $display("tb_secded: %0d checks", checks);
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1, "tb_secded: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
