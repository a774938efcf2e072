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

endpackage
