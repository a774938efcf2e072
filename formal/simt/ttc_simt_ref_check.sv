// ============================================================================
// ttc_simt_ref_check.sv
// Group, barrier and fault rules against reference state
// ============================================================================

// Bound into ttc_simt_top. The checker keeps every warp's threads and
// barriers as the datasheet defines them and applies each accepted request
// in the cycle its response enters the queue, five cycles after the take.
// The rules are then checked on the design's response and written rows
// against the reference state before the pass. The invariants tie the
// reference to the state RAMs, the pipeline and the rotation registers,
// which are reached by upward names.
module ttc_simt_ref_check
  import ttc_simt_pkg::*;
  import ttc_simt_ref_pkg::*;
#(
  // Per-warp invariants of the sweep's warp only, or of every warp
  parameter bit Sweep = 1'b0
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

  // Stage 5
  input logic         push_i,
  input simt_resp_t   push_resp_i,
  input logic         wr_en_i,
  input simt_warp_t   wr_warp_i,
  input thread_row_t  wr_threads_i,
  input barrier_row_t wr_barriers_i,

  // Stage 1 rows
  input thread_row_t  rd_threads_i,
  input barrier_row_t rd_barriers_i,

  // Warp of the invariant sweep
  input simt_warp_t   checked_i
);

  // verilog_format: off
  localparam int unsigned NumWarps   = RefWarps;
  localparam int unsigned NumThreads = RefThreads;
  localparam int unsigned PushStage  = 5;
  localparam int unsigned AgeWidth   = $clog2(PushStage + 1);
  localparam int unsigned NumChecked = Sweep ? 1 : NumWarps;
  // verilog_format: on

  typedef logic [AgeWidth-1:0] age_t;

  typedef enum logic [1:0] {
    StatusFree    = 2'd0,
    StatusRunning = 2'd1,
    StatusBusy    = 2'd2
  } status_e;

  // ==========================================================================
  // Requests
  // ==========================================================================

  status_e      [NumWarps-1:0] status_q;
  age_t         [NumWarps-1:0] age_q;
  ref_request_t [NumWarps-1:0] request_q;
  ref_warp_t    [NumWarps-1:0] warp_q;

  logic         take_launch;
  logic         take_event;
  logic         accept;
  simt_warp_t   accept_warp;
  ref_request_t taken;

  assign take_launch = launch_valid_i && launch_ready_i;
  assign take_event  = event_valid_i && event_ready_i;
  assign accept      = (take_launch && status_q[launch_i.warp] == StatusFree)
                    || (take_event && status_q[event_i.warp] == StatusRunning);
  assign accept_warp = take_launch ? launch_i.warp : event_i.warp;

  always_comb begin
    taken        = '0;
    taken.policy = policy_i;
    taken.limit  = limit_i;
    if (take_launch) begin
      taken.launch = 1'b1;
      taken.fall   = launch_i.pc[PcBits-1:InstrShift];
      taken.mask   = launch_i.mask;
    end else begin
      taken.op      = event_i.op;
      taken.barrier = event_i.barrier;
      taken.fall    = event_i.pc[PcBits-1:InstrShift] + pc_word_t'(1);
      taken.target  = event_i.target[PcBits-1:InstrShift];
      taken.mask    = event_i.pred;
      taken.sync    = event_i.sync;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        taken.targets[t] = event_i.targets[t][PcBits-1:InstrShift];
      end
    end
  end

  // ==========================================================================
  // Passes
  // ==========================================================================

  // One pass enters the queue at a time, so one reference pass is evaluated
  logic       [NumWarps-1:0] due;
  logic                      due_any;
  simt_warp_t                due_warp;
  ref_pass_t                 due_pass;
  ref_request_t              due_request;
  ref_warp_t                 due_before;
  simt_resp_t                expected;

  for (genvar w = 0; w < NumWarps; w++) begin : g_due
    assign due[w] = status_q[w] == StatusBusy && age_q[w] == age_t'(PushStage);
  end

  always_comb begin
    due_any  = due != '0;
    due_warp = '0;
    for (int unsigned w = 0; w < NumWarps; w++) begin
      if (due[w]) begin
        due_warp = simt_warp_t'(w);
      end
    end
    due_request = request_q[due_warp];
    due_before  = warp_q[due_warp];
    due_pass    = ref_pass(due_before, due_request);

    expected      = '0;
    expected.warp = due_warp;
    expected.kind = due_pass.kind;
    if (due_pass.kind == RespGroup) begin
      expected.pc   = pc_t'({due_pass.leader_pc, InstrShift'(0)});
      expected.mask = due_pass.group;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        status_q[w] <= StatusFree;
        age_q[w]    <= '0;
      end
    end else begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        if (accept && accept_warp == simt_warp_t'(w)) begin
          status_q[w] <= StatusBusy;
          age_q[w]    <= age_t'(1);
        end else if (due[w]) begin
          status_q[w] <= (due_pass.kind == RespGroup) ? StatusRunning : StatusFree;
          age_q[w]    <= '0;
        end else if (status_q[w] == StatusBusy) begin
          age_q[w] <= age_q[w] + age_t'(1);
        end
      end
    end
  end

  // Thread state is not reset, because a free warp has none
  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      if (accept && accept_warp == simt_warp_t'(w)) begin
        request_q[w] <= taken;
      end
      if (due[w]) begin
        warp_q[w] <= due_pass.next;
      end
    end
  end

  // ==========================================================================
  // Design rows and masks
  // ==========================================================================

  thread_mask_t   wr_exited;
  thread_mask_t   wr_running;
  thread_mask_t   wr_sync_wait;
  barrier_masks_t wr_conv;
  logic           push_group;
  logic           push_fault;
  logic           push_done;
  thread_mask_t   ready_final;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      wr_exited[t]    = wr_threads_i.state[t].kind == ThreadExited;
      wr_running[t]   = wr_threads_i.state[t].kind == ThreadRunning;
      wr_sync_wait[t] = wr_threads_i.state[t].kind == ThreadWaiting
                     && wr_threads_i.state[t].barrier == wait_t'(SyncBarrier);
      for (int unsigned b = 0; b < RefBarriers; b++) begin
        wr_conv[b][t] = wr_threads_i.state[t].kind == ThreadWaiting
                     && wr_threads_i.state[t].barrier == wait_t'(b);
      end
    end
    push_group  = push_i && due_any && push_resp_i.kind == RespGroup;
    push_fault  = push_i && due_any && push_resp_i.kind == RespFault;
    push_done   = push_i && due_any && push_resp_i.kind == RespDone;
    ready_final = due_pass.released.ready | due_pass.early_set;
  end

  // ==========================================================================
  // Reference agreement
  // ==========================================================================

  p_model_resp : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i == due_any && (!due_any || push_resp_i == expected));

  // A done or fault response frees the warp, so its row is never read again
  p_model_row : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !due_any || (wr_en_i && wr_warp_i == due_warp
                 && (due_pass.kind != RespGroup
                     || rows_agree(wr_threads_i, wr_barriers_i, due_pass.next))));

  // ==========================================================================
  // Groups
  // ==========================================================================

  p_group_nonempty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !push_group || push_resp_i.mask != '0);

  p_group_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !push_group || (push_resp_i.mask & ~ready_final) == '0);

  p_group_aligned : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !push_group || push_resp_i.pc[InstrShift-1:0] == '0);

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    p_group_pc : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !push_group || !push_resp_i.mask[t]
      || due_pass.released.pc[t] == push_resp_i.pc[PcBits-1:InstrShift]);
  end

  // The group is the only set of running threads
  p_group_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wr_en_i && due_any)
    || wr_running == (push_resp_i.kind == RespGroup ? push_resp_i.mask : '0));

  p_exited_stays : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wr_en_i && due_any)
    || ((push_resp_i.mask & due_pass.applied.exited) == '0
        && (due_pass.applied.exited & ~wr_exited) == '0));

  // ==========================================================================
  // Barrier releases
  // ==========================================================================

  // A thread left its barrier when the written row no longer has it there
  for (genvar t = 0; t < NumThreads; t++) begin : g_release
    for (genvar b = 0; b < RefBarriers; b++) begin : g_conv
      logic rule_met;
      logic rotated_out;

      assign rule_met    = (due_pass.applied.member[b]
                            & ~(due_pass.applied.conv[b] | due_pass.applied.exited)) == '0;
      assign rotated_out = due_pass.early && due_pass.early_barrier == barrier_t'(b);

      p_conv_release : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(wr_en_i && due_any) || !due_pass.applied.conv[b][t] || wr_conv[b][t]
        || rule_met || rotated_out);
    end

    p_sync_release : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(wr_en_i && due_any) || !due_pass.applied.sync_wait[t] || wr_sync_wait[t]
      || (due_pass.applied.sync[t]
          & ~(due_pass.applied.sync_wait | due_pass.applied.exited)) == '0);
  end

  // ==========================================================================
  // Faults
  // ==========================================================================

  logic none_ready;
  logic some_wait;

  assign none_ready = due_pass.released.ready == '0 && !due_pass.rotate;
  assign some_wait  = (conv_any(due_pass.released.conv) | due_pass.released.sync_wait) != '0;

  p_fault : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(push_i && due_any) || (push_fault == (none_ready && some_wait)));

  p_done : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(push_i && due_any) || (push_done == (due_pass.applied.exited == '1)));

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // A warp with rows: running, or busy with an event
  logic [NumWarps-1:0] has_rows;

  for (genvar w = 0; w < NumWarps; w++) begin : g_rows
    assign has_rows[w] = status_q[w] == StatusRunning
                      || (status_q[w] == StatusBusy && !request_q[w].launch);
  end

  // One slot per warp, or one slot for the warp of the sweep
  for (genvar c = 0; c < NumChecked; c++) begin : g_check
    simt_warp_t w;
    logic       ram_agree;

    assign w = Sweep ? checked_i : simt_warp_t'(c);

    // The macro models hold their own words, so a macro build compares the
    // rows only where stage 1 reads them (h_stage1)
`ifdef TTC_ASAP7_MACROS
    assign ram_agree = 1'b1;
`else
    assign ram_agree = rows_agree(thread_row_t'(u_state.u_threads.mem_q[w]),
                                  barrier_row_t'(u_state.u_barriers.mem_q[w]), warp_q[w]);
`endif

    h_status : assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_intake.warp_state_q[w] == status_q[w]
      && (status_q[w] == StatusBusy) == (age_q[w] >= age_t'(1) && age_q[w] <= age_t'(PushStage)));

    h_rows : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !has_rows[w]
      || (warp_legal(warp_q[w]) && warp_q[w].running != '0 && ram_agree));

    h_turn : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !has_rows[w]
      || (u_select.counter_q[w] == warp_q[w].counter
          && u_select.pointer_q[w] == warp_q[w].pointer
          && int'(warp_q[w].pointer) < NumThreads));
  end

  // Stage 1 holds the taken request and the rows of its warp
  ref_request_t stage1;

  assign stage1 = request_q[u_intake.pass_q.warp];

  h_stage1 : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_intake.pass_valid_q
    || (u_intake.pass_q.launch == stage1.launch && u_intake.pass_q.fall == stage1.fall
        && u_intake.pass_q.mask == stage1.mask && u_intake.pass_q.policy == stage1.policy
        && u_intake.pass_q.limit == stage1.limit
        && (stage1.launch
            || (u_intake.pass_q.op == stage1.op && u_intake.pass_q.barrier == stage1.barrier
                && u_intake.pass_q.target == stage1.target && u_intake.pass_q.sync == stage1.sync
                && u_intake.pass_q.targets == stage1.targets
                && rows_agree(rd_threads_i, rd_barriers_i,
                              warp_q[u_intake.pass_q.warp])))));

endmodule
