// ============================================================================
// ttc_simt_update.sv
// SIMT event update and barrier releases
// ============================================================================

module ttc_simt_update
  import ttc_simt_pkg::*;
#(
  parameter ttc_simt_cfg_t Cfg = ttc_simt_pkg::SimtCfg
) (
  input logic clk_i,
  // The reset also disables the assertions, which read it as a sync net
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Pass and its rows
  input logic         pass_valid_i,
  input simt_pass_t   pass_i,
  input thread_row_t  threads_i,
  input barrier_row_t barriers_i,

  // Pass after the releases
  output logic           rel_valid_o,
  output simt_released_t rel_o,
  output release_count_t releases_o
);

  // verilog_format: off
  localparam int unsigned NumThreads  = Cfg.NumThreads;
  localparam int unsigned NumBarriers = Cfg.NumBarriers;

  localparam wait_t SyncWait = wait_t'(SyncBarrier);

  typedef thread_state_t [NumThreads-1:0] state_row_t;
  // verilog_format: on

  // Pass after the event, before the releases
  typedef struct packed {
    logic         launch;
    simt_warp_t   warp;
    simt_op_e     op;
    simt_policy_e policy;
    limit_t       limit;
    thread_row_t  threads;
    barrier_row_t barriers;
    thread_mask_t group;
  } applied_t;

  // ==========================================================================
  // S1: event
  // ==========================================================================

  thread_mask_t running;
  thread_mask_t taken;
  thread_mask_t member_hit;
  thread_mask_t exiting;
  thread_mask_t arriving;
  wait_t        arrive_wait;
  applied_t     applied;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      running[t] = threads_i.state[t].kind == ThreadRunning;
    end
    taken      = running & pass_i.mask;
    member_hit = barriers_i.member[pass_i.barrier];

    // Threads that leave the group
    exiting     = '0;
    arriving    = '0;
    arrive_wait = wait_t'(pass_i.barrier);
    unique case (pass_i.op)
      OpBsync: begin
        arriving = taken & member_hit;
      end
      OpWarpsync: begin
        arriving    = taken & pass_i.sync;
        arrive_wait = SyncWait;
      end
      OpExit: begin
        exiting = taken;
      end
      default: begin
      end
    endcase

    applied.launch   = pass_i.launch;
    applied.warp     = pass_i.warp;
    applied.op       = pass_i.op;
    applied.policy   = pass_i.policy;
    applied.limit    = pass_i.limit;
    applied.threads  = threads_i;
    applied.barriers = barriers_i;
    applied.group    = running;

    if (pass_i.launch) begin
      // A launch never reads its rows, so nothing here depends on them
      for (int unsigned t = 0; t < NumThreads; t++) begin
        applied.threads.pc[t]            = pass_i.fall;
        applied.threads.state[t].kind    = pass_i.mask[t] ? ThreadReady : ThreadExited;
        applied.threads.state[t].barrier = '0;
      end
      applied.barriers = '0;
      applied.group    = pass_i.mask;
    end else begin
      // Group threads
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (running[t]) begin
          applied.threads.pc[t] = pass_i.fall;
          if (taken[t] && pass_i.op == OpBra) begin
            applied.threads.pc[t] = pass_i.target;
          end
          if (taken[t] && pass_i.op == OpBrx) begin
            applied.threads.pc[t] = pass_i.targets[t];
          end

          applied.threads.state[t].kind    = ThreadReady;
          applied.threads.state[t].barrier = '0;
          if (exiting[t]) begin
            applied.threads.state[t].kind = ThreadExited;
          end
          if (arriving[t]) begin
            applied.threads.state[t].kind    = ThreadWaiting;
            applied.threads.state[t].barrier = arrive_wait;
          end
        end
      end

      // Member masks
      for (int unsigned b = 0; b < NumBarriers; b++) begin
        if (pass_i.barrier == barrier_t'(b)) begin
          if (pass_i.op == OpBssy) begin
            applied.barriers.member[b] = taken;
          end
          if (pass_i.op == OpBreak) begin
            applied.barriers.member[b] = barriers_i.member[b] & ~taken;
          end
        end
      end

      // Sync masks
      if (pass_i.op == OpWarpsync) begin
        for (int unsigned t = 0; t < NumThreads; t++) begin
          if (arriving[t]) begin
            applied.barriers.sync[t] = pass_i.sync;
          end
        end
      end
    end
  end

  logic     applied_valid_q;
  applied_t applied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      applied_valid_q <= 1'b0;
    end else begin
      applied_valid_q <= pass_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_valid_i) begin
      applied_q <= applied;
    end
  end

  // ==========================================================================
  // S2: releases
  // ==========================================================================

  thread_mask_t                   exited;
  thread_mask_t                   ready;
  thread_mask_t                   sync_wait;
  thread_mask_t                   conv_wait;
  thread_mask_t [NumBarriers-1:0] waiting_at;
  logic         [NumBarriers-1:0] conv_release;
  thread_mask_t                   sync_release;
  thread_mask_t                   released;
  simt_released_t                 released_pass;
  release_count_t                 release_count;

  // State decode
  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      thread_state_t state;
      logic          waits;

      state        = applied_q.threads.state[t];
      waits        = state.kind == ThreadWaiting;
      exited[t]    = state.kind == ThreadExited;
      ready[t]     = state.kind == ThreadReady;
      sync_wait[t] = waits && state.barrier == SyncWait;
      for (int unsigned b = 0; b < NumBarriers; b++) begin
        waiting_at[b][t] = waits && state.barrier == wait_t'(b);
      end
    end
  end

  // Release rules, all on the state after the event
  always_comb begin
    released  = '0;
    conv_wait = '0;
    for (int unsigned b = 0; b < NumBarriers; b++) begin
      thread_mask_t missing;

      missing         = applied_q.barriers.member[b] & ~(waiting_at[b] | exited);
      conv_release[b] = (waiting_at[b] != '0) && (missing == '0);
      conv_wait       = conv_wait | waiting_at[b];
      if (conv_release[b]) begin
        released = released | waiting_at[b];
      end
    end

    for (int unsigned t = 0; t < NumThreads; t++) begin
      thread_mask_t missing;

      missing         = applied_q.barriers.sync[t] & ~(sync_wait | exited);
      sync_release[t] = sync_wait[t] && (missing == '0);
    end
    released = released | sync_release;

    release_count = release_count_t'($countones(conv_release))
                  + release_count_t'(sync_release != '0);
  end

  // Released pass
  always_comb begin
    released_pass.launch   = applied_q.launch;
    released_pass.warp     = applied_q.warp;
    released_pass.op       = applied_q.op;
    released_pass.policy   = applied_q.policy;
    released_pass.limit    = applied_q.limit;
    released_pass.threads  = applied_q.threads;
    released_pass.barriers = applied_q.barriers;

    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (released[t]) begin
        released_pass.threads.state[t].kind    = ThreadReady;
        released_pass.threads.state[t].barrier = '0;
      end
    end

    // Threads that began to wait and were released in this pass count as old group
    released_pass.ready     = ready | released;
    released_pass.conv_wait = conv_wait & ~released;
    released_pass.waiting   = (conv_wait | sync_wait) & ~released;
    released_pass.old_group = applied_q.group & (ready | released);
  end

  logic           rel_valid_q;
  simt_released_t rel_q;
  release_count_t releases_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q <= 1'b0;
    end else begin
      rel_valid_q <= applied_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (applied_valid_q) begin
      rel_q      <= released_pass;
      releases_q <= release_count;
    end
  end

  assign rel_valid_o = rel_valid_q;
  assign rel_o       = rel_q;
  assign releases_o  = rel_valid_q ? releases_q : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == SimtCfg)
    else $fatal(1, "ttc_simt_update: Cfg must be the package configuration");
  end

  function automatic thread_mask_t kind_mask(state_row_t states, thread_kind_e kind);
    thread_mask_t mask;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      mask[t] = states[t].kind == kind;
    end
    return mask;
  endfunction

  function automatic logic waits_legal(state_row_t states);
    logic legal;
    legal = 1'b1;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (states[t].kind == ThreadWaiting && states[t].barrier > SyncWait) begin
        legal = 1'b0;
      end
    end
    return legal;
  endfunction

  function automatic thread_mask_t conv_mask(state_row_t states);
    thread_mask_t mask;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      mask[t] = states[t].kind == ThreadWaiting && states[t].barrier < SyncWait;
    end
    return mask;
  endfunction

  thread_mask_t rel_exited;
  thread_mask_t rel_running;

  assign rel_exited  = kind_mask(rel_q.threads.state, ThreadExited);
  assign rel_running = kind_mask(rel_q.threads.state, ThreadRunning);

  // A written row comes back for every event, so its states are legal
  a_row_in_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_valid_i && !pass_i.launch |-> waits_legal(threads_i.state));

  a_event_has_group : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_valid_i && !pass_i.launch |-> running != '0);

  // Exited, ready, running and waiting partition the threads
  a_rel_partition : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid_o |-> (rel_exited | rel_o.ready | rel_running | rel_o.waiting) == '1
                 && (rel_o.ready & rel_o.waiting) == '0
                 && ((rel_o.ready | rel_o.waiting) & (rel_exited | rel_running)) == '0);

  a_rel_masks_match : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid_o |-> rel_o.ready == kind_mask(rel_o.threads.state, ThreadReady)
                 && rel_o.waiting == kind_mask(rel_o.threads.state, ThreadWaiting)
                 && rel_o.conv_wait == conv_mask(rel_o.threads.state));

  a_rel_none_running : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid_o |-> rel_running == '0);

  a_rel_wait_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid_o |-> waits_legal(rel_o.threads.state));

  a_rel_old_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid_o |-> (rel_o.old_group & ~rel_o.ready) == '0);

  a_launch_clean : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid_o && rel_o.launch |-> rel_o.barriers == '0 && rel_o.waiting == '0
                                 && rel_o.ready == rel_o.old_group);

  a_releases_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !rel_valid_o |-> releases_o == '0);

  a_known_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(rel_valid_o));
