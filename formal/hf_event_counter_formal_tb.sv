// =============================================================================
// hf_event_counter_formal_tb.sv : random stimulus for the counter harness
// =============================================================================

module hf_event_counter_formal_tb;

  localparam int unsigned WIDTH = 12;
  localparam int unsigned LOW_W = 4;
  localparam int unsigned CYCLES = 60000;
  localparam int unsigned RESET_AT = 31000;

  logic             clk = 1'b0;
  logic             rst_n;
  logic [      1:0] clear;
  logic [      1:0] inc;
  logic [WIDTH-1:0] value     [2];
  int unsigned      wraps = 0;
  int unsigned      saturated = 0;

  always #5 clk = !clk;

  // A narrow counter, so that its low and high parts carry often: one that
  // wraps and one that saturates
  for (genvar i = 0; i < 2; i++) begin : g_harness
    hf_event_counter_formal #(
        .WIDTH   (WIDTH),
        .LOW_W   (LOW_W),
        .SATURATE(i == 1)
    ) u_harness (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .clear_i(clear[i]),
        .inc_i  (inc[i]),
        .value_o(value[i])
    );
  end

  // Dense and sparse runs of steps, and rare clears
  task automatic drive(int unsigned cycle);
    for (int i = 0; i < 2; i++) begin
      clear[i] = ($urandom_range(4999) == 0);
      inc[i]   = ($urandom_range(9) < ((cycle / 3000) % 2 == 0 ? 9 : 3));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    clear = '0;
    inc   = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        #2 rst_n = 1'b1;
      end
      drive(cycle);
      if (rst_n && (value[0] == '1) && inc[0] && !clear[0]) begin
        wraps++;
      end
      if (rst_n && (value[1] == '1) && inc[1] && !clear[1]) begin
        saturated++;
      end
    end
    if (wraps == 0 || saturated == 0) begin
      $error("stimulus reached %0d wraps and %0d saturated steps", wraps, saturated);
    end
    $display("TEST PASSED: %0d wraps, %0d saturated steps", wraps, saturated);
    $finish;
  end

endmodule
