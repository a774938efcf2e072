// ============================================================================
// ttc_fp_ext_mul.sv
// Extended-format product, rounded once
// ============================================================================

module ttc_fp_ext_mul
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
  localparam int unsigned ExpBitsW = ExtWideExpWidth;
  // verilog_format: on

  typedef logic signed [ExpBitsW-1:0] wide_exp_t;

  // ==========================================================================
  // Stage registers
  // ==========================================================================

  typedef struct packed {
    logic      special;
    fp_ext_t   special_value;
    wide_exp_t top_exp;
    logic      sign;
  } control_t;

  logic                 valid1_q;
  logic                 valid2_q;
  logic                 valid3_q;
  control_t             control_d;
  control_t             control1_q;
  control_t             control2_q;
  logic [ProdWidth-1:0] product_q;
  fp_ext_t              value_d;
  fp_ext_t              value_q;

  logic datapath_en1;
  logic datapath_en2;
  logic datapath_en3;

  // ==========================================================================
  // Stage 1: special results and exponent
  // ==========================================================================

  // A zero or infinite product takes the sign rule of binary32
  always_comb begin
    control_d.special       = 1'b1;
    control_d.special_value = ExtZero;
    if (a_i.nan || b_i.nan || (a_i.infinity && b_i.zero) || (a_i.zero && b_i.infinity)) begin
      control_d.special_value = ExtNan;
    end else if (a_i.infinity || b_i.infinity) begin
      control_d.special_value      = ExtPosInf;
      control_d.special_value.sign = a_i.sign ^ b_i.sign;
    end else if (a_i.zero || b_i.zero) begin
      control_d.special_value      = ExtZero;
      control_d.special_value.sign = a_i.sign ^ b_i.sign;
    end else begin
      control_d.special = 1'b0;
    end

    // Exponent of product bit ProdWidth-1
    control_d.top_exp = wide_exp_t'(a_i.exponent) + wide_exp_t'(b_i.exponent) + wide_exp_t'(1);
    control_d.sign    = a_i.sign ^ b_i.sign;
  end

  assign datapath_en1 = valid_i && !control_d.special;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      control1_q <= control_d;
    end
  end

  // ==========================================================================
  // Stages 1 and 2: significand product
  // ==========================================================================

  logic [ProdWidth-1:0] product;

  ttc_fp_mul #(
    .CarrySave(1'b1)
  ) u_mul (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .en_i           (datapath_en1),
    .a_i            ({1'b1, a_i.fraction}),
    .b_i            ({1'b1, b_i.fraction}),
    .bypass_i       (1'b0),
    .bypass_value_i ('0),
    .product_o      (product)
  );

  assign datapath_en2 = valid1_q && !control1_q.special;

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      control2_q <= control1_q;
    end
    if (datapath_en2) begin
      product_q <= product;
    end
  end

  // ==========================================================================
  // Stage 3: round
  // ==========================================================================

  // The leading one is at the top bit or one below it, so the shift is zero
  // and the correction does the rest.
  fp_ext_t rounded;

  ttc_fp_round #(
    .MagnitudeBits (ProdWidth),
    .ShiftBits     (1),
    .ExponentBits  (ExpBitsW),
    .Extended      (1'b1)
  ) u_round (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     (datapath_en3),
    .magnitude_i (product_q),
    .shift_i     (1'b0),
    .correct_i   (1'b1),
    .exponent_i  (control2_q.top_exp),
    .sticky_i    (1'b0),
    .sign_i      (control2_q.sign),
    .zero_i      (1'b0),
    .rm_i        (FP_RNE),
    .ftz_i       (1'b0),
    .value_o     (rounded)
  );

  assign datapath_en3 = valid2_q && !control2_q.special;
  assign value_d      = control2_q.special ? control2_q.special_value : rounded;

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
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
    end else begin
      valid1_q <= valid_i;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
    end
  end

  assign valid_o = valid3_q;
  assign value_o = value_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_latency : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> ##ExtMulLatency valid_o)
    else $error("product missing %0d cycles after its operands", ExtMulLatency);

  a_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid2_q |=> $stable(value_o))
    else $error("product changed without an operation");

  a_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> !$isunknown(value_o))
    else $error("product unknown");

  a_leading_one : assert property (@(posedge clk_i) disable iff (!rst_ni)
    datapath_en3 |-> product_q[ProdWidth-1] || product_q[ProdWidth-2])
    else $error("product of two significands below 1");
`endif
// verilog_format: on

endmodule
