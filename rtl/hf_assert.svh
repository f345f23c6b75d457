// =============================================================================
// hf_assert.svh : assertion macros
// =============================================================================

`ifndef HF_ASSERT_SVH
`define HF_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent property, checked after reset
`define HF_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed in %m", `"name`");

// Signal never unknown after reset
`define HF_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %s failed in %m: unknown value", `"name`");

// Elaboration-time check on parameters
`define HF_ASSERT_STATIC(name, cond) \
  if (!(cond)) begin : name \
    $error("static assertion %s failed in %m", `"name`"); \
  end

`else

`define HF_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define HF_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define HF_ASSERT_STATIC(name, cond)

`endif

`endif
