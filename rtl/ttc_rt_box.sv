// ============================================================================
// ttc_rt_box.sv
// Box pipeline, one node beat per cycle
// ============================================================================

module ttc_rt_box
  import ttc_rt_pkg::*;
#(
  parameter ttc_rt_cfg_t Cfg = ttc_rt_pkg::RtCfg
) (
  input  logic           clk_i,
  // The reset also disables the assertions, which reads it as a sync net.
  /* verilator lint_off SYNCASYNCNET */
  input  logic           rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Node beats
  input  logic           beat_valid_i,
  input  rt_beat_t       beat_i,

  // Ray data read
  output logic           ray_rd_en_o,
  output slot_t          ray_rd_slot_o,
  input  rt_box_ray_t    ray_i,

  // One result per beat
  output logic           result_valid_o,
  output rt_box_result_t result_o
);

  // verilog_format: off
  localparam int unsigned NumAxes    = 3;
  localparam int unsigned UpperWord  = 3;
  localparam int unsigned ChildWord  = 6;
  // verilog_format: on

  typedef struct packed {
    slot_t     slot;
    rt_index_t index;
    logic      last;
    logic      error;
    rt_ref_t   child;
  } meta_t;

  // ==========================================================================
  // Ray read
  // ==========================================================================

  assign ray_rd_en_o   = beat_valid_i;
  assign ray_rd_slot_o = beat_i.slot;

  // The box waits one cycle for its ray data
  rt_word_t [NumAxes-1:0] lower_q;
  rt_word_t [NumAxes-1:0] upper_q;

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      for (int unsigned a = 0; a < NumAxes; a++) begin
        lower_q[a] <= beat_i.data[a*WordWidth+:WordWidth];
        upper_q[a] <= beat_i.data[(UpperWord+a)*WordWidth+:WordWidth];
      end
    end
  end

  // ==========================================================================
  // Meta beside the core
  // ==========================================================================

  // Stage p holds the beat that arrived p cycles ago
  logic [BoxLatency:0] meta_valid;
  meta_t               meta         [BoxLatency+1];

  assign meta_valid[0] = beat_valid_i;

  always_comb begin
    meta[0].slot  = beat_i.slot;
    meta[0].index = beat_i.index;
    meta[0].last  = beat_i.last;
    meta[0].error = beat_i.error;
    meta[0].child = beat_i.data[ChildWord*WordWidth+:RefWidth];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid[BoxLatency:1] <= '0;
    end else begin
      meta_valid[BoxLatency:1] <= meta_valid[BoxLatency-1:0];
    end
  end

  for (genvar p = 0; p < BoxLatency; p++) begin : g_meta
    always_ff @(posedge clk_i) begin
      if (meta_valid[p]) begin
        meta[p+1] <= meta[p];
      end
    end
  end

  // ==========================================================================
  // Core
  // ==========================================================================

  logic core_done;
  logic core_hit;

  ttc_rt_box_core #(
    .Cfg(Cfg)
  ) u_core (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (meta_valid[1]),
    .ray_i   (ray_i),
    .lower_i (lower_q),
    .upper_i (upper_q),
    .valid_o (core_done),
    .hit_o   (core_hit)
  );

  // ==========================================================================
  // Result
  // ==========================================================================

  assign result_valid_o = meta_valid[BoxLatency];

  always_comb begin
    result_o       = '0;
    result_o.slot  = meta[BoxLatency].slot;
    result_o.index = meta[BoxLatency].index;
    result_o.last  = meta[BoxLatency].last;
    result_o.error = meta[BoxLatency].error;
    result_o.hit   = core_hit;
    result_o.child = meta[BoxLatency].child;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == RtCfg)
    else $fatal(1, "ttc_rt_box: Cfg must be the package configuration");
    assert (BoxLatency == BoxCoreLatency + 1)
    else $fatal(1, "ttc_rt_box: BoxLatency must be the core latency and the ray read");
  end

  a_core_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_done == result_valid_o)
    else $error("box core out of step with its meta");

  a_rate : assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i |-> ##BoxLatency result_valid_o)
    else $error("box result missing %0d cycles after its beat", BoxLatency);

  a_node_beat : assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i |-> !beat_i.second)
    else $error("leaf beat in the box pipeline");

  a_read : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ray_rd_en_o == beat_valid_i)
    else $error("ray data read without a beat");

  a_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_o |-> !$isunknown(result_o))
    else $error("box result unknown");

  a_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !meta_valid[BoxLatency-1] |=> $stable(result_o))
    else $error("box result changed without a beat");
`endif
// verilog_format: on

endmodule
