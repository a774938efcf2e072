// ============================================================================
// ttc_simt_formal.sv
// Proof harness of the SIMT reconvergence unit
// ============================================================================

module ttc_simt_formal
  import ttc_simt_pkg::*;
(
  input logic                      clk_i,
  input logic                      launch_valid_i,
  input simt_launch_t              launch_i,
  input logic                      event_valid_i,
  input simt_event_t               event_i,
  input logic                      resp_ready_i,
  input logic                      psel_i,
  input logic                      penable_i,
  input logic                      pwrite_i,
  input logic [ApbAddrWidth-1:0]   paddr_i,
  input logic [ApbDataWidth-1:0]   pwdata_i,
  input logic [ApbDataWidth/8-1:0] pstrb_i,
  input logic [2:0]                pprot_i
);

  // ==========================================================================
  // Unit
  // ==========================================================================

  // Requests, the response ready and APB are free. A request need not be held
  // until it is taken, which only adds behaviour.
  logic                    launch_ready;
  logic                    event_ready;
  logic                    resp_valid;
  simt_resp_t              resp;
  logic [ApbDataWidth-1:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

  ttc_simt_top dut (
    .clk_i          (clk_i),
    .rst_ni         (1'b1),
    .launch_valid_i (launch_valid_i),
    .launch_ready_o (launch_ready),
    .launch_i       (launch_i),
    .event_valid_i  (event_valid_i),
    .event_ready_o  (event_ready),
    .event_i        (event_i),
    .resp_valid_o   (resp_valid),
    .resp_ready_i   (resp_ready_i),
    .resp_o         (resp),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .irq_o          (irq)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================

  // The synchronized reset is cut and held low in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk_i) dut.rst_n == !init_q);

  // ==========================================================================
  // Checkers
  // ==========================================================================

  // The order proof reads the unit with the order checker alone
`ifdef TTC_SIMT_ORDER_ONLY
  `define TTC_SIMT_THREADS 1'b0
`else
  `define TTC_SIMT_THREADS 1'b1
`endif

  bind ttc_simt_top ttc_simt_checkers #(
    .Threads (`TTC_SIMT_THREADS)
  ) u_checkers (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .launch_valid_i (launch_valid_i),
    .launch_ready_i (launch_ready_o),
    .launch_i       (launch_i),
    .event_valid_i  (event_valid_i),
    .event_ready_i  (event_ready_o),
    .event_i        (event_i),
    .policy_i       (policy),
    .limit_i        (limit),
    .rd_threads_i   (rd_threads),
    .rd_barriers_i  (rd_barriers),
    .push_i         (push),
    .push_resp_i    (push_resp),
    .wr_en_i        (wr_en),
    .wr_warp_i      (wr_warp),
    .wr_threads_i   (wr_threads),
    .wr_barriers_i  (wr_barriers),
    .resp_valid_i   (resp_valid_o),
    .resp_ready_i   (resp_ready_i),
    .resp_i         (resp_o)
  );
`undef TTC_SIMT_THREADS

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // Releases, divergence and faults, as the unit counts them
  c_conv_release : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.u_update.applied_valid_q && dut.u_update.conv_release != '0);

  c_sync_release : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.u_update.applied_valid_q && dut.u_update.sync_release != '0);

  c_early_release : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.stat_early);

  c_divergent : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.stat_divergent);

  c_fault : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.fault);

  // A rotation that leaves a ready thread behind
  c_rotation_passes : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.stat_rotation
    && (dut.u_select.stage5_q.ready & ~dut.u_select.group) != '0);

  // A discarded request, and a full response queue
  c_drop : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.intake_drop);

  c_queue_full : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    int'(dut.u_intake.credit_q) == SimtCfg.RespDepth);

endmodule
