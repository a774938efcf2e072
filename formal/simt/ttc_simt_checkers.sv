// ============================================================================
// ttc_simt_checkers.sv
// Proved SIMT unit properties, bound into ttc_simt_top
// ============================================================================

// The simulation bind and the proof harness bind this module into the unit
// with the same connections. The order checker always runs, because its
// invariants also carry the intake and queue state through the induction of
// the thread proof.
module ttc_simt_checkers
  import ttc_simt_pkg::*;
  import ttc_simt_ref_pkg::*;
#(
  // Reference state with the group, barrier, fault and progress rules
  parameter bit Threads = 1'b1,
  // Per-warp invariants of one warp a cycle in turn, or of every warp
  parameter bit Sweep   = 1'b0
) (
  input logic         clk_i,
  input logic         rst_ni,

  // Request ports and settings
  input logic         launch_valid_i,
  input logic         launch_ready_i,
  input simt_launch_t launch_i,
  input logic         event_valid_i,
  input logic         event_ready_i,
  input simt_event_t  event_i,
  input simt_policy_e policy_i,
  input limit_t       limit_i,

  // Stage 1 rows
  input thread_row_t  rd_threads_i,
  input barrier_row_t rd_barriers_i,

  // Stage 5
  input logic         push_i,
  input simt_resp_t   push_resp_i,
  input logic         wr_en_i,
  input simt_warp_t   wr_warp_i,
  input thread_row_t  wr_threads_i,
  input barrier_row_t wr_barriers_i,

  // Response port
  input logic         resp_valid_i,
  input logic         resp_ready_i,
  input simt_resp_t   resp_i
);

  // ==========================================================================
  // Invariant sweep
  // ==========================================================================

  // Simulation checks the per-warp invariants of one warp a cycle in turn,
  // because comparing every warp's rows in every cycle slowed a full-size run
  // several times over. The properties are still checked at every pass.
  simt_warp_t sweep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
    end else begin
      sweep_q <= (int'(sweep_q) == RefWarps - 1) ? '0 : sweep_q + simt_warp_t'(1);
    end
  end

  // ==========================================================================
  // Requests and responses
  // ==========================================================================

  ttc_simt_order_check u_order (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .launch_valid_i (launch_valid_i),
    .launch_ready_i (launch_ready_i),
    .launch_i       (launch_i),
    .event_valid_i  (event_valid_i),
    .event_ready_i  (event_ready_i),
    .event_i        (event_i),
    .push_i         (push_i),
    .push_resp_i    (push_resp_i),
    .resp_valid_i   (resp_valid_i),
    .resp_ready_i   (resp_ready_i),
    .resp_i         (resp_i)
  );

  // ==========================================================================
  // Thread rules and progress
  // ==========================================================================

  if (Threads) begin : g_threads
    ttc_simt_ref_check #(
      .Sweep (Sweep)
    ) u_ref (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .launch_valid_i (launch_valid_i),
      .launch_ready_i (launch_ready_i),
      .launch_i       (launch_i),
      .event_valid_i  (event_valid_i),
      .event_ready_i  (event_ready_i),
      .event_i        (event_i),
      .policy_i       (policy_i),
      .limit_i        (limit_i),
      .push_i         (push_i),
      .push_resp_i    (push_resp_i),
      .wr_en_i        (wr_en_i),
      .wr_warp_i      (wr_warp_i),
      .wr_threads_i   (wr_threads_i),
      .wr_barriers_i  (wr_barriers_i),
      .rd_threads_i   (rd_threads_i),
      .rd_barriers_i  (rd_barriers_i),
      .checked_i      (sweep_q)
    );

    ttc_simt_progress_check #(
      .Sweep (Sweep)
    ) u_progress (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .due_i          (u_ref.due_any),
      .due_warp_i     (u_ref.due_warp),
      .launch_i       (u_ref.due_request.launch),
      .limit_i        (u_ref.due_request.limit),
      .rotate_i       (u_ref.due_pass.rotate),
      .push_resp_i    (push_resp_i),
      .wr_threads_i   (wr_threads_i),
      .pointer_i      (u_select.pointer_q),
      .pointer_next_i (u_select.stage5_q.pointer),
      .has_rows_i     (u_ref.has_rows),
      .warp_i         (u_ref.warp_q),
      .checked_i      (sweep_q)
    );
  end

endmodule
