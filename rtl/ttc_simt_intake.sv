// ============================================================================
// ttc_simt_intake.sv
// Request intake, warp states and response credits
// ============================================================================

module ttc_simt_intake
  import ttc_simt_pkg::*;
#(
  parameter ttc_simt_cfg_t Cfg      = ttc_simt_pkg::SimtCfg,
  parameter type           launch_t = ttc_simt_pkg::simt_launch_t,
  parameter type           event_t  = ttc_simt_pkg::simt_event_t
) (
  input  logic         clk_i,
  // The reset also holds both readies low
  /* verilator lint_off SYNCASYNCNET */
  input  logic         rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Warp launch
  input  logic         launch_valid_i,
  output logic         launch_ready_o,
  input  launch_t      launch_i,

  // Control events
  input  logic         event_valid_i,
  output logic         event_ready_o,
  input  event_t       event_i,

  // Settings in force
  input  simt_policy_e policy_i,
  input  limit_t       limit_i,

  // Response left the port
  input  logic         pop_i,

  // Warp retire from group select
  input  logic         retire_valid_i,
  input  simt_warp_t   retire_warp_i,
  input  logic         retire_free_i,

  // Row read
  output logic         rd_en_o,
  output simt_warp_t   rd_warp_o,

  // Stage 1
  output logic         pass_valid_o,
  output simt_pass_t   pass_o,
  output logic         idle_o,

  // Statistics and errors
  output logic         stat_launch_o,
  output logic         stat_event_o,
  output simt_op_e     stat_op_o,
  output logic         stat_drop_o,
  output logic         err_event_drop_o,
  output logic         err_launch_drop_o,
  output simt_warp_t   err_warp_o
);

  // verilog_format: off
  localparam int unsigned NumWarps    = Cfg.NumWarps;
  localparam int unsigned CreditWidth = $clog2(Cfg.RespDepth + 1);
  // verilog_format: on

  typedef logic [CreditWidth-1:0] credit_t;

  localparam credit_t CreditMax = credit_t'(Cfg.RespDepth);

  typedef enum logic [1:0] {
    WarpFree    = 2'd0,
    WarpRunning = 2'd1,
    WarpBusy    = 2'd2
  } warp_state_e;

  warp_state_e [NumWarps-1:0] warp_state_q;
  credit_t                    credit_q;
  logic                       last_launch_q;

  // ==========================================================================
  // Request fields
  // ==========================================================================

  simt_warp_t                     launch_warp;
  thread_mask_t                   launch_mask;
  simt_warp_t                     event_warp;
  simt_op_e                       event_op;
  barrier_t                       event_barrier;
  thread_mask_t                   event_pred;
  thread_mask_t                   event_sync;
  // verilator lint_off UNUSEDSIGNAL
  // The low bits of a PC are ignored on input
  pc_t                            launch_pc;
  pc_t                            event_pc;
  pc_t                            event_target;
  pc_t          [ThreadCount-1:0] event_targets;
  // verilator lint_on UNUSEDSIGNAL

  assign launch_warp   = launch_i.warp;
  assign launch_pc     = launch_i.pc;
  assign launch_mask   = launch_i.mask;
  assign event_warp    = event_i.warp;
  assign event_op      = event_i.op;
  assign event_barrier = event_i.barrier;
  assign event_pc      = event_i.pc;
  assign event_target  = event_i.target;
  assign event_pred    = event_i.pred;
  assign event_sync    = event_i.sync;
  assign event_targets = event_i.targets;

  // ==========================================================================
  // Take and alternation
  // ==========================================================================

  logic room;
  logic take_launch;
  logic take_event;

  // Ready never looks at the warp checks, so a bad request cannot block the
  // port.
  assign room           = rst_ni && (credit_q != CreditMax);
  assign launch_ready_o = room && !(event_valid_i && last_launch_q);
  assign event_ready_o  = room && !(launch_valid_i && !last_launch_q);

  assign take_launch = launch_valid_i && launch_ready_o;
  assign take_event  = event_valid_i && event_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_launch_q <= 1'b0;
    end else if (take_launch || take_event) begin
      last_launch_q <= take_launch;
    end
  end

  // ==========================================================================
  // Warp checks
  // ==========================================================================

  warp_state_e launch_state;
  warp_state_e event_state;
  logic        launch_ok;
  logic        event_ok;
  logic        start_launch;
  logic        start_event;
  logic        start_pass;
  logic        drop_launch;
  logic        drop_event;
  simt_warp_t  take_warp;

  assign launch_state = warp_state_q[launch_warp];
  assign event_state  = warp_state_q[event_warp];
  assign launch_ok    = launch_state == WarpFree;
  assign event_ok     = event_state == WarpRunning;

  assign start_launch = take_launch && launch_ok;
  assign start_event  = take_event && event_ok;
  assign start_pass   = start_launch || start_event;
  assign drop_launch  = take_launch && !launch_ok;
  assign drop_event   = take_event && !event_ok;

  assign take_warp = take_launch ? launch_warp : event_warp;

  // ==========================================================================
  // Warp states
  // ==========================================================================

  // A warp cannot start a pass in the cycle it retires, because it is busy
  // until then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        warp_state_q[w] <= WarpFree;
      end
    end else begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        if (start_pass && (take_warp == simt_warp_t'(w))) begin
          warp_state_q[w] <= WarpBusy;
        end else if (retire_valid_i && (retire_warp_i == simt_warp_t'(w))) begin
          warp_state_q[w] <= retire_free_i ? WarpFree : WarpRunning;
        end
      end
    end
  end

  // ==========================================================================
  // Credits
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (start_pass != pop_i) begin
      credit_q <= start_pass ? credit_q + credit_t'(1) : credit_q - credit_t'(1);
    end
  end

  assign idle_o = credit_q == '0;

  // ==========================================================================
  // Row read
  // ==========================================================================

  // Only events read, because a launch writes both rows in full
  assign rd_en_o   = start_event;
  assign rd_warp_o = event_warp;

  // ==========================================================================
  // Stage 1 register
  // ==========================================================================

  logic       pass_valid_q;
  simt_pass_t pass_q;
  pc_word_t   launch_word;
  pc_word_t   event_fall;

  assign launch_word = launch_pc[PcBits-1:InstrShift];
  assign event_fall  = event_pc[PcBits-1:InstrShift] + pc_word_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q <= 1'b0;
    end else begin
      pass_valid_q <= start_pass;
    end
  end

  // The event fields are not loaded for a launch, which ignores them
  always_ff @(posedge clk_i) begin
    if (start_pass) begin
      pass_q.launch <= take_launch;
      pass_q.warp   <= take_warp;
      pass_q.fall   <= take_launch ? launch_word : event_fall;
      pass_q.mask   <= take_launch ? launch_mask : event_pred;
      pass_q.policy <= policy_i;
      pass_q.limit  <= limit_i;
    end
    if (start_event) begin
      pass_q.op      <= event_op;
      pass_q.barrier <= event_barrier;
      pass_q.target  <= event_target[PcBits-1:InstrShift];
      pass_q.sync    <= event_sync;
      for (int unsigned t = 0; t < ThreadCount; t++) begin
        pass_q.targets[t] <= event_targets[t][PcBits-1:InstrShift];
      end
    end
  end

  assign pass_valid_o = pass_valid_q;
  assign pass_o       = pass_q;

  // ==========================================================================
  // Statistics and errors
  // ==========================================================================

  assign stat_launch_o     = start_launch;
  assign stat_event_o      = start_event;
  assign stat_op_o         = event_op;
  assign stat_drop_o       = drop_launch || drop_event;
  assign err_event_drop_o  = drop_event;
  assign err_launch_drop_o = drop_launch;
  assign err_warp_o        = take_warp;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == SimtCfg)
    else $fatal(1, "ttc_simt_intake: Cfg must be the package configuration");
  end

  a_launch_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    launch_valid_i && !launch_ready_o |=> launch_valid_i && $stable(launch_i));

  a_event_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_valid_i && !event_ready_o |=> event_valid_i && $stable(event_i));

  a_ready_in_reset : assert property (@(posedge clk_i)
    !rst_ni |-> !launch_ready_o && !event_ready_o);

  a_one_take : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(take_launch && take_event));

  a_full_stops_intake : assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_q == CreditMax |-> !launch_ready_o && !event_ready_o);

  a_pop_has_credit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i |-> credit_q != '0);

  a_retire_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_valid_i |-> warp_state_q[retire_warp_i] == WarpBusy);

  // A busy warp never starts a second pass, and a pass in stage 1 keeps its
  // warp busy
  a_busy_no_start : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_pass |-> warp_state_q[take_warp] != WarpBusy);

  a_stage1_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_valid_o |-> warp_state_q[pass_o.warp] == WarpBusy);

  a_event_pass_running : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_valid_o && !pass_o.launch
    |-> $past(take_event) && $past(event_warp) == pass_o.warp
    && $past(event_state) == WarpRunning);

  a_launch_pass_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_valid_o && pass_o.launch
    |-> $past(take_launch) && $past(launch_warp) == pass_o.warp
    && $past(launch_state) == WarpFree);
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
  // Every busy warp holds one credit for its pass
  localparam int unsigned BusyWidth = $clog2(NumWarps + Cfg.RespDepth + 1);

  logic [BusyWidth-1:0] busy_count;

  always_comb begin
    busy_count = '0;
    for (int unsigned w = 0; w < NumWarps; w++) begin
      busy_count = busy_count + BusyWidth'(warp_state_q[w] == WarpBusy);
    end
  end

  for (genvar w = 0; w < NumWarps; w++) begin : g_invariant_warp
    a_warp_state_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
      warp_state_q[w] == WarpFree || warp_state_q[w] == WarpRunning
      || warp_state_q[w] == WarpBusy);
  end

  a_credit_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_q <= CreditMax);

  a_credit_covers_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_count <= BusyWidth'(credit_q));
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
