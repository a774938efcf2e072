// ============================================================================
// ttc_rt_formal_bind.sv
// Proved traversal unit properties in every test
// ============================================================================

// Every ttc_rt_top of a testbench carries the proof checkers and the
// invariants as concurrent assertions, on the synchronized reset.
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
