// ============================================================================
// ttc_simt_ref_pkg.sv
// Reference passes of the SIMT unit checkers
// ============================================================================

// Written from the datasheet's operation, release and selection rules, apart
// from the design, so that a checker never takes an expected value from the
// RTL. Thread states are kept as masks, one per state and barrier.
package ttc_simt_ref_pkg;

  import ttc_simt_pkg::*;

  // verilog_format: off
  localparam int unsigned RefWarps    = SimtCfg.NumWarps;
  localparam int unsigned RefThreads  = SimtCfg.NumThreads;
  localparam int unsigned RefBarriers = SimtCfg.NumBarriers;
  localparam int unsigned RefDueWidth = LimitBits + 1;
  // verilog_format: on

  typedef thread_mask_t [RefBarriers-1:0] barrier_masks_t;
  typedef thread_mask_t [RefThreads-1:0]  sync_masks_t;
  typedef pc_word_t     [RefThreads-1:0]  pc_words_t;
  typedef logic         [RefDueWidth-1:0] due_count_t;

  // ==========================================================================
  // Warp state
  // ==========================================================================

  // Every thread is in exactly one of exited, ready, running, one conv mask
  // or sync_wait. PCs are instruction words.
  typedef struct packed {
    thread_mask_t   exited;
    thread_mask_t   ready;
    thread_mask_t   running;
    barrier_masks_t conv;
    thread_mask_t   sync_wait;
    pc_words_t      pc;
    barrier_masks_t member;
    sync_masks_t    sync;
    limit_t         counter;
    thread_t        pointer;
  } ref_warp_t;

  // Request as taken, with the settings in force
  typedef struct packed {
    logic         launch;
    simt_op_e     op;
    barrier_t     barrier;
    pc_word_t     fall;       // launch: start PC
    pc_word_t     target;
    pc_words_t    targets;
    thread_mask_t mask;
    thread_mask_t sync;
    simt_policy_e policy;
    limit_t       limit;
  } ref_request_t;

  // One pass, with the steps that the properties name
  typedef struct packed {
    ref_warp_t                      applied;
    thread_mask_t                   old_group;
    logic         [RefBarriers-1:0] conv_release;
    thread_mask_t                   sync_release;
    ref_warp_t                      released;
    thread_mask_t                   candidates;
    logic                           rotate;
    thread_t                        leader;
    logic                           early;
    barrier_t                       early_barrier;
    thread_mask_t                   early_set;
    logic                           carry_on;
    pc_word_t                       leader_pc;
    thread_mask_t                   group;
    ref_warp_t                      next;
    simt_resp_e                     kind;
  } ref_pass_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic thread_mask_t conv_any(barrier_masks_t conv);
    thread_mask_t any;
    any = '0;
    for (int unsigned b = 0; b < RefBarriers; b++) begin
      any |= conv[b];
    end
    return any;
  endfunction

  // Thread index p + k, wrapped at the thread count
  function automatic thread_t step_from(thread_t pointer, int unsigned k);
    int unsigned index;
    index = int'(pointer) + k;
    if (index >= RefThreads) begin
      index -= RefThreads;
    end
    return thread_t'(index);
  endfunction

  // Threads from p + 1 to t in cyclic order, 0 when t = p + 1
  function automatic int unsigned distance(thread_t pointer, thread_t thread);
    int unsigned span;
    span = (int'(thread) > int'(pointer)) ? int'(thread) - int'(pointer)
                                          : int'(thread) + RefThreads - int'(pointer);
    return span - 1;
  endfunction

  // First thread of the mask in the order p + 1, ..., N - 1, 0, ..., p
  function automatic thread_t first_from(thread_mask_t mask, thread_t pointer);
    thread_t first;
    logic    found;
    first = '0;
    found = 1'b0;
    for (int unsigned k = 1; k <= RefThreads; k++) begin
      if (!found && mask[step_from(pointer, k)]) begin
        first = step_from(pointer, k);
        found = 1'b1;
      end
    end
    return first;
  endfunction

  // ==========================================================================
  // Pass
  // ==========================================================================

  function automatic ref_pass_t ref_pass(ref_warp_t state, ref_request_t request);
    ref_pass_t    pass;
    ref_warp_t    warp;
    thread_mask_t group;
    thread_mask_t taken;
    thread_mask_t arrive;
    thread_mask_t leave;
    thread_mask_t freed;
    thread_mask_t old_ready;
    logic         old_split;
    pc_word_t     old_pc;
    logic         old_found;
    pc_word_t     low_pc;
    logic         low_found;
    thread_mask_t final_ready;

    pass = '0;

    // Event
    warp = state;
    if (request.launch) begin
      group        = request.mask;
      warp         = '0;
      warp.exited  = ~request.mask;
      warp.ready   = request.mask;
      for (int unsigned t = 0; t < RefThreads; t++) begin
        warp.pc[t] = request.fall;
      end
    end else begin
      group        = state.running;
      taken        = group & request.mask;
      arrive       = '0;
      leave        = '0;
      warp.running = '0;
      for (int unsigned t = 0; t < RefThreads; t++) begin
        if (group[t]) begin
          warp.pc[t] = request.fall;
          if (taken[t] && request.op == OpBra) begin
            warp.pc[t] = request.target;
          end
          if (taken[t] && request.op == OpBrx) begin
            warp.pc[t] = request.targets[t];
          end
        end
      end
      case (request.op)
        OpBssy: begin
          warp.member[request.barrier] = taken;
        end
        OpBsync: begin
          arrive = taken & state.member[request.barrier];
          warp.conv[request.barrier] |= arrive;
        end
        OpBreak: begin
          warp.member[request.barrier] = state.member[request.barrier] & ~taken;
        end
        OpWarpsync: begin
          arrive = taken & request.sync;
          warp.sync_wait |= arrive;
          for (int unsigned t = 0; t < RefThreads; t++) begin
            if (arrive[t]) begin
              warp.sync[t] = request.sync;
            end
          end
        end
        OpExit: begin
          leave = taken;
          warp.exited |= taken;
        end
        default: begin
        end
      endcase
      warp.ready |= group & ~arrive & ~leave;
    end
    pass.applied   = warp;
    pass.old_group = group;

    // Releases, all judged on the state after the event
    freed = '0;
    for (int unsigned b = 0; b < RefBarriers; b++) begin
      pass.conv_release[b] = (pass.applied.conv[b] != '0)
        && ((pass.applied.member[b] & ~(pass.applied.conv[b] | pass.applied.exited)) == '0);
      if (pass.conv_release[b]) begin
        freed |= pass.applied.conv[b];
        warp.conv[b] = '0;
      end
    end
    for (int unsigned t = 0; t < RefThreads; t++) begin
      pass.sync_release[t] = pass.applied.sync_wait[t]
        && ((pass.applied.sync[t] & ~(pass.applied.sync_wait | pass.applied.exited)) == '0);
    end
    warp.sync_wait &= ~pass.sync_release;
    warp.ready |= freed | pass.sync_release;
    pass.released = warp;

    // Rule 1, rotation
    pass.candidates = warp.ready | conv_any(warp.conv);
    pass.rotate     = !request.launch && pass.candidates != '0
      && (request.op == OpYield
          || due_count_t'(state.counter) + due_count_t'(1) >= due_count_t'(request.limit));
    pass.leader     = first_from(pass.candidates, state.pointer);
    if (pass.rotate) begin
      for (int unsigned b = 0; b < RefBarriers; b++) begin
        if (warp.conv[b][pass.leader]) begin
          pass.early         = 1'b1;
          pass.early_barrier = barrier_t'(b);
          pass.early_set     = warp.conv[b];
        end
      end
    end
    if (pass.early) begin
      warp.ready |= pass.early_set;
      warp.conv[pass.early_barrier]   = '0;
      warp.member[pass.early_barrier] &= ~pass.early_set;
    end

    // Rule 2, continuation of the old group's ready threads at one PC
    old_ready = group & pass.released.ready;
    old_pc    = '0;
    old_found = 1'b0;
    old_split = 1'b0;
    for (int unsigned t = 0; t < RefThreads; t++) begin
      if (old_ready[t]) begin
        if (old_found && warp.pc[t] != old_pc) begin
          old_split = 1'b1;
        end
        if (!old_found) begin
          old_pc    = warp.pc[t];
          old_found = 1'b1;
        end
      end
    end
    pass.carry_on = old_found && !old_split;

    // Rule 3, lowest PC or next ready thread after the pointer
    low_pc    = '0;
    low_found = 1'b0;
    for (int unsigned t = 0; t < RefThreads; t++) begin
      if (warp.ready[t] && (!low_found || warp.pc[t] < low_pc)) begin
        low_pc    = warp.pc[t];
        low_found = 1'b1;
      end
    end

    if (pass.rotate) begin
      pass.leader_pc = warp.pc[pass.leader];
    end else if (pass.carry_on) begin
      pass.leader_pc = old_pc;
    end else if (request.policy == PolicyRoundRobin) begin
      pass.leader_pc = warp.pc[first_from(warp.ready, state.pointer)];
    end else begin
      pass.leader_pc = low_pc;
    end

    // Group and outcome
    final_ready = warp.ready;
    for (int unsigned t = 0; t < RefThreads; t++) begin
      pass.group[t] = final_ready[t] && warp.pc[t] == pass.leader_pc;
    end
    warp.running = pass.group;
    warp.ready   = final_ready & ~pass.group;

    if (request.launch) begin
      warp.counter = '0;
      warp.pointer = thread_t'(RefThreads - 1);
    end else if (pass.rotate) begin
      warp.counter = '0;
      warp.pointer = pass.leader;
    end else begin
      warp.counter = state.counter + limit_t'(1);
      warp.pointer = state.pointer;
    end
    pass.next = warp;

    if (pass.group != '0) begin
      pass.kind = RespGroup;
    end else if (warp.exited == '1) begin
      pass.kind = RespDone;
    end else begin
      pass.kind = RespFault;
    end
    return pass;
  endfunction

  // ==========================================================================
  // Design rows against the reference
  // ==========================================================================

  // Every state and wait index, the PC of every thread that has not exited,
  // every member mask and the sync mask of every thread waiting at the sync
  // barrier. Other fields are free in the design.
  function automatic logic rows_agree(thread_row_t threads, barrier_row_t barriers,
                                      ref_warp_t warp);
    logic agree;
    agree = 1'b1;
    for (int unsigned t = 0; t < RefThreads; t++) begin
      thread_kind_e kind;
      wait_t        index;
      kind  = threads.state[t].kind;
      index = threads.state[t].barrier;
      if ((kind == ThreadExited) != warp.exited[t]
          || (kind == ThreadReady) != warp.ready[t]
          || (kind == ThreadRunning) != warp.running[t]
          || (kind == ThreadWaiting && index == wait_t'(SyncBarrier)) != warp.sync_wait[t]) begin
        agree = 1'b0;
      end
      for (int unsigned b = 0; b < RefBarriers; b++) begin
        if ((kind == ThreadWaiting && index == wait_t'(b)) != warp.conv[b][t]) begin
          agree = 1'b0;
        end
      end
      if (!warp.exited[t] && threads.pc[t] != warp.pc[t]) begin
        agree = 1'b0;
      end
      if (warp.sync_wait[t] && barriers.sync[t] != warp.sync[t]) begin
        agree = 1'b0;
      end
    end
    if (barriers.member != warp.member) begin
      agree = 1'b0;
    end
    return agree;
  endfunction

  // Exactly one state per thread
  function automatic logic warp_legal(ref_warp_t warp);
    thread_mask_t [RefBarriers+3:0] states;
    thread_mask_t                   seen;
    logic                           legal;
    states[0] = warp.exited;
    states[1] = warp.ready;
    states[2] = warp.running;
    states[3] = warp.sync_wait;
    for (int unsigned b = 0; b < RefBarriers; b++) begin
      states[b+4] = warp.conv[b];
    end
    seen  = '0;
    legal = 1'b1;
    for (int unsigned k = 0; k < RefBarriers + 4; k++) begin
      legal &= (seen & states[k]) == '0;
      seen |= states[k];
    end
    return legal && seen == '1;
  endfunction

endpackage
