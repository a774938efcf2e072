// ============================================================================
// ttc_rt_formal.sv
// Proof harness of the traversal unit
// ============================================================================

module ttc_rt_formal
  import ttc_fp_pkg::*;
  import ttc_rt_pkg::*;
(
  input logic          clk_i,
  input logic          req_valid_i,
  input rt_req_t       req_i,
  input logic          resp_ready_i,
  input logic          arready_i,
  input logic          rvalid_i,
  input slot_t         rid_i,
  input rt_beat_data_t rdata_i,
  input logic [1:0]    rresp_i,
  input logic          rlast_i,

  // Outcomes of the arithmetic, read by the free stand-ins
  input logic          box_outcome_i,
  input logic          tri_outcome_i,
  input fp_ext_t       rcp_value_i,
  input fp_ext_t       mul_value_i
);

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic                    req_ready;
  logic                    resp_valid;
  rt_resp_t                resp;
  logic                    arvalid;
  slot_t                   arid;
  rt_addr_t                araddr;
  logic [7:0]              arlen;
  logic [2:0]              arsize;
  logic [1:0]              arburst;
  logic                    rready;
  logic [ApbDataWidth-1:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

  // The register block is left idle, and the step limit is cut
  ttc_rt_top dut (
    .clk_i           (clk_i),
    .rst_ni          (1'b1),
    .req_valid_i     (req_valid_i),
    .req_ready_o     (req_ready),
    .req_i           (req_i),
    .resp_valid_o    (resp_valid),
    .resp_ready_i    (resp_ready_i),
    .resp_o          (resp),
    .m_axi_arvalid_o (arvalid),
    .m_axi_arready_i (arready_i),
    .m_axi_arid_o    (arid),
    .m_axi_araddr_o  (araddr),
    .m_axi_arlen_o   (arlen),
    .m_axi_arsize_o  (arsize),
    .m_axi_arburst_o (arburst),
    .m_axi_rvalid_i  (rvalid_i),
    .m_axi_rready_o  (rready),
    .m_axi_rid_i     (rid_i),
    .m_axi_rdata_i   (rdata_i),
    .m_axi_rresp_i   (rresp_i),
    .m_axi_rlast_i   (rlast_i),
    .psel_i          (1'b0),
    .penable_i       (1'b0),
    .pwrite_i        (1'b0),
    .paddr_i         ('0),
    .pwdata_i        ('0),
    .pstrb_i         ('0),
    .pprot_i         ('0),
    .prdata_o        (prdata),
    .pready_o        (pready),
    .pslverr_o       (pslverr),
    .irq_o           (irq)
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
  // Step limit
  // ==========================================================================

  // Any value, fixed for the run, as the register can change only while the
  // unit is idle
  rt_step_t limit_q;

  always_ff @(posedge clk_i) begin
    limit_q <= dut.step_limit;
  end

  assume property (@(posedge clk_i) init_q || dut.step_limit == limit_q);

  // ==========================================================================
  // Memory
  // ==========================================================================

  // No beat of a burst comes in the cycle of its AR handshake, as AXI
  // requires. Otherwise R is free: any ID, RRESP and RLAST in any cycle.
  assume property (@(posedge clk_i)
    !(rvalid_i && arvalid && arready_i && rid_i == arid));

  // ==========================================================================
  // Checkers
  // ==========================================================================

  bind ttc_rt_top ttc_rt_checkers u_checkers (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .req_valid_i        (req_valid_i),
    .req_ready_i        (req_ready_o),
    .req_i              (req_i),
    .resp_valid_i       (resp_valid_o),
    .resp_ready_i       (resp_ready_i),
    .resp_i             (resp_o),
    .arvalid_i          (m_axi_arvalid_o),
    .arready_i          (m_axi_arready_i),
    .arid_i             (m_axi_arid_o),
    .araddr_i           (m_axi_araddr_o),
    .arlen_i            (m_axi_arlen_o),
    .rvalid_i           (m_axi_rvalid_i),
    .rready_i           (m_axi_rready_o),
    .rid_i              (m_axi_rid_i),
    .rdata_i            (m_axi_rdata_i),
    .rresp_i            (m_axi_rresp_i),
    .rlast_i            (m_axi_rlast_i),
    .step_limit_i       (step_limit),
    .alloc_slot_i       (alloc_slot),
    .resp_slot_i        (u_resp.out_end_q.slot),
    .root_valid_i       (root_valid),
    .root_i             (root),
    .next_valid_i       (next_valid),
    .next_i             (next),
    .end_a_valid_i      (intake_end_valid),
    .end_a_i            (intake_end),
    .end_b_valid_i      (trav_end_valid),
    .end_b_i            (trav_end),
    .box_beat_valid_i   (box_beat_valid),
    .box_beat_i         (box_beat),
    .tri_beat_valid_i   (tri_beat_valid),
    .tri_beat_i         (tri_beat),
    .box_result_valid_i (box_result_valid),
    .box_result_i       (box_result),
    .tri_result_valid_i (tri_result_valid),
    .tri_result_i       (tri_result)
  );

  bind ttc_rt_top ttc_rt_links u_links (
    .clk_i  (clk_i),
    .rst_ni (rst_n)
  );

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_all_busy : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.busy == '1);

  c_push : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.u_trav.stage1_valid_q && dut.u_trav.s1_action != 2'd0
    && dut.u_trav.s1_cause_q == 2'd0 && dut.u_trav.s1_found_count_q > 3'd1);

  c_error_beat : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    (dut.u_trav.box_live && dut.box_result.error)
    || (dut.u_trav.tri_live && dut.tri_result.error));

  c_unknown_beat : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.event_protocol && !dut.u_fetch.known);

  c_step_limit : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.trav_end_valid && dut.trav_end.error == ErrStepLimit);

`ifdef TTC_RT_DEEP_COVER
  // A leaf hit needs a node step first, and pops and a full stack need two,
  // past the depth of the cover task
  c_hit_mid_leaf : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.u_trav.tri_hit && !dut.tri_result.last);

  c_pop : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.u_trav.stage1_valid_q && dut.u_trav.s1_action != 2'd0
    && !(dut.u_trav.s1_cause_q == 2'd0 && dut.u_trav.s1_found_count_q != '0));

  c_pop_below : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.u_trav.stage1_valid_q && dut.u_trav.s1_action == 2'd2);

  c_stack_error : cover property (@(posedge clk_i) disable iff (!dut.rst_n)
    dut.trav_end_valid && dut.trav_end.error == ErrStack);
`endif

endmodule
