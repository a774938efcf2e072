// ============================================================================
// ttc_rt_box_core.sv
// Slab test arithmetic, one box per cycle
// ============================================================================

module ttc_rt_box_core
  import ttc_fp_pkg::*;
  import ttc_rt_pkg::*;
#(
  parameter ttc_rt_cfg_t Cfg = ttc_rt_pkg::RtCfg
) (
  input  logic           clk_i,
  // The reset also disables the assertions, which reads it as a sync net.
  /* verilator lint_off SYNCASYNCNET */
  input  logic           rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic           valid_i,
  input  rt_box_ray_t    ray_i,
  input  rt_word_t [2:0] lower_i,
  input  rt_word_t [2:0] upper_i,
  output logic           valid_o,
  output logic           hit_o
);

  // verilog_format: off
  localparam int unsigned NumAxes      = 3;
  localparam int unsigned ProductStage = ExtAddLatency + ExtMulLatency;
  localparam int unsigned SlabStage    = ProductStage + 1;
  localparam int unsigned IntervalStage = SlabStage + 1;

  // The margin is 2^-21 of the larger magnitude, and the difference is
  // counted in units of half the larger one's last place
  localparam int unsigned MarginShift  = 21;
  localparam int unsigned DiffWidth    = SigWidth + 1;
  // verilog_format: on

  // ==========================================================================
  // Valid
  // ==========================================================================

  // Stage k holds the box that entered k cycles ago
  logic [BoxCoreLatency:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[BoxCoreLatency-1:1], valid_i};
    end
  end

  // ==========================================================================
  // Slab distances: differences, then products
  // ==========================================================================

  // A NaN box coordinate misses, whatever the arithmetic gives
  fp_ext_t [NumAxes-1:0] lower;
  fp_ext_t [NumAxes-1:0] upper;
  logic                  box_nan;

  always_comb begin
    box_nan = 1'b0;
    for (int unsigned a = 0; a < NumAxes; a++) begin
      lower[a] = fp_to_ext(lower_i[a]);
      upper[a] = fp_to_ext(upper_i[a]);
      box_nan |= lower[a].nan || upper[a].nan;
    end
  end

  fp_ext_t [NumAxes-1:0] rcp_q        [ExtAddLatency];
  fp_ext_t [NumAxes-1:0] distance_low;
  fp_ext_t [NumAxes-1:0] distance_high;
  logic    [NumAxes-1:0] difference_valid;
  logic    [NumAxes-1:0] product_valid;
  fp_ext_t [NumAxes-1:0] difference_low;
  fp_ext_t [NumAxes-1:0] difference_high;

  for (genvar a = 0; a < NumAxes; a++) begin : g_axis
    fp_ext_t origin;
    logic    high_valid;
    logic    high_product_valid;

    assign origin = fp_ext_neg(fp_to_ext(ray_i.origin[a]));

    ttc_fp_ext_add u_low_difference (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .a_i     (lower[a]),
      .b_i     (origin),
      .valid_o (difference_valid[a]),
      .value_o (difference_low[a])
    );

    ttc_fp_ext_add u_high_difference (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .a_i     (upper[a]),
      .b_i     (origin),
      .valid_o (high_valid),
      .value_o (difference_high[a])
    );

    ttc_fp_ext_mul u_low_distance (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (difference_valid[a]),
      .a_i     (difference_low[a]),
      .b_i     (rcp_q[ExtAddLatency-1][a]),
      .valid_o (product_valid[a]),
      .value_o (distance_low[a])
    );

    ttc_fp_ext_mul u_high_distance (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (high_valid),
      .a_i     (difference_high[a]),
      .b_i     (rcp_q[ExtAddLatency-1][a]),
      .valid_o (high_product_valid),
      .value_o (distance_high[a])
    );

    // verilog_format: off
