// ============================================================================
// ttc_simt_order_check.sv
// One response per accepted request, in order
// ============================================================================

// Bound into ttc_simt_top, so the design state behind the invariants is
// reached by upward names. Warp states follow the datasheet: busy from the
// cycle after a take until the response enters the queue five cycles after
// the take, then free after done or fault and running after a group. The
// response kind at the queue is the design's, and the checker keeps its own
// queue of the responses it expects.
module ttc_simt_order_check
  import ttc_simt_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,

  // Request ports
  input logic         launch_valid_i,
  input logic         launch_ready_i,
  input simt_launch_t launch_i,
  input logic         event_valid_i,
  input logic         event_ready_i,
  input simt_event_t  event_i,

  // Queue entry
  input logic         push_i,
  input simt_resp_t   push_resp_i,

  // Response port
  input logic         resp_valid_i,
  input logic         resp_ready_i,
  input simt_resp_t   resp_i
);

  // verilog_format: off
  localparam int unsigned NumWarps   = SimtCfg.NumWarps;
  localparam int unsigned Depth      = SimtCfg.RespDepth;
  localparam int unsigned PushStage  = 5;
  localparam int unsigned SlotWidth  = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + PushStage + 1) + 1;
  // verilog_format: on

  typedef logic [SlotWidth-1:0]  slot_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [1:0] {
    StatusFree    = 2'd0,
    StatusRunning = 2'd1,
    StatusBusy    = 2'd2
  } status_e;

  // ==========================================================================
  // Takes and checks
  // ==========================================================================

  status_e    [NumWarps-1:0] status_q;
  logic                      take_launch;
  logic                      take_event;
  logic                      accept;
  simt_warp_t                accept_warp;

  assign take_launch = launch_valid_i && launch_ready_i;
  assign take_event  = event_valid_i && event_ready_i;
  assign accept      = (take_launch && status_q[launch_i.warp] == StatusFree)
                    || (take_event && status_q[event_i.warp] == StatusRunning);
  assign accept_warp = take_launch ? launch_i.warp : event_i.warp;

  // ==========================================================================
  // Passes in flight, stage 1 at index 0
  // ==========================================================================

  logic       [PushStage-1:0] flight_valid_q;
  simt_warp_t [PushStage-1:0] flight_warp_q;
  logic                       due;
  simt_warp_t                 due_warp;
  count_t                     flight_count;

  assign due      = flight_valid_q[PushStage-1];
  assign due_warp = flight_warp_q[PushStage-1];

  always_comb begin
    flight_count = '0;
    for (int unsigned k = 0; k < PushStage; k++) begin
      flight_count += count_t'(flight_valid_q[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_valid_q <= '0;
      flight_warp_q  <= '0;
    end else begin
      flight_valid_q <= {flight_valid_q[PushStage-2:0], accept};
      flight_warp_q  <= {flight_warp_q[PushStage-2:0], accept_warp};
    end
  end

  // The queue entry frees or resumes the warp from the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        status_q[w] <= StatusFree;
      end
    end else begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        if (accept && accept_warp == simt_warp_t'(w)) begin
          status_q[w] <= StatusBusy;
        end else if (due && due_warp == simt_warp_t'(w)) begin
          status_q[w] <= (push_resp_i.kind == RespGroup) ? StatusRunning : StatusFree;
        end
      end
    end
  end

  // ==========================================================================
  // Expected responses
  // ==========================================================================

  simt_resp_t [Depth-1:0] entry_q;
  slot_t                  head_q;
  count_t                 count_q;
  slot_t                  tail;
  logic                   pop;

  assign pop = resp_valid_i && resp_ready_i;

  always_comb begin
    tail = head_q + slot_t'(count_q);
    if (int'(head_q) + int'(count_q) >= Depth) begin
      tail = slot_t'(int'(head_q) + int'(count_q) - Depth);
    end
  end

  // The warp is the one taken, the rest is the design's entry
  always_ff @(posedge clk_i) begin
    if (due) begin
      entry_q[tail]      <= push_resp_i;
      entry_q[tail].warp <= due_warp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop) begin
        head_q <= (int'(head_q) == Depth - 1) ? '0 : head_q + slot_t'(1);
      end
      count_q <= count_q + count_t'(due) - count_t'(pop);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  p_one_take : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(take_launch && take_event));

  // A pass enters the queue five cycles after its take, and nothing else does
  p_push_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i == due && (!due || push_resp_i.warp == due_warp));

  // No response is lost to a full queue
  p_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q + flight_count <= count_t'(Depth));

  p_resp_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_valid_i == (count_q != '0) && (!resp_valid_i || resp_i == entry_q[head_q]));

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Design stages against the passes in flight
  logic       [PushStage-1:0] stage_valid;
  simt_warp_t [PushStage-1:0] stage_warp;

  assign stage_valid[0] = u_intake.pass_valid_q;
  assign stage_warp[0]  = u_intake.pass_q.warp;
  assign stage_valid[1] = u_update.applied_valid_q;
  assign stage_warp[1]  = u_update.applied_q.warp;
  assign stage_valid[2] = u_update.rel_valid_q;
  assign stage_warp[2]  = u_update.rel_q.warp;
  assign stage_valid[3] = u_select.stage4_valid_q;
  assign stage_warp[3]  = u_select.stage4_q.warp;
  assign stage_valid[4] = u_select.stage5_valid_q;
  assign stage_warp[4]  = u_select.stage5_q.warp;

  for (genvar k = 0; k < PushStage; k++) begin : g_stage
    h_stage : assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid[k] == flight_valid_q[k] && (!stage_valid[k] || stage_warp[k] == flight_warp_q[k]));

    for (genvar j = k + 1; j < PushStage; j++) begin : g_pair
      h_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(flight_valid_q[k] && flight_valid_q[j]) || flight_warp_q[k] != flight_warp_q[j]);
    end
  end

  // A warp is busy exactly while one of its passes is in flight
  for (genvar w = 0; w < NumWarps; w++) begin : g_warp
    logic in_flight;

    always_comb begin
      in_flight = 1'b0;
      for (int unsigned k = 0; k < PushStage; k++) begin
        in_flight |= flight_valid_q[k] && flight_warp_q[k] == simt_warp_t'(w);
      end
    end

    h_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (status_q[w] == StatusBusy) == in_flight && status_q[w] != 2'd3);

    h_warp_state : assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_intake.warp_state_q[w] == status_q[w]);
  end

  // Credits, queue pointers and queued entries
  h_credit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_t'(u_intake.credit_q) == count_q + flight_count);

  h_queue : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_t'(u_resp.u_queue.count_q) == count_q && u_resp.u_queue.read_ptr_q == head_q
    && int'(head_q) < Depth);

  for (genvar e = 0; e < Depth; e++) begin : g_entry
    logic held;

    always_comb begin
      held = (e >= int'(head_q) && e < int'(head_q) + int'(count_q))
          || (e + Depth < int'(head_q) + int'(count_q));
    end

    h_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !held || u_resp.u_queue.entry_q[e] == entry_q[e]);
  end

endmodule
