// =============================================================================
// hf_ag_secded_formal_tb.sv : random words for the SECDED harness
// =============================================================================

module hf_ag_secded_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WIDTHS = 5;
  localparam int unsigned DATA_WIDTH[WIDTHS] = '{WORD_DATA_W, HDR_DATA_W, NH_DATA_W, GROUPE_DATA_W,
                                                 BUCKETE_DATA_W};

  logic clk = 1'b0;
  logic rst_n;
  int unsigned doubles = 0;

  always #5 clk = !clk;

  // None, one or two flipped bits of a code
  function automatic logic [127:0] flip(int unsigned width);
    logic [127:0] bits;
    int unsigned  pick;
    int unsigned  first;
    int unsigned  second;
    bits  = '0;
    pick  = $urandom_range(2);
    first = $urandom_range(width - 1);
    if (pick >= 1) begin
      bits[first] = 1'b1;
    end
    if (pick == 2) begin
      second = (first + 1 + $urandom_range(width - 2)) % width;
      bits[second] = 1'b1;
    end
    return bits;
  endfunction

  for (genvar w = 0; w < WIDTHS; w++) begin : g_width
    localparam int unsigned DATA_W = DATA_WIDTH[w];
    localparam int unsigned CODE_W = DATA_W + secded_check_w(DATA_W);

    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] flips;

    hf_ag_secded_formal #(
        .DATA_W(DATA_W)
    ) u_harness (
        .clk_i (clk),
        .rst_ni(rst_n),
        .data_i(data),
        .flip_i(flips)
    );

    always @(negedge clk) begin
      data  <= DATA_W'({$urandom, $urandom, $urandom, $urandom});
      flips <= CODE_W'(flip(CODE_W));
      if (u_harness.double) begin
        doubles += 1;
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("SECDED harness: %0d double-bit words flagged", doubles);
    if (doubles == 0) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
