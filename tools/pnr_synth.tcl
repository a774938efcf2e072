# ============================================================================
# pnr_synth.tcl
# Settings added to gatesyn's flow script
# ============================================================================

# Registers keep the polarity of the RTL, so the equivalence check can pair
# them with the reference.
set_design_rules -same_polarity
