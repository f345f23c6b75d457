// =============================================================================
// hf_array.sv : banked lookup array with its update scheduler
// =============================================================================

`include "hf_assert.svh"

module hf_array
  import hf_pkg::*;
#(
    parameter hf_array_e   ARRAY      = ARR_ENT_L16,
    parameter int unsigned DATA_W     = WORD_DATA_W,
    parameter int unsigned CODE_W     = WORD_W,
    parameter int unsigned ROWS       = 1024,
    // The top sets the lanes per array, shadowing the package word shape
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LANES      = 4,
    /* verilator lint_on VARHIDDEN */
    parameter bit          LK_OUT_REG = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup path
    input  hf_bank_acc_t              lk_acc_i,
    output logic         [CODE_W-1:0] lk_rdata_o,

    // Write queue head
    input  logic      op_valid_i,
    input  hf_wq_op_t op_i,
    input  logic      op_eligible_i,
    output logic      op_done_o,

    // Planner reads
    input  logic       rd_valid_i,
    input  hf_rd_req_t rd_req_i,
    output logic       rd_gnt_o,
    output logic       rd_rsp_valid_o,
    output hf_rd_rsp_t rd_rsp_o,

    // Cleaning and scrub
    input  hf_bank_acc_t clean_i,
    output logic         clean_gnt_o,
    input  hf_bank_acc_t scrub_i,
    output logic         scrub_gnt_o,

    output logic        init_done_o,
    output hf_err_rpt_t err_o
);

  localparam bit IS_ENTRY = (ARRAY < ARR_HDR_ROOT);

  // Entries clean to inherited, every other array to zero
  localparam logic [DATA_W-1:0] CLEAN_DATA = IS_ENTRY ? DATA_W'(CLEAN_WORD) : '0;

  // ===========================================================================
  // SECDED
  // ===========================================================================

  logic [CODE_W-1:0] op_code;
  logic [CODE_W-1:0] clean_code;
  logic [DATA_W-1:0] merge_data;
  logic [CODE_W-1:0] merge_code;
  logic [CODE_W-1:0] up_rdata;
  logic [DATA_W-1:0] up_data;
  logic [SYND_W-1:0] up_syndrome;
  logic              up_single;
  logic              up_double;

  hf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_op_enc (
      .data_i(op_i.data[DATA_W-1:0]),
      .code_o(op_code)
  );

  hf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_clean_enc (
      .data_i(CLEAN_DATA),
      .code_o(clean_code)
  );

  hf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_merge_enc (
      .data_i(merge_data),
      .code_o(merge_code)
  );

  hf_secded_dec #(
      .DATA_W(DATA_W)
  ) u_up_dec (
      .code_i    (up_rdata),
      .data_o    (up_data),
      .syndrome_o(up_syndrome),
      .single_o  (up_single),
      .double_o  (up_double)
  );

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  hf_bank_acc_t              up_acc;
  logic                      up_we;
  logic                      up_all;
  logic         [CODE_W-1:0] up_wdata;

  hf_bank_sched #(
      .ARRAY (ARRAY),
      .DATA_W(DATA_W),
      .CODE_W(CODE_W),
      .ROWS  (ROWS),
      .LANES (LANES)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lk_req_i      (lk_acc_i.req),
      .lk_bank_i     (lk_acc_i.bank),
      .op_valid_i    (op_valid_i),
      .op_i          (op_i),
      .op_eligible_i (op_eligible_i),
      .op_code_i     (op_code),
      .op_done_o     (op_done_o),
      .rd_valid_i    (rd_valid_i),
      .rd_req_i      (rd_req_i),
      .rd_gnt_o      (rd_gnt_o),
      .rd_rsp_valid_o(rd_rsp_valid_o),
      .rd_rsp_o      (rd_rsp_o),
      .clean_i       (clean_i),
      .clean_code_i  (clean_code),
      .clean_gnt_o   (clean_gnt_o),
      .scrub_i       (scrub_i),
      .scrub_gnt_o   (scrub_gnt_o),
      .up_acc_o      (up_acc),
      .up_we_o       (up_we),
      .up_all_o      (up_all),
      .up_wdata_o    (up_wdata),
      .up_data_i     (up_data),
      .up_syndrome_i (up_syndrome),
      .up_single_i   (up_single),
      .up_double_i   (up_double),
      .merge_data_o  (merge_data),
      .merge_code_i  (merge_code),
      .init_done_o   (init_done_o),
      .err_o         (err_o)
  );

  // ===========================================================================
  // Banks
  // ===========================================================================

  hf_banked_ram #(
      .ARRAY     (ARRAY),
      .WIDTH     (CODE_W),
      .ROWS      (ROWS),
      .LK_OUT_REG(LK_OUT_REG)
  ) u_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lk_acc_i  (lk_acc_i),
      .lk_rdata_o(lk_rdata_o),
      .up_acc_i  (up_acc),
      .up_we_i   (up_we),
      .up_all_i  (up_all),
      .up_wdata_i(up_wdata),
      .up_rdata_o(up_rdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_code_width, CODE_W == DATA_W + secded_check_w(DATA_W))
  `HF_ASSERT_STATIC(a_data_fits, DATA_W <= WORD_DATA_W)
  `HF_ASSERT(a_lookup_row, lk_acc_i.req |-> (32'(lk_acc_i.row) < ROWS))

endmodule
