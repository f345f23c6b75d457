// =============================================================================
// hf_resolver.sv : final route decision and next-hop decode
// =============================================================================

`include "hf_assert.svh"

module hf_resolver
  import hf_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Key and walk fields are spent by the levels
    /* verilator lint_off UNUSEDSIGNAL */
    input  hf_lk_ctx_t              ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hf_bank_acc_t            nh_acc_o,
    input  logic         [NH_W-1:0] nh_rdata_i,
    output hf_res_ctx_t             ecmp_req_o,
    // Hash and group are spent by the ECMP stages
    /* verilator lint_off UNUSEDSIGNAL */
    input  hf_res_ctx_t             ecmp_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hf_result_t              result_o,
    output hf_err_rpt_t             err_o
);

  // Cycles from the ECMP request register to the ECMP response register
  localparam int unsigned ECMP_DELAY = 7;

  typedef struct packed {
    hf_res_ctx_t         res;
    logic                read_nh;
    logic [NH_IDX_W-1:0] nh;
  } decide_t;

  // ===========================================================================
  // Final decision and next-hop access
  // ===========================================================================

  decide_t decide_d;
  decide_t decide_q;

  always_comb begin
    decide_d           = '0;
    decide_d.res.valid = ctx_i.valid;
    decide_d.res.tag   = ctx_i.tag;
    decide_d.res.hash  = ctx_i.hash;
    decide_d.nh        = ctx_i.rt_nh;
    if (ctx_i.err) begin
      decide_d.res.action = ACT_ERROR;
    end else if (ctx_i.bypass) begin
      decide_d.res.action = ACT_DROP;
    end else if (!ctx_i.rt_valid) begin
      decide_d.res.action = ctx_i.miss_punt ? ACT_PUNT : ACT_DROP;
    end else begin
      decide_d.res.action = ACT_FORWARD;
      decide_d.res.length = RLEN_W'(ctx_i.rt_length);
      decide_d.read_nh    = ctx_i.valid;
    end
  end

  always_comb begin
    nh_acc_o      = '0;
    nh_acc_o.req  = decide_d.read_nh;
    nh_acc_o.bank = ctx_i.rt_nh[BANK_W-1:0];
    nh_acc_o.row  = ROW_W'(ctx_i.rt_nh >> BANK_W);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_q <= '0;
    end else begin
      decide_q <= decide_d;
    end
  end

  // ===========================================================================
  // Next-hop decode
  // ===========================================================================

  logic   [NH_DATA_W-1:0] nh_data;
  logic   [   SYND_W-1:0] nh_syndrome;
  logic                   nh_single;
  logic                   nh_double;
  hf_nh_t                 next_hop;

  hf_secded_dec #(
      .DATA_W(NH_DATA_W)
  ) u_nh_dec (
      .code_i    (nh_rdata_i),
      .data_o    (nh_data),
      .syndrome_o(nh_syndrome),
      .single_o  (nh_single),
      .double_o  (nh_double)
  );

  assign next_hop = hf_nh_t'(nh_data);

  hf_res_ctx_t request_d;
  hf_res_ctx_t request_q;
  hf_err_rpt_t err_d;
  hf_err_rpt_t err_q;

  always_comb begin
    request_d = decide_q.res;
    if (decide_q.read_nh) begin
      if (nh_double) begin
        request_d.action = ACT_ERROR;
        request_d.length = '0;
      end else begin
        unique case (next_hop.kind)
          NH_FORWARD: begin
            request_d.action = ACT_FORWARD;
            request_d.adj    = next_hop.value;
          end
          NH_ECMP: begin
            request_d.action = ACT_FORWARD;
            request_d.ecmp   = 1'b1;
            request_d.group  = next_hop.value[GROUP_W-1:0];
          end
          NH_DROP: request_d.action = ACT_DROP;
          NH_PUNT: request_d.action = ACT_PUNT;
        endcase
      end
    end
  end

  always_comb begin
    err_d          = '0;
    err_d.valid    = decide_q.read_nh && (nh_single || nh_double);
    err_d.source   = SRC_LOOKUP;
    err_d.double   = nh_double;
    err_d.array    = ARR_NH;
    err_d.bank     = decide_q.nh[BANK_W-1:0];
    err_d.row      = ROW_W'(decide_q.nh >> BANK_W);
    err_d.syndrome = nh_syndrome;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      err_q     <= '0;
    end else begin
      request_q <= request_d;
      err_q     <= err_d;
    end
  end

  assign ecmp_req_o = request_q;
  assign err_o      = err_q;

  // ===========================================================================
  // Result formation
  // ===========================================================================

  hf_result_t result_d;
  hf_result_t result_q;

  always_comb begin
    result_d        = '0;
    result_d.valid  = ecmp_rsp_i.valid;
    result_d.tag    = ecmp_rsp_i.tag;
    result_d.action = ecmp_rsp_i.action;
    if (ecmp_rsp_i.action == ACT_FORWARD) begin
      result_d.adj = ecmp_rsp_i.adj;
    end
    if (ecmp_rsp_i.action != ACT_ERROR) begin
      result_d.length = ecmp_rsp_i.length;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      result_q <= result_d;
    end
  end

  assign result_o = result_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Reset is sampled by disable iff in the assertion clock, not by logic
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT_KNOWN(a_result_valid_known, result_o.valid)
  `HF_ASSERT_KNOWN(a_nh_req_known, nh_acc_o.req)
  `HF_ASSERT(a_nh_for_route, nh_acc_o.req |-> ctx_i.rt_valid && !ctx_i.err && !ctx_i.bypass)
  `HF_ASSERT(a_ecmp_forwards,
             ecmp_req_o.ecmp |-> ecmp_req_o.valid && ecmp_req_o.action == ACT_FORWARD)
  `HF_ASSERT(a_ecmp_returns,
             ecmp_req_o.valid |-> ##ECMP_DELAY ecmp_rsp_i.valid && ecmp_rsp_i.tag == $past
             (ecmp_req_o.tag, ECMP_DELAY))
  `HF_ASSERT(
      a_error_empty,
      result_o.valid && result_o.action == ACT_ERROR |-> result_o.adj == '0 && result_o.length == '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
