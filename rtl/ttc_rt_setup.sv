// ============================================================================
// ttc_rt_setup.sv
// Ray setup: reciprocals, axis choice and shear
// ============================================================================

module ttc_rt_setup
  import ttc_fp_pkg::*;
  import ttc_rt_pkg::*;
#(
  parameter ttc_rt_cfg_t Cfg = ttc_rt_pkg::RtCfg
) (
  input  logic                  clk_i,
  // The assertions sample the reset for disable iff
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Ray from the intake stage
  input  logic                  valid_i,
  output logic                  ready_o,
  input  rt_fetch_t             root_i,
  input  rt_word_t        [2:0] origin_i,
  input  rt_word_t        [2:0] dir_i,
  input  rt_word_t              tmin_i,
  input  rt_word_t              tmax_i,

  // Ray data and root fetch, one cycle per ray
  output logic                  write_valid_o,
  output rt_fetch_t             root_o,
  output rt_box_ray_t           box_ray_o,
  output rt_tri_ray_t           tri_ray_o
);

  // ==========================================================================
  // Schedule
  // ==========================================================================

  // Ages count cycles after the ray is accepted, from 0. The reciprocal takes
  // the kz, kx and ky components at ages 0 to 2, and the multiplier forms Sx
  // and Sy in the two cycles after Sz leaves the reciprocal.
  // verilog_format: off
  localparam int unsigned Interval   = 3;
  localparam int unsigned RcpAge     = RcpLatency;
  localparam int unsigned ShearAge   = RcpAge + 1;
  localparam int unsigned SxAge      = ShearAge + ExtMulLatency;
  localparam int unsigned WriteAge   = SxAge + 1;
  localparam int unsigned NumEntries = WriteAge / Interval + 1;
  localparam int unsigned EntryWidth = (NumEntries > 1) ? $clog2(NumEntries) : 1;
  // verilog_format: on

  typedef logic [EntryWidth-1:0] entry_index_t;

  localparam entry_index_t LastEntry = entry_index_t'(NumEntries - 1);

  // Components are kept in the order kz, kx, ky
  typedef enum int unsigned {
    PosZ = 0,
    PosX = 1,
    PosY = 2
  } position_e;

  typedef struct packed {
    rt_fetch_t      root;
    rt_word_t [2:0] origin;
    rt_word_t       tmin;
    rt_word_t       tmax;
    rt_axis_e       kx;
    rt_axis_e       ky;
    rt_axis_e       kz;
    rt_word_t [1:0] shear_dir;
  } ray_info_t;

  // ==========================================================================
  // Axis choice
  // ==========================================================================

  // Largest magnitude by the binary32 bits, ties to the lower axis. A
  // negative direction along kz swaps kx and ky to keep the winding.
  logic     [2:0][WordWidth-2:0] magnitude;
  rt_axis_e                      axis_z;
  rt_axis_e                      axis_x;
  rt_axis_e                      axis_y;
  rt_word_t [2:0]                rotated;
  ray_info_t                     info;

  always_comb begin
    for (int unsigned a = 0; a < 3; a++) begin
      magnitude[a] = dir_i[a][WordWidth-2:0];
    end
  end

  always_comb begin
    if (magnitude[AxisX] >= magnitude[AxisY] && magnitude[AxisX] >= magnitude[AxisZ]) begin
      axis_z = AxisX;
    end else if (magnitude[AxisY] >= magnitude[AxisZ]) begin
      axis_z = AxisY;
    end else begin
      axis_z = AxisZ;
    end
  end

  always_comb begin
    rt_axis_e next_x;
    rt_axis_e next_y;
    unique case (axis_z)
      AxisX:   next_x = AxisY;
      AxisY:   next_x = AxisZ;
      default: next_x = AxisX;
    endcase
    unique case (next_x)
      AxisX:   next_y = AxisY;
      AxisY:   next_y = AxisZ;
      default: next_y = AxisX;
    endcase
    if (dir_i[axis_z][WordWidth-1]) begin
      axis_x = next_y;
      axis_y = next_x;
    end else begin
      axis_x = next_x;
      axis_y = next_y;
    end
  end

  always_comb begin
    info.root        = root_i;
    info.origin      = origin_i;
    info.tmin        = tmin_i;
    info.tmax        = tmax_i;
    info.kx          = axis_x;
    info.ky          = axis_y;
    info.kz          = axis_z;
    info.shear_dir   = {dir_i[axis_y], dir_i[axis_x]};
  end

  assign rotated = {dir_i[axis_y], dir_i[axis_x], dir_i[axis_z]};

  // ==========================================================================
  // Age tracker
  // ==========================================================================

  logic                       accept;
  logic         [WriteAge:0]  age_valid_q;
  entry_index_t [WriteAge:0]  age_entry_q;
  entry_index_t               alloc_q;

  // The reciprocal is busy at ages 0 to 2, so a ray can follow at age 2
  assign ready_o = age_valid_q[Interval-2:0] == '0;
  assign accept  = valid_i && ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_valid_q <= '0;
      age_entry_q <= '0;
    end else begin
      age_valid_q <= {age_valid_q[WriteAge-1:0], accept};
      age_entry_q <= {age_entry_q[WriteAge-1:0], alloc_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= '0;
    end else if (accept) begin
      alloc_q <= (alloc_q == LastEntry) ? '0 : alloc_q + entry_index_t'(1);
    end
  end

  // ==========================================================================
  // Ray buffer
  // ==========================================================================

  // A ray keeps one entry from its accept to its write. Its reciprocals and
  // Sx land there at their own ages, so the next rays can use the
  // arithmetic before the write.
  ray_info_t [NumEntries-1:0]      info_q;
  fp_ext_t   [NumEntries-1:0][2:0] rcp_q;
  fp_ext_t   [NumEntries-1:0]      sx_q;

  logic                            rcp_done;
  fp_ext_t                         rcp_value;
  logic                            mul_done;
  fp_ext_t                         mul_value;

  for (genvar e = 0; e < NumEntries; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (accept && alloc_q == entry_index_t'(e)) begin
        info_q[e] <= info;
      end
    end

    for (genvar p = 0; p < 3; p++) begin : g_rcp
      always_ff @(posedge clk_i) begin
        if (age_valid_q[RcpAge+p] && age_entry_q[RcpAge+p] == entry_index_t'(e)) begin
          rcp_q[e][p] <= rcp_value;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (age_valid_q[SxAge] && age_entry_q[SxAge] == entry_index_t'(e)) begin
        sx_q[e] <= mul_value;
      end
    end
  end

  // ==========================================================================
  // Reciprocal
  // ==========================================================================

  // The operands sit in a register of their own, loaded at the accept, so
  // that no buffer read lies in front of the reciprocal's first stage
  logic               rcp_valid;
  rt_word_t     [2:0] operand_q;

  assign rcp_valid = age_valid_q[Interval-1:0] != '0;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      operand_q <= rotated;
    end else if (age_valid_q[Interval-2:0] != '0) begin
      operand_q <= {operand_q[2], operand_q[2:1]};
    end
  end

  ttc_fp_rcp u_rcp (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (rcp_valid),
    .value_i (operand_q[PosZ]),
    .valid_o (rcp_done),
    .value_o (rcp_value)
  );

  // ==========================================================================
  // Shear constants
  // ==========================================================================

  // Both products start a cycle after Sz leaves the reciprocal, with every
  // operand in a register of its own, because the multiplier's first stage
  // leaves no time for a select in front of it
  logic          mul_valid;
  fp_ext_t [1:0] shear_q;
  fp_ext_t       sz_q;

  assign mul_valid = age_valid_q[ShearAge] || age_valid_q[ShearAge+1];

  always_ff @(posedge clk_i) begin
    if (age_valid_q[RcpAge]) begin
      shear_q[0] <= fp_to_ext(info_q[age_entry_q[RcpAge]].shear_dir[0]);
      shear_q[1] <= fp_to_ext(info_q[age_entry_q[RcpAge]].shear_dir[1]);
    end else if (age_valid_q[ShearAge]) begin
      shear_q[0] <= shear_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (age_valid_q[RcpAge]) begin
      sz_q <= rcp_value;
    end
  end

  ttc_fp_ext_mul u_shear (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (mul_valid),
    .a_i     (shear_q[0]),
    .b_i     (sz_q),
    .valid_o (mul_done),
    .value_o (mul_value)
  );

  // ==========================================================================
  // Ray data
  // ==========================================================================

  // Sy is written as it leaves the multiplier
  entry_index_t write_entry;
  fp_ext_t      sz;

  assign write_entry   = age_entry_q[WriteAge];
  assign sz            = rcp_q[write_entry][PosZ];
  assign write_valid_o = age_valid_q[WriteAge];
  assign root_o        = info_q[write_entry].root;

  always_comb begin
    box_ray_o.origin = info_q[write_entry].origin;
    box_ray_o.tmin   = info_q[write_entry].tmin;
    box_ray_o.tmax   = info_q[write_entry].tmax;
    for (int unsigned a = 0; a < 3; a++) begin
      if (rt_axis_e'(a) == info_q[write_entry].kz) begin
        box_ray_o.rcp[a] = rcp_q[write_entry][PosZ];
      end else if (rt_axis_e'(a) == info_q[write_entry].kx) begin
        box_ray_o.rcp[a] = rcp_q[write_entry][PosX];
      end else begin
        box_ray_o.rcp[a] = rcp_q[write_entry][PosY];
      end
    end
  end

  always_comb begin
    tri_ray_o.origin = info_q[write_entry].origin;
    tri_ray_o.kx     = info_q[write_entry].kx;
    tri_ray_o.ky     = info_q[write_entry].ky;
    tri_ray_o.kz     = info_q[write_entry].kz;
    tri_ray_o.sx     = sx_q[write_entry];
    tri_ray_o.sy     = mul_value;
    tri_ray_o.sz     = sz;
    tri_ray_o.tmin   = info_q[write_entry].tmin;
    tri_ray_o.tmax   = info_q[write_entry].tmax;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == RtCfg)
    else $fatal(1, "ttc_rt_setup: Cfg must be the package configuration");
    assert (RcpLatency >= 1 && ExtMulLatency >= 1)
    else $fatal(1, "ttc_rt_setup: the last reciprocal must land before Sy leaves");
  end

  a_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && !ready_o |=> valid_i && $stable({root_i, origin_i, dir_i, tmin_i, tmax_i}));

  // The arithmetic answers at the ages this schedule is built on
  a_rcp_latency : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rcp_done == (age_valid_q[RcpAge+:3] != '0));

  a_mul_latency : assert property (@(posedge clk_i) disable iff (!rst_ni)
    mul_done == (age_valid_q[SxAge] || age_valid_q[WriteAge]));

  a_one_rcp_operand : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(age_valid_q[2:0]));

  a_one_product : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(age_valid_q[ShearAge] && age_valid_q[ShearAge+1]));

  a_axes_distinct : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> axis_x != axis_y && axis_x != axis_z && axis_y != axis_z);

  a_kz_largest : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> magnitude[axis_z] >= magnitude[axis_x] && magnitude[axis_z] >= magnitude[axis_y]);

  // A finite Sz, as kz holds the largest of three components not all zero
  a_sz_finite : assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_valid_o |-> !sz.nan && !sz.infinity && !sz.zero);

  // The entry taken by a new ray holds no ray short of its write
  logic [WriteAge-1:0] entry_clash;

  always_comb begin
    for (int unsigned g = 0; g < WriteAge; g++) begin
      entry_clash[g] = age_valid_q[g] && age_entry_q[g] == alloc_q;
    end
  end

  a_entry_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> entry_clash == '0);

`ifndef FORMAL
  a_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({valid_i, ready_o, write_valid_o, rcp_done, mul_done}));
`endif
`endif
  // verilog_format: on

endmodule
