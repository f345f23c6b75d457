// =============================================================================
// hf_ag_mem_formal_tb.sv : random accesses for the banked RAM harness
// =============================================================================

module hf_ag_mem_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WIDTH = 4;
  localparam int unsigned ROWS = 2;

  logic                                    clk = 1'b0;
  logic                                    rst_n;
  hf_bank_acc_t                            lk_acc;
  hf_bank_acc_t                            up_acc;
  logic                                    up_we;
  logic                                    up_all;
  logic         [    WIDTH-1:0]            up_wdata;
  logic         [NUM_BANKS-1:0]            sw_req;
  logic         [NUM_BANKS-1:0][ROW_W-1:0] sw_row;
  logic         [   BANK_W-1:0]            watch_bank;
  logic         [    ROW_W-1:0]            watch_row;
  int unsigned                             checks = 0;

  always #5 clk = !clk;

  // Both lookup read paths, the registered one with the sweep
  hf_ag_mem_formal #(
      .LK_OUT_REG(1'b1),
      .SWEEP     (1'b1),
      .WIDTH     (WIDTH),
      .ROWS      (ROWS)
  ) u_reg (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .lk_acc_i    (lk_acc),
      .up_acc_i    (up_acc),
      .up_we_i     (up_we),
      .up_all_i    (up_all),
      .up_wdata_i  (up_wdata),
      .sw_req_i    (sw_req),
      .sw_row_i    (sw_row),
      .watch_bank_i(watch_bank),
      .watch_row_i (watch_row)
  );

  hf_ag_mem_formal #(
      .LK_OUT_REG(1'b0),
      .SWEEP     (1'b0),
      .WIDTH     (WIDTH),
      .ROWS      (ROWS)
  ) u_comb (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .lk_acc_i    (lk_acc),
      .up_acc_i    (up_acc),
      .up_we_i     (up_we),
      .up_all_i    (up_all),
      .up_wdata_i  (up_wdata),
      .sw_req_i    (sw_req),
      .sw_row_i    (sw_row),
      .watch_bank_i(watch_bank),
      .watch_row_i (watch_row)
  );

  // Each cycle takes a lookup, an update in another bank and sweep reads,
  // all on a few words so that reads often follow writes of the same word
  task automatic drive(int unsigned cycle);
    logic all;
    all         = (cycle < 8);
    lk_acc.req  = !all && ($urandom_range(3) != 0);
    lk_acc.bank = BANK_W'($urandom_range(3));
    lk_acc.row  = ROW_W'($urandom_range(ROWS - 1));
    up_acc.req  = all || ($urandom_range(1) == 0);
    up_acc.bank = BANK_W'($urandom_range(3));
    up_acc.row  = ROW_W'($urandom_range(ROWS - 1));
    if (lk_acc.req && up_acc.bank == lk_acc.bank) begin
      up_acc.bank = up_acc.bank + 1'b1;
    end
    up_we    = all || ($urandom_range(1) == 0);
    up_all   = all;
    up_wdata = WIDTH'($urandom);
    for (int b = 0; b < NUM_BANKS; b++) begin
      sw_req[b] = ($urandom_range(1) == 0);
      sw_row[b] = ROW_W'($urandom_range(ROWS - 1));
    end
  endtask

  initial begin
    rst_n      = 1'b0;
    watch_bank = BANK_W'($urandom_range(3));
    watch_row  = ROW_W'($urandom_range(ROWS - 1));
    drive(0);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      checks += int'(u_reg.lk_check_q[1]) + int'(u_reg.up_check_q[1]) +
          int'(u_reg.sw_check_q[1]) + int'(u_comb.lk_check_q[0]);
      #1;
      drive(cycle);
    end
    $display("banked RAM harness: %0d reads of the watched word compared", checks);
    if (checks == 0) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
