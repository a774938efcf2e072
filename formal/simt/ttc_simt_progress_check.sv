// ============================================================================
// ttc_simt_progress_check.sv
// Forward progress of ready and barrier-waiting threads
// ============================================================================

// Counts, per thread, the passes of its warp after which it is still ready
// or waiting at a convergence barrier without having run, from the design's
// group responses and written rows. The bound of N x L passes holds for a
// fixed limit, so a pass under another limit than the warp's last one starts
// the count again. The pass settings, its rotation and the reference state
// come from ttc_simt_ref_check.
module ttc_simt_progress_check
  import ttc_simt_pkg::*;
  import ttc_simt_ref_pkg::*;
#(
  // Per-warp invariants of the sweep's warp only, or of every warp
  parameter bit Sweep = 1'b0
) (
  input logic                       clk_i,
  input logic                       rst_ni,

  // Pass entering the queue
  input logic                       due_i,
  input simt_warp_t                 due_warp_i,
  input logic                       launch_i,
  input limit_t                     limit_i,
  input logic                       rotate_i,
  input simt_resp_t                 push_resp_i,
  input thread_row_t                wr_threads_i,

  // Rotation pointers of the design, before and at the pass
  input thread_t    [RefWarps-1:0]  pointer_i,
  input thread_t                    pointer_next_i,

  // Reference state between passes
  input logic       [RefWarps-1:0]  has_rows_i,
  input ref_warp_t  [RefWarps-1:0]  warp_i,

  // Warp of the invariant sweep
  input simt_warp_t                 checked_i
);

  // verilog_format: off
  localparam int unsigned NumWarps    = RefWarps;
  localparam int unsigned NumThreads  = RefThreads;
  localparam int unsigned LimitMax    = (2 ** LimitBits) - 1;
  localparam int unsigned StarveWidth = $clog2(NumThreads * LimitMax + 1) + 1;
  localparam int unsigned NumChecked  = Sweep ? 1 : NumWarps;
  // verilog_format: on

  typedef logic [StarveWidth-1:0] starve_t;

  // ==========================================================================
  // Pass counts
  // ==========================================================================

  simt_warp_t   warp;
  thread_mask_t waiting_after;
  logic         restart;

  assign warp = due_warp_i;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      waiting_after[t] = push_resp_i.kind == RespGroup
                      && (wr_threads_i.state[t].kind == ThreadReady
                          || (wr_threads_i.state[t].kind == ThreadWaiting
                              && wr_threads_i.state[t].barrier < wait_t'(SyncBarrier)));
    end
  end

  thread_mask_t [NumWarps-1:0]                 waiting_q;
  starve_t      [NumWarps-1:0][NumThreads-1:0] starve_q;
  limit_t       [NumWarps-1:0]                 limit_q;
  starve_t      [NumThreads-1:0]               starve_next;

  assign restart = launch_i || limit_i != limit_q[warp];

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (restart || !waiting_after[t] || !waiting_q[warp][t]) begin
        starve_next[t] = '0;
      end else begin
        starve_next[t] = starve_q[warp][t] + starve_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      starve_q  <= '0;
      limit_q   <= '0;
    end else if (due_i) begin
      waiting_q[warp] <= waiting_after;
      limit_q[warp]   <= limit_i;
      starve_q[warp]  <= starve_next;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Checked on every count as it is written
  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    p_progress : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !due_i || !waiting_after[t] || int'(starve_next[t]) < NumThreads * int'(limit_i));
  end

  // A rotation that passes over a waiting thread moves the pointer closer to it
  for (genvar t = 0; t < NumThreads; t++) begin : g_closer
    p_rotation_closer : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(due_i && rotate_i && waiting_q[warp][t]) || pointer_next_i == thread_t'(t)
      || distance(pointer_next_i, thread_t'(t)) < distance(pointer_i[warp], thread_t'(t)));
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // A waiting thread at distance d from the pointer runs within
  // remaining + d x L passes, where remaining counts the passes up to the
  // next due rotation from the reference counter. Its count plus that bound
  // stays within N x L.
  for (genvar c = 0; c < NumChecked; c++) begin : g_bound
    simt_warp_t  w;
    int unsigned limit;
    int unsigned remaining;

    assign w         = Sweep ? checked_i : simt_warp_t'(c);
    assign limit     = int'(limit_q[w]);
    assign remaining = (int'(warp_i[w].counter) + 1 >= limit) ? 1 : limit - int'(warp_i[w].counter);

    h_waiting : assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting_q[w] == (has_rows_i[w] ? (warp_i[w].ready | conv_any(warp_i[w].conv)) : '0)
      && (!has_rows_i[w] || limit_q[w] != '0));

    for (genvar t = 0; t < NumThreads; t++) begin : g_thread
      h_potential : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !waiting_q[w][t]
        || int'(starve_q[w][t]) + remaining + distance(warp_i[w].pointer, thread_t'(t)) * limit
             <= NumThreads * limit);

      h_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
        waiting_q[w][t] || starve_q[w][t] == '0);
    end
  end

endmodule