`ifndef SYNTHESIS
    a_pair : assert property (@(posedge clk_i) disable iff (!rst_ni)
      high_valid == difference_valid[a] && high_product_valid == product_valid[a])
      else $error("slab distances of axis %0d out of step", a);
`endif
    // verilog_format: on
  end

  // ==========================================================================
  // Delay of the ray fields
  // ==========================================================================

  // The reciprocals wait for the differences, and the interval and the NaN
  // flag for the products. The interval stays binary32 until it is used.
  rt_word_t tmin_q    [ProductStage];
  rt_word_t tmax_q    [ProductStage];
  logic     box_nan_q [IntervalStage];

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      rcp_q[0]     <= ray_i.rcp;
      tmin_q[0]    <= ray_i.tmin;
      tmax_q[0]    <= ray_i.tmax;
      box_nan_q[0] <= box_nan;
    end
  end

  for (genvar s = 1; s < ExtAddLatency; s++) begin : g_rcp_delay
    always_ff @(posedge clk_i) begin
      if (valid_q[s]) begin
        rcp_q[s] <= rcp_q[s-1];
      end
    end
  end

  for (genvar s = 1; s < ProductStage; s++) begin : g_interval_delay
    always_ff @(posedge clk_i) begin
      if (valid_q[s]) begin
        tmin_q[s] <= tmin_q[s-1];
        tmax_q[s] <= tmax_q[s-1];
      end
    end
  end

  for (genvar s = 1; s < IntervalStage; s++) begin : g_nan_delay
    always_ff @(posedge clk_i) begin
      if (valid_q[s]) begin
        box_nan_q[s] <= box_nan_q[s-1];
      end
    end
  end

  // ==========================================================================
  // Slab stage: near and far per axis, then half of each bound
  // ==========================================================================

  // A NaN distance comes only from 0 x inf, a ray in the slab's plane with a
  // zero direction component, and that axis does not limit the interval.
  function automatic fp_ext_t ext_max(fp_ext_t a, fp_ext_t b);
    return fp_ext_le(a, b) ? b : a;
  endfunction

  function automatic fp_ext_t ext_min(fp_ext_t a, fp_ext_t b);
    return fp_ext_le(a, b) ? a : b;
  endfunction

  fp_ext_t [NumAxes-1:0] near;
  fp_ext_t [NumAxes-1:0] far;

  always_comb begin
    for (int unsigned a = 0; a < NumAxes; a++) begin
      near[a] = ext_min(distance_low[a], distance_high[a]);
      far[a]  = ext_max(distance_low[a], distance_high[a]);
      if (distance_low[a].nan || distance_high[a].nan) begin
        near[a] = ExtNegInf;
        far[a]  = ExtPosInf;
      end
    end
  end

  typedef struct packed {
    fp_ext_t entry_first;
    fp_ext_t entry_second;
    fp_ext_t exit_first;
    fp_ext_t exit_second;
  } slab_t;

  slab_t slab_d;
  slab_t slab_q;

  always_comb begin
    slab_d.entry_first  = ext_max(fp_to_ext(tmin_q[ProductStage-1]), near[0]);
    slab_d.entry_second = ext_max(near[1], near[2]);
    slab_d.exit_first   = ext_min(fp_to_ext(tmax_q[ProductStage-1]), far[0]);
    slab_d.exit_second  = ext_min(far[1], far[2]);
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[ProductStage]) begin
      slab_q <= slab_d;
    end
  end

  // ==========================================================================
  // Interval stage
  // ==========================================================================

  fp_ext_t entry_q;
  fp_ext_t exit_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[SlabStage]) begin
      entry_q <= ext_max(slab_q.entry_first, slab_q.entry_second);
      exit_q  <= ext_min(slab_q.exit_first, slab_q.exit_second);
    end
  end

  // ==========================================================================
  // Decision
  // ==========================================================================

  // The margin test asks for rnd(entry - exit) <= 2^-21 max(|entry|, |exit|)
  // when entry > exit. Only a difference of two values of one sign within a
  // factor of two can pass, and such a difference is exact (Sterbenz), so the
  // exact difference is compared and nothing is rounded. The larger
  // magnitude is entry when both are positive and exit when both are
  // negative, and the exponents then differ by at most one.
  logic signed [ExtExpWidth-1:0] larger_exponent;
  logic signed [ExtExpWidth-1:0] smaller_exponent;
  logic [FracBits-1:0]           larger_fraction;
  logic [FracBits-1:0]           smaller_fraction;
  logic signed [ExtExpWidth-1:0] exponent_gap;
  logic [DiffWidth-1:0]          larger_units;
  logic [DiffWidth-1:0]          smaller_units;
  logic [DiffWidth-1:0]          difference;
  logic                          margin_hit;
  logic                          ordered;
  logic                          hit_d;

  assign larger_exponent  = entry_q.sign ? exit_q.exponent : entry_q.exponent;
  assign smaller_exponent = entry_q.sign ? entry_q.exponent : exit_q.exponent;
  assign larger_fraction  = entry_q.sign ? exit_q.fraction : entry_q.fraction;
  assign smaller_fraction = entry_q.sign ? entry_q.fraction : exit_q.fraction;
  assign exponent_gap     = larger_exponent - smaller_exponent;
  assign larger_units     = {1'b1, larger_fraction, 1'b0};
  assign smaller_units    = (exponent_gap == '0) ? {1'b1, smaller_fraction, 1'b0}
                                                 : {1'b0, 1'b1, smaller_fraction};
  assign difference    = larger_units - smaller_units;

  assign margin_hit = entry_q.sign == exit_q.sign
                   && !entry_q.zero && !exit_q.zero
                   && !entry_q.infinity && !exit_q.infinity
                   && (exponent_gap == '0 || exponent_gap == ExtExpWidth'(1))
                   && difference[DiffWidth-1:DiffWidth-MarginShift] == '0
                   && {difference[DiffWidth-MarginShift-1:0], MarginShift'(0)} <= larger_units;

  assign ordered = fp_ext_le(entry_q, exit_q);
  assign hit_d   = !box_nan_q[IntervalStage-1]
                && !(entry_q.infinity && !entry_q.sign)
                && !(exit_q.infinity && exit_q.sign)
                && (ordered || margin_hit);

  logic hit_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[IntervalStage]) begin
      hit_q <= hit_d;
    end
  end

  assign valid_o = valid_q[BoxCoreLatency];
  assign hit_o   = hit_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == RtCfg)
    else $fatal(1, "ttc_rt_box_core: Cfg must be the package configuration");
    assert (BoxCoreLatency == IntervalStage + 1)
    else $fatal(1, "ttc_rt_box_core: BoxCoreLatency must cover its stages");
  end

  a_difference_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    difference_valid == {NumAxes{valid_q[ExtAddLatency]}})
    else $error("slab differences out of step with the pipeline");

  a_product_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    product_valid == {NumAxes{valid_q[ProductStage]}})
    else $error("slab distances out of step with the pipeline");

  a_no_nan_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[IntervalStage] |-> !entry_q.nan && !exit_q.nan)
    else $error("NaN entry or exit");

  a_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> !$isunknown(hit_o))
    else $error("box outcome unknown");

  a_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid_q[IntervalStage] |=> $stable(hit_o))
    else $error("box outcome changed without a box");
`endif
// verilog_format: on

endmodule
