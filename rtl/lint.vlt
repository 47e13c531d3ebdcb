// =============================================================================
// lint.vlt : Verilator lint waivers for the shipped builds
// =============================================================================

`verilator_config

// Assertions sample rst_n in disable iff while the flops use it as an
// asynchronous reset; the mixed use is intended.
lint_off -rule SYNCASYNCNET

// Every named configuration stays in the package, and a build selects one of
// them through BW_CONFIG, so the others are unused in that build.
lint_off -rule UNUSEDPARAM -file "*/bw_pkg.sv" -match "*BW_CFG_*"
