// ============================================================================
// ttc_uniform_units.sv
// Collector sources read with their assertions
// ============================================================================

// The proof front end defines SYNTHESIS, which hides the collectors'
// assertion sections. They are read through this file with it undefined, so
// that their invariants join the uniform proof.
`undef SYNTHESIS
`include "ttc_collect.sv"
`include "ttc_collect_age.sv"
`include "ttc_collect_oldest.sv"
`include "ttc_collect_rr.sv"
`include "ttc_vcu.sv"
`include "ttc_scu.sv"
`define SYNTHESIS
