// ============================================================================
// ttc_fp_add.sv
// Wide significand adder with leading-zero anticipation
// ============================================================================

module ttc_fp_add
  import ttc_fp_pkg::*;
#(
  parameter int unsigned ProductBits = ProdWidth,
  parameter int unsigned FieldBits   = FieldWidth,
  parameter int unsigned CountBits   = CountWidth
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
  logic [FieldBits:0]   sum;
  logic [FieldBits-1:0] reverse;

  assign product = FieldBits'(product_i) << ProdLsb;

  // ==========================================================================
  // Dual adder
  // ==========================================================================

  // Both differences are formed, so the magnitude needs no negation once the
  // carry out is known. A subtraction whose addend lost bits below the field
  // comes with carry_i low, and there the product is always the larger.
  assign sum     = {1'b0, product} + {1'b0, subtract_i ? ~addend_i : addend_i}
                 + (FieldBits + 1)'(carry_i);
  assign reverse = addend_i + ~product + FieldBits'(1);

  assign swap_o      = subtract_i && !keep_sum_i && !sum[FieldBits];
  assign magnitude_o = swap_o ? reverse : sum[FieldBits-1:0];
  assign zero_o      = magnitude_o == '0;

  // ==========================================================================
  // Leading zeros
  // ==========================================================================

  ttc_fp_lza #(
    .FieldBits (FieldBits),
    .CountBits (CountBits)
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
  a_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (subtract_i || keep_sum_i
        || !sum[FieldBits]))
    else $error("sum field overflow");
`endif
// verilog_format: on

endmodule
