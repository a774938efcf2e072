// ============================================================================
// ttc_fp_pkg.sv
// Binary32 datapath widths, constants and operand decode
// ============================================================================

package ttc_fp_pkg;

  // ==========================================================================
  // Format
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned FpWidth = 32;
  localparam int unsigned ExpBits = 8;
  localparam int unsigned FracBits = 23;
  localparam int unsigned SigWidth = FracBits + 1;
  localparam int unsigned ProdWidth = 2 * SigWidth;
  localparam int unsigned Bias = 127;

  localparam logic [ExpBits-1:0] ExpMax = '1;
  // verilog_format: on

  typedef logic [FpWidth-1:0] fp_word_t;

  // Same encoding as the rounding mode of an instruction
  typedef enum logic {
    FP_RNE = 1'b0,
    FP_RTZ = 1'b1
  } fp_rm_e;

  // ==========================================================================
  // Sum field
  // ==========================================================================

  // The product sits at bits [ProdLsb +: ProdWidth] of the sum field. The
  // addend starts at AddendLsb and is shifted right by at most AlignMax, which
  // leaves BelowWidth bits under the field for guard and sticky.
  // verilog_format: off
  localparam int unsigned FieldWidth = 77;
  localparam int unsigned ProdLsb = 3;
  localparam int unsigned AddendLsb = FieldWidth - SigWidth;
  localparam int unsigned AlignMax = 79;
  localparam int unsigned BelowWidth = AlignMax - AddendLsb;
  localparam int unsigned ShiftWidth = 7;
  localparam int unsigned CountWidth = 7;
  // verilog_format: on

  // Wide biased exponent, enough for the largest product
  localparam int unsigned ExpWidth = 10;

  // The traversal unit reads none of the scalar pipeline's offsets and
  // conversion limits.
  /* verilator lint_off UNUSEDPARAM */

  // Biased exponent of field bit FieldWidth-1 for an integer at bit ProdLsb
  localparam logic [ExpWidth-1:0] IntFieldExp = ExpWidth'(Bias + FieldWidth - 1 - ProdLsb);

  // Biased exponent offset between the product and the field top
  localparam int unsigned ProdTopOffset = Bias - (FieldWidth - 1 - ProdLsb - (ProdWidth - 2));

  // F2I places the integer LSB at field bit 0
  localparam int unsigned IntAlignBase = Bias + FracBits + AddendLsb;

  // ==========================================================================
  // Constants
  // ==========================================================================

  // verilog_format: off
  localparam fp_word_t DefaultNan = 32'h7fc0_0000;
  localparam fp_word_t PosInf = 32'h7f80_0000;
  localparam fp_word_t MaxFinite = 32'h7f7f_ffff;
  localparam fp_word_t IntMax = 32'h7fff_ffff;
  localparam fp_word_t IntMin = 32'h8000_0000;
  localparam fp_word_t UintMax = 32'hffff_ffff;
  // verilog_format: on

  // Smallest biased exponents that no longer fit the integer formats
  // verilog_format: off
  localparam logic [ExpBits-1:0] IntOverflowExp = ExpBits'(Bias + 31);
  localparam logic [ExpBits-1:0] UintOverflowExp = ExpBits'(Bias + 32);
  // verilog_format: on

  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Operand decode
  // ==========================================================================

  typedef struct packed {
    logic                sign;
    logic [ExpBits-1:0]  exponent;
    logic [SigWidth-1:0] significand;
    logic                zero;
    logic                infinity;
    logic                nan;
  } fp_operand_t;

  // Subnormals read as zero of the same sign when ftz is set. The exponent of
  // a zero or subnormal is 1, which keeps the significand weight uniform.
  function automatic fp_operand_t fp_unpack(fp_word_t bits, logic ftz);
    fp_operand_t        operand;
    logic               exp_zero;
    logic               frac_zero;
    logic [ExpBits-1:0] exponent;
    exponent  = bits[FracBits+:ExpBits];
    exp_zero  = exponent == '0;
    frac_zero = bits[FracBits-1:0] == '0;

    operand.sign        = bits[FpWidth-1];
    operand.exponent    = exp_zero ? ExpBits'(1) : exponent;
    operand.significand = {!exp_zero, (exp_zero && ftz) ? FracBits'(0) : bits[FracBits-1:0]};
    operand.zero        = exp_zero && (frac_zero || ftz);
    operand.infinity    = exponent == ExpMax && frac_zero;
    operand.nan         = exponent == ExpMax && !frac_zero;
    return operand;
  endfunction

  // Value as seen after the flush
  function automatic fp_word_t fp_flushed(fp_word_t bits, logic ftz);
    logic subnormal;
    subnormal = bits[FracBits+:ExpBits] == '0;
    return (subnormal && ftz) ? {bits[FpWidth-1], (FpWidth - 1)'(0)} : bits;
  endfunction

  // ==========================================================================
  // Extended format of the traversal unit's tests
  // ==========================================================================

  // A 24-bit significand with a wide two's-complement exponent, so that no
  // operation of the box or triangle test overflows or underflows for finite
  // binary32 inputs. Value (-1)^sign x 1.fraction x 2^exponent. A zero,
  // infinity or NaN has its flag set and exponent and fraction zero.
  // verilog_format: off
  localparam int unsigned ExtExpWidth = 12;
  // verilog_format: on

  typedef struct packed {
    logic                          nan;
    logic                          infinity;
    logic                          zero;
    logic                          sign;
    logic signed [ExtExpWidth-1:0] exponent;
    logic [FracBits-1:0]           fraction;
  } fp_ext_t;

  // The operand collector reads none of the extended constants
  /* verilator lint_off UNUSEDPARAM */

  // verilog_format: off
  localparam fp_ext_t ExtNan    = '{nan: 1'b1, default: '0};
  localparam fp_ext_t ExtPosInf = '{infinity: 1'b1, default: '0};
  localparam fp_ext_t ExtNegInf = '{infinity: 1'b1, sign: 1'b1, default: '0};
  localparam fp_ext_t ExtZero   = '{zero: 1'b1, default: '0};
  // verilog_format: on

  // ==========================================================================
  // Extended parts
  // ==========================================================================

  // Latencies in cycles from valid_i to valid_o
  // verilog_format: off
  localparam int unsigned ExtAddLatency = 4;
  localparam int unsigned ExtMulLatency = 3;
  localparam int unsigned Dot2Latency   = 5;
  localparam int unsigned RcpLatency    = 5;
  // verilog_format: on

  // Exponent of the sum fields and rounding, wide enough for the sum of four
  // extended exponents and the field offsets
  localparam int unsigned ExtWideExpWidth = ExtExpWidth + 3;

  // Sum fields laid out as the binary32 one: the fixed operand at ProdLsb, two
  // spare bits, then the shifted operand at the top
  // verilog_format: off
  localparam int unsigned ExtAddFieldWidth = ProdLsb + SigWidth + 2 + SigWidth;
  localparam int unsigned ExtAddAlignMax   = ExtAddFieldWidth + 2;
  localparam int unsigned ExtAddBelowWidth = SigWidth + 2;
  localparam int unsigned ExtAddShiftWidth = $clog2(ExtAddAlignMax + 1);
  localparam int unsigned ExtAddCountWidth = $clog2(ExtAddFieldWidth + 1);

  localparam int unsigned Dot2FieldWidth   = ProdLsb + ProdWidth + 2 + ProdWidth;
  localparam int unsigned Dot2AlignMax     = Dot2FieldWidth + 2;
  localparam int unsigned Dot2BelowWidth   = ProdWidth + 2;
  localparam int unsigned Dot2ShiftWidth   = $clog2(Dot2AlignMax + 1);
  localparam int unsigned Dot2CountWidth   = $clog2(Dot2FieldWidth + 1);
  // verilog_format: on

  // Reciprocal table: the fraction's top bits select a segment, and a
  // quadratic in the remaining bits approximates 2^47 / significand with
  // RcpPointBits fraction bits
  // verilog_format: off
  localparam int unsigned RcpIndexBits  = 8;
  localparam int unsigned RcpOffsetBits = FracBits - RcpIndexBits;
  localparam int unsigned RcpPointBits  = 6;
  localparam int unsigned RcpC0Width    = SigWidth + RcpPointBits + 1;
  localparam int unsigned RcpC1Width    = 22;
  localparam int unsigned RcpC2Width    = 15;
  localparam int unsigned RcpC1Shift    = 14;
  localparam int unsigned RcpSquareDrop = 14;
  localparam int unsigned RcpC2Shift    = 16;
  // verilog_format: on

  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Extended functions
  // ==========================================================================

  // Exact. A subnormal is normalized, and a NaN becomes the canonical NaN.
  function automatic fp_ext_t fp_to_ext(fp_word_t bits);
    fp_ext_t             value;
    logic [ExpBits-1:0]  exponent;
    logic [FracBits-1:0] fraction;
    int unsigned         lead;
    exponent = bits[FracBits+:ExpBits];
    fraction = bits[FracBits-1:0];

    value      = '0;
    value.sign = bits[FpWidth-1];
    if (exponent == ExpMax) begin
      value.infinity = fraction == '0;
      value.nan      = fraction != '0;
      value.sign     = bits[FpWidth-1] && fraction == '0;
    end else if (exponent == '0) begin
      lead = 0;
      for (int unsigned i = 0; i < FracBits; i++) begin
        if (fraction[i]) begin
          lead = i;
        end
      end
      value.zero     = fraction == '0;
      value.sign     = bits[FpWidth-1];
      value.exponent = (fraction == '0) ? '0 : ExtExpWidth'(lead) - ExtExpWidth'(Bias + FracBits - 1);
      value.fraction = (fraction == '0) ? '0 : FracBits'(fraction << (FracBits - lead));
    end else begin
      value.exponent = ExtExpWidth'(exponent) - ExtExpWidth'(Bias);
      value.fraction = fraction;
    end
    return value;
  endfunction

  // Magnitude order: zero, finite values by exponent and fraction, infinity
  localparam int unsigned ExtKeyWidth = 2 + ExtExpWidth + FracBits;

  function automatic logic [ExtKeyWidth-1:0] fp_ext_key(
    logic zero, logic infinity, logic [ExtExpWidth-1:0] exponent, logic [FracBits-1:0] fraction);
    if (zero) begin
      return '0;
    end
    return {
      infinity, !infinity, exponent[ExtExpWidth-1] ^ !infinity, exponent[ExtExpWidth-2:0], fraction
    };
  endfunction

  // a <= b. The two zeros are equal, and a NaN compares false.
  function automatic logic fp_ext_le(fp_ext_t a, fp_ext_t b);
    logic [ExtKeyWidth-1:0] key_a;
    logic [ExtKeyWidth-1:0] key_b;
    key_a = fp_ext_key(a.zero, a.infinity, a.exponent, a.fraction);
    key_b = fp_ext_key(b.zero, b.infinity, b.exponent, b.fraction);
    if (a.nan || b.nan) begin
      return 1'b0;
    end
    if (a.zero && b.zero) begin
      return 1'b1;
    end
    if (a.sign != b.sign) begin
      return a.sign;
    end
    return a.sign ? key_a >= key_b : key_a <= key_b;
  endfunction

  // a < b, with the same rules
  function automatic logic fp_ext_lt(fp_ext_t a, fp_ext_t b);
    return !a.nan && !b.nan && !fp_ext_le(b, a);
  endfunction

  // Exact sign changes. A NaN stays canonical.
  function automatic fp_ext_t fp_ext_neg(fp_ext_t value);
    fp_ext_t result;
    result      = value;
    result.sign = !value.sign && !value.nan;
    return result;
  endfunction

  function automatic fp_ext_t fp_ext_abs(fp_ext_t value);
    fp_ext_t result;
    result      = value;
    result.sign = 1'b0;
    return result;
  endfunction

endpackage
