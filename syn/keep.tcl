# =============================================================================
# keep.tcl : submodules of a unit kept as modules of their own
# =============================================================================

# Flattening stops at every module named by BW_KEEP_MODULES, so technology
# mapping runs once per module and its memory follows the largest of them.
foreach pattern $::env(BW_KEEP_MODULES) {
  setattr -mod -set keep_hierarchy 1 $pattern
}
