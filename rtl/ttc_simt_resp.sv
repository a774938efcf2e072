// ============================================================================
// ttc_simt_resp.sv
// Response queue in front of the response port
// ============================================================================

module ttc_simt_resp
  import ttc_simt_pkg::*;
#(
  parameter ttc_simt_cfg_t Cfg    = ttc_simt_pkg::SimtCfg,
  parameter type           resp_t = ttc_simt_pkg::simt_resp_t
) (
  input  logic  clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset for disable iff
  input  logic  rst_ni,
  // verilator lint_on SYNCASYNCNET

  // From group select
  input  logic  push_i,
  input  resp_t push_resp_i,

  // Response port
  output logic  resp_valid_o,
  input  logic  resp_ready_i,
  output resp_t resp_o,

  // Credit return to the intake
  output logic  pop_o
);

  // ==========================================================================
  // Queue
  // ==========================================================================

  // The intake credits keep a push off a full queue, and the queue asserts it
  /* verilator lint_off PINCONNECTEMPTY */
  ttc_fifo #(
    .entry_t (resp_t),
    .Depth   (Cfg.RespDepth)
  ) u_queue (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (push_i),
    .data_i  (push_resp_i),
    .full_o  (),
    .pop_i   (pop_o),
    .valid_o (resp_valid_o),
    .data_o  (resp_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign pop_o = resp_valid_o && resp_ready_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == SimtCfg)
    else $fatal(1, "ttc_simt_resp: Cfg must be the package configuration");
  end

  a_resp_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_valid_o && !resp_ready_i |=> resp_valid_o && $stable(resp_o));

  a_idle_in_reset : assert property (@(posedge clk_i)
    !rst_ni |-> !resp_valid_o);

`ifndef FORMAL
  a_known_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({push_i, resp_valid_o})
    && (!resp_valid_o || !$isunknown(resp_ready_i))
    && (!push_i || !$isunknown(push_resp_i)));
`endif
`endif
// verilog_format: on

endmodule
