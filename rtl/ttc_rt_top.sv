// ============================================================================
// ttc_rt_top.sv
// Any-hit shadow-ray traversal unit
// ============================================================================

module ttc_rt_top
  import ttc_rt_pkg::*;
#(
  parameter ttc_rt_cfg_t Cfg    = ttc_rt_pkg::RtCfg,
  parameter type         req_t  = ttc_rt_pkg::rt_req_t,
  parameter type         resp_t = ttc_rt_pkg::rt_resp_t
) (
  input  logic                      clk_i,
  // The reset also gates outputs and disables assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic                      rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Ray requests
  input  logic                      req_valid_i,
  output logic                      req_ready_o,
  input  req_t                      req_i,

  // Ray responses
  output logic                      resp_valid_o,
  input  logic                      resp_ready_i,
  output resp_t                     resp_o,

  // AXI4 master, read address
  output logic                      m_axi_arvalid_o,
  input  logic                      m_axi_arready_i,
  output slot_t                     m_axi_arid_o,
  output rt_addr_t                  m_axi_araddr_o,
  output logic [               7:0] m_axi_arlen_o,
  output logic [               2:0] m_axi_arsize_o,
  output logic [               1:0] m_axi_arburst_o,

  // Read data
  input  logic                      m_axi_rvalid_i,
  // The read data ready is the synchronized reset
  /* verilator lint_off SYNCASYNCNET */
  output logic                      m_axi_rready_o,
  /* verilator lint_on SYNCASYNCNET */
  input  slot_t                     m_axi_rid_i,
  input  rt_beat_data_t             m_axi_rdata_i,
  input  logic [               1:0] m_axi_rresp_i,
  input  logic                      m_axi_rlast_i,

  // Configuration
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [  ApbAddrWidth-1:0] paddr_i,
  input  logic [  ApbDataWidth-1:0] pwdata_i,
  input  logic [ApbDataWidth/8-1:0] pstrb_i,
  input  logic [               2:0] pprot_i,
  output logic [  ApbDataWidth-1:0] prdata_o,
  // APB ready is the synchronized reset, which also resets the flops
  /* verilator lint_off SYNCASYNCNET */
  output logic                      pready_o,
  /* verilator lint_on SYNCASYNCNET */
  output logic                      pslverr_o,
  output logic                      irq_o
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

  logic           intake_ready;
  slot_mask_t     busy;
  slot_mask_t     release_slots;
  logic           alloc_valid;
  slot_t          alloc_slot;
  rt_tag_t        alloc_tag;

  logic           root_valid;
  rt_fetch_t      root;
  logic           start_valid;
  rt_start_t      start;
  logic           intake_end_valid;
  rt_end_t        intake_end;

  logic           box_rd_en;
  slot_t          box_rd_slot;
  rt_box_ray_t    box_ray;
  logic           tri_rd_en;
  slot_t          tri_rd_slot;
  rt_tri_ray_t    tri_ray;

  logic           arvalid;
  logic           rready;
  logic           box_beat_valid;
  rt_beat_t       box_beat;
  logic           tri_beat_valid;
  rt_beat_t       tri_beat;
  slot_mask_t     quiet;

  logic           box_result_valid;
  rt_box_result_t box_result;
  logic           tri_result_valid;
  rt_tri_result_t tri_result;

  logic           next_valid;
  rt_fetch_t      next;
  logic           trav_end_valid;
  rt_end_t        trav_end;
  rt_step_t       step_limit;

  logic           resp_valid;

  logic           event_taken;
  logic           event_no_slot;
  logic           event_node_fetch;
  logic           event_leaf_fetch;
  logic           event_beat;
  logic           event_beat_dropped;
  logic           event_ar_wait;
  logic           event_protocol;
  logic           event_box_tested;
  logic           event_box_hit;
  logic           event_tri_tested;
  logic           event_tri_hit;
  logic [1:0]     event_dropped;
  logic           event_accept;
  logic           event_occluded;
  rt_err_e        event_error;
  rt_tag_t        event_tag;
  logic           event_stall;

  // ==========================================================================
  // Intake and setup
  // ==========================================================================

  ttc_rt_intake #(
    .Cfg   (Cfg),
    .req_t (req_t)
  ) u_intake (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .req_valid_i     (req_valid_i),
    .req_ready_o     (intake_ready),
    .req_i           (req_i),
    .release_i       (release_slots),
    .busy_o          (busy),
    .alloc_valid_o   (alloc_valid),
    .alloc_slot_o    (alloc_slot),
    .alloc_tag_o     (alloc_tag),
    .root_valid_o    (root_valid),
    .root_o          (root),
    .start_valid_o   (start_valid),
    .start_o         (start),
    .end_valid_o     (intake_end_valid),
    .end_o           (intake_end),
    .box_rd_en_i     (box_rd_en),
    .box_rd_slot_i   (box_rd_slot),
    .box_ray_o       (box_ray),
    .tri_rd_en_i     (tri_rd_en),
    .tri_rd_slot_i   (tri_rd_slot),
    .tri_ray_o       (tri_ray),
    .event_taken_o   (event_taken),
    .event_no_slot_o (event_no_slot)
  );

  // No port takes a transfer while the unit is in reset
  assign req_ready_o = intake_ready && rst_n;

  // ==========================================================================
  // Fetch
  // ==========================================================================

  ttc_rt_fetch #(
    .Cfg(Cfg)
  ) u_fetch (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .root_valid_i         (root_valid),
    .root_i               (root),
    .next_valid_i         (next_valid),
    .next_i               (next),
    .m_axi_arvalid_o      (arvalid),
    .m_axi_arready_i      (m_axi_arready_i),
    .m_axi_arid_o         (m_axi_arid_o),
    .m_axi_araddr_o       (m_axi_araddr_o),
    .m_axi_arlen_o        (m_axi_arlen_o),
    .m_axi_arsize_o       (m_axi_arsize_o),
    .m_axi_arburst_o      (m_axi_arburst_o),
    .m_axi_rvalid_i       (m_axi_rvalid_i),
    .m_axi_rready_o       (rready),
    .m_axi_rid_i          (m_axi_rid_i),
    .m_axi_rdata_i        (m_axi_rdata_i),
    .m_axi_rresp_i        (m_axi_rresp_i),
    .m_axi_rlast_i        (m_axi_rlast_i),
    .box_beat_valid_o     (box_beat_valid),
    .box_beat_o           (box_beat),
    .tri_beat_valid_o     (tri_beat_valid),
    .tri_beat_o           (tri_beat),
    .end_valid_i          (trav_end_valid),
    .end_slot_i           (trav_end.slot),
    .box_done_valid_i     (box_result_valid),
    .box_done_slot_i      (box_result.slot),
    .tri_done_valid_i     (tri_result_valid),
    .tri_done_slot_i      (tri_result.slot),
    .quiet_o              (quiet),
    .event_node_fetch_o   (event_node_fetch),
    .event_leaf_fetch_o   (event_leaf_fetch),
    .event_beat_o         (event_beat),
    .event_drop_o         (event_beat_dropped),
    .event_ar_wait_o      (event_ar_wait),
    .event_protocol_o     (event_protocol)
  );

  // Read data is never held back outside reset
  assign m_axi_arvalid_o = arvalid && rst_n;
  assign m_axi_rready_o  = rready && rst_n;

  // ==========================================================================
  // Test pipelines
  // ==========================================================================

  ttc_rt_box #(
    .Cfg(Cfg)
  ) u_box (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .beat_valid_i   (box_beat_valid),
    .beat_i         (box_beat),
    .ray_rd_en_o    (box_rd_en),
    .ray_rd_slot_o  (box_rd_slot),
    .ray_i          (box_ray),
    .result_valid_o (box_result_valid),
    .result_o       (box_result)
  );

  ttc_rt_tri #(
    .Cfg(Cfg)
  ) u_tri (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .beat_valid_i   (tri_beat_valid),
    .beat_i         (tri_beat),
    .ray_rd_en_o    (tri_rd_en),
    .ray_rd_slot_o  (tri_rd_slot),
    .ray_i          (tri_ray),
    .result_valid_o (tri_result_valid),
    .result_o       (tri_result)
  );

  // ==========================================================================
  // Traversal
  // ==========================================================================

  ttc_rt_trav #(
    .Cfg(Cfg)
  ) u_trav (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .start_valid_i      (start_valid),
    .start_i            (start),
    .box_result_valid_i (box_result_valid),
    .box_result_i       (box_result),
    .tri_result_valid_i (tri_result_valid),
    .tri_result_i       (tri_result),
    .next_valid_o       (next_valid),
    .next_o             (next),
    .end_valid_o        (trav_end_valid),
    .end_o              (trav_end),
    .step_limit_i       (step_limit),
    .event_box_tested_o (event_box_tested),
    .event_box_hit_o    (event_box_hit),
    .event_tri_tested_o (event_tri_tested),
    .event_tri_hit_o    (event_tri_hit),
    .event_dropped_o    (event_dropped)
  );

  // ==========================================================================
  // Responses
  // ==========================================================================

  ttc_rt_resp #(
    .Cfg    (Cfg),
    .resp_t (resp_t)
  ) u_resp (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .alloc_valid_i    (alloc_valid),
    .alloc_slot_i     (alloc_slot),
    .alloc_tag_i      (alloc_tag),
    .end_a_valid_i    (intake_end_valid),
    .end_a_i          (intake_end),
    .end_b_valid_i    (trav_end_valid),
    .end_b_i          (trav_end),
    .resp_valid_o     (resp_valid),
    .resp_ready_i     (resp_ready_i),
    .resp_o           (resp_o),
    .quiet_i          (quiet),
    .release_o        (release_slots),
    .event_accept_o   (event_accept),
    .event_occluded_o (event_occluded),
    .event_error_o    (event_error),
    .event_tag_o      (event_tag),
    .event_stall_o    (event_stall)
  );

  assign resp_valid_o = resp_valid && rst_n;

  // ==========================================================================
  // Registers
  // ==========================================================================

  ttc_rt_csr #(
    .Cfg(Cfg)
  ) u_csr (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pwrite_i          (pwrite_i),
    .paddr_i           (paddr_i),
    .pwdata_i          (pwdata_i),
    .pstrb_i           (pstrb_i),
    .pprot_i           (pprot_i),
    .prdata_o          (prdata_o),
    .pslverr_o         (pslverr_o),
    .busy_i            (busy),
    .ray_taken_i       (event_taken),
    .no_slot_i         (event_no_slot),
    .node_fetch_i      (event_node_fetch),
    .leaf_fetch_i      (event_leaf_fetch),
    .beat_i            (event_beat),
    .beat_dropped_i    (event_beat_dropped),
    .ar_wait_i         (event_ar_wait),
    .protocol_error_i  (event_protocol),
    .box_tested_i      (event_box_tested),
    .box_hit_i         (event_box_hit),
    .tri_tested_i      (event_tri_tested),
    .tri_hit_i         (event_tri_hit),
    .dropped_i         (event_dropped),
    .accept_i          (event_accept),
    .accept_occluded_i (event_occluded),
    .accept_error_i    (event_error),
    .accept_tag_i      (event_tag),
    .resp_stall_i      (event_stall),
    .step_limit_o      (step_limit),
    .irq_o             (irq_o)
  );

  assign pready_o = rst_n;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == RtCfg)
    else $fatal(1, "ttc_rt_top: Cfg must be the package configuration");
  end

  a_req_held : assert property (@(posedge clk_i) disable iff (!rst_n)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i));

  a_resp_held : assert property (@(posedge clk_i) disable iff (!rst_n)
    resp_valid_o && !resp_ready_i |=> resp_valid_o && $stable(resp_o));

  a_ar_held : assert property (@(posedge clk_i) disable iff (!rst_n)
    m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o
      && $stable({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o,
                  m_axi_arburst_o}));

  a_ar_fields : assert property (@(posedge clk_i) disable iff (!rst_n)
    m_axi_arvalid_o |-> m_axi_arsize_o == AxiSize && m_axi_arburst_o == AxiBurst);

  // Both sides are sampled, so the released reset is not checked against
  // the RREADY of the cycle before
  a_rready_high : assert property (@(posedge clk_i)
    rst_n |-> m_axi_rready_o);

  a_no_take_in_reset : assert property (@(posedge clk_i)
    !rst_n |-> !req_ready_o && !resp_valid_o && !m_axi_arvalid_o && !m_axi_rready_o
      && !pready_o);

  // Free slots are quiet, and fetches, ends and releases belong to
  // allocated slots
  a_free_quiet : assert property (@(posedge clk_i) disable iff (!rst_n)
    (~busy & ~quiet) == '0);

  a_release_busy : assert property (@(posedge clk_i) disable iff (!rst_n)
    (release_slots & ~busy) == '0);

  a_start_with_root : assert property (@(posedge clk_i) disable iff (!rst_n)
    start_valid == root_valid && (!start_valid || start.root == root));

  a_fetch_busy : assert property (@(posedge clk_i) disable iff (!rst_n)
    (!root_valid || busy[root.slot]) && (!next_valid || busy[next.slot]));

  // One burst per slot: a fetch is queued only for a quiet slot
  a_one_burst : assert property (@(posedge clk_i) disable iff (!rst_n)
    (!root_valid || quiet[root.slot]) && (!next_valid || quiet[next.slot]));

  a_end_busy : assert property (@(posedge clk_i) disable iff (!rst_n)
    (!intake_end_valid || busy[intake_end.slot] || alloc_valid)
      && (!trav_end_valid || busy[trav_end.slot]));
`endif
  // verilog_format: on

endmodule
