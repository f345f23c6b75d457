// =============================================================================
// hf_ag_bank_formal_tb.sv : random requests for the bank harness
// =============================================================================

module hf_ag_bank_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     lk_req;
  logic [       BANK_W-1:0] lk_bank;
  logic                     op_valid;
  hf_wq_op_t                op;
  logic                     op_eligible;
  logic                     rd_valid;
  hf_rd_req_t               rd_req;
  hf_bank_acc_t             clean;
  hf_bank_acc_t             scrub;
  logic [  WORD_DATA_W-1:0] up_data;

  int unsigned done = 0;
  logic        popped = 1'b0;
  logic        granted = 1'b0;
  int unsigned near = 0;

  always #5 clk = !clk;

  hf_ag_bank_formal u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lk_req_i       (lk_req),
      .lk_bank_i      (lk_bank),
      .op_valid_i     (op_valid),
      .op_i           (op),
      .op_eligible_i  (op_eligible),
      .op_code_i      ('0),
      .op_next_valid_i(1'b0),
      .op_next_i      ('0),
      .op_next_code_i ('0),
      .rd_valid_i     (rd_valid),
      .rd_req_i       (rd_req),
      .rd_next_valid_i(1'b0),
      .rd_next_req_i  (rd_req),
      .clean_i        (clean),
      .clean_code_i   ('0),
      .scrub_i        (scrub),
      .scrub_free_i   (1'b0),
      .sweep_busy_i   (1'b0),
      .up_data_i      (up_data),
      .up_syndrome_i  ('0),
      .up_single_i    (1'b0),
      .up_double_i    (1'b0),
      .merge_code_i   ('0)
  );

  // A queue head stays until it is performed, a read until it is granted
  task automatic drive();
    lk_req  = $urandom_range(1) && u_harness.init_done;
    lk_bank = BANK_W'($urandom);
    if (!op_valid || popped) begin
      op_valid      = ($urandom_range(2) == 0);
      op            = '0;
      op.array      = ARR_ENT_L16;
      op.bank       = BANK_W'($urandom);
      op.row        = ROW_W'($urandom_range(1));
      op.lanes      = ($urandom_range(1) == 0) ? '1 : LANES'($urandom);
    end
    op_eligible = op_valid;
    if (!rd_valid || granted) begin
      rd_valid      = ($urandom_range(5) == 0);
      rd_req.array  = ARR_ENT_L16;
      rd_req.bank   = BANK_W'($urandom);
      rd_req.row    = ROW_W'($urandom_range(1));
    end
    clean   = '0;
    scrub   = '0;
    up_data = WORD_DATA_W'($urandom);
  endtask

  initial begin
    rst_n    = 1'b0;
    op_valid = 1'b0;
    rd_valid = 1'b0;
    drive();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      popped  = u_harness.op_done;
      granted = u_harness.rd_gnt;
      done += int'(rst_n && u_harness.op_done);
      near += int'(rst_n && u_harness.op_done && lk_req);
      #1;
      drive();
    end
    $display("bank harness: %0d operations performed, %0d beside a lookup", done, near);
    if (near == 0) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
