// =============================================================================
// hf_ag_bank_formal.sv : lookup bank priority at the array write port
// =============================================================================

`include "hf_assert.svh"

module hf_ag_bank_formal
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic              lk_req_i,
    input logic [BANK_W-1:0] lk_bank_i,

    input logic                   op_valid_i,
    input hf_wq_op_t              op_i,
    input logic                   op_eligible_i,
    input logic      [WORD_W-1:0] op_code_i,
    input logic                   op_next_valid_i,
    input hf_wq_op_t              op_next_i,
    input logic      [WORD_W-1:0] op_next_code_i,

    input logic       rd_valid_i,
    input hf_rd_req_t rd_req_i,
    input logic       rd_next_valid_i,
    input hf_rd_req_t rd_next_req_i,

    input hf_bank_acc_t              clean_i,
    input logic         [WORD_W-1:0] clean_code_i,
    input hf_bank_acc_t              scrub_i,
    input logic                      scrub_free_i,
    input logic                      sweep_busy_i,

    input logic [WORD_DATA_W-1:0] up_data_i,
    input logic [     SYND_W-1:0] up_syndrome_i,
    input logic                   up_single_i,
    input logic                   up_double_i,
    input logic [     WORD_W-1:0] merge_code_i
);

  logic                       op_done;
  logic                       rd_gnt;
  logic                       rd_rsp_valid;
  hf_rd_rsp_t                 rd_rsp;
  logic                       clean_gnt;
  logic                       scrub_gnt;
  hf_bank_acc_t               scrub_rmw;
  hf_bank_acc_t               up_acc;
  logic                       up_we;
  logic                       up_all;
  logic         [WORD_W-1:0]  up_wdata;
  logic         [WORD_DATA_W-1:0] merge_data;
  logic                       init_done;
  hf_err_rpt_t                err;

  hf_bank_sched #(
      .ARRAY (ARR_ENT_L16),
      .DATA_W(WORD_DATA_W),
      .CODE_W(WORD_W),
      .ROWS  (2),
      .LANES (LANES)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lk_req_i       (lk_req_i),
      .lk_bank_i      (lk_bank_i),
      .op_valid_i     (op_valid_i),
      .op_i           (op_i),
      .op_eligible_i  (op_eligible_i),
      .op_code_i      (op_code_i),
      .op_done_o      (op_done),
      .op_next_valid_i(op_next_valid_i),
      .op_next_i      (op_next_i),
      .op_next_code_i (op_next_code_i),
      .rd_valid_i     (rd_valid_i),
      .rd_req_i       (rd_req_i),
      .rd_next_valid_i(rd_next_valid_i),
      .rd_next_req_i  (rd_next_req_i),
      .rd_gnt_o       (rd_gnt),
      .rd_rsp_valid_o (rd_rsp_valid),
      .rd_rsp_o       (rd_rsp),
      .clean_i        (clean_i),
      .clean_code_i   (clean_code_i),
      .clean_gnt_o    (clean_gnt),
      .scrub_i        (scrub_i),
      .scrub_gnt_o    (scrub_gnt),
      .sweep_busy_i   (sweep_busy_i),
      .scrub_rmw_o    (scrub_rmw),
      .scrub_free_i   (scrub_free_i),
      .up_acc_o       (up_acc),
      .up_we_o        (up_we),
      .up_all_o       (up_all),
      .up_wdata_o     (up_wdata),
      .up_data_i      (up_data_i),
      .up_syndrome_i  (up_syndrome_i),
      .up_single_i    (up_single_i),
      .up_double_i    (up_double_i),
      .merge_data_o   (merge_data),
      .merge_code_i   (merge_code_i),
      .init_done_o    (init_done),
      .err_o          (err)
  );

  // No update access meets the lookup bank, and an operation counts as
  // performed in the cycle its word is written
  logic lookup_ok;
  logic done_ok;

  assign lookup_ok = !(lk_req_i && up_acc.req) || (up_acc.bank != lk_bank_i);
  assign done_ok   = !op_done || (up_acc.req && up_we && !up_all);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  always_comb begin
    if (rst_ni) begin
      p_bank_lookup : assert (lookup_ok);
      p_bank_done : assert (done_ok);
      c_bank_op : cover (op_done && lk_req_i);
    end
  end
`endif

`ifndef FORMAL
  `HF_ASSERT(s_bank_lookup, lookup_ok)
  `HF_ASSERT(s_bank_done, done_ok)
`endif

endmodule
