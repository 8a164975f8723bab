// ============================================================================
// sau_l2_env_pkg.sv
// Shared L2 testbench agents, environment and tests
// ============================================================================
package sau_l2_env_pkg;

  import sau_l2_pkg::*;
  import sau_l2_model_pkg::*;

  `include "sau_l2_items.svh"
  `include "sau_l2_ports.svh"
  `include "sau_l2_axi_agent.svh"
  `include "sau_l2_drain_apb.svh"
  `include "sau_l2_env.svh"
  `include "sau_l2_coverage.svh"
  `include "sau_l2_test_base.svh"
  `include "sau_l2_tests_basic.svh"
  `include "sau_l2_tests_hazards.svh"
  `include "sau_l2_tests_race.svh"
  `include "sau_l2_tests_models.svh"
  `include "sau_l2_tests_epochs.svh"
  `include "sau_l2_tests_random.svh"
  `include "sau_l2_tests_cover.svh"

endpackage
