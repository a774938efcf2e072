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
  // Pipelined registers the normalized field, loaded when valid_i is set, and
  // rounds it in the next cycle. Only the extended form takes it.
  parameter bit          Pipelined     = 1'b0,
  localparam int unsigned ValueBits    = Extended ? $bits(fp_ext_t) : FpWidth
) (
  // Clock, reset and qualifier of the assertions, and the register enable of
  // the pipelined form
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

  typedef struct packed {
    logic [SigWidth-1:0]     significand;
    logic                    guard;
    logic                    sticky;
    logic [ExponentBits-1:0] exponent;
    logic                    sign;
    logic                    zero;
    fp_rm_e                  rm;
  } round_t;

  round_t round_d;
  round_t round;

  always_comb begin
    round_d.significand = normal[MagnitudeBits-1-:SigWidth];
    round_d.guard       = normal[GuardBit];
    round_d.sticky      = sticky_i || |normal[GuardBit-1:0];
    round_d.exponent    = exponent;
    round_d.sign        = sign_i;
    round_d.zero        = zero_i;
    round_d.rm          = rm_i;
  end

  if (Pipelined) begin : g_pipelined
    round_t round_q;

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        round_q <= round_d;
      end
    end

    assign round = round_q;
  end else begin : g_direct
    assign round = round_d;
  end

  logic                    increment;
  logic [PackWidth-1:0]    packed_value;
  logic [ExponentBits-1:0] packed_exponent;

  assign increment = round.rm == FP_RNE && round.guard
                  && (round.sticky || round.significand[0]);

  // A significand without its leading one packs as a subnormal, and a carry
  // out of the fraction moves into the exponent.
  assign packed_value = {round.exponent - ExponentBits'(1), FracBits'(0)}
                      + PackWidth'(round.significand)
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
      value.zero     = round.zero;
      value.sign     = round.sign && !round.zero;
      value.exponent = round.zero ? '0 : packed_exponent[ExtExpWidth-1:0];
      value.fraction = round.zero ? '0 : packed_value[FracBits-1:0];
    end

    assign value_o = value;

  end else begin : g_binary32

    logic overflow;
    logic underflow;

    assign overflow  = packed_exponent >= ExponentBits'(ExpMax);
    assign underflow = packed_exponent == '0;

    always_comb begin
      value_o = {round.sign, packed_value[FpWidth-2:0]};
      if (overflow) begin
        value_o = {round.sign, (round.rm == FP_RTZ) ? MaxFinite[FpWidth-2:0] : PosInf[FpWidth-2:0]};
      end
      if (underflow && ftz_i) begin
        value_o = {round.sign, (FpWidth - 1)'(0)};
      end
      if (round.zero) begin
        value_o = '0;
      end
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Extended || !Pipelined)
    else $fatal(1, "ttc_fp_round: only the extended form is pipelined");
  end

  a_normalized : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (zero_i || !correct_i
        || normal[MagnitudeBits-1]))
    else $error("leading one missed, magnitude %h shift %0d", magnitude_i, shift_i);

  if (Extended) begin : g_extended_checks
    // The traversal unit's operands keep every result in the extended range
    logic                           round_valid;
    logic signed [ExponentBits-1:0] wide_exponent;

    if (Pipelined) begin : g_round_valid
      logic valid_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= valid_i;
        end
      end

      assign round_valid = valid_q;
    end else begin : g_round_valid_direct
      assign round_valid = valid_i;
    end

    assign wide_exponent = packed_exponent;

    a_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
        round_valid |-> (round.zero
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
