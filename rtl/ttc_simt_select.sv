// ============================================================================
// ttc_simt_select.sv
// SIMT group select, row write and response
// ============================================================================

module ttc_simt_select
  import ttc_simt_pkg::*;
#(
  parameter ttc_simt_cfg_t Cfg    = ttc_simt_pkg::SimtCfg,
  parameter type           resp_t = ttc_simt_pkg::simt_resp_t
) (
  input logic clk_i,
  // The reset also disables the assertions, which read it as a sync net
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Pass after the releases
  input logic           rel_valid_i,
  input simt_released_t rel_i,

  // Row write
  output logic         wr_en_o,
  output simt_warp_t   wr_warp_o,
  output thread_row_t  wr_threads_o,
  output barrier_row_t wr_barriers_o,

  // Response and warp retire
  output logic       push_o,
  output resp_t      push_resp_o,
  output logic       retire_valid_o,
  output simt_warp_t retire_warp_o,
  output logic       retire_free_o,

  // Statistics and fault
  output logic       stat_divergent_o,
  output logic       stat_rotation_o,
  output logic       stat_early_o,
  output logic       stat_group_o,
  output active_t    stat_active_o,
  output logic       fault_o,
  output simt_warp_t fault_warp_o
);

  // verilog_format: off
  localparam int unsigned NumWarps    = Cfg.NumWarps;
  localparam int unsigned NumThreads  = Cfg.NumThreads;
  localparam int unsigned NumBarriers = Cfg.NumBarriers;
  localparam int unsigned TreeGroup   = (NumThreads < GroupSize) ? NumThreads : GroupSize;
  localparam int unsigned DueWidth    = LimitBits + 1;

  typedef logic [DueWidth-1:0]              due_t;
  typedef pc_word_t      [NumThreads-1:0]   pc_row_t;
  typedef thread_state_t [NumThreads-1:0]   state_row_t;

  localparam thread_t LastThread = thread_t'(NumThreads - 1);
  // verilog_format: on

  // Pass in S4
  typedef struct packed {
    simt_warp_t   warp;
    simt_policy_e policy;
    thread_row_t  threads;
    barrier_row_t barriers;
    thread_mask_t ready;
    thread_mask_t conv_wait;
    thread_mask_t waiting;
    logic         rotate;
    logic         early;
    wait_t        early_wait;
    pc_word_t     rotate_pc;
    logic         carry_on;
    pc_word_t     carry_pc;
    pc_word_t     turn_pc;
    logic         divergent;
    limit_t       counter;
    thread_t      pointer;
  } stage4_t;

  // Pass in S5
  typedef struct packed {
    simt_warp_t   warp;
    thread_row_t  threads;
    barrier_row_t barriers;
    thread_mask_t ready;
    thread_mask_t waiting;
    thread_mask_t early_set;
    barrier_t     early_barrier;
    pc_word_t     leader_pc;
    logic         rotate;
    logic         early;
    logic         divergent;
    limit_t       counter;
    thread_t      pointer;
  } stage5_t;

  // Lowest set bit, each bit from its own OR of the bits below it
  function automatic thread_mask_t lowest(thread_mask_t mask);
    thread_mask_t first;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      thread_mask_t below;
      below = '0;
      for (int unsigned u = 0; u < t; u++) begin
        below[u] = 1'b1;
      end
      first[t] = mask[t] && ((mask & below) == '0);
    end
    return first;
  endfunction

  // First set bit in the cyclic order pointer + 1, ..., N - 1, 0, ..., pointer
  function automatic thread_mask_t first_after(thread_mask_t mask, thread_t pointer);
    thread_mask_t above;
    thread_mask_t upper;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      above[t] = thread_t'(t) > pointer;
    end
    upper = mask & above;
    return lowest((upper != '0) ? upper : mask);
  endfunction

  function automatic thread_t thread_index(thread_mask_t onehot);
    thread_t index;
    index = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      index |= onehot[t] ? thread_t'(t) : '0;
    end
    return index;
  endfunction

  function automatic pc_word_t pc_of(thread_mask_t onehot, pc_row_t pcs);
    pc_word_t pc;
    pc = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      pc |= {PcWordWidth{onehot[t]}} & pcs[t];
    end
    return pc;
  endfunction

  function automatic wait_t wait_of(thread_mask_t onehot, state_row_t states);
    wait_t index;
    index = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      index |= {WaitWidth{onehot[t]}} & states[t].barrier;
    end
    return index;
  endfunction

  // ==========================================================================
  // Fairness counters and rotation pointers
  // ==========================================================================

  logic    stage5_valid_q;
  stage5_t stage5_q;

  limit_t  [NumWarps-1:0] counter_q;
  thread_t [NumWarps-1:0] pointer_q;

  // One pass per warp is in flight, so the S5 write never meets an S3 read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
      pointer_q <= {NumWarps{LastThread}};
    end else if (stage5_valid_q) begin
      counter_q[stage5_q.warp] <= stage5_q.counter;
      pointer_q[stage5_q.warp] <= stage5_q.pointer;
    end
  end

  // ==========================================================================
  // S3: rotation, continuation, round robin, first tree level
  // ==========================================================================

  limit_t       counter;
  thread_t      pointer;
  logic         due;
  thread_mask_t candidates;
  thread_mask_t rotate_pick;
  thread_mask_t turn_pick;
  logic         rotate;
  pc_word_t     old_and;
  pc_word_t     old_or;
  logic         one_pc;
  stage4_t      stage4;

  assign counter = counter_q[rel_i.warp];
  assign pointer = pointer_q[rel_i.warp];

  always_comb begin
    // Rule 1
    due = !rel_i.launch
       && (rel_i.op == OpYield || (due_t'(counter) + due_t'(1) >= due_t'(rel_i.limit)));
    candidates  = rel_i.ready | rel_i.conv_wait;
    rotate      = due && (candidates != '0);
    rotate_pick = first_after(candidates, pointer);

    // Rule 2: the old group has one PC when the AND and OR of its PCs agree
    old_and = '1;
    old_or  = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (rel_i.old_group[t]) begin
        old_and &= rel_i.threads.pc[t];
        old_or |= rel_i.threads.pc[t];
      end
    end
    one_pc = old_and == old_or;

    // Rule 3, round robin
    turn_pick = first_after(rel_i.ready, pointer);

    stage4.warp       = rel_i.warp;
    stage4.policy     = rel_i.policy;
    stage4.threads    = rel_i.threads;
    stage4.barriers   = rel_i.barriers;
    stage4.ready      = rel_i.ready;
    stage4.conv_wait  = rel_i.conv_wait;
    stage4.waiting    = rel_i.waiting;
    stage4.rotate     = rotate;
    stage4.early      = rotate && ((rotate_pick & rel_i.conv_wait) != '0);
    stage4.early_wait = wait_of(rotate_pick, rel_i.threads.state);
    stage4.rotate_pc  = pc_of(rotate_pick, rel_i.threads.pc);
    stage4.carry_on   = (rel_i.old_group != '0) && one_pc;
    stage4.carry_pc   = old_or;
    stage4.turn_pc    = pc_of(turn_pick, rel_i.threads.pc);
    stage4.divergent  = !rel_i.launch && (rel_i.op == OpBra || rel_i.op == OpBrx)
                     && (rel_i.old_group != '0) && !one_pc;

    // Counter and pointer for S5
    if (rel_i.launch) begin
      stage4.counter = '0;
      stage4.pointer = LastThread;
    end else if (rotate) begin
      stage4.counter = '0;
      stage4.pointer = thread_index(rotate_pick);
    end else begin
      stage4.counter = counter + limit_t'(1);
      stage4.pointer = pointer;
    end
  end

  logic     min_found;
  pc_word_t min_pc;

  ttc_simt_min_tree #(
    .NumValues (NumThreads),
    .GroupSize (TreeGroup),
    .Width     (PcWordWidth)
  ) u_min_tree (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .load_i  (rel_valid_i),
    .cand_i  (rel_i.ready),
    .value_i (rel_i.threads.pc),
    .found_o (min_found),
    .min_o   (min_pc)
  );

  logic    stage4_valid_q;
  stage4_t stage4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage4_valid_q <= 1'b0;
    end else begin
      stage4_valid_q <= rel_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rel_valid_i) begin
      stage4_q <= stage4;
    end
  end

  // ==========================================================================
  // S4: second tree level, leader PC, early release set
  // ==========================================================================

  stage5_t stage5;

  always_comb begin
    stage5.warp          = stage4_q.warp;
    stage5.threads       = stage4_q.threads;
    stage5.barriers      = stage4_q.barriers;
    stage5.ready         = stage4_q.ready;
    stage5.waiting       = stage4_q.waiting;
    stage5.early_barrier = barrier_t'(stage4_q.early_wait);
    stage5.rotate        = stage4_q.rotate;
    stage5.early         = stage4_q.early;
    stage5.divergent     = stage4_q.divergent;
    stage5.counter       = stage4_q.counter;
    stage5.pointer       = stage4_q.pointer;

    // Leader PC by the first rule that applies
    if (stage4_q.rotate) begin
      stage5.leader_pc = stage4_q.rotate_pc;
    end else if (stage4_q.carry_on) begin
      stage5.leader_pc = stage4_q.carry_pc;
    end else if (stage4_q.policy == PolicyRoundRobin) begin
      stage5.leader_pc = stage4_q.turn_pc;
    end else begin
      stage5.leader_pc = min_pc;
    end

    // Every thread waiting at the leader's barrier
    for (int unsigned t = 0; t < NumThreads; t++) begin
      stage5.early_set[t] = stage4_q.early && stage4_q.conv_wait[t]
                         && stage4_q.threads.state[t].barrier == stage4_q.early_wait;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage5_valid_q <= 1'b0;
    end else begin
      stage5_valid_q <= stage4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage4_valid_q) begin
      stage5_q <= stage5;
    end
  end

  // ==========================================================================
  // S5: group, rows and response
  // ==========================================================================

  thread_mask_t group;
  logic         has_group;
  logic         all_exited;
  thread_row_t  threads_next;
  barrier_row_t barriers_next;
  resp_t        resp;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      group[t] = (stage5_q.ready[t] || stage5_q.early_set[t])
              && stage5_q.threads.pc[t] == stage5_q.leader_pc;
    end
    has_group  = group != '0;
    all_exited = (stage5_q.ready | stage5_q.waiting) == '0;

    // Thread states
    threads_next = stage5_q.threads;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (group[t]) begin
        threads_next.state[t].kind    = ThreadRunning;
        threads_next.state[t].barrier = '0;
      end else if (stage5_q.early_set[t]) begin
        threads_next.state[t].kind    = ThreadReady;
        threads_next.state[t].barrier = '0;
      end
    end

    // Early release takes the threads off the barrier
    barriers_next = stage5_q.barriers;
    for (int unsigned b = 0; b < NumBarriers; b++) begin
      if (stage5_q.early && stage5_q.early_barrier == barrier_t'(b)) begin
        barriers_next.member[b] = stage5_q.barriers.member[b] & ~stage5_q.early_set;
      end
    end

    // Response
    resp      = '0;
    resp.warp = stage5_q.warp;
    if (has_group) begin
      resp.kind = RespGroup;
      resp.pc   = pc_t'({stage5_q.leader_pc, InstrShift'(0)});
      resp.mask = group;
    end else if (all_exited) begin
      resp.kind = RespDone;
    end else begin
      resp.kind = RespFault;
    end
  end

  assign wr_en_o       = stage5_valid_q;
  assign wr_warp_o     = stage5_q.warp;
  assign wr_threads_o  = threads_next;
  assign wr_barriers_o = barriers_next;

  assign push_o         = stage5_valid_q;
  assign push_resp_o    = resp;
  assign retire_valid_o = stage5_valid_q;
  assign retire_warp_o  = stage5_q.warp;
  assign retire_free_o  = !has_group;

  // Statistics
  assign stat_divergent_o = stage5_valid_q && stage5_q.divergent;
  assign stat_rotation_o  = stage5_valid_q && stage5_q.rotate;
  assign stat_early_o     = stage5_valid_q && stage5_q.early;
  assign stat_group_o     = stage5_valid_q && has_group;
  assign stat_active_o    = stage5_valid_q ? active_t'($countones(group)) : '0;
  assign fault_o          = stage5_valid_q && !has_group && !all_exited;
  assign fault_warp_o     = stage5_q.warp;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == SimtCfg)
    else $fatal(1, "ttc_simt_select: Cfg must be the package configuration");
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
      if (states[t].kind == ThreadWaiting && states[t].barrier > wait_t'(SyncBarrier)) begin
        legal = 1'b0;
      end
    end
    return legal;
  endfunction

  function automatic logic one_pc_of(thread_mask_t mask, pc_row_t pcs, pc_t pc);
    logic same;
    same = 1'b1;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (mask[t] && pc_t'({pcs[t], InstrShift'(0)}) != pc) begin
        same = 1'b0;
      end
    end
    return same;
  endfunction

  thread_mask_t in_exited;
  thread_mask_t in_ready;
  thread_mask_t in_waiting;
  thread_mask_t out_exited;
  thread_mask_t out_ready;
  thread_mask_t out_running;
  thread_mask_t out_waiting;

  assign in_exited   = kind_mask(stage5_q.threads.state, ThreadExited);
  assign in_ready    = kind_mask(stage5_q.threads.state, ThreadReady);
  assign in_waiting  = kind_mask(stage5_q.threads.state, ThreadWaiting);
  assign out_exited  = kind_mask(wr_threads_o.state, ThreadExited);
  assign out_ready   = kind_mask(wr_threads_o.state, ThreadReady);
  assign out_running = kind_mask(wr_threads_o.state, ThreadRunning);
  assign out_waiting = kind_mask(wr_threads_o.state, ThreadWaiting);

  // Rotation leader
  a_rotate_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid_i && rotate |-> $onehot(rotate_pick) && (rotate_pick & ~candidates) == '0);

  a_turn_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid_i |-> $onehot0(turn_pick) && ((turn_pick != '0) == (rel_i.ready != '0))
                 && (turn_pick & ~rel_i.ready) == '0);

  // Exactly one state per thread in the written row, matching the pass masks
  a_state_partition : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_en_o |-> out_running == group
             && out_ready == ((stage5_q.ready | stage5_q.early_set) & ~group)
             && out_waiting == (stage5_q.waiting & ~stage5_q.early_set)
             && out_exited == ~(stage5_q.ready | stage5_q.waiting));

  a_wait_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_en_o |-> waits_legal(wr_threads_o.state));

  a_group_response : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_o && push_resp_o.kind == RespGroup
      |-> push_resp_o.mask != '0 && (push_resp_o.mask & ~(in_ready | stage5_q.early_set)) == '0);

  a_group_one_pc : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_o && push_resp_o.kind == RespGroup
      |-> one_pc_of(push_resp_o.mask, stage5_q.threads.pc, push_resp_o.pc));

  a_exited_stays : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_en_o |-> (out_running & in_exited) == '0 && (out_exited & ~in_exited) == '0);

  a_fault_rule : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_o && push_resp_o.kind == RespFault |-> in_ready == '0 && in_waiting != '0
                                              && push_resp_o.pc == '0 && push_resp_o.mask == '0);

  a_done_rule : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_o && push_resp_o.kind == RespDone |-> in_exited == '1
                                             && push_resp_o.pc == '0 && push_resp_o.mask == '0);

  a_retire_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_o |-> retire_valid_o && retire_free_o == (push_resp_o.kind != RespGroup));

  a_min_found : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage4_valid_q |-> min_found == (stage4_q.ready != '0));

  // The counter of a running warp stays below the largest limit, so adding one never wraps
  a_counter_no_wrap : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !rel_valid_i || rel_i.launch || counter != '1);

  a_known_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({push_o, wr_en_o, retire_valid_o}));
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
  // A warp has at most one pass in the unit
  a_s3_s4_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rel_valid_i && stage4_valid_q) || rel_i.warp != stage4_q.warp);

  a_s4_s5_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(stage4_valid_q && stage5_valid_q) || stage4_q.warp != stage5_q.warp);

  a_s3_s5_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rel_valid_i && stage5_valid_q) || rel_i.warp != stage5_q.warp);

  a_s4_early_barrier : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(stage4_valid_q && stage4_q.early) || stage4_q.early_wait < wait_t'(NumBarriers));

  a_s5_masks_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !stage5_valid_q || ((stage5_q.ready & stage5_q.waiting) == '0
                        && (stage5_q.early_set & ~stage5_q.waiting) == '0));

  a_s5_early_set : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !stage5_valid_q || (stage5_q.early == (stage5_q.early_set != '0)));
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

  // Pointers are thread numbers, which their width already bounds at a power-of-two N
  if (NumThreads != (2 ** ThreadWidth)) begin : g_pointer_range
    // verilog_format: off
`ifndef SYNTHESIS
    for (genvar w = 0; w < NumWarps; w++) begin : g_warp
      a_pointer_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
        pointer_q[w] < thread_t'(NumThreads));
    end
`endif
    // verilog_format: on
  end

endmodule
