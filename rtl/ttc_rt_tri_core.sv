// ============================================================================
// ttc_rt_tri_core.sv
// Watertight ray and triangle test, split by beat
// ============================================================================

module ttc_rt_tri_core
  import ttc_fp_pkg::*;
  import ttc_rt_pkg::*;
#(
  parameter ttc_rt_cfg_t Cfg = ttc_rt_pkg::RtCfg
) (
  input  logic          clk_i,
  input  logic          rst_ni,

  // Beat, with the ray data of its slot
  input  logic          valid_i,
  input  logic          second_i,
  input  slot_t         slot_i,
  input  rt_tri_ray_t   ray_i,
  input  rt_beat_data_t data_i,

  // Outcome, set only for a second beat
  output logic          valid_o,
  output logic          hit_o
);

  // ==========================================================================
  // Schedule
  // ==========================================================================

  // Positions are cycles after valid_i. Both beat kinds share the translate,
  // shear and edge stages. The tail only carries second beats.
  // verilog_format: off
  localparam int unsigned AddLatency    = ExtAddLatency;
  localparam int unsigned MulLatency    = ExtMulLatency;
  localparam int unsigned DotLatency    = Dot2Latency;
  localparam int unsigned ShearLatency  = (DotLatency > MulLatency) ? DotLatency : MulLatency;
  localparam int unsigned PosShear      = AddLatency;
  localparam int unsigned PosEdge       = PosShear + ShearLatency;
  localparam int unsigned PosTail       = PosEdge + DotLatency;
  localparam int unsigned PosDet        = PosTail + 2 * AddLatency;
  localparam int unsigned PosProduct    = PosTail + 1;
  localparam int unsigned PosDistance   = PosProduct + 2 * DotLatency;
  localparam int unsigned PosBound      = PosDet + MulLatency;
  localparam int unsigned PosCompare    = (PosDistance > PosBound) ? PosDistance : PosBound;
  localparam int unsigned Latency       = PosCompare + 1;

  localparam int unsigned DistanceStart = PosProduct + DotLatency - PosTail;
  localparam int unsigned WidthWait     = (DistanceStart > AddLatency) ? DistanceStart : AddLatency;
  localparam int unsigned DistanceWait  = PosCompare - PosDistance;
  localparam int unsigned BoundWait     = PosCompare - PosBound;
  localparam int unsigned ShearWait     = ShearLatency - DotLatency;
  localparam int unsigned ScaleWait     = ShearLatency - MulLatency;

  localparam int unsigned NumTranslate  = 8;
  localparam int unsigned NumShear      = 4;
  localparam int unsigned NumScale      = 2;
  localparam int unsigned NumEdge       = 2;
  localparam int unsigned ExpLsb        = FracBits;

  // Operand sources of the third and fourth shear units and the edge units
  localparam int unsigned NumFar        = 8;
  localparam int unsigned SrcTranslateZ = 3;
  localparam int unsigned SrcSavedX     = 4;
  localparam int unsigned SrcSavedY     = 5;
  localparam int unsigned SrcForwardX   = 6;
  localparam int unsigned SrcForwardY   = 7;
  localparam int unsigned NumEdgeSource = 3;
  localparam int unsigned SrcSheared    = 0;
  localparam int unsigned SrcSaved      = 1;
  localparam int unsigned SrcForward    = 2;
  // verilog_format: on

  // No flag, zero exponent and zero fraction encode 1.0
  localparam fp_ext_t ExtOne = '0;

  typedef logic [Latency:0] position_mask_t;

  typedef struct packed {
    rt_axis_e kx;
    rt_axis_e ky;
    rt_axis_e kz;
    fp_ext_t  sx;
    fp_ext_t  sy;
    fp_ext_t  sz;
  } shear_ray_t;

  typedef struct packed {
    rt_word_t tmin;
    rt_word_t tmax;
  } interval_t;

  // Rows of the per-slot buffers
  typedef struct packed {
    fp_ext_t x;
    fp_ext_t y;
  } translate_row_t;

  typedef struct packed {
    fp_ext_t ax;
    fp_ext_t ay;
    fp_ext_t bx;
    fp_ext_t by;
  } shear_row_t;

  typedef struct packed {
    logic    nonfinite;
    fp_ext_t w;
    fp_ext_t az;
    fp_ext_t bz;
  } edge_row_t;

  typedef struct packed {
    logic nonfinite;
    logic mixed;
  } tail_flags_t;

  typedef struct packed {
    logic zero;
    logic negative;
  } det_flags_t;

  typedef struct packed {
    fp_ext_t lower;
    fp_ext_t upper;
  } bounds_t;

  // ==========================================================================
  // Beat positions
  // ==========================================================================

  position_mask_t valid_q;
  position_mask_t second_q;
  position_mask_t first_q;
  position_mask_t tail_q;
  slot_t          slot_q      [PosTail+1];
  logic           nonfinite_q [PosTail+1];

  assign valid_q[0]  = valid_i;
  assign second_q[0] = second_i;
  assign first_q     = valid_q & ~second_q;
  assign tail_q      = valid_q & second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[Latency:1]  <= '0;
      second_q[Latency:1] <= '0;
    end else begin
      valid_q[Latency:1]  <= valid_q[Latency-1:0];
      second_q[Latency:1] <= second_q[Latency-1:0];
    end
  end

  // Slot and non-finite flag up to the last buffer
  always_comb begin
    nonfinite_q[0] = 1'b0;
    for (int unsigned w = 0; w < WordsPerBeat; w++) begin
      if (!second_i || w == 0) begin
        nonfinite_q[0] |= data_i[w*WordWidth+ExpLsb+:ExpBits] == ExpMax;
      end
    end
  end

  assign slot_q[0] = slot_i;

  for (genvar p = 0; p < PosTail; p++) begin : g_beat
    always_ff @(posedge clk_i) begin
      if (valid_q[p]) begin
        slot_q[p+1]      <= slot_q[p];
        nonfinite_q[p+1] <= nonfinite_q[p];
      end
    end
  end

  // ==========================================================================
  // Ray fields
  // ==========================================================================

  shear_ray_t shear_ray_q [PosShear+1];
  interval_t  interval_q  [PosDet+1];

  always_comb begin
    shear_ray_q[0].kx = ray_i.kx;
    shear_ray_q[0].ky = ray_i.ky;
    shear_ray_q[0].kz = ray_i.kz;
    shear_ray_q[0].sx = ray_i.sx;
    shear_ray_q[0].sy = ray_i.sy;
    shear_ray_q[0].sz = ray_i.sz;
  end

  assign interval_q[0] = '{tmin: ray_i.tmin, tmax: ray_i.tmax};

  for (genvar p = 0; p < PosShear; p++) begin : g_shear_ray
    always_ff @(posedge clk_i) begin
      if (valid_q[p]) begin
        shear_ray_q[p+1] <= shear_ray_q[p];
      end
    end
  end

  for (genvar p = 0; p < PosDet; p++) begin : g_interval
    always_ff @(posedge clk_i) begin
      if (tail_q[p]) begin
        interval_q[p+1] <= interval_q[p];
      end
    end
  end

  // ==========================================================================
  // Translate
  // ==========================================================================

  // A first beat moves v0, v1 and the x and y of v2 by the origin. A second
  // beat brings v2.z in word 0, which takes the first adder.
  logic    [NumTranslate-1:0] translate_valid;
  logic    [NumTranslate-1:0] translate_done;
  fp_ext_t [NumTranslate-1:0] translate_value;

  for (genvar i = 0; i < NumTranslate; i++) begin : g_translate
    rt_word_t vertex_word;
    rt_word_t origin_word;

    assign vertex_word        = data_i[i*WordWidth+:WordWidth];
    assign origin_word        = (second_i && i == 0) ? ray_i.origin[AxisZ] : ray_i.origin[i%3];
    assign translate_valid[i] = valid_i && (i == 0 || !second_i);

    ttc_fp_ext_add u_translate (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (translate_valid[i]),
      .a_i     (fp_to_ext(vertex_word)),
      .b_i     (fp_ext_neg(fp_to_ext(origin_word))),
      .valid_o (translate_done[i]),
      .value_o (translate_value[i])
    );
  end

  // ==========================================================================
  // Translated v2 buffer
  // ==========================================================================

  translate_row_t translate_row;

  assign translate_row = '{x: translate_value[6], y: translate_value[7]};

  logic           translate_rd;
  logic           translate_wr;
  logic           translate_forward;
  translate_row_t translate_forward_row_q;
  translate_row_t translate_ram_row;

  // A second beat right behind its first beat reads the row in the cycle of
  // its write, so the row is taken from the write port instead of the RAM.
  assign translate_wr      = first_q[PosShear];
  assign translate_rd      = tail_q[PosShear-1];
  assign translate_forward = translate_rd && translate_wr
                          && (slot_q[PosShear-1] == slot_q[PosShear]);

  ttc_ram_1r1w #(
    .Width ($bits(translate_row_t)),
    .Depth (NumSlots)
  ) u_translate_buffer (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rd_en_i   (translate_rd && !translate_forward),
    .rd_addr_i (slot_q[PosShear-1]),
    .rd_data_o (translate_ram_row),
    .wr_en_i   (translate_wr),
    .wr_addr_i (slot_q[PosShear]),
    .wr_data_i (translate_row)
  );

  always_ff @(posedge clk_i) begin
    if (translate_forward) begin
      translate_forward_row_q <= translate_row;
    end
  end

  // ==========================================================================
  // Shear
  // ==========================================================================

  // The first two shear units and the first scale take A and idle on second
  // beats. The others take B for a first beat and C for a second. Their
  // operand muxes are set one cycle ahead from the beat kind, the axes and
  // the forward, so that only an AND-OR of registered one-hot selects sits in
  // front of the multipliers.
  typedef logic [$bits(fp_ext_t)-1:0] ext_bits_t;
  typedef logic [2:0] near_select_t;
  typedef logic [NumFar-1:0] far_select_t;

  rt_axis_e     [2:0] select_axes;
  logic               select_second;
  near_select_t [2:0] near_select_d;
  near_select_t [2:0] near_select_q;
  far_select_t  [2:0] far_select_d;
  far_select_t  [2:0] far_select_q;

  assign select_axes   = {shear_ray_q[PosShear-1].kz, shear_ray_q[PosShear-1].ky,
                          shear_ray_q[PosShear-1].kx};
  assign select_second = second_q[PosShear-1];

  always_comb begin
    for (int unsigned r = 0; r < 3; r++) begin
      near_select_d[r] = near_select_t'(1) << select_axes[r];
      far_select_d[r]  = '0;
      if (!select_second) begin
        far_select_d[r] = far_select_t'(1) << select_axes[r];
      end else if (select_axes[r] == AxisZ) begin
        far_select_d[r][SrcTranslateZ] = 1'b1;
      end else if (select_axes[r] == AxisX && translate_forward) begin
        far_select_d[r][SrcForwardX] = 1'b1;
      end else if (select_axes[r] == AxisX) begin
        far_select_d[r][SrcSavedX] = 1'b1;
      end else if (translate_forward) begin
        far_select_d[r][SrcForwardY] = 1'b1;
      end else begin
        far_select_d[r][SrcSavedY] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_select_q <= '0;
      far_select_q  <= '0;
    end else if (valid_q[PosShear-1]) begin
      near_select_q <= near_select_d;
      far_select_q  <= far_select_d;
    end
  end

  // Operands by role: kx, ky, kz
  ext_bits_t [2:0]        near_source;
  ext_bits_t [NumFar-1:0] far_source;
  fp_ext_t   [2:0]        near;
  fp_ext_t   [2:0]        far;

  assign near_source = {translate_value[2], translate_value[1], translate_value[0]};

  assign far_source = {
    translate_forward_row_q.y,
    translate_forward_row_q.x,
    translate_ram_row.y,
    translate_ram_row.x,
    translate_value[0],
    translate_value[5],
    translate_value[4],
    translate_value[3]
  };

  always_comb begin
    for (int unsigned r = 0; r < 3; r++) begin
      ext_bits_t near_bits;
      ext_bits_t far_bits;

      near_bits = '0;
      far_bits  = '0;
      for (int unsigned s = 0; s < 3; s++) begin
        near_bits |= {$bits(fp_ext_t) {near_select_q[r][s]}} & near_source[s];
      end
      for (int unsigned s = 0; s < NumFar; s++) begin
        far_bits |= {$bits(fp_ext_t) {far_select_q[r][s]}} & far_source[s];
      end
      near[r] = fp_ext_t'(near_bits);
      far[r]  = fp_ext_t'(far_bits);
    end
  end

  fp_ext_t shear_sx;
  fp_ext_t shear_sy;
  fp_ext_t shear_sz;
  logic    shear_second;

  assign shear_sx     = shear_ray_q[PosShear].sx;
  assign shear_sy     = shear_ray_q[PosShear].sy;
  assign shear_sz     = shear_ray_q[PosShear].sz;
  assign shear_second = second_q[PosShear];

  logic    [NumShear-1:0] shear_valid;
  logic    [NumShear-1:0] shear_done;
  fp_ext_t [NumShear-1:0] shear_a;
  fp_ext_t [NumShear-1:0] shear_b;
  fp_ext_t [NumShear-1:0] shear_c;
  fp_ext_t [NumShear-1:0] shear_value;

  assign shear_a = {
    fp_ext_neg(shear_sy),
    fp_ext_neg(shear_sx),
    fp_ext_neg(shear_sy),
    fp_ext_neg(shear_sx)
  };

  assign shear_b = {far[2], far[2], near[2], near[2]};
  assign shear_c = {far[1], far[0], near[1], near[0]};

  for (genvar i = 0; i < NumShear; i++) begin : g_shear
    assign shear_valid[i] = valid_q[PosShear] && (i >= 2 || !shear_second);

    ttc_fp_dot2 u_shear (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (shear_valid[i]),
      .a_i     (shear_a[i]),
      .b_i     (shear_b[i]),
      .c_i     (shear_c[i]),
      .d_i     (ExtOne),
      .valid_o (shear_done[i]),
      .value_o (shear_value[i])
    );
  end

  // Az and Bz on a first beat, Cz on a second
  logic    [NumScale-1:0] scale_valid;
  logic    [NumScale-1:0] scale_done;
  fp_ext_t [NumScale-1:0] scale_b;
  fp_ext_t [NumScale-1:0] scale_value;

  assign scale_b = {far[2], near[2]};

  for (genvar i = 0; i < NumScale; i++) begin : g_scale
    assign scale_valid[i] = valid_q[PosShear] && (i == 1 || !shear_second);

    ttc_fp_ext_mul u_scale (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (scale_valid[i]),
      .a_i     (shear_sz),
      .b_i     (scale_b[i]),
      .valid_o (scale_done[i]),
      .value_o (scale_value[i])
    );
  end

  // The shorter of the two results waits for the longer
  fp_ext_t [NumShear-1:0] shear_wait_q [ShearWait+1];
  fp_ext_t [NumScale-1:0] scale_wait_q [ScaleWait+1];

  assign shear_wait_q[0] = shear_value;
  assign scale_wait_q[0] = scale_value;

  for (genvar p = 0; p < ShearWait; p++) begin : g_shear_wait
    always_ff @(posedge clk_i) begin
      if (valid_q[PosShear+DotLatency+p]) begin
        shear_wait_q[p+1] <= shear_wait_q[p];
      end
    end
  end

  for (genvar p = 0; p < ScaleWait; p++) begin : g_scale_wait
    always_ff @(posedge clk_i) begin
      if (valid_q[PosShear+MulLatency+p]) begin
        scale_wait_q[p+1] <= scale_wait_q[p];
      end
    end
  end

  // ==========================================================================
  // Sheared A and B buffer
  // ==========================================================================

  fp_ext_t [NumShear-1:0] sheared;
  fp_ext_t [NumScale-1:0] scaled;
  shear_row_t             shear_row;

  assign sheared   = shear_wait_q[ShearWait];
  assign scaled    = scale_wait_q[ScaleWait];
  assign shear_row = '{ax: sheared[0], ay: sheared[1], bx: sheared[2], by: sheared[3]};

  logic       shear_rd;
  logic       shear_wr;
  logic       shear_forward;
  shear_row_t shear_forward_row_q;
  shear_row_t shear_ram_row;

  assign shear_wr      = first_q[PosEdge];
  assign shear_rd      = tail_q[PosEdge-1];
  assign shear_forward = shear_rd && shear_wr && (slot_q[PosEdge-1] == slot_q[PosEdge]);

  ttc_ram_1r1w #(
    .Width ($bits(shear_row_t)),
    .Depth (NumSlots)
  ) u_shear_buffer (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rd_en_i   (shear_rd && !shear_forward),
    .rd_addr_i (slot_q[PosEdge-1]),
    .rd_data_o (shear_ram_row),
    .wr_en_i   (shear_wr),
    .wr_addr_i (slot_q[PosEdge]),
    .wr_data_i (shear_row)
  );

  always_ff @(posedge clk_i) begin
    if (shear_forward) begin
      shear_forward_row_q <= shear_row;
    end
  end

  // ==========================================================================
  // Edge functions
  // ==========================================================================

  // The first unit gives W on a first beat and U on a second, the second
  // unit gives V. Each is a difference of two products rounded once. The
  // saved operands of a second beat come from the RAM or the forward, picked
  // by a select set one cycle ahead as in the shear stage.
  typedef logic [NumEdgeSource-1:0] edge_select_t;

  edge_select_t edge_select_d;
  edge_select_t edge_select_q;

  always_comb begin
    edge_select_d = '0;
    if (!second_q[PosEdge-1]) begin
      edge_select_d[SrcSheared] = 1'b1;
    end else if (shear_forward) begin
      edge_select_d[SrcForward] = 1'b1;
    end else begin
      edge_select_d[SrcSaved] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_select_q <= '0;
    end else if (valid_q[PosEdge-1]) begin
      edge_select_q <= edge_select_d;
    end
  end

  function automatic fp_ext_t edge_pick(edge_select_t select, fp_ext_t sheared_value,
                                        fp_ext_t saved_value, fp_ext_t forward_value);
    ext_bits_t bits;
    bits = ({$bits(fp_ext_t) {select[SrcSheared]}} & sheared_value) |
      ({$bits(fp_ext_t) {select[SrcSaved]}} & saved_value) |
      ({$bits(fp_ext_t) {select[SrcForward]}} & forward_value);
    return fp_ext_t'(bits);
  endfunction

  logic                  edge_second;
  logic    [NumEdge-1:0] edge_valid;
  logic    [NumEdge-1:0] edge_done;
  fp_ext_t [NumEdge-1:0] edge_a;
  fp_ext_t [NumEdge-1:0] edge_b;
  fp_ext_t [NumEdge-1:0] edge_c;
  fp_ext_t [NumEdge-1:0] edge_d;
  fp_ext_t [NumEdge-1:0] edge_value;

  assign edge_second = second_q[PosEdge];

  // W = Bx Ay - By Ax, U = Cx By - Cy Bx and V = Ax Cy - Ay Cx, where the
  // third and fourth shear units hold Bx and By, or Cx and Cy
  assign edge_a[0] = sheared[2];
  assign edge_b[0] = edge_pick(edge_select_q, sheared[1], shear_ram_row.by, shear_forward_row_q.by);
  assign edge_c[0] = fp_ext_neg(sheared[3]);
  assign edge_d[0] = edge_pick(edge_select_q, sheared[0], shear_ram_row.bx, shear_forward_row_q.bx);

  assign edge_a[1] = edge_pick(edge_select_q, fp_ext_t'('0), shear_ram_row.ax, shear_forward_row_q.ax);
  assign edge_b[1] = sheared[3];
  assign edge_c[1] = fp_ext_neg(
      edge_pick(edge_select_q, fp_ext_t'('0), shear_ram_row.ay, shear_forward_row_q.ay)
  );
  assign edge_d[1] = sheared[2];

  for (genvar i = 0; i < NumEdge; i++) begin : g_edge
    assign edge_valid[i] = valid_q[PosEdge] && (i == 0 || edge_second);

    ttc_fp_dot2 u_edge (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (edge_valid[i]),
      .a_i     (edge_a[i]),
      .b_i     (edge_b[i]),
      .c_i     (edge_c[i]),
      .d_i     (edge_d[i]),
      .valid_o (edge_done[i]),
      .value_o (edge_value[i])
    );
  end

  // Az and Bz of a first beat, or Cz of a second, beside the edge units
  fp_ext_t [NumScale-1:0] scaled_q[DotLatency+1];

  assign scaled_q[0] = scaled;

  for (genvar p = 0; p < DotLatency; p++) begin : g_scaled
    always_ff @(posedge clk_i) begin
      if (valid_q[PosEdge+p]) begin
        scaled_q[p+1] <= scaled_q[p];
      end
    end
  end

  // ==========================================================================
  // First beat results buffer
  // ==========================================================================

  edge_row_t edge_row;

  always_comb begin
    edge_row.nonfinite = nonfinite_q[PosTail];
    edge_row.w         = edge_value[0];
    edge_row.az        = scaled_q[DotLatency][0];
    edge_row.bz        = scaled_q[DotLatency][1];
  end

  logic      edge_rd;
  logic      edge_wr;
  logic      edge_forward;
  logic      edge_forward_q;
  edge_row_t edge_forward_row_q;
  edge_row_t edge_ram_row;
  edge_row_t edge_saved;

  assign edge_wr      = first_q[PosTail];
  assign edge_rd      = tail_q[PosTail-1];
  assign edge_forward = edge_rd && edge_wr && (slot_q[PosTail-1] == slot_q[PosTail]);

  ttc_ram_1r1w #(
    .Width ($bits(edge_row_t)),
    .Depth (NumSlots)
  ) u_edge_buffer (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rd_en_i   (edge_rd && !edge_forward),
    .rd_addr_i (slot_q[PosTail-1]),
    .rd_data_o (edge_ram_row),
    .wr_en_i   (edge_wr),
    .wr_addr_i (slot_q[PosTail]),
    .wr_data_i (edge_row)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_forward_q <= 1'b0;
    end else if (edge_rd) begin
      edge_forward_q <= edge_forward;
    end
  end

  always_ff @(posedge clk_i) begin
    if (edge_forward) begin
      edge_forward_row_q <= edge_row;
    end
  end

  assign edge_saved = edge_forward_q ? edge_forward_row_q : edge_ram_row;

  // ==========================================================================
  // Tail: det and T
  // ==========================================================================

  fp_ext_t     edge_u;
  fp_ext_t     edge_v;
  fp_ext_t     edge_w;
  fp_ext_t     scaled_cz;
  tail_flags_t tail_flags;
  logic        any_negative;
  logic        any_positive;

  assign edge_u    = edge_value[0];
  assign edge_v    = edge_value[1];
  assign edge_w    = edge_saved.w;
  assign scaled_cz = scaled_q[DotLatency][1];

  fp_ext_t [2:0] edges;

  assign edges = {edge_w, edge_v, edge_u};

  always_comb begin
    any_negative = 1'b0;
    any_positive = 1'b0;
    for (int unsigned i = 0; i < 3; i++) begin
      any_negative |= edges[i].sign && !edges[i].zero && !edges[i].nan;
      any_positive |= !edges[i].sign && !edges[i].zero && !edges[i].nan;
    end
  end

  assign tail_flags.nonfinite = nonfinite_q[PosTail] || edge_saved.nonfinite;
  assign tail_flags.mixed     = any_negative && any_positive;

  // U + V and U Az + V Bz
  logic    sum_done;
  fp_ext_t sum_value;
  logic    product_done;
  fp_ext_t product_value;

  ttc_fp_ext_add u_sum (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (tail_q[PosTail]),
    .a_i     (edge_u),
    .b_i     (edge_v),
    .valid_o (sum_done),
    .value_o (sum_value)
  );

  // The product operands wait a cycle in registers, which keeps the RAM read
  // and the forward mux off the multipliers. The T chain has that cycle to
  // spare against the det and bounds chain at the present latencies.
  typedef struct packed {
    fp_ext_t u;
    fp_ext_t v;
    fp_ext_t az;
    fp_ext_t bz;
  } product_operands_t;

  product_operands_t product_q;

  always_ff @(posedge clk_i) begin
    if (tail_q[PosTail]) begin
      product_q.u  <= edge_u;
      product_q.v  <= edge_v;
      product_q.az <= edge_saved.az;
      product_q.bz <= edge_saved.bz;
    end
  end

  ttc_fp_dot2 u_product (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (tail_q[PosProduct]),
    .a_i     (product_q.u),
    .b_i     (product_q.az),
    .c_i     (product_q.v),
    .d_i     (product_q.bz),
    .valid_o (product_done),
    .value_o (product_value)
  );

  // W and Cz wait for the first sums
  fp_ext_t w_q  [WidthWait+1];
  fp_ext_t cz_q [DistanceStart+1];

  assign w_q[0]  = edge_w;
  assign cz_q[0] = scaled_cz;

  for (genvar p = 0; p < WidthWait; p++) begin : g_w
    always_ff @(posedge clk_i) begin
      if (tail_q[PosTail+p]) begin
        w_q[p+1] <= w_q[p];
      end
    end
  end

  for (genvar p = 0; p < DistanceStart; p++) begin : g_cz
    always_ff @(posedge clk_i) begin
      if (tail_q[PosTail+p]) begin
        cz_q[p+1] <= cz_q[p];
      end
    end
  end

  // det = (U + V) + W and T = (U Az + V Bz) + W Cz
  logic    det_done;
  fp_ext_t det_value;
  logic    distance_done;
  fp_ext_t distance_value;

  ttc_fp_ext_add u_det (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (tail_q[PosTail+AddLatency]),
    .a_i     (sum_value),
    .b_i     (w_q[AddLatency]),
    .valid_o (det_done),
    .value_o (det_value)
  );

  ttc_fp_dot2 u_distance (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (tail_q[PosTail+DistanceStart]),
    .a_i     (w_q[DistanceStart]),
    .b_i     (cz_q[DistanceStart]),
    .c_i     (product_value),
    .d_i     (ExtOne),
    .valid_o (distance_done),
    .value_o (distance_value)
  );

  // ==========================================================================
  // Tail: interval bounds
  // ==========================================================================

  // The bounds are scaled by |det|, which equals the flip of a negative det
  logic    [1:0] bound_done;
  bounds_t       bounds;
  fp_ext_t       det_magnitude;
  det_flags_t    det_flags;
  interval_t     interval;

  assign interval      = interval_q[PosDet];
  assign det_magnitude = fp_ext_abs(det_value);
  assign det_flags     = '{zero: det_value.zero, negative: det_value.sign && !det_value.zero};

  ttc_fp_ext_mul u_lower (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (tail_q[PosDet]),
    .a_i     (fp_to_ext(interval.tmin)),
    .b_i     (det_magnitude),
    .valid_o (bound_done[0]),
    .value_o (bounds.lower)
  );

  ttc_fp_ext_mul u_upper (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (tail_q[PosDet]),
    .a_i     (fp_to_ext(interval.tmax)),
    .b_i     (det_magnitude),
    .valid_o (bound_done[1]),
    .value_o (bounds.upper)
  );

  // ==========================================================================
  // Tail: alignment of the outcome terms
  // ==========================================================================

  tail_flags_t tail_flags_q [PosCompare-PosTail+1];
  det_flags_t  det_flags_q  [PosCompare-PosDet+1];
  fp_ext_t     distance_q   [DistanceWait+1];
  bounds_t     bounds_q     [BoundWait+1];

  assign tail_flags_q[0] = tail_flags;
  assign det_flags_q[0]  = det_flags;
  assign distance_q[0]   = distance_value;
  assign bounds_q[0]     = bounds;

  for (genvar p = 0; p < PosCompare - PosTail; p++) begin : g_tail_flags
    always_ff @(posedge clk_i) begin
      if (tail_q[PosTail+p]) begin
        tail_flags_q[p+1] <= tail_flags_q[p];
      end
    end
  end

  for (genvar p = 0; p < PosCompare - PosDet; p++) begin : g_det_flags
    always_ff @(posedge clk_i) begin
      if (tail_q[PosDet+p]) begin
        det_flags_q[p+1] <= det_flags_q[p];
      end
    end
  end

  for (genvar p = 0; p < DistanceWait; p++) begin : g_distance
    always_ff @(posedge clk_i) begin
      if (tail_q[PosDistance+p]) begin
        distance_q[p+1] <= distance_q[p];
      end
    end
  end

  for (genvar p = 0; p < BoundWait; p++) begin : g_bounds
    always_ff @(posedge clk_i) begin
      if (tail_q[PosBound+p]) begin
        bounds_q[p+1] <= bounds_q[p];
      end
    end
  end

  // ==========================================================================
  // Outcome
  // ==========================================================================

  tail_flags_t final_flags;
  det_flags_t  final_det;
  fp_ext_t     distance;
  bounds_t     final_bounds;
  logic        hit;
  logic        hit_q;

  assign final_flags  = tail_flags_q[PosCompare-PosTail];
  assign final_det    = det_flags_q[PosCompare-PosDet];
  assign final_bounds = bounds_q[BoundWait];
  assign distance     = final_det.negative ? fp_ext_neg(distance_q[DistanceWait])
                                           : distance_q[DistanceWait];

  assign hit = second_q[PosCompare] && !final_flags.nonfinite && !final_flags.mixed
            && !final_det.zero && fp_ext_le(final_bounds.lower, distance)
            && fp_ext_le(distance, final_bounds.upper);

  always_ff @(posedge clk_i) begin
    if (valid_q[PosCompare]) begin
      hit_q <= hit;
    end
  end

  assign valid_o = valid_q[Latency];
  assign hit_o   = hit_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // The latency checks look back over the whole pipeline
  /* verilator lint_off TICKCOUNT */
  initial begin
    assert (Cfg == RtCfg)
    else $fatal(1, "ttc_rt_tri_core: Cfg must be the package configuration");
    assert (Latency == TriCoreLatency)
    else $fatal(1, "ttc_rt_tri_core: TriCoreLatency differs from the stage schedule");
    assert (AddLatency > 0 && MulLatency > 0 && DotLatency > 0)
    else $fatal(1, "ttc_rt_tri_core: the buffers need operators of one cycle or more");
  end

  // The look-back checks start once the pipeline holds no cycle of reset
  int unsigned settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 0;
    end else if (settled_q < Latency) begin
      settled_q <= settled_q + 1;
    end
  end

  // Every operator returns on the position that the schedule gives it
  a_translate_latency : assert property (@(posedge clk_i) disable iff (!rst_ni)
    translate_done == {{(NumTranslate-1){first_q[PosShear]}}, valid_q[PosShear]});

  a_shear_latency : assert property (@(posedge clk_i) disable iff (!rst_ni)
    shear_done == {{2{valid_q[PosShear+DotLatency]}}, {2{first_q[PosShear+DotLatency]}}}
    && scale_done == {valid_q[PosShear+MulLatency], first_q[PosShear+MulLatency]});

  a_edge_latency : assert property (@(posedge clk_i) disable iff (!rst_ni)
    edge_done == {tail_q[PosTail], valid_q[PosTail]});

  a_tail_latency : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_done == tail_q[PosTail+AddLatency] && product_done == tail_q[PosProduct+DotLatency]
    && det_done == tail_q[PosDet] && distance_done == tail_q[PosDistance]
    && bound_done == {2{tail_q[PosBound]}});

  a_fixed_latency : assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled_q == Latency |-> valid_o == $past(valid_i, Latency));

  a_first_no_hit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && !second_q[Latency] |-> !hit_o);

  a_hit_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid_q[PosCompare] |=> $stable(hit_o));

  a_select_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[PosShear] |-> $onehot(near_select_q[0]) && $onehot(near_select_q[1])
      && $onehot(near_select_q[2]) && $onehot(far_select_q[0]) && $onehot(far_select_q[1])
      && $onehot(far_select_q[2]));

  a_edge_select_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[PosEdge] |-> $onehot(edge_select_q));

  a_forward_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !translate_forward && !shear_forward && !edge_forward
    |=> $stable({translate_forward_row_q, shear_forward_row_q, edge_forward_row_q}));

  a_axes_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> ray_i.kx != 2'd3 && ray_i.ky != 2'd3 && ray_i.kz != 2'd3);

  // Each buffer row is written by a first beat before the second beat of
  // that slot reads it, and is read at most once.
  slot_mask_t first_pending_q;
  slot_mask_t translate_written_q;
  slot_mask_t shear_written_q;
  slot_mask_t edge_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_pending_q     <= '0;
      translate_written_q <= '0;
      shear_written_q     <= '0;
      edge_written_q      <= '0;
    end else begin
      if (valid_i) begin
        first_pending_q[slot_i] <= !second_i;
      end
      if (translate_rd) begin
        translate_written_q[slot_q[PosShear-1]] <= 1'b0;
      end
      if (translate_wr && !translate_forward) begin
        translate_written_q[slot_q[PosShear]] <= 1'b1;
      end
      if (shear_rd) begin
        shear_written_q[slot_q[PosEdge-1]] <= 1'b0;
      end
      if (shear_wr && !shear_forward) begin
        shear_written_q[slot_q[PosEdge]] <= 1'b1;
      end
      if (edge_rd) begin
        edge_written_q[slot_q[PosTail-1]] <= 1'b0;
      end
      if (edge_wr && !edge_forward) begin
        edge_written_q[slot_q[PosTail]] <= 1'b1;
      end
    end
  end

  a_second_after_first : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && second_i |-> first_pending_q[slot_i]);

  a_translate_written : assert property (@(posedge clk_i) disable iff (!rst_ni)
    translate_rd |-> translate_written_q[slot_q[PosShear-1]] || translate_forward);

  a_shear_written : assert property (@(posedge clk_i) disable iff (!rst_ni)
    shear_rd |-> shear_written_q[slot_q[PosEdge-1]] || shear_forward);

  a_edge_written : assert property (@(posedge clk_i) disable iff (!rst_ni)
    edge_rd |-> edge_written_q[slot_q[PosTail-1]] || edge_forward);

`ifndef FORMAL
  a_known_control : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(valid_q) && (!valid_i || !$isunknown({second_i, slot_i})));

  a_known_hit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> !$isunknown(hit_o));
`endif
  /* verilator lint_on TICKCOUNT */
`endif
  // verilog_format: on

endmodule
