// ============================================================================
// ttc_simt_formal_bind.sv
// Proved SIMT unit properties in every unit simulation
// ============================================================================

// Every ttc_simt_top of a testbench carries the proof checkers as concurrent
// assertions, on the synchronized reset.
bind ttc_simt_top ttc_simt_checkers #(
  .Sweep (1'b1)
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
