// ============================================================================
// ttc_fp_dot2.sv
// Sum of two extended products, rounded once
// ============================================================================

module ttc_fp_dot2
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
  input  fp_ext_t c_i,
  input  fp_ext_t d_i,
  output logic    valid_o,
  output fp_ext_t value_o
);

  // verilog_format: off
  localparam int unsigned FieldBits = Dot2FieldWidth;
  localparam int unsigned ShiftBits = Dot2ShiftWidth;
  localparam int unsigned CountBits = Dot2CountWidth;
  localparam int unsigned ExpBitsW  = ExtWideExpWidth;

  // Exponent of the field's top bit above the exponent sum of a and b, and
  // of the top bit of c x d, unshifted, above the exponent sum of c and d
  localparam int unsigned TopOffset     = FieldBits - 1 - ProdLsb - (ProdWidth - 2);
  localparam int unsigned ShiftedOffset = 1;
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
    logic [ShiftBits-1:0] shift;
    wide_exp_t            field_exp;
    logic                 fixed_sign;
    logic                 shifted_sign;
    logic                 subtract;
  } stage1_t;

  typedef struct packed {
    logic [ProdWidth-1:0] fixed;
    logic [FieldBits-1:0] aligned;
    logic                 carry;
    logic                 sticky;
    wide_exp_t            field_exp;
    logic                 fixed_sign;
    logic                 shifted_sign;
    logic                 subtract;
  } stage2_t;

  typedef struct packed {
    logic [FieldBits-1:0] magnitude;
    logic [CountBits-1:0] shift;
    wide_exp_t            field_exp;
    logic                 sticky;
    logic                 sign;
    logic                 zero;
  } stage3_t;

  logic     valid1_q;
  logic     valid2_q;
  logic     valid3_q;
  logic     valid4_q;
  logic     valid5_q;
  control_t control_d;
  control_t control1_q;
  control_t control2_q;
  control_t control3_q;
  control_t control4_q;
  stage1_t  stage1_d;
  stage1_t  stage1_q;
  stage2_t  stage2_d;
  stage2_t  stage2_q;
  stage3_t  stage3_d;
  stage3_t  stage3_q;
  fp_ext_t  value_d;
  fp_ext_t  value_q;

  logic datapath_en1;
  logic datapath_en2;
  logic datapath_en3;
  logic datapath_en4;

  // ==========================================================================
  // Stage 1: special results
  // ==========================================================================

  logic fixed_nan;
  logic fixed_inf;
  logic fixed_zero;
  logic fixed_sign;
  logic shifted_nan;
  logic shifted_inf;
  logic shifted_zero;
  logic shifted_sign;

  assign fixed_nan    = a_i.nan || b_i.nan || (a_i.infinity && b_i.zero)
                     || (a_i.zero && b_i.infinity);
  assign fixed_inf    = a_i.infinity || b_i.infinity;
  assign fixed_zero   = a_i.zero || b_i.zero;
  assign fixed_sign   = a_i.sign ^ b_i.sign;
  assign shifted_nan  = c_i.nan || d_i.nan || (c_i.infinity && d_i.zero)
                     || (c_i.zero && d_i.infinity);
  assign shifted_inf  = c_i.infinity || d_i.infinity;
  assign shifted_zero = c_i.zero || d_i.zero;
  assign shifted_sign = c_i.sign ^ d_i.sign;

  // One zero product leaves the other to be rounded by the datapath
  always_comb begin
    control_d.special       = 1'b1;
    control_d.special_value = ExtZero;
    if (fixed_nan || shifted_nan || (fixed_inf && shifted_inf && fixed_sign != shifted_sign)) begin
      control_d.special_value = ExtNan;
    end else if (fixed_inf) begin
      control_d.special_value      = ExtPosInf;
      control_d.special_value.sign = fixed_sign;
    end else if (shifted_inf) begin
      control_d.special_value      = ExtPosInf;
      control_d.special_value.sign = shifted_sign;
    end else if (fixed_zero && shifted_zero) begin
      control_d.special_value = ExtZero;
    end else begin
      control_d.special = 1'b0;
    end
  end

  // ==========================================================================
  // Stage 1: exponents
  // ==========================================================================

  // a x b stays at its place in the field and c x d moves. A c x d far above
  // a x b sets the field exponent instead, and a x b then only counts below
  // its last bit. A zero product has its significands held at zero.
  wide_exp_t fixed_exp;
  wide_exp_t shifted_exp;
  wide_exp_t top_exp;
  wide_exp_t shift_raw;
  logic      clamped;

  assign fixed_exp   = wide_exp_t'(a_i.exponent) + wide_exp_t'(b_i.exponent);
  assign shifted_exp = wide_exp_t'(c_i.exponent) + wide_exp_t'(d_i.exponent);
  assign top_exp     = fixed_exp + wide_exp_t'(TopOffset);
  assign shift_raw   = top_exp - shifted_exp - wide_exp_t'(ShiftedOffset);
  assign clamped     = !shifted_zero && (fixed_zero || shift_raw < 0);

  always_comb begin
    stage1_d              = '0;
    stage1_d.shift        = (clamped || shift_raw < 0) ? '0
                          : (shift_raw > wide_exp_t'(Dot2AlignMax)) ? ShiftBits'(Dot2AlignMax)
                          : ShiftBits'(shift_raw);
    stage1_d.field_exp    = clamped ? shifted_exp + wide_exp_t'(ShiftedOffset) : top_exp;
    stage1_d.fixed_sign   = fixed_zero ? shifted_sign : fixed_sign;
    stage1_d.shifted_sign = shifted_sign;
    stage1_d.subtract     = !fixed_zero && !shifted_zero && fixed_sign != shifted_sign;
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
  // Stages 1 and 2: products
  // ==========================================================================

  logic [SigWidth-1:0]  fixed_a;
  logic [SigWidth-1:0]  fixed_b;
  logic [SigWidth-1:0]  shifted_c;
  logic [SigWidth-1:0]  shifted_d;
  logic [ProdWidth-1:0] fixed_product;
  logic [ProdWidth-1:0] shifted_product;

  assign fixed_a   = fixed_zero ? '0 : {1'b1, a_i.fraction};
  assign fixed_b   = fixed_zero ? '0 : {1'b1, b_i.fraction};
  assign shifted_c = shifted_zero ? '0 : {1'b1, c_i.fraction};
  assign shifted_d = shifted_zero ? '0 : {1'b1, d_i.fraction};

  ttc_fp_mul #(
    .CarrySave(1'b1)
  ) u_fixed_mul (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .en_i           (datapath_en1),
    .a_i            (fixed_a),
    .b_i            (fixed_b),
    .bypass_i       (1'b0),
    .bypass_value_i ('0),
    .product_o      (fixed_product)
  );

  ttc_fp_mul #(
    .CarrySave(1'b1)
  ) u_shifted_mul (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .en_i           (datapath_en1),
    .a_i            (shifted_c),
    .b_i            (shifted_d),
    .bypass_i       (1'b0),
    .bypass_value_i ('0),
    .product_o      (shifted_product)
  );

  // ==========================================================================
  // Stage 2: alignment
  // ==========================================================================

  logic [FieldBits-1:0] aligned;
  logic                 guard;
  logic                 sticky;

  ttc_fp_align #(
    .SignificandBits (ProdWidth),
    .FieldBits       (FieldBits),
    .BelowBits       (Dot2BelowWidth),
    .ShiftBits       (ShiftBits),
    .AlignLimit      (Dot2AlignMax)
  ) u_align (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (datapath_en2),
    .significand_i (shifted_product),
    .shift_i       (stage1_q.shift),
    .aligned_o     (aligned),
    .guard_o       (guard),
    .sticky_o      (sticky)
  );

  // A subtraction whose c x d lost bits drops the carry and keeps them as
  // sticky. The aligned c x d is inverted here for a subtraction, so the
  // subtract flag reaches no adder input in the next stage.
  always_comb begin
    stage2_d              = '0;
    stage2_d.fixed        = fixed_product;
    stage2_d.aligned      = stage1_q.subtract ? ~aligned : aligned;
    stage2_d.sticky       = guard || sticky;
    stage2_d.carry        = stage1_q.subtract && !(guard || sticky);
    stage2_d.field_exp    = stage1_q.field_exp;
    stage2_d.fixed_sign   = stage1_q.fixed_sign;
    stage2_d.shifted_sign = stage1_q.shifted_sign;
    stage2_d.subtract     = stage1_q.subtract;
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
  // Stage 3: add and anticipate
  // ==========================================================================

  logic [FieldBits-1:0] magnitude;
  logic                 swap;
  logic                 sum_zero;
  logic [CountBits-1:0] lead_zeros;

  ttc_fp_add #(
    .ProductBits  (ProdWidth),
    .FieldBits    (FieldBits),
    .CountBits    (CountBits),
    .Complemented (1'b1)
  ) u_add (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (datapath_en3),
    .product_i    (stage2_q.fixed),
    .addend_i     (stage2_q.aligned),
    .subtract_i   (stage2_q.subtract),
    .carry_i      (stage2_q.carry),
    .keep_sum_i   (1'b0),
    .magnitude_o  (magnitude),
    .swap_o       (swap),
    .zero_o       (sum_zero),
    .lead_zeros_o (lead_zeros)
  );

  always_comb begin
    stage3_d           = '0;
    stage3_d.magnitude = magnitude;
    stage3_d.shift     = lead_zeros;
    stage3_d.field_exp = stage2_q.field_exp;
    stage3_d.sticky    = stage2_q.sticky;
    stage3_d.sign      = swap ? stage2_q.shifted_sign : stage2_q.fixed_sign;
    stage3_d.zero      = sum_zero && !stage2_q.sticky;
  end

  assign datapath_en3 = valid2_q && !control2_q.special;

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      control3_q <= control2_q;
    end
    if (datapath_en3) begin
      stage3_q <= stage3_d;
    end
  end

  // ==========================================================================
  // Stages 4 and 5: normalize, then round
  // ==========================================================================

  // The normalized field is registered inside the rounding part, because the
  // shift count's fan-out alone took a quarter of the cycle.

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
    .valid_i     (datapath_en4),
    .magnitude_i (stage3_q.magnitude),
    .shift_i     (stage3_q.shift),
    .correct_i   (1'b1),
    .exponent_i  (stage3_q.field_exp),
    .sticky_i    (stage3_q.sticky),
    .sign_i      (stage3_q.sign),
    .zero_i      (stage3_q.zero),
    .rm_i        (FP_RNE),
    .ftz_i       (1'b0),
    .value_o     (rounded)
  );

  assign datapath_en4 = valid3_q && !control3_q.special;

  always_ff @(posedge clk_i) begin
    if (valid3_q) begin
      control4_q <= control3_q;
    end
  end

  assign value_d = control4_q.special ? control4_q.special_value : rounded;

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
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
      valid5_q <= 1'b0;
    end else begin
      valid1_q <= valid_i;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
      valid4_q <= valid3_q;
      valid5_q <= valid4_q;
    end
  end

  assign valid_o = valid5_q;
  assign value_o = value_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_latency : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> ##Dot2Latency valid_o)
    else $error("sum of products missing %0d cycles after its operands", Dot2Latency);

  a_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid4_q |=> $stable(value_o))
    else $error("sum of products changed without an operation");

  a_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> !$isunknown(value_o))
    else $error("sum of products unknown");

  a_zero_product_quiet : assert property (@(posedge clk_i) disable iff (!rst_ni)
    datapath_en2 && stage1_q.subtract |-> fixed_product != '0 && shifted_product != '0)
    else $error("zero product in a subtraction");
`endif
// verilog_format: on

endmodule
