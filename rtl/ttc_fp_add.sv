// ============================================================================
// ttc_fp_add.sv
// Wide significand adder with leading-zero anticipation
// ============================================================================

module ttc_fp_add
  import ttc_fp_pkg::*;
#(
  parameter int unsigned ProductBits = ProdWidth,
  parameter int unsigned FieldBits   = FieldWidth,
  parameter int unsigned CountBits   = CountWidth,
  // Complemented takes the addend already inverted for a subtraction, so the
  // subtract flag does not reach the adder's inputs
  parameter bit          Complemented = 1'b0
) (
  // Clock, reset and qualifier of the assertions only
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   valid_i,
  input  logic [ProductBits-1:0] product_i,
  input  logic [FieldBits-1:0]   addend_i,
  input  logic                   subtract_i,
  input  logic                   carry_i,
  input  logic                   keep_sum_i,
  output logic [FieldBits-1:0]   magnitude_o,
  output logic                   swap_o,
  output logic                   zero_o,
  output logic [CountBits-1:0]   lead_zeros_o
);

  logic [FieldBits-1:0] product;
  logic [FieldBits-1:0] addend;
  logic [FieldBits:0]   sum;
  logic [FieldBits-1:0] reverse;
  logic [FieldBits-1:0] carries;
  logic                 sum_zero;
  logic                 reverse_zero;

  assign product = FieldBits'(product_i) << ProdLsb;

  // ==========================================================================
  // Dual adder
  // ==========================================================================

  // Both differences are formed, so the magnitude needs no negation once the
  // carry out is known. A subtraction whose addend lost bits below the field
  // comes with carry_i low, and there the product is always the larger.
  // The reverse difference is only used in a subtraction, where it equals
  // the complement of the sum without its carry in.
  if (Complemented) begin : g_complemented
    assign addend  = addend_i;
    assign reverse = ~(product + addend);
  end else begin : g_plain
    assign addend  = subtract_i ? ~addend_i : addend_i;
    assign reverse = addend_i + ~product + FieldBits'(1);
  end

  assign sum = {1'b0, product} + {1'b0, addend} + (FieldBits + 1)'(carry_i);

  assign swap_o      = subtract_i && !keep_sum_i && !sum[FieldBits];
  assign magnitude_o = swap_o ? reverse : sum[FieldBits-1:0];

  // ==========================================================================
  // Zero result
  // ==========================================================================

  // The zero test does not wait for the carries. A sum is zero exactly when
  // each bit's half sum equals the carry that a zero below would send up,
  // which is the OR of the two bits below. The reverse difference is zero
  // exactly when the operands are equal.
  assign carries      = {product[FieldBits-2:0] | addend[FieldBits-2:0], carry_i};
  assign sum_zero     = (product ^ addend) == carries;
  assign reverse_zero = (product ^ addend) == '1;
  assign zero_o       = swap_o ? reverse_zero : sum_zero;

  // ==========================================================================
  // Leading zeros
  // ==========================================================================

  ttc_fp_lza #(
    .FieldBits    (FieldBits),
    .CountBits    (CountBits),
    .Complemented (Complemented)
  ) u_lza (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (valid_i),
    .a_i        (product),
    .b_i        (addend_i),
    .subtract_i (subtract_i),
    .count_o    (lead_zeros_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_zero : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (zero_o == (magnitude_o == '0)))
    else $error("zero flag differs from the magnitude");

  a_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (subtract_i || keep_sum_i
        || !sum[FieldBits]))
    else $error("sum field overflow");
`endif
// verilog_format: on

endmodule
