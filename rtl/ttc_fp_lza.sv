// ============================================================================
// ttc_fp_lza.sv
// Leading-zero anticipator for the sum field
// ============================================================================

module ttc_fp_lza
  import ttc_fp_pkg::*;
#(
  parameter int unsigned FieldBits = FieldWidth,
  parameter int unsigned CountBits = CountWidth,
  // Complemented takes b already inverted for a subtraction
  parameter bit          Complemented = 1'b0
) (
  // Clock, reset and qualifier of the assertions only
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 valid_i,
  input  logic [FieldBits-1:0] a_i,
  input  logic [FieldBits-1:0] b_i,
  input  logic                 subtract_i,
  output logic [CountBits-1:0] count_o
);

  // ==========================================================================
  // Indicator
  // ==========================================================================

  // For a - b the first set indicator bit marks the leading one of |a - b| or
  // the bit above it, whichever sign the difference has. For a + b the OR of
  // the operands, moved up one place, gives the same one-bit bound.
  logic [FieldBits-1:0] inverse;
  logic [FieldBits-1:0] greater;
  logic [FieldBits-1:0] smaller;
  logic [FieldBits-1:0] equal_above;
  logic [FieldBits-1:0] greater_below;
  logic [FieldBits-1:0] smaller_below;
  logic [FieldBits-1:0] indicator_sub;
  logic [FieldBits-1:0] indicator_add;
  logic [FieldBits-1:0] either;
  logic [FieldBits-1:0] indicator;

  assign inverse       = Complemented ? b_i : ~b_i;
  assign greater       = a_i & inverse;
  assign smaller       = ~a_i & ~inverse;
  assign equal_above   = {1'b1, a_i[FieldBits-1:1] ^ inverse[FieldBits-1:1]};
  assign greater_below = {greater[FieldBits-2:0], 1'b0};
  assign smaller_below = {smaller[FieldBits-2:0], 1'b0};

  for (genvar i = 0; i < FieldBits; i++) begin : g_indicator
    assign indicator_sub[i] =
        (equal_above[i] & ((greater[i] & ~smaller_below[i]) | (smaller[i] & ~greater_below[i])))
      | (~equal_above[i] & ((smaller[i] & ~smaller_below[i]) | (greater[i] & ~greater_below[i])));
  end

  assign either        = a_i | b_i;
  assign indicator_add = either | {either[FieldBits-2:0], 1'b0};
  assign indicator     = subtract_i ? indicator_sub : indicator_add;

  // ==========================================================================
  // Leading-zero count
  // ==========================================================================

  function automatic logic [CountBits-1:0] leading_zeros(logic [FieldBits-1:0] value);
    logic [CountBits-1:0] count;
    count = CountBits'(FieldBits);
    for (int unsigned i = 0; i < FieldBits; i++) begin
      if (value[i]) begin
        count = CountBits'(FieldBits - 1 - i);
      end
    end
    return count;
  endfunction

  assign count_o = leading_zeros(indicator);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  logic [FieldBits-1:0] b;
  logic [FieldBits-1:0] exact;
  logic [CountBits-1:0] exact_count;

  assign b           = (Complemented && subtract_i) ? ~b_i : b_i;
  assign exact       = !subtract_i ? a_i + b : (a_i > b) ? a_i - b : b - a_i;
  assign exact_count = leading_zeros(exact);

  a_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (exact == '0
        || exact_count == count_o || exact_count == count_o + 1'b1))
    else $error("anticipated count %0d, exact %0d", count_o, exact_count);
`endif
// verilog_format: on

endmodule
