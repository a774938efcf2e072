// ============================================================================
// ttc_fp_round.sv
// Normalize, round and pack a binary32 result
// ============================================================================

module ttc_fp_round
  import ttc_fp_pkg::*;
(
  // Clock, reset and qualifier of the assertions only
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  valid_i,
  input  logic [FieldWidth-1:0] magnitude_i,
  input  logic [ShiftWidth-1:0] shift_i,
  input  logic                  correct_i,
  input  logic [ExpWidth-1:0]   exponent_i,
  input  logic                  sticky_i,
  input  logic                  sign_i,
  input  logic                  zero_i,
  input  fp_rm_e                rm_i,
  input  logic                  ftz_i,
  output fp_word_t              value_o
);

  // verilog_format: off
  localparam int unsigned GuardBit = FieldWidth - SigWidth - 1;
  localparam int unsigned PackWidth = ExpWidth + FracBits;
  // verilog_format: on

  // ==========================================================================
  // Normalize
  // ==========================================================================

  // The anticipated shift can leave the leading one a place short. It is not
  // corrected when the shift already sits at the subnormal limit.
  logic [FieldWidth-1:0] shifted;
  logic                  one_more;
  logic [FieldWidth-1:0] normal;
  logic [ExpWidth-1:0]   exponent;

  assign shifted  = magnitude_i << shift_i;
  assign one_more = correct_i && !shifted[FieldWidth-1];
  assign normal   = one_more ? {shifted[FieldWidth-2:0], 1'b0} : shifted;
  assign exponent = exponent_i - ExpWidth'(shift_i) - ExpWidth'(one_more);

  // ==========================================================================
  // Round
  // ==========================================================================

  logic [SigWidth-1:0]  significand;
  logic                 guard;
  logic                 sticky;
  logic                 increment;
  logic [PackWidth-1:0] packed_value;
  logic [ExpWidth-1:0]  packed_exponent;
  logic                 overflow;
  logic                 underflow;

  assign significand = normal[FieldWidth-1-:SigWidth];
  assign guard       = normal[GuardBit];
  assign sticky      = sticky_i || |normal[GuardBit-1:0];
  assign increment   = rm_i == FP_RNE && guard && (sticky || significand[0]);

  // A significand without its leading one packs as a subnormal, and a carry
  // out of the fraction moves into the exponent.
  assign packed_value = {exponent - ExpWidth'(1), FracBits'(0)}
                      + PackWidth'(significand)
                      + PackWidth'(increment);
  assign packed_exponent = packed_value[PackWidth-1-:ExpWidth];
  assign overflow        = packed_exponent >= ExpWidth'(ExpMax);
  assign underflow       = packed_exponent == '0;

  // ==========================================================================
  // Result
  // ==========================================================================

  always_comb begin
    value_o = {sign_i, packed_value[FpWidth-2:0]};
    if (overflow) begin
      value_o = {sign_i, (rm_i == FP_RTZ) ? MaxFinite[FpWidth-2:0] : PosInf[FpWidth-2:0]};
    end
    if (underflow && ftz_i) begin
      value_o = {sign_i, (FpWidth - 1)'(0)};
    end
    if (zero_i) begin
      value_o = '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_normalized : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (zero_i || !correct_i
        || normal[FieldWidth-1]))
    else $error("leading one missed, magnitude %h shift %0d", magnitude_i, shift_i);
  a_exponent : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (zero_i
        || (exponent != '0 && !exponent[ExpWidth-1])))
    else $error("result exponent %0d below the normal range", exponent);
`endif
// verilog_format: on

endmodule
