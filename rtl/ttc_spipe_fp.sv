// ============================================================================
// ttc_spipe_fp.sv
// Binary32 unit of the scalar pipeline
// ============================================================================

module ttc_spipe_fp
  import ttc_pkg::*;
  import ttc_fp_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               stage1_en_i,
  input  logic               stage2_en_i,
  input  logic               stage3_en_i,
  input  logic               stage4_en_i,
  input  logic [OpWidth-1:0] op_i,
  input  ttc_rm_e            rm_i,
  input  logic               ftz_i,
  input  word_t              a_i,
  input  word_t              b_i,
  input  word_t              c_i,
  output word_t              value_o
);

  // ==========================================================================
  // Stage registers
  // ==========================================================================

  // Control travels with every instruction of this unit. The datapath fields
  // load only for instructions that use the adder, so compares leave them
  // still.
  typedef struct packed {
    logic    datapath;
    logic    special;
    word_t   special_value;
    logic    to_int;
    ttc_rm_e rm;
    logic    ftz;
  } control_t;

  typedef struct packed {
    logic [SigWidth-1:0]   addend;
    logic [ShiftWidth-1:0] align_shift;
    logic [ExpWidth-1:0]   field_exp;
    logic [ShiftWidth-1:0] limit;
    logic                  product_sign;
    logic                  addend_sign;
    logic                  subtract;
  } stage1_t;

  typedef struct packed {
    logic [ProdWidth-1:0]  product;
    logic [FieldWidth-1:0] addend;
    logic                  carry;
    logic                  sticky;
    logic [ExpWidth-1:0]   field_exp;
    logic [ShiftWidth-1:0] limit;
    logic                  product_sign;
    logic                  addend_sign;
    logic                  subtract;
  } stage2_t;

  typedef struct packed {
    logic [FieldWidth-1:0] magnitude;
    logic [ShiftWidth-1:0] shift;
    logic                  correct;
    logic [ExpWidth-1:0]   field_exp;
    logic                  sticky;
    logic                  sign;
    logic                  zero;
  } stage3_t;

  control_t control_d;
  control_t control1_q;
  control_t control2_q;
  control_t control3_q;
  stage1_t  stage1_d;
  stage1_t  stage1_q;
  stage2_t  stage2_d;
  stage2_t  stage2_q;
  stage3_t  stage3_d;
  stage3_t  stage3_q;

  logic datapath_en1;
  logic datapath_en2;
  logic datapath_en3;

  // ==========================================================================
  // Stage 1: decode
  // ==========================================================================

  logic [OpWidth-1:0] op;

  assign op = stage1_en_i ? op_i : '0;

  logic add_op;
  logic sub_op;
  logic mul_op;
  logic fma_op;
  logic f2i_op;
  logic f2u_op;
  logic i2f_op;
  logic u2f_op;
  logic order_op;

  always_comb begin
    add_op   = 1'b0;
    sub_op   = 1'b0;
    mul_op   = 1'b0;
    fma_op   = 1'b0;
    f2i_op   = 1'b0;
    f2u_op   = 1'b0;
    i2f_op   = 1'b0;
    u2f_op   = 1'b0;
    order_op = 1'b0;
    unique case (op)
      OP_FADD: add_op = 1'b1;
      OP_FSUB: sub_op = 1'b1;
      OP_FMUL: mul_op = 1'b1;
      OP_FFMA: fma_op = 1'b1;
      OP_F2I:  f2i_op = 1'b1;
      OP_F2U:  f2u_op = 1'b1;
      OP_I2F:  i2f_op = 1'b1;
      OP_U2F:  u2f_op = 1'b1;
      OP_FMIN, OP_FMAX, OP_FCMP_EQ, OP_FCMP_LT, OP_FCMP_LE, OP_FCMP_NE,
      OP_FCMP_UNO, OP_FCMP_ULT, OP_FCMP_ULE: order_op = 1'b1;
      default: ;
    endcase
  end

  logic sum_op;
  logic product_op;
  logic arith_op;
  logic to_int_op;
  logic from_int_op;
  logic datapath_op;

  assign sum_op      = add_op || sub_op;
  assign product_op  = mul_op || fma_op;
  assign arith_op    = sum_op || product_op;
  assign to_int_op   = f2i_op || f2u_op;
  assign from_int_op = i2f_op || u2f_op;
  assign datapath_op = arith_op || to_int_op || from_int_op;

  // Operands that the instruction does not read are held at zero
  word_t a;
  word_t b;
  word_t c;

  assign a = stage1_en_i ? a_i : '0;
  assign b = (stage1_en_i && !to_int_op && !from_int_op) ? b_i : '0;
  assign c = fma_op ? c_i : '0;

  // ==========================================================================
  // Stage 1: operands
  // ==========================================================================

  // FADD and FSUB run as a * 1.0 + (+/-b) and FMUL as a * b + (-0), so one
  // datapath and one set of special rules covers all four.
  // verilog_format: off
  localparam fp_operand_t One = '{
    sign:        1'b0,
    exponent:    ExpBits'(Bias),
    significand: {1'b1, FracBits'(0)},
    zero:        1'b0,
    infinity:    1'b0,
    nan:         1'b0
  };

  localparam fp_operand_t NegZero = '{
    sign:        1'b1,
    exponent:    ExpBits'(1),
    significand: SigWidth'(0),
    zero:        1'b1,
    infinity:    1'b0,
    nan:         1'b0
  };
  // verilog_format: on

  fp_operand_t op_a;
  fp_operand_t op_b;
  fp_operand_t op_c;
  fp_operand_t factor;
  fp_operand_t addend;
  word_t       addend_bits;

  assign op_a = fp_unpack(a, ftz_i);
  assign op_b = fp_unpack(b, ftz_i);
  assign op_c = fp_unpack(c, ftz_i);

  always_comb begin
    factor      = sum_op ? One : op_b;
    addend      = NegZero;
    addend_bits = fp_flushed(c, ftz_i);
    if (sum_op) begin
      addend      = op_b;
      addend.sign = op_b.sign ^ sub_op;
      addend_bits = fp_flushed({b[DataWidth-1] ^ sub_op, b[DataWidth-2:0]}, ftz_i);
    end else if (fma_op) begin
      addend = op_c;
    end
  end

  logic product_sign;
  logic arith_subtract;

  assign product_sign   = op_a.sign ^ factor.sign;
  assign arith_subtract = !addend.zero && (product_sign ^ addend.sign);

  // ==========================================================================
  // Stage 1: exponents
  // ==========================================================================

  // field_exp is the biased exponent of the top bit of the sum field. An
  // addend far above the product sets it instead, and the product then only
  // counts as sticky.
  localparam int unsigned WideExp = ExpWidth + 1;

  logic signed [WideExp-1:0] top_raw;
  logic signed [WideExp-1:0] shift_raw;
  logic signed [WideExp-1:0] int_shift_raw;
  logic                      clamped;
  logic [ShiftWidth-1:0]     arith_shift;
  logic [ShiftWidth-1:0]     int_shift;
  logic [ExpWidth-1:0]       arith_field_exp;

  assign top_raw       = WideExp'(op_a.exponent) + WideExp'(factor.exponent)
                       - WideExp'(ProdTopOffset);
  assign shift_raw     = top_raw - WideExp'(addend.exponent);
  assign int_shift_raw = WideExp'(IntAlignBase) - WideExp'(op_a.exponent);
  assign clamped       = !addend.zero && shift_raw < 0;

  function automatic logic [ShiftWidth-1:0] align_limit(logic signed [WideExp-1:0] raw);
    if (raw < 0) return '0;
    if (raw > WideExp'(AlignMax)) return ShiftWidth'(AlignMax);
    return ShiftWidth'(raw);
  endfunction

  assign arith_shift     = align_limit(shift_raw);
  assign int_shift       = align_limit(int_shift_raw);
  assign arith_field_exp = clamped ? ExpWidth'(addend.exponent)
                         : (top_raw < 1) ? ExpWidth'(1) : ExpWidth'(top_raw);

  // ==========================================================================
  // Stage 1: multiplier and integer source
  // ==========================================================================

  word_t                int_magnitude;
  logic                 int_sign;
  logic [ProdWidth-1:0] bypass_value;

  assign int_sign      = i2f_op && a[DataWidth-1];
  assign int_magnitude = int_sign ? -a : a;

  always_comb begin
    bypass_value = '0;
    if (sum_op) begin
      bypass_value = ProdWidth'(op_a.significand) << FracBits;
    end else if (from_int_op) begin
      bypass_value = ProdWidth'(int_magnitude);
    end
  end

  logic [SigWidth-1:0]  mul_a;
  logic [SigWidth-1:0]  mul_b;
  logic [ProdWidth-1:0] product;

  assign mul_a = product_op ? op_a.significand : '0;
  assign mul_b = product_op ? factor.significand : '0;

  ttc_fp_mul u_mul (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .en_i           (datapath_en1),
    .a_i            (mul_a),
    .b_i            (mul_b),
    .bypass_i       (!product_op),
    .bypass_value_i (bypass_value),
    .product_o      (product)
  );

  // ==========================================================================
  // Stage 1: datapath fields
  // ==========================================================================

  always_comb begin
    stage1_d              = '0;
    stage1_d.product_sign = product_sign;
    stage1_d.addend_sign  = addend.sign;
    stage1_d.field_exp    = IntFieldExp;
    if (arith_op) begin
      stage1_d.addend      = addend.significand;
      stage1_d.align_shift = arith_shift;
      stage1_d.field_exp   = arith_field_exp;
      stage1_d.subtract    = arith_subtract;
    end else if (to_int_op) begin
      stage1_d.addend      = op_a.significand;
      stage1_d.align_shift = int_shift;
      stage1_d.subtract    = f2i_op && op_a.sign;
    end else if (from_int_op) begin
      stage1_d.product_sign = int_sign;
    end
    stage1_d.limit = (stage1_d.field_exp > ExpWidth'(1 << ShiftWidth))
                   ? '1 : ShiftWidth'(stage1_d.field_exp - ExpWidth'(1));
  end

  // ==========================================================================
  // Stage 1: special results
  // ==========================================================================

  logic  arith_nan;
  logic  product_inf;
  logic  product_zero;
  word_t arith_special_value;
  logic  arith_special;

  assign arith_nan = op_a.nan || factor.nan || addend.nan
                  || (op_a.infinity && factor.zero) || (op_a.zero && factor.infinity)
                  || (product_inf && addend.infinity && (product_sign ^ addend.sign));
  assign product_inf  = op_a.infinity || factor.infinity;
  assign product_zero = op_a.zero || factor.zero;

  always_comb begin
    arith_special       = 1'b1;
    arith_special_value = DefaultNan;
    if (arith_nan) begin
      arith_special_value = DefaultNan;
    end else if (product_inf) begin
      arith_special_value = {product_sign, PosInf[DataWidth-2:0]};
    end else if (addend.infinity) begin
      arith_special_value = {addend.sign, PosInf[DataWidth-2:0]};
    end else if (product_zero) begin
      arith_special_value = addend.zero ? {product_sign & addend.sign, (DataWidth - 1)'(0)}
                                        : addend_bits;
    end else begin
      arith_special = 1'b0;
    end
  end

  logic  int_special;
  word_t int_special_value;

  always_comb begin
    int_special       = 1'b1;
    int_special_value = IntMax;
    if (f2i_op) begin
      if (op_a.nan) begin
        int_special_value = IntMax;
      end else if (op_a.exponent >= IntOverflowExp) begin
        int_special_value = op_a.sign ? IntMin : IntMax;
      end else begin
        int_special = 1'b0;
      end
    end else begin
      if (op_a.nan) begin
        int_special_value = UintMax;
      end else if (op_a.sign) begin
        int_special_value = '0;
      end else if (op_a.exponent >= UintOverflowExp) begin
        int_special_value = UintMax;
      end else begin
        int_special = 1'b0;
      end
    end
  end

  logic [OpWidth-1:0] order_code;
  word_t              order_a;
  word_t              order_b;
  word_t              order_value;

  assign order_code = order_op ? op : '0;
  assign order_a    = order_op ? fp_flushed(a, ftz_i) : '0;
  assign order_b    = order_op ? fp_flushed(b, ftz_i) : '0;

  ttc_fp_compare u_compare (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (stage1_en_i && order_op),
    .op_i    (order_code),
    .a_i     (order_a),
    .b_i     (order_b),
    .a_nan_i (order_op && op_a.nan),
    .b_nan_i (order_op && op_b.nan),
    .value_o (order_value)
  );

  always_comb begin
    control_d               = '0;
    control_d.datapath      = datapath_op;
    control_d.to_int        = to_int_op;
    control_d.rm            = rm_i;
    control_d.ftz           = ftz_i;
    if (arith_op) begin
      control_d.special       = arith_special;
      control_d.special_value = arith_special_value;
    end else if (to_int_op) begin
      control_d.special       = int_special;
      control_d.special_value = int_special_value;
    end else if (order_op) begin
      control_d.special       = 1'b1;
      control_d.special_value = order_value;
    end
  end

  assign datapath_en1 = stage1_en_i && datapath_op;

  always_ff @(posedge clk_i) begin
    if (stage1_en_i) begin
      control1_q <= control_d;
    end
    if (datapath_en1) begin
      stage1_q <= stage1_d;
    end
  end

  // ==========================================================================
  // Stage 2: product and alignment
  // ==========================================================================

  logic [FieldWidth-1:0] aligned;
  logic                  guard;
  logic                  sticky;
  logic                  round_up;

  ttc_fp_align u_align (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i       (datapath_en2),
    .significand_i (stage1_q.addend),
    .shift_i       (stage1_q.align_shift),
    .aligned_o     (aligned),
    .guard_o       (guard),
    .sticky_o      (sticky)
  );

  // A conversion to integer rounds here and feeds the increment, or the
  // negation, to the adder as its carry. A subtraction whose addend lost bits
  // drops the carry instead and keeps them as sticky.
  assign round_up = control1_q.rm == RM_RNE && guard && (sticky || aligned[0]);

  always_comb begin
    stage2_d              = '0;
    stage2_d.product      = product;
    stage2_d.addend       = aligned;
    stage2_d.sticky       = guard || sticky;
    stage2_d.field_exp    = stage1_q.field_exp;
    stage2_d.limit        = stage1_q.limit;
    stage2_d.product_sign = stage1_q.product_sign;
    stage2_d.addend_sign  = stage1_q.addend_sign;
    stage2_d.subtract     = stage1_q.subtract;
    stage2_d.carry        = control1_q.to_int ? round_up ^ stage1_q.subtract
                                              : stage1_q.subtract && !(guard || sticky);
  end

  assign datapath_en2 = stage2_en_i && control1_q.datapath;

  always_ff @(posedge clk_i) begin
    if (stage2_en_i) begin
      control2_q <= control1_q;
    end
    if (datapath_en2) begin
      stage2_q <= stage2_d;
    end
  end

  // ==========================================================================
  // Stage 3: add and anticipate
  // ==========================================================================

  logic [FieldWidth-1:0] magnitude;
  logic                  swap;
  logic                  sum_zero;
  logic [CountWidth-1:0] lead_zeros;

  ttc_fp_add u_add (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i      (datapath_en3),
    .product_i    (stage2_q.product),
    .addend_i     (stage2_q.addend),
    .subtract_i   (stage2_q.subtract),
    .carry_i      (stage2_q.carry),
    .keep_sum_i   (control2_q.to_int),
    .magnitude_o  (magnitude),
    .swap_o       (swap),
    .zero_o       (sum_zero),
    .lead_zeros_o (lead_zeros)
  );

  always_comb begin
    stage3_d           = '0;
    stage3_d.magnitude = magnitude;
    stage3_d.field_exp = stage2_q.field_exp;
    stage3_d.sticky    = stage2_q.sticky;
    stage3_d.sign      = swap ? stage2_q.addend_sign : stage2_q.product_sign;
    stage3_d.zero      = sum_zero && !stage2_q.sticky;
    stage3_d.correct   = !control2_q.to_int && ShiftWidth'(lead_zeros) < stage2_q.limit;
    stage3_d.shift     = (ShiftWidth'(lead_zeros) < stage2_q.limit) ? ShiftWidth'(lead_zeros)
                                                                     : stage2_q.limit;
  end

  assign datapath_en3 = stage3_en_i && control2_q.datapath;

  always_ff @(posedge clk_i) begin
    if (stage3_en_i) begin
      control3_q <= control2_q;
    end
    if (datapath_en3) begin
      stage3_q <= stage3_d;
    end
  end

  // ==========================================================================
  // Stage 4: round and select
  // ==========================================================================

  logic  round_valid;
  word_t rounded;

  assign round_valid = stage4_en_i && control3_q.datapath && !control3_q.special
                    && !control3_q.to_int;

  ttc_fp_round u_round (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i     (round_valid),
    .magnitude_i (stage3_q.magnitude),
    .shift_i     (stage3_q.shift),
    .correct_i   (stage3_q.correct),
    .exponent_i  (stage3_q.field_exp),
    .sticky_i    (stage3_q.sticky),
    .sign_i      (stage3_q.sign),
    .zero_i      (stage3_q.zero),
    .rm_i        (fp_rm_e'(control3_q.rm)),
    .ftz_i       (control3_q.ftz),
    .value_o     (rounded)
  );

  always_comb begin
    value_o = rounded;
    if (control3_q.to_int) begin
      value_o = stage3_q.magnitude[DataWidth-1:0];
    end
    if (control3_q.special) begin
      value_o = control3_q.special_value;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_stage2_follows : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage1_en_i |=> stage2_en_i)
    else $error("stage 2 enable missing after stage 1");

  a_stage3_follows : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage2_en_i |=> stage3_en_i)
    else $error("stage 3 enable missing after stage 2");

  a_stage4_follows : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage3_en_i |=> stage4_en_i)
    else $error("stage 4 enable missing after stage 3");

  a_known_op : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage1_en_i |-> datapath_op || order_op)
    else $error("binary32 unit got opcode %h", op_i);

  a_datapath_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !datapath_en1 |=> $stable(stage1_q))
    else $error("stage 1 datapath loaded without an instruction");

  a_isolated : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !stage1_en_i |-> a == '0 && b == '0 && c == '0 && op == '0)
    else $error("binary32 operands not isolated");

  a_unused_operands : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fma_op || c == '0) && (!(to_int_op || from_int_op) || b == '0))
    else $error("unused binary32 operand not isolated");

  a_int_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    datapath_en3 && control2_q.to_int && !control2_q.special && !stage2_q.subtract
      |-> magnitude[FieldWidth-1:DataWidth] == '0)
    else $error("integer conversion wider than 32 bits");
`endif
// verilog_format: on

endmodule
