// ============================================================================
// sau_dispatch_env_pkg.sv
// Job dispatcher testbench agents, scoreboard and tests
// ============================================================================
package sau_dispatch_env_pkg;

  import sau_dispatch_pkg::*;
  import sau_dispatch_tb_types_pkg::*;
  import sau_dispatch_model_pkg::*;

  `include "sau_dispatch_env_items.svh"
  `include "sau_dispatch_scoreboard.svh"
  `include "sau_dispatch_agents.svh"
  `include "sau_dispatch_coverage.svh"
  `include "sau_dispatch_env.svh"
  `include "sau_dispatch_test_base.svh"
  `include "sau_dispatch_tests_basic.svh"
  `include "sau_dispatch_tests_hazards.svh"
  `include "sau_dispatch_tests_reset.svh"
  `include "sau_dispatch_tests_cover.svh"

endpackage
