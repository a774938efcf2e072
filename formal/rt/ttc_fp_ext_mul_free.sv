// ============================================================================
// ttc_fp_ext_mul_free.sv
// Product left free, at the multiplier latency
// ============================================================================

// Stands in for the product module of the same name in the proof harness
// only. The free value comes from a harness input by name, because the proof
// reader ignores the anyseq attribute and would give every reader of an
// undriven net a value of its own.
module ttc_fp_ext_mul
  import ttc_fp_pkg::*;
(
  input  logic    clk_i,
  input  logic    rst_ni,
  input  logic    valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  fp_ext_t a_i,
  input  fp_ext_t b_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic    valid_o,
  output fp_ext_t value_o
);

  logic [ExtMulLatency:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ExtMulLatency-1:1], valid_i};
    end
  end

  assign valid_o = valid_q[ExtMulLatency];

  // Any value in any cycle, from a free input of the proof harness
  assign value_o = ttc_rt_formal.mul_value_i;

endmodule
