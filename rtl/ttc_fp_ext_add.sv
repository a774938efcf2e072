// ============================================================================
// ttc_fp_ext_add.sv
// Extended-format sum, rounded once
// ============================================================================

module ttc_fp_ext_add
  import ttc_fp_pkg::*;
(
  input  logic    clk_i,
  // The reset also disables the assertions, which reads it as a sync net.
  /* verilator lint_off SYNCASYNCNET */
  input  logic    rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic    valid_i,
  input  fp_ext_t a_i,
  input  fp_ext_t b_i,
  output logic    valid_o,
  output fp_ext_t value_o
);

  // verilog_format: off
  localparam int unsigned FieldBits = ExtAddFieldWidth;
  localparam int unsigned ShiftBits = ExtAddShiftWidth;
  localparam int unsigned CountBits = ExtAddCountWidth;
  localparam int unsigned ExpBitsW  = ExtWideExpWidth;

  // Exponent of the field's top bit above that of a
  localparam int unsigned TopOffset = FieldBits - 1 - ProdLsb - (SigWidth - 1);
  // verilog_format: on

  typedef logic signed [ExpBitsW-1:0] wide_exp_t;

  // ==========================================================================
  // Stage registers
  // ==========================================================================

  typedef struct packed {
    logic    special;
    fp_ext_t special_value;
  } control_t;

  typedef struct packed {
    logic [SigWidth-1:0]  fixed;
    logic [FieldBits-1:0] aligned;
    logic                 carry;
    logic                 sticky;
    wide_exp_t            field_exp;
    logic                 fixed_sign;
    logic                 shifted_sign;
    logic                 subtract;
  } stage1_t;

  typedef struct packed {
    logic [FieldBits-1:0] magnitude;
    logic [CountBits-1:0] shift;
    wide_exp_t            field_exp;
    logic                 sticky;
    logic                 sign;
    logic                 zero;
  } stage2_t;

  logic     valid1_q;
  logic     valid2_q;
  logic     valid3_q;
  logic     valid4_q;
  control_t control_d;
  control_t control1_q;
  control_t control2_q;
  control_t control3_q;
  stage1_t  stage1_d;
  stage1_t  stage1_q;
  stage2_t  stage2_d;
  stage2_t  stage2_q;
  fp_ext_t  value_d;
  fp_ext_t  value_q;

  logic datapath_en1;
  logic datapath_en2;
  logic datapath_en3;

  // ==========================================================================
  // Stage 1: special results
  // ==========================================================================

  // A zero operand passes the other through unchanged, so only two nonzero
  // finite operands use the datapath.
  always_comb begin
    control_d.special       = 1'b1;
    control_d.special_value = ExtZero;
    if (a_i.nan || b_i.nan || (a_i.infinity && b_i.infinity && a_i.sign != b_i.sign)) begin
      control_d.special_value = ExtNan;
    end else if (a_i.infinity) begin
      control_d.special_value = a_i;
    end else if (b_i.infinity) begin
      control_d.special_value = b_i;
    end else if (a_i.zero) begin
      control_d.special_value = b_i.zero ? ExtZero : b_i;
    end else if (b_i.zero) begin
      control_d.special_value = a_i;
    end else begin
      control_d.special = 1'b0;
    end
  end

  // ==========================================================================
  // Stage 1: exponents and alignment
  // ==========================================================================

  // a stays at its place in the field and b moves. A b far above a sets the
  // field exponent instead, and a then only counts below b's last bit.
  wide_exp_t             top_exp;
  wide_exp_t             shift_raw;
  logic                  clamped;
  logic [ShiftBits-1:0]  shift;
  logic [FieldBits-1:0]  aligned;
  logic                  guard;
  logic                  sticky;
  logic                  subtract;

  assign top_exp   = wide_exp_t'(a_i.exponent) + wide_exp_t'(TopOffset);
  assign shift_raw = top_exp - wide_exp_t'(b_i.exponent);
  assign clamped   = shift_raw < 0;
  assign shift     = clamped ? '0
                   : (shift_raw > wide_exp_t'(ExtAddAlignMax)) ? ShiftBits'(ExtAddAlignMax)
                   : ShiftBits'(shift_raw);
  assign subtract  = a_i.sign != b_i.sign;

  ttc_fp_align #(
    .SignificandBits (SigWidth),
    .FieldBits       (FieldBits),
    .BelowBits       (ExtAddBelowWidth),
    .ShiftBits       (ShiftBits),
    .AlignLimit      (ExtAddAlignMax)
  ) u_align (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (datapath_en1),
    .significand_i ({1'b1, b_i.fraction}),
    .shift_i       (shift),
    .aligned_o     (aligned),
    .guard_o       (guard),
    .sticky_o      (sticky)
  );

  // A subtraction whose b lost bits drops the carry and keeps them as sticky.
  // The aligned b is inverted here for a subtraction, so the subtract flag
  // reaches no adder input in the next stage.
  always_comb begin
    stage1_d              = '0;
    stage1_d.fixed        = {1'b1, a_i.fraction};
    stage1_d.aligned      = subtract ? ~aligned : aligned;
    stage1_d.sticky       = guard || sticky;
    stage1_d.carry        = subtract && !(guard || sticky);
    stage1_d.field_exp    = clamped ? wide_exp_t'(b_i.exponent) : top_exp;
    stage1_d.fixed_sign   = a_i.sign;
    stage1_d.shifted_sign = b_i.sign;
    stage1_d.subtract     = subtract;
  end

  assign datapath_en1 = valid_i && !control_d.special;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      control1_q <= control_d;
    end
    if (datapath_en1) begin
      stage1_q <= stage1_d;
    end
  end

  // ==========================================================================
  // Stage 2: add and anticipate
  // ==========================================================================

  logic [FieldBits-1:0] magnitude;
  logic                 swap;
  logic                 sum_zero;
  logic [CountBits-1:0] lead_zeros;

  ttc_fp_add #(
    .ProductBits  (SigWidth),
    .FieldBits    (FieldBits),
    .CountBits    (CountBits),
    .Complemented (1'b1)
  ) u_add (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (datapath_en2),
    .product_i    (stage1_q.fixed),
    .addend_i     (stage1_q.aligned),
    .subtract_i   (stage1_q.subtract),
    .carry_i      (stage1_q.carry),
    .keep_sum_i   (1'b0),
    .magnitude_o  (magnitude),
    .swap_o       (swap),
    .zero_o       (sum_zero),
    .lead_zeros_o (lead_zeros)
  );

  always_comb begin
    stage2_d           = '0;
    stage2_d.magnitude = magnitude;
    stage2_d.shift     = lead_zeros;
    stage2_d.field_exp = stage1_q.field_exp;
    stage2_d.sticky    = stage1_q.sticky;
    stage2_d.sign      = swap ? stage1_q.shifted_sign : stage1_q.fixed_sign;
    stage2_d.zero      = sum_zero && !stage1_q.sticky;
  end

  assign datapath_en2 = valid1_q && !control1_q.special;

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      control2_q <= control1_q;
    end
    if (datapath_en2) begin
      stage2_q <= stage2_d;
    end
  end

  // ==========================================================================
  // Stages 3 and 4: normalize, then round
  // ==========================================================================

  fp_ext_t rounded;

  ttc_fp_round #(
    .MagnitudeBits (FieldBits),
    .ShiftBits     (CountBits),
    .ExponentBits  (ExpBitsW),
    .Extended      (1'b1),
    .Pipelined     (1'b1)
  ) u_round (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (datapath_en3),
    .magnitude_i (stage2_q.magnitude),
    .shift_i     (stage2_q.shift),
    .correct_i   (1'b1),
    .exponent_i  (stage2_q.field_exp),
    .sticky_i    (stage2_q.sticky),
    .sign_i      (stage2_q.sign),
    .zero_i      (stage2_q.zero),
    .rm_i        (FP_RNE),
    .ftz_i       (1'b0),
    .value_o     (rounded)
  );

  assign datapath_en3 = valid2_q && !control2_q.special;

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      control3_q <= control2_q;
    end
  end

  assign value_d = control3_q.special ? control3_q.special_value : rounded;

  always_ff @(posedge clk_i) begin
    if (valid3_q) begin
      value_q <= value_d;
    end
  end

  // ==========================================================================
  // Valid
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
    end else begin
      valid1_q <= valid_i;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
      valid4_q <= valid3_q;
    end
  end

  assign valid_o = valid4_q;
  assign value_o = value_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_latency : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> ##ExtAddLatency valid_o)
    else $error("sum missing %0d cycles after its operands", ExtAddLatency);

  a_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid3_q |=> $stable(value_o))
    else $error("sum changed without an operation");

  a_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> !$isunknown(value_o))
    else $error("sum unknown");

  a_canonical : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && (value_o.nan || value_o.infinity || value_o.zero)
      |-> value_o.exponent == '0 && value_o.fraction == '0 && !(value_o.nan && value_o.sign))
    else $error("special sum not in canonical form");
`endif
// verilog_format: on

endmodule
