// =============================================================================
// bw_tb_pkg.sv : top-level testbench classes
// =============================================================================

package bw_tb_pkg;

  import bw_pkg::*;

  `include "bw_tb_util.svh"
  `include "bw_tb_hdr.svh"
  `include "bw_tb_model.svh"
  `include "bw_tb_build.svh"
  `include "bw_tb_stim.svh"
  `include "bw_tb_env.svh"

endpackage
