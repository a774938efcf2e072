# ============================================================================
# pnr_align.tcl
# Port clock that follows the clock tree
# ============================================================================

# The virtual clock of the port budgets takes the arrival of the tree at the
# registers as its source latency, at this step and every later one.
align_virtual_clocks -follow
