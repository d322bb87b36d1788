// =============================================================================
// pbr_tb_pkg.sv : testbench classes and reference model
// =============================================================================

package pbr_tb_pkg;

  import pbr_pkg::*;
  import pbr_tb_regs_pkg::*;

  // Time of day advances by this many nanoseconds every clock
  localparam int unsigned TOD_STEP = 3;

  `include "pbr_tb_items.svh"
  `include "pbr_tb_model.svh"
  `include "pbr_tb_agents.svh"

  // Covergroups are declared after the first use of semaphore, because a
  // covergroup ahead of it hides the std package from Verilator 5.052
  `include "pbr_tb_coverage.svh"
  `include "pbr_tb_walks.svh"
  `include "pbr_tb_scoreboard.svh"
  `include "pbr_tb_env.svh"

endpackage
