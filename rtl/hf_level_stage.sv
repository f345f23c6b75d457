// =============================================================================
// hf_level_stage.sv : one trie level of the lookup walk
// =============================================================================

`include "hf_assert.svh"

module hf_level_stage
  import hf_pkg::*;
#(
    parameter int unsigned LEVEL = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  hf_lk_ctx_t                    ctx_i,
    output hf_lk_ctx_t                    ctx_o,
    input  hf_header_t   [NUM_TABLES-1:0] root_hdr_i,
    output hf_bank_acc_t                  ent_acc_o,
    input  logic         [    WORD_W-1:0] ent_rdata_i,
    output hf_bank_acc_t                  hdr_acc_o,
    input  logic         [     HDR_W-1:0] hdr_rdata_i,
    output hf_err_rpt_t                   err_ent_o,
    output hf_err_rpt_t                   err_hdr_o
);

  // ===========================================================================
  // Level shape
  // ===========================================================================

  localparam bit IS_ROOT = (LEVEL == 0);
  localparam int unsigned INDEX_W = IS_ROOT ? ROOT_BITS : STRIDE;
  localparam int unsigned INDEX_LSB = KEY_W - level_depth(LEVEL);
  localparam int unsigned LENGTH_BASE = IS_ROOT ? 0 : level_depth(LEVEL) - STRIDE;

  // IPv4 tables end at the level holding IPV4_DEPTH
  localparam int unsigned IPV4_LEVELS = (IPV4_DEPTH - ROOT_BITS) / STRIDE + 1;
  localparam bit IPV4_LEVEL = (LEVEL < IPV4_LEVELS);
  localparam bit IPV4_LAST = (LEVEL == IPV4_LEVELS - 1);
  localparam bit LAST_LEVEL = (LEVEL == NUM_LEVELS - 1);

  localparam hf_array_e ENT_ARRAY = entry_array(LEVEL);
  localparam hf_array_e HDR_ARRAY = header_array(LEVEL);

  // ===========================================================================
  // Addressing
  // ===========================================================================

  // IPv4 lookups leave the deep levels alone
  function automatic logic entry_request(logic valid, logic bypass, logic ipv6);
    return valid && !bypass && (ipv6 || IPV4_LEVEL);
  endfunction

  hf_lk_ctx_t               access_q;
  hf_lk_ctx_t               mux_q;
  // The array field is fixed by the level
  // verilator lint_off UNUSEDSIGNAL
  hf_rd_req_t               access_addr;
  hf_rd_req_t               decide_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic       [INDEX_W-1:0] decide_index;
  logic                     access_ent_req;
  logic                     decide_ent_req;
  logic                     decide_hdr_req;

  // ===========================================================================
  // Access cycle
  // ===========================================================================

  assign decide_index = mux_q.key[INDEX_LSB+:INDEX_W];

  // Level 16 words are placed by table, deeper words by chunk
  assign access_addr = entry_addr(
      LEVEL_W'(LEVEL), ctx_i.tbl, ctx_i.chunk, ROOT_BITS'(ctx_i.key[INDEX_LSB+:INDEX_W])
  );
  assign decide_addr = entry_addr(
      LEVEL_W'(LEVEL), mux_q.tbl, mux_q.chunk, ROOT_BITS'(decide_index)
  );

  assign access_ent_req = entry_request(ctx_i.valid, ctx_i.bypass, ctx_i.ipv6);

  always_comb begin
    ent_acc_o      = '0;
    ent_acc_o.req  = access_ent_req;
    ent_acc_o.bank = access_addr.bank;
    ent_acc_o.row  = access_addr.row;

    hdr_acc_o      = '0;
    hdr_acc_o.req  = !IS_ROOT && access_ent_req && ctx_i.walking;
    hdr_acc_o.bank = ctx_i.chunk[BANK_W-1:0];
    hdr_acc_o.row  = ROW_W'(ctx_i.chunk >> BANK_W);
  end

  // ===========================================================================
  // Context delay through the array
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= '0;
      mux_q    <= '0;
    end else begin
      access_q <= ctx_i;
      mux_q    <= access_q;
    end
  end

  // ===========================================================================
  // Correction
  // ===========================================================================

  logic      [WORD_DATA_W-1:0] ent_data;
  logic      [     SYND_W-1:0] ent_syndrome;
  logic                        ent_single;
  logic                        ent_double;
  hf_word_t                    word;
  hf_entry_t                   entry;

  hf_secded_dec #(
      .DATA_W(WORD_DATA_W)
  ) u_ent_dec (
      .code_i    (ent_rdata_i),
      .data_o    (ent_data),
      .syndrome_o(ent_syndrome),
      .single_o  (ent_single),
      .double_o  (ent_double)
  );

  assign word           = hf_word_t'(ent_data);
  assign decide_ent_req = entry_request(mux_q.valid, mux_q.bypass, mux_q.ipv6);
  assign decide_hdr_req = !IS_ROOT && decide_ent_req && mux_q.walking;
  assign entry          = word[decide_index[LANE_W-1:0]];

  hf_header_t              header;
  logic       [SYND_W-1:0] hdr_syndrome;
  logic                    hdr_single;
  logic                    hdr_double;

  if (IS_ROOT) begin : g_root_header
    logic [HDR_W-1:0] hdr_unused;

    assign hdr_unused   = hdr_rdata_i;
    assign header       = root_hdr_i[mux_q.tbl];
    assign hdr_syndrome = '0;
    assign hdr_single   = 1'b0;
    assign hdr_double   = 1'b0;
  end else begin : g_chunk_header
    hf_header_t [NUM_TABLES-1:0] root_unused;
    logic       [HDR_DATA_W-1:0] hdr_data;

    assign root_unused = root_hdr_i;

    hf_secded_dec #(
        .DATA_W(HDR_DATA_W)
    ) u_hdr_dec (
        .code_i    (hdr_rdata_i),
        .data_o    (hdr_data),
        .syndrome_o(hdr_syndrome),
        .single_o  (hdr_single),
        .double_o  (hdr_double)
    );

    assign header = hf_header_t'(hdr_data);
  end

  // ===========================================================================
  // Walk decision
  // ===========================================================================

  hf_lk_ctx_t ctx_d;
  hf_lk_ctx_t ctx_q;
  logic       walk;
  logic       pivot_illegal;

  assign walk = mux_q.walking && decide_ent_req;
  assign pivot_illegal = LAST_LEVEL || (IPV4_LAST && !mux_q.ipv6);

  // A stopped walk parks on chunk 0 so that later levels still form a legal row
  always_comb begin
    ctx_d = mux_q;
    if (walk) begin
      ctx_d.walking = 1'b0;
      ctx_d.chunk   = '0;
      if (ent_double) begin
        ctx_d.err = 1'b1;
      end else if (entry.child) begin
        if (pivot_illegal) begin
          ctx_d.err = 1'b1;
        end else begin
          ctx_d.walking = 1'b1;
          ctx_d.chunk   = entry.payload;
        end
      end else if (!entry.inherited) begin
        ctx_d.rt_valid  = 1'b1;
        ctx_d.rt_length = PLEN_W'(LENGTH_BASE) + PLEN_W'(entry.length);
        ctx_d.rt_nh     = entry.payload;
      end else if (hdr_double) begin
        ctx_d.err = 1'b1;
      end else begin
        ctx_d.rt_valid  = header.valid;
        ctx_d.rt_length = header.length;
        ctx_d.rt_nh     = header.nh;
      end
    end
  end

  // ===========================================================================
  // Error reports
  // ===========================================================================

  hf_err_rpt_t err_ent_d;
  hf_err_rpt_t err_ent_q;
  hf_err_rpt_t err_hdr_d;
  hf_err_rpt_t err_hdr_q;

  always_comb begin
    err_ent_d          = '0;
    err_ent_d.valid    = decide_ent_req && (ent_single || ent_double);
    err_ent_d.source   = SRC_LOOKUP;
    err_ent_d.double   = ent_double;
    err_ent_d.array    = ENT_ARRAY;
    err_ent_d.bank     = decide_addr.bank;
    err_ent_d.row      = decide_addr.row;
    err_ent_d.syndrome = ent_syndrome;

    err_hdr_d          = '0;
    err_hdr_d.valid    = decide_hdr_req && (hdr_single || hdr_double);
    err_hdr_d.source   = SRC_LOOKUP;
    err_hdr_d.double   = hdr_double;
    err_hdr_d.array    = HDR_ARRAY;
    err_hdr_d.bank     = mux_q.chunk[BANK_W-1:0];
    err_hdr_d.row      = ROW_W'(mux_q.chunk >> BANK_W);
    err_hdr_d.syndrome = hdr_syndrome;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q     <= '0;
      err_ent_q <= '0;
      err_hdr_q <= '0;
    end else begin
      ctx_q     <= ctx_d;
      err_ent_q <= err_ent_d;
      err_hdr_q <= err_hdr_d;
    end
  end

  assign ctx_o     = ctx_q;
  assign err_ent_o = err_ent_q;
  assign err_hdr_o = err_hdr_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Reset is sampled by disable iff in the assertion clock, not by logic
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT_STATIC(a_index_shape, INDEX_W >= LANE_W)
  `HF_ASSERT_STATIC(a_lane_count, LANES == (1 << LANE_W))

  `HF_ASSERT_KNOWN(a_ent_req_known, ent_acc_o.req)
  `HF_ASSERT_KNOWN(a_hdr_req_known, hdr_acc_o.req)
  `HF_ASSERT_KNOWN(a_valid_known, ctx_o.valid)
  `HF_ASSERT(a_walk_clean,
             ctx_i.walking |-> ctx_i.valid && !ctx_i.bypass && !ctx_i.err && !ctx_i.rt_valid)
  if (!IPV4_LEVEL) begin : g_ipv4_depth
    `HF_ASSERT(a_ipv4_depth, ctx_i.walking |-> ctx_i.ipv6)
  end
  `HF_ASSERT(a_header_with_entry, hdr_acc_o.req |-> ent_acc_o.req)
  `HF_ASSERT(a_bypass_quiet, ctx_i.bypass |-> !ent_acc_o.req && !hdr_acc_o.req)
  `HF_ASSERT(a_double_stops, walk && ent_double |=> ctx_o.err && !ctx_o.walking)
  /* verilator lint_on SYNCASYNCNET */

endmodule
