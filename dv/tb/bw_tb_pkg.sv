// =============================================================================
// bw_tb_pkg.sv : top-level testbench classes
// =============================================================================

`timescale 1ps / 1ps

// The model mixes int arithmetic with packed table fields and keeps whole
// structs where only some fields are read, so these lint rules are waived
// for the testbench classes only.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNDRIVEN */
package bw_tb_pkg;

  import bw_pkg::*;

  `include "bw_tb_util.svh"
  `include "bw_tb_hdr.svh"
  `include "bw_tb_model.svh"
  `include "bw_tb_build.svh"
  `include "bw_tb_place.svh"
  `include "bw_tb_stim.svh"
  `include "bw_tb_cover.svh"
  `include "bw_tb_env.svh"

endpackage
/* verilator lint_on UNDRIVEN */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on VARHIDDEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
