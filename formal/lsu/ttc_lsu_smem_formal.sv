// ============================================================================
// ttc_lsu_smem_formal.sv
// Proof harness of the shared memory path
// ============================================================================

module ttc_lsu_smem_formal
  import ttc_lsu_pkg::*;
(
  input logic           clk_i,
  input logic           op_valid_i,
  input lsu_shared_op_t op_i,
  input logic           result_ready_i
);

  // ==========================================================================
  // Unit
  // ==========================================================================

  // Any shared instruction can arrive, not only those the intake builds
  logic          rst_n;
  logic          op_ready;
  logic          result_valid;
  lsu_result_t   result;
  lsu_count_ev_t done;
  logic          idle;
  lsu_stat_t     stat;

  ttc_lsu_smem dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .op_valid_i     (op_valid_i),
    .op_ready_o     (op_ready),
    .op_i           (op_i),
    .result_valid_o (result_valid),
    .result_ready_i (result_ready_i),
    .result_o       (result),
    .done_o         (done),
    .idle_o         (idle),
    .stat_o         (stat)
  );

  bind ttc_lsu_smem ttc_lsu_smem_check u_smem_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .reserved_i (reserved_q)
  );

  // ==========================================================================
  // Reset and requests
  // ==========================================================================

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // An instruction stays valid and unchanged until it is taken
  logic           held_q;
  lsu_shared_op_t held_op_q;

  always_ff @(posedge clk_i) begin
    held_q    <= rst_n && op_valid_i && !op_ready;
    held_op_q <= op_i;
  end

  assume property (@(posedge clk_i) !held_q || (op_valid_i && op_i == held_op_q));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_conflict_pass : cover property (@(posedge clk_i) disable iff (!rst_n)
    stat.conflict_pass && dut.u_select.pass_last_o);

  c_three_passes : cover property (@(posedge clk_i) disable iff (!rst_n)
    dut.u_select.pass_valid_o && dut.u_smem_check.passes_q == 2);

  c_rmw_pass : cover property (@(posedge clk_i) disable iff (!rst_n)
    stat.rmw_pass);

  c_broadcast : cover property (@(posedge clk_i) disable iff (!rst_n)
    dut.u_select.pass_valid_o && $countones(dut.u_select.pass_served_o) == 4
    && dut.u_select.pass_op_o.addr[0] == dut.u_select.pass_op_o.addr[3]);

  c_empty_pass : cover property (@(posedge clk_i) disable iff (!rst_n)
    dut.u_select.pass_valid_o && dut.u_select.pending_q == '0);

  c_results_full : cover property (@(posedge clk_i) disable iff (!rst_n)
    dut.reserved_q == 3'd4);

endmodule
