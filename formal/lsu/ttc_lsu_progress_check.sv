// ============================================================================
// ttc_lsu_progress_check.sv
// Completion bound of loads and fences
// ============================================================================

// Bound into ttc_lsu_top beside ttc_lsu_checkers, whose table checker it
// reads by upward names. The proof gives the waits as parameters. In
// simulation (Measured) they are the largest seen at the ports so far,
// counting a wait that is still under way.
module ttc_lsu_progress_check
  import ttc_lsu_pkg::*;
#(
  parameter bit          Measured  = 1'b0,
  // Response wait, AXI ready wait and writeback ready wait in cycles
  parameter int unsigned RespWait  = 3,
  parameter int unsigned ReadyWait = 1,
  parameter int unsigned WbWait    = 1,
  parameter int unsigned AgeWidth  = 20,
  parameter int unsigned WaitWidth = 16
) (
  input logic     clk_i,
  input logic     rst_ni,

  // Request and writeback ports
  input logic     req_valid_i,
  input logic     req_ready_i,
  input lsu_req_t req_i,
  input logic     wb_valid_i,
  input logic     wb_ready_i,
  input lsu_wb_t  wb_i,

  // AXI handshakes
  input logic     arvalid_i,
  input logic     arready_i,
  input logic     awvalid_i,
  input logic     awready_i,
  input logic     wvalid_i,
  input logic     wready_i,

  // Between units
  input logic      sreq_valid_i,
  input logic      sreq_ready_i,
  input logic      slot_stall_i,
  input logic      shared_valid_i,
  input logic      shared_ready_i,
  input logic      global_valid_i,
  input logic      global_ready_i,
  input logic      fence_valid_i,
  input logic      fence_ready_i,
  input lsu_warp_t fence_warp_i
);

  // verilog_format: off
  localparam int unsigned NumWarps    = LsuCfg.NumWarps;
  localparam int unsigned NumRegs     = LsuCfg.NumRegs;
  localparam int unsigned NumLanes    = LsuCfg.NumLanes;
  localparam int unsigned NumSlots    = LsuCfg.NumSlots;
  localparam int unsigned NumEntries  = LsuCfg.NumEntries;
  localparam int unsigned SharedDepth = LsuCfg.SharedDepth;
  localparam int unsigned GlobalDepth = LsuCfg.GlobalDepth;
  localparam int unsigned AxiDepth    = LsuCfg.AxiDepth;
  localparam int unsigned MaxFences   = 3;
  localparam int unsigned TurnWidth   = 8;
  // verilog_format: on

  typedef logic [AgeWidth-1:0]  age_t;
  typedef logic [WaitWidth-1:0] wait_t;
  typedef logic [TurnWidth-1:0] turn_t;
  typedef logic [1:0]           fence_count_t;

  // ==========================================================================
  // Bound formulas
  // ==========================================================================

  // Terms and bounds of the datasheet, Section 9.1, in cycles from the take
  // of a request to the take of its writeback
  typedef struct packed {
    int unsigned hold;
    int unsigned drain;
    int unsigned loop;
    int unsigned reads;
    int unsigned shared_load;
    int unsigned global_load;
    int unsigned fence;
  } bound_t;

  function automatic bound_t bounds_of(int unsigned tr, int unsigned ta, int unsigned tw);
    bound_t b;
    b.hold        = tw + 1;
    b.drain       = AxiDepth * (ta + 1) + tr + 1;
    b.loop        = 2 * NumLanes + 3 * b.hold;
    b.reads       = (NumLanes + 1) * (b.drain + 1) + b.drain;
    b.shared_load = (SharedDepth + 2) * b.loop + 3 * ResultDepth * b.hold + tw + 4;
    b.global_load = (GlobalDepth + 1) * (b.reads + 3 * b.hold + 2) + b.reads
             + 3 * NumSlots * b.hold + tw + 4;
    b.fence       = ((b.shared_load > b.global_load) ? b.shared_load : b.global_load)
             + 2 * (tw + 3 * NumWarps * b.hold) + 2;
    return b;
  endfunction

  // ==========================================================================
  // Waits at the ports
  // ==========================================================================

  logic take;
  logic load_take;
  logic fence_take;
  logic wb_take;
  logic wb_load;
  logic wb_fence;

  assign take       = req_valid_i && req_ready_i;
  assign load_take  = take && req_i.op == OpLoad && req_i.size != SizeIllegal;
  assign fence_take = take && req_i.op == OpFence;
  assign wb_take    = wb_valid_i && wb_ready_i;
  assign wb_load    = wb_take && wb_i.kind == WbLoad;
  assign wb_fence   = wb_take && wb_i.kind == WbFence;

  // Consecutive cycles of a valid without its ready, and cycles since the
  // handshake of each sent request
  wait_t                  ar_wait_q;
  wait_t                  aw_wait_q;
  wait_t                  w_wait_q;
  wait_t                  wb_wait_q;
  wait_t [NumEntries-1:0] resp_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_wait_q   <= '0;
      aw_wait_q   <= '0;
      w_wait_q    <= '0;
      wb_wait_q   <= '0;
      resp_wait_q <= '0;
    end else begin
      ar_wait_q <= (arvalid_i && !arready_i) ? ar_wait_q + wait_t'(1) : '0;
      aw_wait_q <= (awvalid_i && !awready_i) ? aw_wait_q + wait_t'(1) : '0;
      w_wait_q  <= (wvalid_i && !wready_i) ? w_wait_q + wait_t'(1) : '0;
      wb_wait_q <= (wb_valid_i && !wb_ready_i) ? wb_wait_q + wait_t'(1) : '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        resp_wait_q[e] <= (u_checkers.u_table.sent_read[e] || u_checkers.u_table.sent_write[e])
                          ? resp_wait_q[e] + wait_t'(1) : '0;
      end
    end
  end

  // Largest waits so far, a wait under way included
  wait_t  resp_now;
  wait_t  ready_now;
  wait_t  wb_now;
  wait_t  resp_max_q;
  wait_t  ready_max_q;
  wait_t  wb_max_q;
  bound_t bound;

  always_comb begin
    resp_now  = resp_max_q;
    ready_now = ready_max_q;
    wb_now    = wb_max_q;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if ((u_checkers.u_table.sent_read[e] || u_checkers.u_table.sent_write[e])
          && resp_wait_q[e] + wait_t'(1) > resp_now) begin
        resp_now = resp_wait_q[e] + wait_t'(1);
      end
    end
    if (arvalid_i && !arready_i && ar_wait_q + wait_t'(1) > ready_now) begin
      ready_now = ar_wait_q + wait_t'(1);
    end
    if (awvalid_i && !awready_i && aw_wait_q + wait_t'(1) > ready_now) begin
      ready_now = aw_wait_q + wait_t'(1);
    end
    if (wvalid_i && !wready_i && w_wait_q + wait_t'(1) > ready_now) begin
      ready_now = w_wait_q + wait_t'(1);
    end
    if (wb_valid_i && !wb_ready_i && wb_wait_q + wait_t'(1) > wb_now) begin
      wb_now = wb_wait_q + wait_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_max_q  <= '0;
      ready_max_q <= '0;
      wb_max_q    <= '0;
    end else begin
      resp_max_q  <= resp_now;
      ready_max_q <= ready_now;
      wb_max_q    <= wb_now;
    end
  end

  localparam bound_t Given = bounds_of(RespWait, ReadyWait, WbWait);

  if (!Measured && Given.fence >= (1 << AgeWidth) - 1) begin : g_age_width
    $error("ttc_lsu_progress_check: AgeWidth too narrow for the bound");
  end

  if (Measured) begin : g_measured
    assign bound = bounds_of(int'(resp_now), int'(ready_now), int'(wb_now));
  end else begin : g_given
    assign bound = Given;
  end

  // ==========================================================================
  // Ages
  // ==========================================================================

  // A load is known by its warp and destination register. Fences of one warp
  // complete in order, so their ages queue per warp. An age is the cycles
  // since the take less one and saturates.
  function automatic age_t older(age_t age);
    return (age == '1) ? age : age + age_t'(1);
  endfunction

  logic         [NumWarps-1:0][NumRegs-1:0]   load_q;
  logic         [NumWarps-1:0][NumRegs-1:0]   shared_q;
  age_t         [NumWarps-1:0][NumRegs-1:0]   load_age_q;
  fence_count_t [NumWarps-1:0]                fence_q;
  age_t         [NumWarps-1:0][MaxFences-1:0] fence_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q      <= '0;
      shared_q    <= '0;
      load_age_q  <= '0;
      fence_q     <= '0;
      fence_age_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        for (int unsigned d = 0; d < NumRegs; d++) begin
          if (load_take && req_i.warp == lsu_warp_t'(w) && req_i.dst == lsu_reg_t'(d)) begin
            load_q[w][d]     <= 1'b1;
            shared_q[w][d]   <= req_i.space == SpaceShared;
            load_age_q[w][d] <= '0;
          end else if (wb_load && wb_i.warp == lsu_warp_t'(w) && wb_i.dst == lsu_reg_t'(d)) begin
            load_q[w][d]     <= 1'b0;
            load_age_q[w][d] <= '0;
          end else if (load_q[w][d]) begin
            load_age_q[w][d] <= older(load_age_q[w][d]);
          end
        end

        begin
          logic                         done;
          logic                         arrives;
          age_t         [MaxFences-1:0] ages;
          fence_count_t                 count;
          done    = wb_fence && wb_i.warp == lsu_warp_t'(w);
          arrives = fence_take && req_i.warp == lsu_warp_t'(w);
          ages    = fence_age_q[w];
          count   = fence_q[w];
          for (int unsigned k = 0; k < MaxFences; k++) begin
            ages[k] = (k < count) ? older(ages[k]) : '0;
          end
          if (done) begin
            for (int unsigned k = 0; k + 1 < MaxFences; k++) begin
              ages[k] = ages[k+1];
            end
            ages[MaxFences-1] = '0;
            count = count - fence_count_t'(1);
          end
          if (arrives) begin
            ages[count] = '0;
            count = count + fence_count_t'(1);
          end
          fence_age_q[w] <= ages;
          fence_q[w]     <= count;
        end
      end
    end
  end

  // Oldest pending load of each space and oldest fence, per warp
  age_t [NumWarps-1:0] shared_oldest;
  age_t [NumWarps-1:0] global_oldest;
  logic [NumWarps-1:0] shared_any;
  logic [NumWarps-1:0] global_any;

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      shared_oldest[w] = '0;
      global_oldest[w] = '0;
      shared_any[w]    = 1'b0;
      global_any[w]    = 1'b0;
      for (int unsigned d = 0; d < NumRegs; d++) begin
        if (load_q[w][d] && shared_q[w][d]) begin
          shared_any[w] = 1'b1;
          if (load_age_q[w][d] > shared_oldest[w]) shared_oldest[w] = load_age_q[w][d];
        end
        if (load_q[w][d] && !shared_q[w][d]) begin
          global_any[w] = 1'b1;
          if (load_age_q[w][d] > global_oldest[w]) global_oldest[w] = load_age_q[w][d];
        end
      end
    end
  end

  // ==========================================================================
  // Turns at the writeback, the gather offer and the fence offer
  // ==========================================================================

  // Grants that a waiting source, slot or warp sees go to others. The
  // round robins allow two other sources, NumSlots - 1 other slots and
  // NumWarps - 1 other warps.
  localparam int unsigned NumSources = 3;

  logic  [NumSources-1:0] source_valid;
  logic  [NumSources-1:0] source_ready;
  logic  [NumSources-1:0] source_other;
  turn_t [NumSources-1:0] source_turn_q;

  assign source_valid = {fence_valid_i, global_valid_i, shared_valid_i};
  assign source_ready = {fence_ready_i, global_ready_i, shared_ready_i};

  always_comb begin
    for (int unsigned k = 0; k < NumSources; k++) begin
      source_other[k] = (source_ready & ~(NumSources'(1) << k)) != '0;
    end
  end

  logic  [NumSlots-1:0] slot_complete;
  logic                 offer_take;
  turn_t [NumSlots-1:0] slot_turn_q;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_complete[s] = u_gather.busy_q[s] && u_gather.fin_q[s] && u_gather.read_count_q[s] == '0
                      && !(u_gather.offer_valid_q && u_gather.offer_slot_q == slot_t'(s));
    end
  end

  assign offer_take = global_valid_i && global_ready_i;

  logic  [NumWarps-1:0] fence_ready_warp;
  turn_t [NumWarps-1:0] fence_turn_q;

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      fence_ready_warp[w] = u_intake.fence_ok[w];
    end
  end

  // A complete slot or a requesting source never finds the offer or the
  // writeback register empty for two cycles in a row
  logic offer_idle_q;
  logic wb_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_idle_q <= 1'b0;
      wb_idle_q    <= 1'b0;
    end else begin
      offer_idle_q <= slot_complete != '0 && !u_gather.offer_valid_q;
      wb_idle_q    <= source_valid != '0 && !wb_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_turn_q <= '0;
      slot_turn_q   <= '0;
      fence_turn_q  <= '0;
    end else begin
      for (int unsigned k = 0; k < NumSources; k++) begin
        source_turn_q[k] <= (source_valid[k] && !source_ready[k])
                            ? source_turn_q[k] + turn_t'(source_other[k]) : '0;
      end
      for (int unsigned s = 0; s < NumSlots; s++) begin
        slot_turn_q[s] <= slot_complete[s]
                          ? slot_turn_q[s] + turn_t'(offer_take) : '0;
      end
      for (int unsigned w = 0; w < NumWarps; w++) begin
        fence_turn_q[w] <= (fence_ready_warp[w]
                            && !(fence_ready_i && fence_warp_i == lsu_warp_t'(w)))
                           ? fence_turn_q[w] + turn_t'(fence_ready_i) : '0;
      end
    end
  end

  // ==========================================================================
  // Waits inside the unit
  // ==========================================================================

  // Cycles of a sector request in stage M without an entry, of a shared
  // instruction in the pass loop and of a load at the global queue head
  // without a slot
  wait_t sector_wait_q;
  wait_t pass_wait_q;
  wait_t slot_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sector_wait_q <= '0;
      pass_wait_q   <= '0;
      slot_wait_q   <= '0;
    end else begin
      sector_wait_q <= (sreq_valid_i && !sreq_ready_i) ? sector_wait_q + wait_t'(1) : '0;
      pass_wait_q   <= (u_smem.u_select.valid_q && !u_smem.u_select.load)
                       ? pass_wait_q + wait_t'(1) : '0;
      slot_wait_q   <= slot_stall_i ? slot_wait_q + wait_t'(1) : '0;
    end
  end

  // ==========================================================================
  // Ages by place
  // ==========================================================================

  // A load stands at one place of the order checker. Until it leaves the
  // pass loop or enters the sector loop, its age is capped by the work that
  // can be ahead of it there, which is less than its whole bound.
  localparam int unsigned NumPlaces   = SharedDepth + ResultDepth + GlobalDepth + NumSlots + 7;
  localparam int unsigned SharedFirst = 1;
  localparam int unsigned SharedLast  = SharedDepth + 1;
  localparam int unsigned GlobalFirst = SharedDepth + 4 + ResultDepth;
  localparam int unsigned GlobalLast  = GlobalFirst + GlobalDepth - 1;

  function automatic int unsigned cap_of(int unsigned k, logic shared, bound_t b);
    if (k == 0) begin
      return shared ? (SharedDepth + 1) * b.loop
                    : (GlobalDepth + 1) * (b.reads + 3 * b.hold + 2);
    end else if (k >= SharedFirst && k <= SharedLast) begin
      return (SharedDepth + 2) * b.loop + 1;
    end else if (k >= GlobalFirst && k <= GlobalLast) begin
      return (GlobalDepth + 1) * (b.reads + 3 * b.hold + 2) + 1;
    end
    return shared ? b.shared_load : b.global_load;
  endfunction

  // ==========================================================================
  // Properties
  // ==========================================================================

  // verilog_format: off
  for (genvar w = 0; w < NumWarps; w++) begin : g_warp
    p_shared_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !shared_any[w] || int'(shared_oldest[w]) < bound.shared_load);

    p_global_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !global_any[w] || int'(global_oldest[w]) < bound.global_load);

    p_fence_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      fence_q[w] == '0 || int'(fence_age_q[w][0]) < bound.fence);

    // A pending fence is offered once its earlier accesses are complete
    p_fence_prompt : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_intake.pending_q[w]
        && u_checkers.u_order.g_order.owed_q[w][u_checkers.u_order.g_order.closed_q[w]] == '0)
      || u_intake.fence_ok[w]);

    p_fence_turn : assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(fence_turn_q[w]) < NumWarps);
  end

  for (genvar k = 0; k < NumSources; k++) begin : g_source
    p_wb_turn : assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(source_turn_q[k]) < NumSources);
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    p_offer_turn : assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(slot_turn_q[s]) < NumSlots);
  end

  for (genvar k = 0; k < NumPlaces; k++) begin : g_place
    lsu_warp_t place_warp;
    lsu_reg_t  place_dst;
    logic      place_load;

    assign place_warp = u_checkers.u_order.place[k].warp;
    assign place_dst  = u_checkers.u_order.place[k].dst;
    assign place_load = u_checkers.u_order.place[k].valid && u_checkers.u_order.place[k].load;

    h_age_place : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(place_load && load_q[place_warp][place_dst])
      || int'(load_age_q[place_warp][place_dst])
         < cap_of(k, shared_q[place_warp][place_dst], bound));
  end

  p_offer_prompt : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(offer_idle_q && slot_complete != '0 && !u_gather.offer_valid_q));

  p_wb_prompt : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wb_idle_q && source_valid != '0 && !wb_valid_i));

  p_sector_wait : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(sreq_valid_i && !sreq_ready_i) || int'(sector_wait_q) < bound.drain);

  p_pass_wait : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_smem.u_select.valid_q || int'(pass_wait_q) < bound.loop);

  p_slot_wait : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !slot_stall_i || int'(slot_wait_q) < bound.reads + 3 * bound.hold + 1);
  // verilog_format: on

endmodule
