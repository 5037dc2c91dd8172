// ============================================================================
// chf_tb_pkg.sv : testbench classes for the top-level tests
// ============================================================================

package chf_tb_pkg;

  `include "chf_tb_base.svh"
  `include "chf_mem_model.svh"
  `include "chf_axi_slave.svh"
  `include "chf_axil_master.svh"
  `include "chf_ref_model.svh"
  `include "chf_scene.svh"
  `include "chf_scoreboard.svh"
  `include "chf_env.svh"
  `include "chf_scene_file.svh"
  `include "chf_tests.svh"

endpackage
