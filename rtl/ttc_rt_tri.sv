// ============================================================================
// ttc_rt_tri.sv
// Triangle pipeline, one leaf beat per cycle
// ============================================================================

module ttc_rt_tri
  import ttc_rt_pkg::*;
#(
  parameter ttc_rt_cfg_t Cfg = ttc_rt_pkg::RtCfg
) (
  input  logic           clk_i,
  // The assertions sample the reset for disable iff
  /* verilator lint_off SYNCASYNCNET */
  input  logic           rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Leaf beats
  input  logic           beat_valid_i,
  input  rt_beat_t       beat_i,

  // Ray data read
  output logic           ray_rd_en_o,
  output slot_t          ray_rd_slot_o,
  input  rt_tri_ray_t    ray_i,

  // One result per beat
  output logic           result_valid_o,
  output rt_tri_result_t result_o
);

  typedef struct packed {
    slot_t     slot;
    rt_index_t index;
    logic      second;
    logic      last;
    logic      error;
  } meta_t;

  // ==========================================================================
  // Ray read
  // ==========================================================================

  assign ray_rd_en_o   = beat_valid_i;
  assign ray_rd_slot_o = beat_i.slot;

  // The beat waits one cycle for its ray data. A second beat carries only
  // v2.z in word 0, so the other words keep their value.
  rt_beat_data_t core_data_q;

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      core_data_q[WordWidth-1:0] <= beat_i.data[WordWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i && !beat_i.second) begin
      core_data_q[BeatWidth-1:WordWidth] <= beat_i.data[BeatWidth-1:WordWidth];
    end
  end

  // ==========================================================================
  // Meta beside the core
  // ==========================================================================

  logic  [TriLatency:0] meta_valid_q;
  meta_t                meta_q       [TriLatency+1];

  assign meta_valid_q[0] = beat_valid_i;

  always_comb begin
    meta_q[0].slot   = beat_i.slot;
    meta_q[0].index  = beat_i.index;
    meta_q[0].second = beat_i.second;
    meta_q[0].last   = beat_i.last;
    meta_q[0].error  = beat_i.error;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q[TriLatency:1] <= '0;
    end else begin
      meta_valid_q[TriLatency:1] <= meta_valid_q[TriLatency-1:0];
    end
  end

  for (genvar p = 0; p < TriLatency; p++) begin : g_meta
    always_ff @(posedge clk_i) begin
      if (meta_valid_q[p]) begin
        meta_q[p+1] <= meta_q[p];
      end
    end
  end

  // ==========================================================================
  // Core
  // ==========================================================================

  logic  core_done;
  logic  core_hit;
  meta_t core_meta;

  assign core_meta = meta_q[1];

  ttc_rt_tri_core #(
    .Cfg(Cfg)
  ) u_core (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (meta_valid_q[1]),
    .second_i (core_meta.second),
    .slot_i   (core_meta.slot),
    .ray_i    (ray_i),
    .data_i   (core_data_q),
    .valid_o  (core_done),
    .hit_o    (core_hit)
  );

  // ==========================================================================
  // Result
  // ==========================================================================

  meta_t result_meta;

  assign result_meta    = meta_q[TriLatency];
  assign result_valid_o = meta_valid_q[TriLatency];

  always_comb begin
    result_o        = '0;
    result_o.slot   = result_meta.slot;
    result_o.index  = result_meta.index;
    result_o.second = result_meta.second;
    result_o.last   = result_meta.last;
    result_o.error  = result_meta.error;
    result_o.hit    = result_meta.second && core_hit;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // The latency checks look back over the whole pipeline
  /* verilator lint_off TICKCOUNT */
  initial begin
    assert (Cfg == RtCfg)
    else $fatal(1, "ttc_rt_tri: Cfg must be the package configuration");
    assert (TriLatency == TriCoreLatency + 1)
    else $fatal(1, "ttc_rt_tri: TriLatency must be the core latency and the ray read");
  end

  // The look-back checks start once the pipeline holds no cycle of reset
  int unsigned settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 0;
    end else if (settled_q < TriLatency) begin
      settled_q <= settled_q + 1;
    end
  end

  a_core_latency : assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_done == result_valid_o);

  a_fixed_latency : assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled_q == TriLatency |-> result_valid_o == $past(beat_valid_i, TriLatency));

  // Results leave in beat order with the meta of their own beat
  a_meta_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled_q == TriLatency && result_valid_o |->
      result_o.slot == $past(beat_i.slot, TriLatency)
      && result_o.index == $past(beat_i.index, TriLatency)
      && result_o.second == $past(beat_i.second, TriLatency)
      && result_o.last == $past(beat_i.last, TriLatency)
      && result_o.error == $past(beat_i.error, TriLatency));

  a_first_no_hit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_o && !result_o.second |-> !result_o.hit);

  a_core_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !beat_valid_i |=> $stable(core_data_q) && $stable(core_meta));

  a_result_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !meta_valid_q[TriLatency-1] |=> $stable(result_meta));

  a_read_with_beat : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ray_rd_en_o == beat_valid_i && (!beat_valid_i || ray_rd_slot_o == beat_i.slot));

`ifndef FORMAL
  a_known_control : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({beat_valid_i, result_valid_o})
    && (!beat_valid_i || !$isunknown({beat_i.slot, beat_i.second, beat_i.error})));

  a_known_result : assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_o |-> !$isunknown(result_o));
`endif
  /* verilator lint_on TICKCOUNT */
`endif
  // verilog_format: on

endmodule
