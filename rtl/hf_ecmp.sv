// =============================================================================
// hf_ecmp.sv : ECMP group and bucket resolution
// =============================================================================

`include "hf_assert.svh"

module hf_ecmp
  import hf_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  hf_res_ctx_t                  ctx_i,
    output hf_res_ctx_t                  ctx_o,
    output hf_bank_acc_t                 group_acc_o,
    input  logic         [ GROUPE_W-1:0] group_rdata_i,
    output hf_bank_acc_t                 bucket_acc_o,
    input  logic         [BUCKETE_W-1:0] bucket_rdata_i,
    output hf_err_rpt_t                  err_group_o,
    output hf_err_rpt_t                  err_bucket_o
);

  // The bucket index is bits [PRODUCT_W-1:HASH_W] of (base << HASH_W) + hash * count
  localparam int unsigned PRODUCT_W = BUCKET_W + HASH_W;
  localparam int unsigned PP_ROWS = COUNT_W + 1;
  localparam int unsigned BLOCK_W = 4;
  localparam int unsigned BLOCKS = (PRODUCT_W + BLOCK_W - 1) / BLOCK_W;
  localparam int unsigned PADDED_W = BLOCKS * BLOCK_W;

  typedef logic [PRODUCT_W-1:0] row_t;

  // ===========================================================================
  // Group access
  // ===========================================================================

  hf_res_ctx_t group_q;

  always_comb begin
    group_acc_o      = '0;
    group_acc_o.req  = ctx_i.valid && ctx_i.ecmp;
    group_acc_o.bank = ctx_i.group[BANK_W-1:0];
    group_acc_o.row  = ROW_W'(ctx_i.group >> BANK_W);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else begin
      group_q <= ctx_i;
    end
  end

  // ===========================================================================
  // Group correction
  // ===========================================================================

  logic      [GROUPE_DATA_W-1:0] group_data;
  logic      [       SYND_W-1:0] group_syndrome;
  logic                          group_single;
  logic                          group_double;
  hf_group_t                     group;

  hf_secded_dec #(
      .DATA_W(GROUPE_DATA_W)
  ) u_group_dec (
      .code_i    (group_rdata_i),
      .data_o    (group_data),
      .syndrome_o(group_syndrome),
      .single_o  (group_single),
      .double_o  (group_double)
  );

  assign group = hf_group_t'(group_data);

  hf_res_ctx_t                product_ctx_q;
  logic        [ COUNT_W-1:0] count_q;
  logic        [BUCKET_W-1:0] base_q;
  logic                       group_double_q;
  hf_err_rpt_t                err_group_d;
  hf_err_rpt_t                err_group_q;

  always_comb begin
    err_group_d          = '0;
    err_group_d.valid    = group_q.ecmp && (group_single || group_double);
    err_group_d.source   = SRC_LOOKUP;
    err_group_d.double   = group_double;
    err_group_d.array    = ARR_GROUP;
    err_group_d.bank     = group_q.group[BANK_W-1:0];
    err_group_d.row      = ROW_W'(group_q.group >> BANK_W);
    err_group_d.syndrome = group_syndrome;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_ctx_q  <= '0;
      count_q        <= '0;
      base_q         <= '0;
      group_double_q <= 1'b0;
      err_group_q    <= '0;
    end else begin
      product_ctx_q  <= group_q;
      count_q        <= group.count;
      base_q         <= group.base;
      group_double_q <= group_double;
      err_group_q    <= err_group_d;
    end
  end

  assign err_group_o = err_group_q;

  // ===========================================================================
  // Carry-save partial products
  // ===========================================================================

  // Full-adder row: sum in the low half, carry shifted up in the high half
  function automatic logic [2*PRODUCT_W-1:0] compress(row_t a, row_t b, row_t c);
    row_t sum;
    row_t carry;
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    return {carry, sum};
  endfunction

  row_t partial[PP_ROWS];
  row_t stage1[8];
  row_t stage2[6];
  row_t stage3[4];
  row_t stage4[3];
  row_t sum_d;
  row_t carry_d;

  always_comb begin
    for (int i = 0; i < COUNT_W; i++) begin
      partial[i] = count_q[i] ? (row_t'(product_ctx_q.hash) << i) : '0;
    end
    partial[COUNT_W] = {base_q, HASH_W'(0)};

    // 12 -> 8 -> 6 -> 4 -> 3 -> 2 rows
    for (int g = 0; g < 4; g++) begin
      {stage1[2*g+1], stage1[2*g]} = compress(partial[3*g], partial[3*g+1], partial[3*g+2]);
    end
    for (int g = 0; g < 2; g++) begin
      {stage2[2*g+1], stage2[2*g]} = compress(stage1[3*g], stage1[3*g+1], stage1[3*g+2]);
    end
    stage2[4] = stage1[6];
    stage2[5] = stage1[7];
    for (int g = 0; g < 2; g++) begin
      {stage3[2*g+1], stage3[2*g]} = compress(stage2[3*g], stage2[3*g+1], stage2[3*g+2]);
    end
    {stage4[1], stage4[0]} = compress(stage3[0], stage3[1], stage3[2]);
    stage4[2] = stage3[3];
    {carry_d, sum_d} = compress(stage4[0], stage4[1], stage4[2]);
  end

  // The two rows are added in 4-bit blocks here, each block without the carry
  // from below. The final add then only ripples a block carry through nine
  // blocks, which keeps the bucket address within one cycle at the slow corner.
  logic [PADDED_W-1:0] sum_wide;
  logic [PADDED_W-1:0] carry_wide;
  logic [PADDED_W-1:0] block_sum_d;
  logic [  BLOCKS-1:0] block_carry_d;

  assign sum_wide   = PADDED_W'(sum_d);
  assign carry_wide = PADDED_W'(carry_d);

  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      {block_carry_d[b], block_sum_d[b*BLOCK_W+:BLOCK_W]} =
          (BLOCK_W + 1)'(sum_wide[b*BLOCK_W+:BLOCK_W]) + (BLOCK_W + 1)'(carry_wide[b*BLOCK_W+:BLOCK_W]);
    end
  end

  hf_res_ctx_t                sum_ctx_d;
  hf_res_ctx_t                sum_ctx_q;
  logic        [PADDED_W-1:0] block_sum_q;
  logic        [  BLOCKS-1:0] block_carry_q;

  // An empty group or an uncorrectable descriptor ends the ECMP walk. The
  // check is made a cycle after the group's correction, from registers, to
  // keep the decoder off the context's select.
  always_comb begin
    sum_ctx_d = product_ctx_q;
    if (product_ctx_q.ecmp && (group_double_q || count_q == '0)) begin
      sum_ctx_d.action = ACT_ERROR;
      sum_ctx_d.ecmp   = 1'b0;
      sum_ctx_d.length = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_ctx_q     <= '0;
      block_sum_q   <= '0;
      block_carry_q <= '0;
    end else begin
      sum_ctx_q     <= sum_ctx_d;
      block_sum_q   <= block_sum_d;
      block_carry_q <= block_carry_d;
    end
  end

  // ===========================================================================
  // Final add
  // ===========================================================================

  // A block that carries out on its own cannot be all ones, so its carry to
  // the next block is an OR of its own carry and the one passed through it.
  logic        [  BLOCKS-1:0] carry_in;
  logic        [PADDED_W-1:0] total_wide;
  row_t                       total;
  hf_res_ctx_t                index_ctx_q;
  logic        [BUCKET_W-1:0] index_q;

  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int b = 0; b < BLOCKS; b++) begin
      carry_in[b] = carry;
      carry = block_carry_q[b] || (carry && (&block_sum_q[b*BLOCK_W+:BLOCK_W]));
    end
    for (int b = 0; b < BLOCKS; b++) begin
      total_wide[b*BLOCK_W+:BLOCK_W] = block_sum_q[b*BLOCK_W+:BLOCK_W] + BLOCK_W'(carry_in[b]);
    end
  end

  assign total = total_wide[PRODUCT_W-1:0];

  // The padding above the product is always zero
  logic unused_padding;
  assign unused_padding = ^total_wide[PADDED_W-1:PRODUCT_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_ctx_q <= '0;
      index_q     <= '0;
    end else begin
      index_ctx_q <= sum_ctx_q;
      index_q     <= total[PRODUCT_W-1:HASH_W];
    end
  end

  // ===========================================================================
  // Bucket access
  // ===========================================================================

  hf_res_ctx_t                bucket_ctx_q  [2];
  logic        [BUCKET_W-1:0] bucket_index_q[2];

  always_comb begin
    bucket_acc_o      = '0;
    bucket_acc_o.req  = index_ctx_q.valid && index_ctx_q.ecmp;
    bucket_acc_o.bank = index_q[BANK_W-1:0];
    bucket_acc_o.row  = ROW_W'(index_q >> BANK_W);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < 2; i++) begin
        bucket_ctx_q[i]   <= '0;
        bucket_index_q[i] <= '0;
      end
    end else begin
      bucket_ctx_q[0]   <= index_ctx_q;
      bucket_ctx_q[1]   <= bucket_ctx_q[0];
      bucket_index_q[0] <= index_q;
      bucket_index_q[1] <= bucket_index_q[0];
    end
  end

  // ===========================================================================
  // Bucket correction
  // ===========================================================================

  logic        [BUCKETE_DATA_W-1:0] bucket_data;
  logic        [        SYND_W-1:0] bucket_syndrome;
  logic                             bucket_single;
  logic                             bucket_double;
  hf_bucket_t                       bucket;
  hf_res_ctx_t                      ctx_d;
  hf_res_ctx_t                      ctx_q;
  hf_err_rpt_t                      err_bucket_d;
  hf_err_rpt_t                      err_bucket_q;
  logic                             bucket_used;

  hf_secded_dec #(
      .DATA_W(BUCKETE_DATA_W)
  ) u_bucket_dec (
      .code_i    (bucket_rdata_i),
      .data_o    (bucket_data),
      .syndrome_o(bucket_syndrome),
      .single_o  (bucket_single),
      .double_o  (bucket_double)
  );

  assign bucket = hf_bucket_t'(bucket_data);
  assign bucket_used = bucket_ctx_q[1].valid && bucket_ctx_q[1].ecmp;

  always_comb begin
    ctx_d = bucket_ctx_q[1];
    if (bucket_used) begin
      if (bucket_double) begin
        ctx_d.action = ACT_ERROR;
        ctx_d.length = '0;
      end else begin
        ctx_d.adj = bucket.adj;
      end
    end
  end

  always_comb begin
    err_bucket_d          = '0;
    err_bucket_d.valid    = bucket_used && (bucket_single || bucket_double);
    err_bucket_d.source   = SRC_LOOKUP;
    err_bucket_d.double   = bucket_double;
    err_bucket_d.array    = ARR_BUCKET;
    err_bucket_d.bank     = bucket_index_q[1][BANK_W-1:0];
    err_bucket_d.row      = ROW_W'(bucket_index_q[1] >> BANK_W);
    err_bucket_d.syndrome = bucket_syndrome;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q        <= '0;
      err_bucket_q <= '0;
    end else begin
      ctx_q        <= ctx_d;
      err_bucket_q <= err_bucket_d;
    end
  end

  assign ctx_o        = ctx_q;
  assign err_bucket_o = err_bucket_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Reset is sampled by disable iff in the assertion clock, not by logic
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT_STATIC(a_tree_rows, PP_ROWS == 12)

  `HF_ASSERT_KNOWN(a_group_req_known, group_acc_o.req)
  `HF_ASSERT_KNOWN(a_bucket_req_known, bucket_acc_o.req)
  `HF_ASSERT(a_latency, ctx_i.valid |-> ##7 ctx_o.valid && ctx_o.tag == $past(ctx_i.tag, 7))
  `HF_ASSERT(a_group_forwards, group_acc_o.req |-> ctx_i.action == ACT_FORWARD)
  `HF_ASSERT(a_bucket_after_group, bucket_acc_o.req |-> $past(group_acc_o.req, 4))
  `HF_ASSERT(a_carry_save, sum_ctx_q.ecmp |-> total == {$past(base_q), HASH_W'(0)} + row_t'($past
                           (product_ctx_q.hash)) * row_t'($past(count_q)))
  /* verilator lint_on SYNCASYNCNET */

endmodule
