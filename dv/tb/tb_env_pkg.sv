// =============================================================================
// tb_env_pkg.sv : testbench environment and tests
// =============================================================================

package tb_env_pkg;

  import eru_pkg::*;
  import tb_pkg::*;

  `include "tb_base.svh"
  `include "tb_replay.svh"
  `include "tb_regs.svh"
  `include "tb_ops.svh"
  `include "tb_reset.svh"

endpackage
