// ============================================================================
// ttc_lsu_wb.sv
// Round-robin writeback of loads and fences
// ============================================================================

module ttc_lsu_wb
  import ttc_lsu_pkg::*;
#(
  parameter ttc_lsu_cfg_t Cfg  = ttc_lsu_pkg::LsuCfg,
  parameter type          wb_t = ttc_lsu_pkg::lsu_wb_t
) (
  input  logic          clk_i,
  // The assertions sample the reset for disable iff
  /* verilator lint_off SYNCASYNCNET */
  input  logic          rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Shared results
  input  logic          shared_valid_i,
  output logic          shared_ready_o,
  input  lsu_result_t   shared_i,

  // Global load results
  input  logic          global_valid_i,
  output logic          global_ready_o,
  input  lsu_result_t   global_i,

  // Fence completions
  input  logic          fence_valid_i,
  output logic          fence_ready_o,
  input  lsu_warp_t     fence_warp_i,

  // Writeback port
  output logic          wb_valid_o,
  input  logic          wb_ready_i,
  output wb_t           wb_o,

  // Count event and status
  output lsu_count_ev_t done_o,
  output logic          idle_o,
  output lsu_stat_t     stat_o
);

  // verilog_format: off
  localparam int unsigned NumSources = 3;
  localparam int unsigned SrcShared  = 0;
  localparam int unsigned SrcGlobal  = 1;
  localparam int unsigned SrcFence   = 2;
  // verilog_format: on

  typedef logic [NumSources-1:0] source_mask_t;

  // After reset the shared results go first
  localparam source_mask_t FirstLast = source_mask_t'(1 << SrcFence);

  // ==========================================================================
  // Round robin
  // ==========================================================================

  source_mask_t request;
  source_mask_t after_last;
  source_mask_t upper;
  source_mask_t grant;
  source_mask_t last_q;
  logic         load;

  assign request[SrcShared] = shared_valid_i;
  assign request[SrcGlobal] = global_valid_i;
  assign request[SrcFence]  = fence_valid_i;

  // The sources after the last winner come before the rest
  assign after_last = ~((last_q << 1) - source_mask_t'(1));
  assign upper      = request & after_last;
  assign grant      = (upper != '0) ? (upper & (~upper + source_mask_t'(1)))
                                    : (request & (~request + source_mask_t'(1)));

  assign load = !wb_valid_o || wb_ready_i;

  assign shared_ready_o = load && grant[SrcShared];
  assign global_ready_o = load && grant[SrcGlobal];
  assign fence_ready_o  = load && grant[SrcFence];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= FirstLast;
    end else if (load && (request != '0)) begin
      last_q <= grant;
    end
  end

  // ==========================================================================
  // Selection
  // ==========================================================================

  lsu_wb_t pick;
  logic    pick_epoch;

  always_comb begin
    if (grant[SrcShared]) begin
      pick       = shared_i.wb;
      pick_epoch = shared_i.epoch;
    end else if (grant[SrcGlobal]) begin
      pick       = global_i.wb;
      pick_epoch = global_i.epoch;
    end else begin
      pick       = '0;
      pick.warp  = fence_warp_i;
      pick.kind  = WbFence;
      pick_epoch = 1'b0;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  logic wb_valid_q;
  wb_t  wb_q;
  logic epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else if (load) begin
      wb_valid_q <= request != '0;
    end
  end

  // Loaded field by field, so a port type with other field order works
  always_ff @(posedge clk_i) begin
    if (load && (request != '0)) begin
      wb_q.warp  <= pick.warp;
      wb_q.dst   <= pick.dst;
      wb_q.kind  <= pick.kind;
      wb_q.mask  <= pick.mask;
      wb_q.error <= pick.error;
      wb_q.data  <= pick.data;
      epoch_q    <= pick_epoch;
    end
  end

  assign wb_valid_o = wb_valid_q;
  assign wb_o       = wb_q;

  // ==========================================================================
  // Count event and status
  // ==========================================================================

  assign done_o.valid = wb_valid_q && wb_ready_i && (wb_q.kind == WbLoad);
  assign done_o.warp  = wb_q.warp;
  assign done_o.epoch = epoch_q;

  always_comb begin
    stat_o          = '0;
    stat_o.stall_wb = wb_valid_q && !wb_ready_i;
  end

  assign idle_o = !wb_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == LsuCfg)
    else $fatal(1, "ttc_lsu_wb: Cfg must be the package configuration");
  end

  a_wb_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(wb_o) && $stable(epoch_q));

  a_shared_in_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    shared_valid_i && !shared_ready_o |=> shared_valid_i && $stable(shared_i));

  a_global_in_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    global_valid_i && !global_ready_o |=> global_valid_i && $stable(global_i));

  a_fence_in_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fence_valid_i && !fence_ready_o |=> fence_valid_i && $stable(fence_warp_i));

  a_grant_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(grant) && (grant & ~request) == '0 && ((request != '0) == (grant != '0)));

  a_one_taken : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({shared_ready_o, global_ready_o, fence_ready_o}));

  a_results_are_loads : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (shared_valid_i |-> shared_i.wb.kind == WbLoad)
    and (global_valid_i |-> global_i.wb.kind == WbLoad));

  a_done_on_take : assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o.valid |-> wb_valid_o && wb_ready_i);

`ifndef FORMAL
  a_known_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({shared_valid_i, global_valid_i, fence_valid_i, wb_valid_o})
    && (!wb_valid_o || !$isunknown({wb_ready_i, wb_q.kind})));
`endif
`endif
  // verilog_format: on

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Simulation and the proofs both read these, so each is one clocked
  // expression.
  // verilog_format: off
`ifndef SYNTHESIS
`define TTC_INVARIANTS
`endif
`ifdef FORMAL
`define TTC_INVARIANTS
`endif
`ifdef TTC_INVARIANTS
  a_last_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    last_q != '0 && (last_q & (last_q - source_mask_t'(1))) == '0);

  // A held fence completion carries nothing but its warp
  a_fence_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wb_valid_q && wb_q.kind == WbFence)
    || (wb_q.dst == '0 && wb_q.mask == '0 && !wb_q.error && wb_q.data == '0));
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
