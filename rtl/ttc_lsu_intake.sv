// ============================================================================
// ttc_lsu_intake.sv
// Request intake, address checks and fence counts
// ============================================================================

module ttc_lsu_intake
  import ttc_lsu_pkg::*;
#(
  parameter ttc_lsu_cfg_t Cfg   = ttc_lsu_pkg::LsuCfg,
  parameter type          req_t = ttc_lsu_pkg::lsu_req_t
) (
  input  logic                       clk_i,
  // The assertions sample the reset for disable iff
  /* verilator lint_off SYNCASYNCNET */
  input  logic                       rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Requests
  input  logic                       req_valid_i,
  output logic                       req_ready_o,
  input  req_t                       req_i,

  // Shared pass queue
  output logic                       shared_valid_o,
  input  logic                       shared_ready_i,
  output lsu_shared_op_t             shared_o,

  // Global instruction queue
  output logic                       global_valid_o,
  input  logic                       global_ready_i,
  output lsu_global_op_t             global_o,

  // Fence completion
  output logic                       fence_valid_o,
  input  logic                       fence_ready_i,
  output lsu_warp_t                  fence_warp_o,

  // Count events
  input  lsu_count_ev_t              shared_done_i,
  input  lsu_count_ev_t              wb_done_i,
  input  lsu_count_ev_t              store_fin_i,
  input  lsu_count_ev_t              write_alloc_i,
  input  lsu_count_ev_t              write_done_i,

  // Status
  output logic                       idle_o,
  output lsu_stat_t                  stat_o,
  output logic      [NumErrors-1:0]  err_set_o,
  output lsu_warp_t [NumErrors-1:0]  err_warp_o
);

  // verilog_format: off
  localparam int unsigned NumWarps  = Cfg.NumWarps;
  localparam int unsigned NumEpochs = 2;
  localparam int unsigned UpWidth   = 2;
  localparam int unsigned DownWidth = 3;
  localparam int unsigned SumWidth  = EpochCountBits + 1;
  // verilog_format: on

  typedef logic [NumWarps-1:0] warp_mask_t;
  typedef logic [UpWidth-1:0] up_t;
  typedef logic [DownWidth-1:0] down_t;
  typedef logic [SumWidth-1:0] sum_t;

  localparam sum_t CountMax = sum_t'((1 << EpochCountBits) - 1);
  localparam lsu_warp_t LastWarp = lsu_warp_t'(NumWarps - 1);

  // ==========================================================================
  // Intake stage
  // ==========================================================================

  logic stage_valid_q;
  req_t stage_q;
  logic stage_moves;
  logic take;

  assign req_ready_o = !stage_valid_q || stage_moves;
  assign take        = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (req_ready_o) begin
      stage_valid_q <= req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      stage_q <= req_i;
    end
  end

  // ==========================================================================
  // Decode
  // ==========================================================================

  lsu_warp_t  warp;
  lsu_op_e    op;
  lsu_space_e space;
  lsu_size_e  size;
  lane_mask_t mask;
  logic       access_op;
  logic       illegal;
  logic       stage_access;
  logic       stage_fence;
  logic       stage_illegal;

  assign warp  = stage_q.warp;
  assign op    = stage_q.op;
  assign space = stage_q.space;
  assign size  = stage_q.size;
  assign mask  = stage_q.mask;

  assign access_op = (op == OpLoad) || (op == OpStore);
  assign illegal   = (op == OpIllegal) || (access_op && (size == SizeIllegal));

  assign stage_access  = stage_valid_q && access_op && !illegal;
  assign stage_fence   = stage_valid_q && (op == OpFence);
  assign stage_illegal = stage_valid_q && illegal;

  // ==========================================================================
  // Lane addresses and checks
  // ==========================================================================

  lsu_addr_t [LaneCount-1:0] lane_addr;
  lane_mask_t                misaligned;
  lane_mask_t                beyond;
  lane_mask_t                fail;
  lane_mask_t                live;

  // The range check does not wait for the upper carry chain. The upper part
  // of base + offset is zero when the upper base equals minus the upper
  // offset without a carry from below, or its complement with one, so the
  // check is one negation shared by every lane and a compare per lane.
  localparam int unsigned HighWidth = AddrBits - SharedAddrWidth;

  typedef logic [HighWidth-1:0] high_t;
  typedef logic [SharedAddrWidth:0] low_sum_t;

  high_t offset_high;
  high_t offset_high_negated;

  assign offset_high         = stage_q.offset[AddrBits-1:SharedAddrWidth];
  assign offset_high_negated = high_t'(0) - offset_high;

  always_comb begin
    for (int unsigned l = 0; l < LaneCount; l++) begin
      high_t    base_high;
      low_sum_t low_sum;

      lane_addr[l] = stage_q.base[l] + stage_q.offset;
      unique case (size)
        Size16:  misaligned[l] = lane_addr[l][0];
        Size32:  misaligned[l] = |lane_addr[l][1:0];
        default: misaligned[l] = 1'b0;
      endcase

      base_high = stage_q.base[l][AddrBits-1:SharedAddrWidth];
      low_sum   = {1'b0, stage_q.base[l][SharedAddrWidth-1:0]}
                + {1'b0, stage_q.offset[SharedAddrWidth-1:0]};
      beyond[l] = low_sum[SharedAddrWidth] ? (base_high != ~offset_high)
                                           : (base_high != offset_high_negated);
    end
  end

  // Global addresses have no range check
  assign fail = mask & (misaligned | ((space == SpaceShared) ? beyond : '0));
  assign live = mask & ~fail;

  // ==========================================================================
  // Routing
  // ==========================================================================

  logic stage_epoch;
  logic fence_blocked;
  logic shared_leaves;
  logic global_leaves;
  logic access_leaves;
  logic fence_leaves;

  logic [NumWarps-1:0] current_q;
  logic [NumWarps-1:0] pending_q;

  assign stage_epoch   = current_q[warp];
  assign fence_blocked = pending_q[warp];

  assign shared_valid_o = stage_access && (space == SpaceShared);
  assign global_valid_o = stage_access && (space == SpaceGlobal);

  assign shared_leaves = shared_valid_o && shared_ready_i;
  assign global_leaves = global_valid_o && global_ready_i;
  assign access_leaves = shared_leaves || global_leaves;
  assign fence_leaves  = stage_fence && !fence_blocked;

  // An illegal request leaves at once, so it never holds the port
  assign stage_moves = access_leaves || fence_leaves || stage_illegal;

  always_comb begin
    shared_o.warp  = warp;
    shared_o.store = op == OpStore;
    shared_o.size  = size;
    shared_o.sign  = stage_q.sign;
    shared_o.dst   = stage_q.dst;
    shared_o.epoch = stage_epoch;
    shared_o.mask  = mask;
    shared_o.live  = live;
    shared_o.fail  = fail;
    shared_o.data  = stage_q.data;
    for (int unsigned l = 0; l < LaneCount; l++) begin
      shared_o.addr[l] = lane_addr[l][SharedAddrWidth-1:0];
    end
  end

  always_comb begin
    global_o.warp  = warp;
    global_o.store = op == OpStore;
    global_o.size  = size;
    global_o.sign  = stage_q.sign;
    global_o.dst   = stage_q.dst;
    global_o.epoch = stage_epoch;
    global_o.mask  = mask;
    global_o.live  = live;
    global_o.fail  = fail;
    global_o.addr  = lane_addr;
    global_o.data  = stage_q.data;
  end

  // ==========================================================================
  // Counts by epoch
  // ==========================================================================

  epoch_count_t [NumWarps-1:0][NumEpochs-1:0] count_q;
  up_t          [NumWarps-1:0][NumEpochs-1:0] count_up;
  down_t        [NumWarps-1:0][NumEpochs-1:0] count_down;

  function automatic logic hits(lsu_count_ev_t event_in, lsu_warp_t warp_id, logic epoch);
    return event_in.valid && (event_in.warp == warp_id) && (event_in.epoch == epoch);
  endfunction

  // The coalescer's events reach the counts one cycle late, because they
  // follow the hazard check and the allocation of stage M. Both go through
  // the same register, so a store's own unit still leaves no earlier than its
  // last sector write arrives.
  lsu_count_ev_t alloc_event_q;
  lsu_count_ev_t finish_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_event_q  <= '0;
      finish_event_q <= '0;
    end else begin
      alloc_event_q  <= write_alloc_i;
      finish_event_q <= store_fin_i;
    end
  end

  // Every event can land on one counter in the same cycle, so the update is
  // the net sum
  always_comb begin
    lsu_warp_t warp_id;
    logic      epoch;
    for (int unsigned w = 0; w < NumWarps; w++) begin
      for (int unsigned e = 0; e < NumEpochs; e++) begin
        warp_id = lsu_warp_t'(w);
        epoch   = 1'(e);
        count_up[w][e] = up_t'(access_leaves && (warp == warp_id) && (stage_epoch == epoch))
                       + up_t'(hits(alloc_event_q, warp_id, epoch));
        count_down[w][e] = down_t'(hits(shared_done_i, warp_id, epoch))
                         + down_t'(hits(wb_done_i, warp_id, epoch))
                         + down_t'(hits(finish_event_q, warp_id, epoch))
                         + down_t'(hits(write_done_i, warp_id, epoch));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        for (int unsigned e = 0; e < NumEpochs; e++) begin
          count_q[w][e] <= count_q[w][e] + epoch_count_t'(count_up[w][e])
                         - epoch_count_t'(count_down[w][e]);
        end
      end
    end
  end

  // ==========================================================================
  // Epochs and pending fences
  // ==========================================================================

  // The closed epoch of a pending fence is always the one that is not
  // current, so it needs no register of its own.
  warp_mask_t closed_clear;
  warp_mask_t fence_ok;
  warp_mask_t fence_grant;
  warp_mask_t fence_taken;

  // The registered events are counted here as if they had landed, so a fence
  // completes in the cycle it would without the register. Each is at most
  // one, so the count with them is zero when the count is zero and they
  // cancel, or when it is one and only a finish is waiting.
  always_comb begin
    logic         closed;
    logic         alloc_waits;
    logic         finish_waits;
    epoch_count_t closed_count;
    for (int unsigned w = 0; w < NumWarps; w++) begin
      closed          = !current_q[w];
      alloc_waits     = hits(alloc_event_q, lsu_warp_t'(w), closed);
      finish_waits    = hits(finish_event_q, lsu_warp_t'(w), closed);
      closed_count    = count_q[w][closed];
      closed_clear[w] = (alloc_waits == finish_waits) ? (closed_count == '0)
                      : (finish_waits && (closed_count == epoch_count_t'(1)));
    end
  end

  assign fence_ok    = pending_q & closed_clear;
  assign fence_taken = fence_ready_i ? fence_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      pending_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        if (fence_leaves && (warp == lsu_warp_t'(w))) begin
          current_q[w] <= !current_q[w];
          pending_q[w] <= 1'b1;
        end else if (fence_taken[w]) begin
          pending_q[w] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Fence completion
  // ==========================================================================

  // Round robin from the priority warp. An offer that is not taken becomes
  // the priority warp, so the offer holds even when other fences complete.
  lsu_warp_t  priority_q;
  warp_mask_t from_priority;
  warp_mask_t upper;

  assign from_priority = ~((warp_mask_t'(1) << priority_q) - warp_mask_t'(1));
  assign upper         = fence_ok & from_priority;
  assign fence_grant   = (upper != '0) ? (upper & (~upper + warp_mask_t'(1)))
                                       : (fence_ok & (~fence_ok + warp_mask_t'(1)));

  always_comb begin
    fence_warp_o = '0;
    for (int unsigned w = 0; w < NumWarps; w++) begin
      if (fence_grant[w]) begin
        fence_warp_o = fence_warp_o | lsu_warp_t'(w);
      end
    end
  end

  assign fence_valid_o = fence_ok != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '0;
    end else if (fence_valid_o) begin
      if (!fence_ready_i) begin
        priority_q <= fence_warp_o;
      end else begin
        priority_q <= (fence_warp_o == LastWarp) ? '0 : fence_warp_o + lsu_warp_t'(1);
      end
    end
  end

  // ==========================================================================
  // Statistics and errors
  // ==========================================================================

  always_comb begin
    stat_o              = '0;
    stat_o.shared_load  = shared_leaves && (op == OpLoad);
    stat_o.shared_store = shared_leaves && (op == OpStore);
    stat_o.global_load  = global_leaves && (op == OpLoad);
    stat_o.global_store = global_leaves && (op == OpStore);
    stat_o.fence        = fence_leaves;
  end

  // The failed lanes of a leaving instruction are registered and reduced in
  // the next cycle, because the address adders leave no time for the reduce
  // and the first-error pick of the register block
  logic       err_leaves_q;
  logic       err_illegal_q;
  lsu_warp_t  err_warp_q;
  lane_mask_t err_misaligned_q;
  lane_mask_t err_beyond_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_leaves_q  <= 1'b0;
      err_illegal_q <= 1'b0;
    end else begin
      err_leaves_q  <= access_leaves;
      err_illegal_q <= stage_illegal;
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_leaves || stage_illegal) begin
      err_warp_q       <= warp;
      err_misaligned_q <= mask & misaligned;
      // A lane that is misaligned and out of range counts as misaligned only
      err_beyond_q     <= (space == SpaceShared) ? (mask & beyond & ~misaligned) : '0;
    end
  end

  always_comb begin
    err_set_o                 = '0;
    err_set_o[ErrMisaligned]  = err_leaves_q && (err_misaligned_q != '0);
    err_set_o[ErrSharedRange] = err_leaves_q && (err_beyond_q != '0);
    err_set_o[ErrIllegal]     = err_illegal_q;
    for (int unsigned k = 0; k < NumErrors; k++) begin
      err_warp_o[k] = err_set_o[k] ? err_warp_q : '0;
    end
  end

  assign idle_o = !stage_valid_q && (pending_q == '0) && (count_q == '0)
               && !alloc_event_q.valid && !finish_event_q.valid
               && !err_leaves_q && !err_illegal_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == LsuCfg)
    else $fatal(1, "ttc_lsu_intake: Cfg must be the package configuration");
  end

  // The fast range check against the plain compare of the full sum
  for (genvar l = 0; l < LaneCount; l++) begin : g_beyond_check
    a_beyond_exact : assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q |-> beyond[l] == ({1'b0, lane_addr[l]} >= (AddrBits + 1)'(SharedBytes)));
  end

  a_shared_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    shared_valid_o && !shared_ready_i |=> shared_valid_o && $stable(shared_o));

  a_global_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    global_valid_o && !global_ready_i |=> global_valid_o && $stable(global_o));

  a_fence_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fence_valid_o && !fence_ready_i |=> fence_valid_o && $stable(fence_warp_o));

  a_one_route : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({shared_valid_o, global_valid_o, stage_fence, stage_illegal}));

  a_fence_grant_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(fence_grant) && (fence_grant & ~fence_ok) == '0
    && (fence_valid_o == (fence_grant != '0)));

  a_second_fence_waits : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_fence && pending_q[warp] |-> !req_ready_o && !stat_o.fence);

  // The closed count with its registered events is zero
  a_fence_at_zero : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fence_valid_o |-> pending_q[fence_warp_o]
    && sum_t'(count_q[fence_warp_o][!current_q[fence_warp_o]])
       + sum_t'(hits(alloc_event_q, fence_warp_o, !current_q[fence_warp_o]))
       == sum_t'(hits(finish_event_q, fence_warp_o, !current_q[fence_warp_o])));

  a_illegal_uncounted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_illegal |-> stage_moves && !shared_valid_o && !global_valid_o && !stage_fence);

`ifndef FORMAL
  a_known_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({req_ready_o, shared_valid_o, global_valid_o, fence_valid_o})
    && (!fence_valid_o || !$isunknown({fence_ready_i, fence_warp_o}))
    && !$isunknown({shared_done_i.valid, wb_done_i.valid, store_fin_i.valid,
                    write_alloc_i.valid, write_done_i.valid}));
`endif

  for (genvar w = 0; w < NumWarps; w++) begin : g_warp_rules
    for (genvar e = 0; e < NumEpochs; e++) begin : g_epoch_rules
      a_count_no_underflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
        sum_t'(count_down[w][e]) <= sum_t'(count_q[w][e]) + sum_t'(count_up[w][e]));

      a_count_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
        sum_t'(count_q[w][e]) + sum_t'(count_up[w][e]) - sum_t'(count_down[w][e]) <= CountMax);
    end

    // A closed epoch can still rise by a sector write, but only while the
    // store's own count holds it above zero. A rise from zero would let a
    // fence pass with an access outstanding.
    a_closed_rises_above_zero : assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_up[w][!current_q[w]] != '0 |-> count_q[w][!current_q[w]] != '0);
  end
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
  // A warp without a pending fence has nothing left in its closed epoch
  for (genvar w = 0; w < NumWarps; w++) begin : g_invariant_warp
    a_closed_epoch_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q[w] || count_q[w][!current_q[w]] == '0);
  end
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
