// ============================================================================
// ttc_collect_proof.sv
// Collector sources read with their assertions
// ============================================================================

// The proof front end defines SYNTHESIS, which hides every assertion section.
// The collectors are read through this file with it undefined, so that their
// assertions join the proof while the other units keep theirs out.
`undef SYNTHESIS
`include "ttc_collect.sv"
`include "ttc_collect_age.sv"
`include "ttc_collect_oldest.sv"
`include "ttc_collect_rr.sv"
`include "ttc_vcu.sv"
`include "ttc_scu.sv"
`define SYNTHESIS
