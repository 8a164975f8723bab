// ============================================================================
// sau_env_pkg.sv
// Cluster testbench environment classes
// ============================================================================
package sau_env_pkg;

  import sau_pkg::*;
  import sau_tb_types_pkg::*;
  import sau_ref_model_pkg::*;

  `include "sau_env_items.svh"
  `include "sau_scoreboard.svh"
  `include "sau_requester_agent.svh"
  `include "sau_env_drivers.svh"
  `include "sau_coverage.svh"
  `include "sau_env.svh"

endpackage
