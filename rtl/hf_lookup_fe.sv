// =============================================================================
// hf_lookup_fe.sv : lookup port register and table selection
// =============================================================================

`include "hf_assert.svh"

module hf_lookup_fe
  import hf_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic          [   TABLE_W-1:0] table_i,
    input  logic          [     KEY_W-1:0] key_i,
    input  logic          [    HASH_W-1:0] hash_i,
    input  logic          [     TAG_W-1:0] tag_i,
    input  hf_table_cfg_t [NUM_TABLES-1:0] table_cfg_i,
    input  logic                           init_done_i,
    output logic                           accept_o,
    output hf_lk_ctx_t                     ctx_o
);

  // ===========================================================================
  // Context
  // ===========================================================================

  hf_lk_ctx_t ctx_d;
  hf_lk_ctx_t ctx_q;

  // Every level starts walking from the table root. Bypassed lookups never
  // walk, so the stages make no access for them.
  always_comb begin
    ctx_d           = '0;
    ctx_d.valid     = valid_i;
    ctx_d.tbl       = table_i;
    ctx_d.key       = key_i;
    ctx_d.hash      = hash_i;
    ctx_d.tag       = tag_i;
    ctx_d.bypass    = !init_done_i;
    ctx_d.ipv6      = table_cfg_i[table_i].ipv6;
    ctx_d.miss_punt = table_cfg_i[table_i].miss_punt;
    ctx_d.walking   = valid_i && init_done_i;
    ctx_d.chunk     = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
    end else begin
      ctx_q <= ctx_d;
    end
  end

  assign ctx_o    = ctx_q;
  assign accept_o = ctx_q.valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Reset is sampled by disable iff in the assertion clock, not by logic
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT_KNOWN(a_valid_known, ctx_o.valid)
  `HF_ASSERT(a_walk_needs_valid, ctx_o.walking |-> ctx_o.valid && !ctx_o.bypass)
  `HF_ASSERT(a_no_route_yet, !ctx_o.rt_valid && !ctx_o.err)
  /* verilator lint_on SYNCASYNCNET */

endmodule
