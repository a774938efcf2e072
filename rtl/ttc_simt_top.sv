// ============================================================================
// ttc_simt_top.sv
// SIMT reconvergence unit
// ============================================================================

module ttc_simt_top
  import ttc_simt_pkg::*;
#(
  parameter ttc_simt_cfg_t Cfg      = ttc_simt_pkg::SimtCfg,
  parameter type           launch_t = ttc_simt_pkg::simt_launch_t,
  parameter type           event_t  = ttc_simt_pkg::simt_event_t,
  parameter type           resp_t   = ttc_simt_pkg::simt_resp_t
) (
  input  logic                        clk_i,
  // The reset also gates outputs and disables assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic                        rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Warp launch
  input  logic                        launch_valid_i,
  output logic                        launch_ready_o,
  input  launch_t                     launch_i,

  // Control events
  input  logic                        event_valid_i,
  output logic                        event_ready_o,
  input  event_t                      event_i,

  // Responses
  output logic                        resp_valid_o,
  input  logic                        resp_ready_i,
  output resp_t                       resp_o,

  // Configuration
  input  logic                        psel_i,
  input  logic                        penable_i,
  input  logic                        pwrite_i,
  input  logic [ApbAddrWidth-1:0]     paddr_i,
  input  logic [ApbDataWidth-1:0]     pwdata_i,
  input  logic [ApbDataWidth/8-1:0]   pstrb_i,
  input  logic [2:0]                  pprot_i,
  output logic [ApbDataWidth-1:0]     prdata_o,
  // APB ready is the synchronized reset, which also resets the flops
  /* verilator lint_off SYNCASYNCNET */
  output logic                        pready_o,
  /* verilator lint_on SYNCASYNCNET */
  output logic                        pslverr_o,
  output logic                        irq_o
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;

  ttc_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // ==========================================================================
  // Wires between units
  // ==========================================================================

  simt_policy_e    policy;
  limit_t          limit;
  logic            idle;

  logic            rd_en;
  simt_warp_t      rd_warp;
  thread_row_t     rd_threads;
  barrier_row_t    rd_barriers;

  logic            pass_valid;
  simt_pass_t      pass;

  logic            rel_valid;
  simt_released_t  rel;

  logic            wr_en;
  simt_warp_t      wr_warp;
  thread_row_t     wr_threads;
  barrier_row_t    wr_barriers;

  logic            push;
  resp_t           push_resp;
  logic            pop;

  logic            retire_valid;
  simt_warp_t      retire_warp;
  logic            retire_free;

  logic            intake_launch;
  logic            intake_event;
  simt_op_e        intake_op;
  logic            intake_drop;
  logic            err_event_drop;
  logic            err_launch_drop;
  simt_warp_t      drop_warp;
  release_count_t  releases;
  logic            stat_divergent;
  logic            stat_rotation;
  logic            stat_early;
  logic            stat_group;
  active_t         stat_active;
  logic            fault;
  simt_warp_t      fault_warp;

  simt_stat_t                   stat;
  logic       [NumErrors-1:0]   err_set;
  simt_warp_t [NumErrors-1:0]   err_warp;

  // ==========================================================================
  // Intake
  // ==========================================================================

  ttc_simt_intake #(
    .Cfg      (Cfg),
    .launch_t (launch_t),
    .event_t  (event_t)
  ) u_intake (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .launch_valid_i    (launch_valid_i),
    .launch_ready_o    (launch_ready_o),
    .launch_i          (launch_i),
    .event_valid_i     (event_valid_i),
    .event_ready_o     (event_ready_o),
    .event_i           (event_i),
    .policy_i          (policy),
    .limit_i           (limit),
    .pop_i             (pop),
    .retire_valid_i    (retire_valid),
    .retire_warp_i     (retire_warp),
    .retire_free_i     (retire_free),
    .rd_en_o           (rd_en),
    .rd_warp_o         (rd_warp),
    .pass_valid_o      (pass_valid),
    .pass_o            (pass),
    .idle_o            (idle),
    .stat_launch_o     (intake_launch),
    .stat_event_o      (intake_event),
    .stat_op_o         (intake_op),
    .stat_drop_o       (intake_drop),
    .err_event_drop_o  (err_event_drop),
    .err_launch_drop_o (err_launch_drop),
    .err_warp_o        (drop_warp)
  );

  // ==========================================================================
  // Thread and barrier rows
  // ==========================================================================

  ttc_simt_state #(
    .Cfg (Cfg)
  ) u_state (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .rd_en_i       (rd_en),
    .rd_warp_i     (rd_warp),
    .rd_threads_o  (rd_threads),
    .rd_barriers_o (rd_barriers),
    .wr_en_i       (wr_en),
    .wr_warp_i     (wr_warp),
    .wr_threads_i  (wr_threads),
    .wr_barriers_i (wr_barriers)
  );

  // ==========================================================================
  // Event update and barrier releases
  // ==========================================================================

  ttc_simt_update #(
    .Cfg (Cfg)
  ) u_update (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .pass_valid_i (pass_valid),
    .pass_i       (pass),
    .threads_i    (rd_threads),
    .barriers_i   (rd_barriers),
    .rel_valid_o  (rel_valid),
    .rel_o        (rel),
    .releases_o   (releases)
  );

  // ==========================================================================
  // Group select
  // ==========================================================================

  ttc_simt_select #(
    .Cfg    (Cfg),
    .resp_t (resp_t)
  ) u_select (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .rel_valid_i     (rel_valid),
    .rel_i           (rel),
    .wr_en_o         (wr_en),
    .wr_warp_o       (wr_warp),
    .wr_threads_o    (wr_threads),
    .wr_barriers_o   (wr_barriers),
    .push_o          (push),
    .push_resp_o     (push_resp),
    .retire_valid_o  (retire_valid),
    .retire_warp_o   (retire_warp),
    .retire_free_o   (retire_free),
    .stat_divergent_o(stat_divergent),
    .stat_rotation_o (stat_rotation),
    .stat_early_o    (stat_early),
    .stat_group_o    (stat_group),
    .stat_active_o   (stat_active),
    .fault_o         (fault),
    .fault_warp_o    (fault_warp)
  );

  // ==========================================================================
  // Response queue
  // ==========================================================================

  ttc_simt_resp #(
    .Cfg    (Cfg),
    .resp_t (resp_t)
  ) u_resp (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .push_i       (push),
    .push_resp_i  (push_resp),
    .resp_valid_o (resp_valid_o),
    .resp_ready_i (resp_ready_i),
    .resp_o       (resp_o),
    .pop_o        (pop)
  );

  // ==========================================================================
  // Registers, counters and errors
  // ==========================================================================

  always_comb begin
    stat               = '0;
    stat.launch        = intake_launch;
    stat.event_valid   = intake_event;
    stat.event_op      = intake_op;
    stat.drop          = intake_drop;
    stat.divergent     = stat_divergent;
    stat.releases      = releases;
    stat.rotation      = stat_rotation;
    stat.early_release = stat_early;
    stat.group         = stat_group;
    stat.active        = stat_active;
    stat.fault         = fault;
  end

  assign err_set[ErrEventDrop]   = err_event_drop;
  assign err_set[ErrLaunchDrop]  = err_launch_drop;
  assign err_set[ErrFault]       = fault;
  assign err_warp[ErrEventDrop]  = drop_warp;
  assign err_warp[ErrLaunchDrop] = drop_warp;
  assign err_warp[ErrFault]      = fault_warp;

  ttc_simt_csr #(
    .Cfg (Cfg)
  ) u_csr (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .psel_i     (psel_i),
    .penable_i  (penable_i),
    .pwrite_i   (pwrite_i),
    .paddr_i    (paddr_i),
    .pwdata_i   (pwdata_i),
    .pstrb_i    (pstrb_i),
    .pprot_i    (pprot_i),
    .prdata_o   (prdata_o),
    .pslverr_o  (pslverr_o),
    .policy_o   (policy),
    .limit_o    (limit),
    .idle_i     (idle),
    .stat_i     (stat),
    .err_set_i  (err_set),
    .err_warp_i (err_warp),
    .irq_o      (irq_o)
  );

  assign pready_o = rst_n;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == SimtCfg)
    else $fatal(1, "ttc_simt_top: Cfg must be the package configuration");
  end

  a_launch_stable : assert property (@(posedge clk_i) disable iff (!rst_n)
    launch_valid_i && !launch_ready_o |=> launch_valid_i && $stable(launch_i));

  a_event_stable : assert property (@(posedge clk_i) disable iff (!rst_n)
    event_valid_i && !event_ready_o |=> event_valid_i && $stable(event_i));

  a_resp_stable : assert property (@(posedge clk_i) disable iff (!rst_n)
    resp_valid_o && !resp_ready_i |=> resp_valid_o && $stable(resp_o));

  a_ready_in_reset : assert property (@(posedge clk_i)
    !rst_n |-> !launch_ready_o && !event_ready_o && !resp_valid_o && !pready_o);

  a_known_outputs : assert property (@(posedge clk_i) disable iff (!rst_n)
    !$isunknown({launch_ready_o, event_ready_o, resp_valid_o, irq_o}));
`endif
  // verilog_format: on

endmodule
