// ============================================================================
// ttc_fp_align.sv
// Addend alignment shifter with guard and sticky
// ============================================================================

module ttc_fp_align
  import ttc_fp_pkg::*;
#(
  parameter int unsigned SignificandBits = SigWidth,
  parameter int unsigned FieldBits       = FieldWidth,
  parameter int unsigned BelowBits       = BelowWidth,
  parameter int unsigned ShiftBits       = ShiftWidth,
  parameter int unsigned AlignLimit      = AlignMax
) (
  // Clock, reset and qualifier of the assertions only
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       valid_i,
  input  logic [SignificandBits-1:0] significand_i,
  input  logic [ShiftBits-1:0]       shift_i,
  output logic [FieldBits-1:0]       aligned_o,
  output logic                       guard_o,
  output logic                       sticky_o
);

  localparam int unsigned WideWidth = FieldBits + BelowBits;

  logic [WideWidth-1:0] wide;
  logic [BelowBits-1:0] below;

  assign wide = {significand_i, (WideWidth - SignificandBits)'(0)} >> shift_i;

  assign aligned_o = wide[WideWidth-1:BelowBits];
  assign below     = wide[BelowBits-1:0];
  assign guard_o   = below[BelowBits-1];
  assign sticky_o  = |below[BelowBits-2:0];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (shift_i <= ShiftBits'(AlignLimit)))
    else $error("alignment shift %0d out of range", shift_i);
  a_no_loss : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> ($countones(significand_i) == $countones(wide)))
    else $error("alignment dropped significand bits");
`endif
// verilog_format: on

endmodule
