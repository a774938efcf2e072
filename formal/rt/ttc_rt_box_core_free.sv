// ============================================================================
// ttc_rt_box_core_free.sv
// Box test outcome left free, at the core latency
// ============================================================================

// Stands in for the product module of the same name in the proof harness
// only. The free value comes from a harness input by name, because the proof
// reader ignores the anyseq attribute and would give every reader of an
// undriven net a value of its own.
module ttc_rt_box_core
  import ttc_fp_pkg::*;
  import ttc_rt_pkg::*;
#(
  parameter ttc_rt_cfg_t Cfg = ttc_rt_pkg::RtCfg
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  rt_box_ray_t    ray_i,
  input  rt_word_t [2:0] lower_i,
  input  rt_word_t [2:0] upper_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic           valid_o,
  output logic           hit_o
);

  logic [BoxCoreLatency:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[BoxCoreLatency-1:1], valid_i};
    end
  end

  assign valid_o = valid_q[BoxCoreLatency];

  // Any outcome in any cycle, from a free input of the proof harness
  assign hit_o = ttc_rt_formal.box_outcome_i;

endmodule