`endif
  // verilog_format: on

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Simulation and the proofs both read these, so each is one clocked
  // expression.
  // verilog_format: off
`ifndef SYNTHESIS
`define TTC_INVARIANTS
`endif
`ifdef FORMAL
`define TTC_INVARIANTS
`endif
`ifdef TTC_INVARIANTS
  thread_mask_t applied_running;
  logic         applied_legal;

  always_comb begin
    applied_running = '0;
    applied_legal   = 1'b1;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      applied_running[t] = applied_q.threads.state[t].kind == ThreadRunning;
      if (applied_q.threads.state[t].kind == ThreadWaiting
          && applied_q.threads.state[t].barrier > SyncWait) begin
        applied_legal = 1'b0;
      end
    end
  end

  // No thread runs once its event has been applied
  a_applied_none_running : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !applied_valid_q || applied_running == '0);

  a_applied_wait_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !applied_valid_q || applied_legal);

  // A warp has at most one pass in the unit
  a_s1_s2_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pass_valid_i && applied_valid_q) || pass_i.warp != applied_q.warp);

  a_s2_s3_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(applied_valid_q && rel_valid_q) || applied_q.warp != rel_q.warp);

  a_s1_s3_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pass_valid_i && rel_valid_q) || pass_i.warp != rel_q.warp);
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
