// =============================================================================
// lint.vlt : Verilator lint waivers for the shipped builds
// =============================================================================

`verilator_config

// Assertions sample rst_n in disable iff while the flops use it as an
// asynchronous reset; the mixed use is intended.
lint_off -rule SYNCASYNCNET
