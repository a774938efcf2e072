// ============================================================================
// ttc_fp_round.sv
// Normalize, round and pack a binary32 or extended result
// ============================================================================

module ttc_fp_round
  import ttc_fp_pkg::*;
#(
  parameter int unsigned MagnitudeBits = FieldWidth,
  parameter int unsigned ShiftBits     = ShiftWidth,
  parameter int unsigned ExponentBits  = ExpWidth,
  // Extended packs an fp_ext_t with no range limit instead of a binary32 word
  parameter bit          Extended      = 1'b0,
  localparam int unsigned ValueBits    = Extended ? $bits(fp_ext_t) : FpWidth
) (
  // Clock, reset and qualifier of the assertions only
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     valid_i,
  input  logic [MagnitudeBits-1:0] magnitude_i,
  input  logic [ShiftBits-1:0]     shift_i,
  input  logic                     correct_i,
  input  logic [ExponentBits-1:0]  exponent_i,
  input  logic                     sticky_i,
  input  logic                     sign_i,
  input  logic                     zero_i,
  input  fp_rm_e                   rm_i,
  input  logic                     ftz_i,
  output logic [ValueBits-1:0]     value_o
);

  // verilog_format: off
  localparam int unsigned GuardBit = MagnitudeBits - SigWidth - 1;
  localparam int unsigned PackWidth = ExponentBits + FracBits;
  // verilog_format: on

  // ==========================================================================
  // Normalize
  // ==========================================================================

  // The anticipated shift can leave the leading one a place short. It is not
  // corrected when the shift already sits at the subnormal limit.
  logic [MagnitudeBits-1:0] shifted;
  logic                     one_more;
  logic [MagnitudeBits-1:0] normal;
  logic [ExponentBits-1:0]  exponent;

  assign shifted  = magnitude_i << shift_i;
  assign one_more = correct_i && !shifted[MagnitudeBits-1];
  assign normal   = one_more ? {shifted[MagnitudeBits-2:0], 1'b0} : shifted;
  assign exponent = exponent_i - ExponentBits'(shift_i) - ExponentBits'(one_more);

  // ==========================================================================
  // Round
  // ==========================================================================

  logic [SigWidth-1:0]     significand;
  logic                    guard;
  logic                    sticky;
  logic                    increment;
  logic [PackWidth-1:0]    packed_value;
  logic [ExponentBits-1:0] packed_exponent;

  assign significand = normal[MagnitudeBits-1-:SigWidth];
  assign guard       = normal[GuardBit];
  assign sticky      = sticky_i || |normal[GuardBit-1:0];
  assign increment   = rm_i == FP_RNE && guard && (sticky || significand[0]);

  // A significand without its leading one packs as a subnormal, and a carry
  // out of the fraction moves into the exponent.
  assign packed_value = {exponent - ExponentBits'(1), FracBits'(0)}
                      + PackWidth'(significand)
                      + PackWidth'(increment);
  assign packed_exponent = packed_value[PackWidth-1-:ExponentBits];

  // ==========================================================================
  // Result
  // ==========================================================================

  if (Extended) begin : g_extended

    fp_ext_t value;
    logic    unused_ftz;

    assign unused_ftz = ftz_i;

    always_comb begin
      value          = '0;
      value.zero     = zero_i;
      value.sign     = sign_i && !zero_i;
      value.exponent = zero_i ? '0 : packed_exponent[ExtExpWidth-1:0];
      value.fraction = zero_i ? '0 : packed_value[FracBits-1:0];
    end

    assign value_o = value;

  end else begin : g_binary32

    logic overflow;
    logic underflow;

    assign overflow  = packed_exponent >= ExponentBits'(ExpMax);
    assign underflow = packed_exponent == '0;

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

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_normalized : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (zero_i || !correct_i
        || normal[MagnitudeBits-1]))
    else $error("leading one missed, magnitude %h shift %0d", magnitude_i, shift_i);

  if (Extended) begin : g_extended_checks
    // The traversal unit's operands keep every result in the extended range
    logic signed [ExponentBits-1:0] wide_exponent;
    assign wide_exponent = packed_exponent;

    a_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i |-> (zero_i
          || wide_exponent == ExponentBits'(signed'(packed_exponent[ExtExpWidth-1:0]))))
      else $error("extended exponent %0d out of range", wide_exponent);
  end else begin : g_binary32_checks
    a_exponent : assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i |-> (zero_i
          || (exponent != '0 && !exponent[ExponentBits-1])))
      else $error("result exponent %0d below the normal range", exponent);
  end
`endif
// verilog_format: on

endmodule
