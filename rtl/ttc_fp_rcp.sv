// ============================================================================
// ttc_fp_rcp.sv
// Correctly rounded reciprocal of a binary32 word
// ============================================================================

module ttc_fp_rcp
  import ttc_fp_pkg::*;
(
  input  logic     clk_i,
  // The reset also disables the assertions, which reads it as a sync net.
  /* verilator lint_off SYNCASYNCNET */
  input  logic     rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic     valid_i,
  input  fp_word_t value_i,
  output logic     valid_o,
  output fp_ext_t  value_o
);

  // verilog_format: off
  localparam int unsigned SquareWidth  = 2 * RcpOffsetBits - RcpSquareDrop;
  localparam int unsigned SplitBits    = RcpOffsetBits / 2;
  localparam int unsigned LinearWidth  = RcpC1Width + RcpOffsetBits;
  localparam int unsigned HighWidth    = RcpC1Width + RcpOffsetBits - SplitBits;
  localparam int unsigned LowWidth     = RcpC1Width + SplitBits;
  localparam int unsigned QuadWidth    = RcpC2Width + SquareWidth - RcpC2Shift;
  localparam int unsigned CheckWidth   = SigWidth + 3;
  // verilog_format: on

  typedef logic [RcpOffsetBits-1:0] offset_t;

  // ==========================================================================
  // Stage registers
  // ==========================================================================

  // The control fields travel with every operand, the datapath fields only
  // with a finite nonzero one.
  typedef struct packed {
    logic                          special;
    fp_ext_t                       special_value;
    logic                          power_of_two;
    logic                          sign;
    logic signed [ExtExpWidth-1:0] exponent;
    logic [FracBits-1:0]           fraction;
  } control_t;

  typedef struct packed {
    logic [RcpC0Width-1:0]  c0;
    logic [RcpC1Width-1:0]  c1;
    logic [RcpC2Width-1:0]  c2;
    offset_t                offset;
    logic [SquareWidth-1:0] square;
  } stage1_t;

  typedef struct packed {
    logic [RcpC0Width-1:0]  c0;
    logic [HighWidth-1:0]   linear_high;
    logic [LowWidth-1:0]    linear_low;
    logic [QuadWidth-1:0]   quad;
  } stage2_t;

  logic                valid1_q;
  logic                valid2_q;
  logic                valid3_q;
  logic                valid4_q;
  logic                valid5_q;
  control_t            control_d;
  control_t            control1_q;
  control_t            control2_q;
  control_t            control3_q;
  control_t            control4_q;
  stage1_t             stage1_d;
  stage1_t             stage1_q;
  stage2_t             stage2_d;
  stage2_t             stage2_q;
  logic [SigWidth-1:0] estimate_d;
  logic [SigWidth-1:0] estimate3_q;
  logic [SigWidth-1:0] estimate4_q;
  fp_ext_t             value_d;
  fp_ext_t             value_q;

  logic datapath_en1;
  logic datapath_en2;
  logic datapath_en3;
  logic datapath_en4;
  logic datapath_en5;

  // ==========================================================================
  // Stage 1: decode and table
  // ==========================================================================

  fp_ext_t operand;

  assign operand = fp_to_ext(value_i);

  // 1/inf is a zero and 1/0 an infinity, both of the operand's sign
  always_comb begin
    control_d               = '0;
    control_d.special       = 1'b1;
    control_d.special_value = ExtNan;
    control_d.power_of_two  = operand.fraction == '0;
    control_d.sign          = operand.sign;
    control_d.exponent      = -operand.exponent;
    control_d.fraction      = operand.fraction;
    if (operand.nan) begin
      control_d.special_value = ExtNan;
    end else if (operand.infinity) begin
      control_d.special_value      = ExtZero;
      control_d.special_value.sign = operand.sign;
    end else if (operand.zero) begin
      control_d.special_value      = ExtPosInf;
      control_d.special_value.sign = operand.sign;
    end else begin
      control_d.special = 1'b0;
    end
  end

  logic [RcpC0Width-1:0] c0;
  logic [RcpC1Width-1:0] c1;
  logic [RcpC2Width-1:0] c2;
  offset_t               offset;

  assign offset = operand.fraction[RcpOffsetBits-1:0];

  ttc_fp_rcp_table u_table (
    .index_i (operand.fraction[FracBits-1-:RcpIndexBits]),
    .c0_o    (c0),
    .c1_o    (c1),
    .c2_o    (c2)
  );

  always_comb begin
    stage1_d        = '0;
    stage1_d.c0     = c0;
    stage1_d.c1     = c1;
    stage1_d.c2     = c2;
    stage1_d.offset = offset;
    stage1_d.square = SquareWidth'((2 * RcpOffsetBits)'(offset * offset) >> RcpSquareDrop);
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
  // Stage 2: linear and quadratic terms
  // ==========================================================================

  // The linear term is left as two partial products, summed with the others
  // in the next stage
  logic [RcpC2Width+SquareWidth-1:0] quad_full;

  assign quad_full = stage1_q.c2 * stage1_q.square;

  always_comb begin
    stage2_d             = '0;
    stage2_d.c0          = stage1_q.c0;
    stage2_d.linear_high = stage1_q.c1 * stage1_q.offset[RcpOffsetBits-1:SplitBits];
    stage2_d.linear_low  = stage1_q.c1 * stage1_q.offset[SplitBits-1:0];
    stage2_d.quad        = QuadWidth'(quad_full >> RcpC2Shift);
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
  // Stage 3: estimate
  // ==========================================================================

  // The estimate is within 1/2 of 2^47 / S, so its integer part is the
  // rounded reciprocal or one below it.
  logic [LinearWidth-1:0] linear;
  logic [RcpC0Width-1:0]  approx;

  assign linear     = {stage2_q.linear_high, SplitBits'(0)} + LinearWidth'(stage2_q.linear_low);
  assign approx     = stage2_q.c0 - RcpC0Width'(linear >> RcpC1Shift) + RcpC0Width'(stage2_q.quad);
  assign estimate_d = SigWidth'(approx >> RcpPointBits);

  assign datapath_en3 = valid2_q && !control2_q.special;

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      control3_q <= control2_q;
    end
    if (datapath_en3) begin
      estimate3_q <= estimate_d;
    end
  end

  // ==========================================================================
  // Stages 4 and 5: remainder check
  // ==========================================================================

  // The estimate F rounds up when 2^47 / S > F + 1/2, that is when
  // S x (2F + 1) < 2^48. That product lies within 2^25 of 2^48, so its low
  // CheckWidth bits hold the difference as a signed number.
  logic [SigWidth-1:0]   significand;
  logic [ProdWidth-1:0]  product;
  logic [CheckWidth-1:0] check;
  logic                  round_up;
  logic [FracBits-1:0]   rounded;

  assign significand  = {1'b1, control3_q.fraction};
  assign datapath_en4 = valid3_q && !control3_q.special;

  ttc_fp_mul u_mul (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .en_i           (datapath_en4),
    .a_i            (significand),
    .b_i            (estimate3_q),
    .bypass_i       (1'b0),
    .bypass_value_i ('0),
    .product_o      (product)
  );

  always_ff @(posedge clk_i) begin
    if (valid3_q) begin
      control4_q <= control3_q;
    end
    if (datapath_en4) begin
      estimate4_q <= estimate3_q;
    end
  end

  assign check    = CheckWidth'({product, 1'b0}) + CheckWidth'({1'b1, control4_q.fraction});
  assign round_up = check[CheckWidth-1];
  assign rounded  = estimate4_q[FracBits-1:0] + FracBits'(round_up);

  // A power of two has an exact reciprocal. Any other significand gives one
  // in (1/2, 1), which normalizes one place down.
  always_comb begin
    value_d          = '0;
    value_d.sign     = control4_q.sign;
    value_d.exponent = control4_q.exponent;
    value_d.fraction = '0;
    if (!control4_q.power_of_two) begin
      value_d.exponent = control4_q.exponent - ExtExpWidth'(1);
      value_d.fraction = rounded;
    end
    if (control4_q.special) begin
      value_d = control4_q.special_value;
    end
  end

  assign datapath_en5 = valid4_q && !control4_q.special;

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
    valid_i |-> ##RcpLatency valid_o)
    else $error("reciprocal missing %0d cycles after its operand", RcpLatency);

  a_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid4_q |=> $stable(value_o))
    else $error("reciprocal changed without an operand");

  a_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> !$isunknown(value_o))
    else $error("reciprocal unknown");

  // The estimate keeps its leading one and leaves room for the increment
  a_estimate : assert property (@(posedge clk_i) disable iff (!rst_ni)
    datapath_en5 && !control4_q.power_of_two
      |-> estimate4_q[SigWidth-1] && estimate4_q != '1)
    else $error("reciprocal estimate %h out of range", estimate4_q);

  // A difference beyond 2^25 means the table missed its bound
  a_check_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    datapath_en5 && !control4_q.power_of_two
      |-> check[CheckWidth-1] == check[CheckWidth-2] && check != '0)
    else $error("reciprocal remainder %h out of range", check);
`endif
// verilog_format: on

endmodule
