// =============================================================================
// hf_tb_pkg.sv : Henna-FIB testbench classes
// =============================================================================

package hf_tb_pkg;


  `include "hf_tb_regs.svh"
  `include "hf_tb_types.svh"
  `include "hf_ref_model.svh"
  `include "hf_coverage.svh"
  `include "hf_route_gen.svh"
  `include "hf_lookup_src.svh"
  `include "hf_cpu_bfm.svh"
  `include "hf_scoreboard.svh"
  `include "hf_env.svh"
  `include "hf_tests.svh"
  `include "hf_tests_overlap.svh"
  `include "hf_tests_progress.svh"
  `include "hf_tests_errors.svh"
  `include "hf_tests_hammer.svh"
  `include "hf_tests_bounds.svh"
  `include "hf_tests_update.svh"
  `include "hf_tests_telemetry.svh"

endpackage
