// ============================================================================
// ttc_lsu_order_check.sv
// One writeback per load and fence, fence order
// ============================================================================

// Bound into ttc_lsu_top, so the design state behind the invariants is
// reached by upward names. A load is known by its warp and destination
// register, which the issuing side keeps apart while the load is pending. A
// fence closes a generation of its warp, counted by the checker from the
// request port, and every access counts in the generation of its take until
// it is complete by the rules of the datasheet.
module ttc_lsu_order_check
  import ttc_lsu_pkg::*;
#(
  // Incomplete accesses per warp and generation, and the fence rule
  parameter bit Fences = 1'b1,
  // Per-warp invariants of one warp a cycle in turn, or of every warp
  parameter bit Sweep  = 1'b0
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // Request and writeback ports
  input  logic                                req_valid_i,
  input  logic                                req_ready_i,
  input  lsu_req_t                            req_i,
  input  logic                                wb_valid_i,
  input  logic                                wb_ready_i,
  input  lsu_wb_t                             wb_i,

  // Completion events
  input  lsu_count_ev_t                       shared_done_i,
  input  lsu_count_ev_t                       store_fin_i,
  input  logic                                aw_push_i,
  input  lsu_sector_req_t                     sreq_i,
  input  lsu_count_ev_t                       write_done_i,
  input  logic                                fence_valid_i,
  input  logic                                fence_ready_i,
  input  lsu_warp_t                           fence_warp_i,

  // Write entries of the table checker
  input  logic      [LsuCfg.NumEntries-1:0]   write_busy_i,
  input  lsu_warp_t [LsuCfg.NumEntries-1:0]   entry_warp_i,
  input  logic      [LsuCfg.NumEntries-1:0]   entry_epoch_i,

  // Pending loads for the harness
  output logic      [LsuCfg.NumWarps-1:0][LsuCfg.NumRegs-1:0] load_pending_o
);

  // verilog_format: off
  localparam int unsigned NumWarps    = LsuCfg.NumWarps;
  localparam int unsigned NumRegs     = LsuCfg.NumRegs;
  localparam int unsigned NumEntries  = LsuCfg.NumEntries;
  localparam int unsigned NumSlots    = LsuCfg.NumSlots;
  localparam int unsigned SharedDepth = LsuCfg.SharedDepth;
  localparam int unsigned GlobalDepth = LsuCfg.GlobalDepth;
  localparam int unsigned NumPlaces   = 1 + SharedDepth + 3 + ResultDepth + GlobalDepth + 2
                                      + NumSlots + 1;
  localparam int unsigned LoadWidth   = $clog2(NumWarps * NumRegs + 1);
  localparam int unsigned OwedWidth   = $clog2(NumPlaces + NumEntries + 1) + 1;
  localparam int unsigned NumChecked  = Sweep ? 1 : NumWarps;
  // verilog_format: on

  typedef logic [LoadWidth-1:0] load_count_t;
  typedef logic [OwedWidth-1:0] owed_t;
  typedef logic [1:0]           fence_count_t;

  // An access somewhere in the unit, at the one place that stands for it
  typedef struct packed {
    logic       valid;
    logic       load;
    lsu_warp_t  warp;
    lsu_reg_t   dst;
    logic       epoch;
    lane_mask_t mask;
  } place_t;

  function automatic logic held(int unsigned e, int unsigned read_ptr, int unsigned count,
                                int unsigned depth);
    return ((e + depth - read_ptr) % depth) < count;
  endfunction

  function automatic logic legal_access(lsu_req_t req);
    return (req.op == OpLoad || req.op == OpStore) && req.size != SizeIllegal;
  endfunction

  // ==========================================================================
  // Sweep
  // ==========================================================================

  lsu_warp_t sweep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
    end else begin
      sweep_q <= (int'(sweep_q) == NumWarps - 1) ? '0 : sweep_q + lsu_warp_t'(1);
    end
  end

  // ==========================================================================
  // Takes
  // ==========================================================================

  logic take;
  logic load_take;
  logic access_take;
  logic fence_take;
  logic wb_take;
  logic wb_load;
  logic wb_fence;

  assign take        = req_valid_i && req_ready_i;
  assign access_take = take && legal_access(req_i);
  assign load_take   = access_take && req_i.op == OpLoad;
  assign fence_take  = take && req_i.op == OpFence;
  assign wb_take     = wb_valid_i && wb_ready_i;
  assign wb_load     = wb_take && wb_i.kind == WbLoad;
  assign wb_fence    = wb_take && wb_i.kind == WbFence;

  // ==========================================================================
  // Pending loads and fences
  // ==========================================================================

  logic         [NumWarps-1:0][NumRegs-1:0] load_q;
  lane_mask_t   [NumWarps-1:0][NumRegs-1:0] load_mask_q;
  logic         [NumWarps-1:0][NumRegs-1:0] load_gen_q;
  fence_count_t [NumWarps-1:0]              fence_q;
  logic         [NumWarps-1:0]              gen_q;
  logic                                     stage_gen_q;

  assign load_pending_o = load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q      <= '0;
      fence_q     <= '0;
      gen_q       <= '0;
      stage_gen_q <= 1'b0;
    end else begin
      if (wb_load) begin
        load_q[wb_i.warp][wb_i.dst] <= 1'b0;
      end
      if (load_take) begin
        load_q[req_i.warp][req_i.dst] <= 1'b1;
      end
      for (int unsigned w = 0; w < NumWarps; w++) begin
        fence_q[w] <= fence_q[w] + fence_count_t'(fence_take && req_i.warp == lsu_warp_t'(w))
                    - fence_count_t'(wb_fence && wb_i.warp == lsu_warp_t'(w));
      end
      if (fence_take) begin
        gen_q[req_i.warp] <= !gen_q[req_i.warp];
      end
      if (take) begin
        stage_gen_q <= gen_q[req_i.warp];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_take) begin
      load_mask_q[req_i.warp][req_i.dst] <= req_i.mask;
      load_gen_q[req_i.warp][req_i.dst]  <= gen_q[req_i.warp];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // verilog_format: off
  // A load writeback answers a pending load with its mask, a fence writeback
  // a fence, and nothing else leaves the port
  p_wb_load : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !wb_load || (load_q[wb_i.warp][wb_i.dst] && wb_i.mask == load_mask_q[wb_i.warp][wb_i.dst]));

  p_wb_fence : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !wb_fence || (fence_q[wb_i.warp] != '0 && wb_i.dst == '0 && wb_i.mask == '0 && !wb_i.error
                  && wb_i.data == '0));

  // The issuing side keeps the destination of a pending load free
  p_dst_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_take || !load_q[req_i.warp][req_i.dst]
    || (wb_load && wb_i.warp == req_i.warp && wb_i.dst == req_i.dst));
  // verilog_format: on

  // ==========================================================================
  // Places
  // ==========================================================================

  // Loads stand at the place of their last pass or in their gather slot,
  // stores at the place of their last pass, and global stores in the loop
  // or in stage M with their last sector. The intake stage has no epoch yet,
  // so it takes the generation of its take.
  place_t [NumPlaces-1:0] place;
  logic   [NumPlaces-1:0] store_place;

  always_comb begin
    int unsigned k;
    place       = '0;
    store_place = '0;
    k           = 0;

    place[k].valid = u_intake.stage_valid_q && legal_access(u_intake.stage_q);
    place[k].load  = u_intake.stage_q.op == OpLoad;
    place[k].warp  = u_intake.stage_q.warp;
    place[k].dst   = u_intake.stage_q.dst;
    place[k].epoch = stage_gen_q;
    place[k].mask  = u_intake.stage_q.mask;
    k++;

    for (int unsigned e = 0; e < SharedDepth; e++) begin
      place[k].valid = held(e, u_smem.u_queue.read_ptr_q, u_smem.u_queue.count_q, SharedDepth);
      place[k].load  = !u_smem.u_queue.entry_q[e].store;
      place[k].warp  = u_smem.u_queue.entry_q[e].warp;
      place[k].dst   = u_smem.u_queue.entry_q[e].dst;
      place[k].epoch = u_smem.u_queue.entry_q[e].epoch;
      place[k].mask  = u_smem.u_queue.entry_q[e].mask;
      k++;
    end

    place[k].valid = u_smem.u_select.valid_q;
    place[k].load  = !u_smem.u_select.op_q.store;
    place[k].warp  = u_smem.u_select.op_q.warp;
    place[k].dst   = u_smem.u_select.op_q.dst;
    place[k].epoch = u_smem.u_select.op_q.epoch;
    place[k].mask  = u_smem.u_select.op_q.mask;
    k++;

    place[k].valid = u_smem.u_bank.bank_valid_q && u_smem.u_bank.bank_q.last;
    place[k].load  = !u_smem.u_bank.bank_q.op.store;
    place[k].warp  = u_smem.u_bank.bank_q.op.warp;
    place[k].dst   = u_smem.u_bank.bank_q.op.dst;
    place[k].epoch = u_smem.u_bank.bank_q.op.epoch;
    place[k].mask  = u_smem.u_bank.bank_q.op.mask;
    k++;

    place[k].valid = u_smem.u_bank.read_valid_q && u_smem.u_bank.read_q.last;
    place[k].load  = 1'b1;
    place[k].warp  = u_smem.u_bank.read_q.warp;
    place[k].dst   = u_smem.u_bank.read_q.dst;
    place[k].epoch = u_smem.u_bank.read_q.epoch;
    place[k].mask  = u_smem.u_bank.read_q.mask;
    k++;

    for (int unsigned e = 0; e < ResultDepth; e++) begin
      place[k].valid = held(e, u_smem.u_result.read_ptr_q, u_smem.u_result.count_q, ResultDepth);
      place[k].load  = 1'b1;
      place[k].warp  = u_smem.u_result.entry_q[e].wb.warp;
      place[k].dst   = u_smem.u_result.entry_q[e].wb.dst;
      place[k].epoch = u_smem.u_result.entry_q[e].epoch;
      place[k].mask  = u_smem.u_result.entry_q[e].wb.mask;
      k++;
    end

    for (int unsigned e = 0; e < GlobalDepth; e++) begin
      place[k].valid = held(e, u_coalesce.u_queue.read_ptr_q, u_coalesce.u_queue.count_q,
                            GlobalDepth);
      place[k].load  = !u_coalesce.u_queue.entry_q[e].store;
      place[k].warp  = u_coalesce.u_queue.entry_q[e].warp;
      place[k].dst   = u_coalesce.u_queue.entry_q[e].dst;
      place[k].epoch = u_coalesce.u_queue.entry_q[e].epoch;
      place[k].mask  = u_coalesce.u_queue.entry_q[e].mask;
      k++;
    end

    place[k].valid = u_coalesce.loop_valid_q && u_coalesce.loop_op_q.store;
    place[k].warp  = u_coalesce.loop_op_q.warp;
    place[k].epoch = u_coalesce.loop_op_q.epoch;
    k++;

    place[k].valid = u_coalesce.m_valid_q && u_coalesce.m_last_q && u_coalesce.m_op_q.store;
    place[k].warp  = u_coalesce.m_op_q.warp;
    place[k].epoch = u_coalesce.m_op_q.epoch;
    k++;

    for (int unsigned s = 0; s < NumSlots; s++) begin
      place[k].valid = u_gather.busy_q[s];
      place[k].load  = 1'b1;
      place[k].warp  = u_gather.warp_q[s];
      place[k].dst   = u_gather.dst_q[s];
      place[k].epoch = u_gather.epoch_q[s];
      place[k].mask  = u_gather.mask_q[s];
      k++;
    end

    place[k].valid = u_wb.wb_valid_q && u_wb.wb_q.kind == WbLoad;
    place[k].load  = 1'b1;
    place[k].warp  = u_wb.wb_q.warp;
    place[k].dst   = u_wb.wb_q.dst;
    place[k].epoch = u_wb.epoch_q;
    place[k].mask  = u_wb.wb_q.mask;
    k++;
  end

  // ==========================================================================
  // Invariants of the loads and fences
  // ==========================================================================

  load_count_t loads_held;
  load_count_t loads_pending;

  always_comb begin
    loads_held    = '0;
    loads_pending = '0;
    for (int unsigned k = 0; k < NumPlaces; k++) begin
      loads_held += load_count_t'(place[k].valid && place[k].load);
    end
    for (int unsigned w = 0; w < NumWarps; w++) begin
      for (int unsigned d = 0; d < NumRegs; d++) begin
        loads_pending += load_count_t'(load_q[w][d]);
      end
    end
  end

  // Every held load is pending with its mask and generation, no two places
  // hold one load, and no pending load is missing
  for (genvar k = 0; k < NumPlaces; k++) begin : g_place
    h_load_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(place[k].valid && place[k].load)
      || (load_q[place[k].warp][place[k].dst]
          && load_mask_q[place[k].warp][place[k].dst] == place[k].mask
          && (!Fences || load_gen_q[place[k].warp][place[k].dst] == place[k].epoch)));

    for (genvar j = 0; j < k; j++) begin : g_pair
      h_load_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(place[k].valid && place[k].load && place[j].valid && place[j].load)
        || place[k].warp != place[j].warp || place[k].dst != place[j].dst);
    end
  end

  h_load_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    loads_held == loads_pending);

  // A fence is in the intake stage, pending, or in the writeback register
  logic [NumWarps-1:0] stage_fence;
  logic [NumWarps-1:0] wb_fence_held;

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      stage_fence[w]   = u_intake.stage_valid_q && u_intake.stage_q.op == OpFence
                      && u_intake.stage_q.warp == lsu_warp_t'(w);
      wb_fence_held[w] = u_wb.wb_valid_q && u_wb.wb_q.kind == WbFence
                      && u_wb.wb_q.warp == lsu_warp_t'(w);
    end
  end

  for (genvar c = 0; c < NumChecked; c++) begin : g_fence
    lsu_warp_t w;

    assign w = Sweep ? sweep_q : lsu_warp_t'(c);

    h_fences : assert property (@(posedge clk_i) disable iff (!rst_ni)
      fence_q[w] == fence_count_t'(stage_fence[w]) + fence_count_t'(u_intake.pending_q[w])
                    + fence_count_t'(wb_fence_held[w]));
  end

  // ==========================================================================
  // Fence order
  // ==========================================================================

  if (Fences) begin : g_order
    owed_t        [NumWarps-1:0][1:0] owed_q;
    owed_t        [NumWarps-1:0][1:0] owed_up;
    owed_t        [NumWarps-1:0][1:0] owed_down;
    fence_count_t [NumWarps-1:0]      waiting_q;
    logic         [NumWarps-1:0]      closed_q;
    logic                             handoff;

    function automatic logic hits(lsu_count_ev_t event_in, int unsigned w, int unsigned e);
      return event_in.valid && event_in.warp == lsu_warp_t'(w) && event_in.epoch == 1'(e);
    endfunction

    assign handoff = fence_valid_i && fence_ready_i;

    // Completions by the datasheet: a load at its writeback, a shared store
    // at its last pass, a global store once coalesced and with every B
    always_comb begin
      for (int unsigned w = 0; w < NumWarps; w++) begin
        for (int unsigned e = 0; e < 2; e++) begin
          owed_up[w][e] = owed_t'(access_take && req_i.warp == lsu_warp_t'(w) && gen_q[w] == 1'(e))
                        + owed_t'(aw_push_i && sreq_i.warp == lsu_warp_t'(w) && sreq_i.epoch == 1'(e));
          owed_down[w][e] = owed_t'(wb_load && wb_i.warp == lsu_warp_t'(w)
                                    && load_gen_q[w][wb_i.dst] == 1'(e))
                          + owed_t'(hits(shared_done_i, w, e))
                          + owed_t'(hits(store_fin_i, w, e))
                          + owed_t'(hits(write_done_i, w, e));
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q    <= '0;
        waiting_q <= '0;
        closed_q  <= '0;
      end else begin
        owed_q <= owed_q;
        for (int unsigned w = 0; w < NumWarps; w++) begin
          for (int unsigned e = 0; e < 2; e++) begin
            owed_q[w][e] <= owed_q[w][e] + owed_up[w][e] - owed_down[w][e];
          end
          waiting_q[w] <= waiting_q[w]
                        + fence_count_t'(fence_take && req_i.warp == lsu_warp_t'(w))
                        - fence_count_t'(handoff && fence_warp_i == lsu_warp_t'(w));
          // The oldest waiting fence closes the generation of its take
          if (fence_take && req_i.warp == lsu_warp_t'(w)
              && (waiting_q[w] == '0 || (handoff && fence_warp_i == lsu_warp_t'(w)
                                         && waiting_q[w] == fence_count_t'(1)))) begin
            closed_q[w] <= gen_q[w];
          end else if (handoff && fence_warp_i == lsu_warp_t'(w)) begin
            closed_q[w] <= !closed_q[w];
          end
        end
      end
    end

    // verilog_format: off
    // A fence leaves for the writeback only with no earlier access of its
    // warp incomplete
    p_fence_after : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !handoff || (waiting_q[fence_warp_i] != '0 && owed_q[fence_warp_i][closed_q[fence_warp_i]] == '0));

    // No completion without its access
    for (genvar w = 0; w < NumWarps; w++) begin : g_floor
      for (genvar e = 0; e < 2; e++) begin : g_epoch
        p_owed_floor : assert property (@(posedge clk_i) disable iff (!rst_ni)
          owed_down[w][e] <= owed_q[w][e] + owed_up[w][e]);
      end
    end
    // verilog_format: on

    // Invariants: the places and the outstanding writes of a warp and epoch
    // make up its count, which the design also holds, less the intake stage.
    // The design's count is one cycle behind on the sector writes and store
    // finishes that wait in its event register.
    for (genvar c = 0; c < NumChecked; c++) begin : g_warp
      lsu_warp_t w;
      owed_t [1:0] held_count;
      owed_t [1:0] stage_count;
      owed_t [1:0] alloc_waits;
      owed_t [1:0] finish_waits;

      assign w = Sweep ? sweep_q : lsu_warp_t'(c);

      always_comb begin
        for (int unsigned e = 0; e < 2; e++) begin
          held_count[e] = '0;
          for (int unsigned k = 0; k < NumPlaces; k++) begin
            held_count[e] += owed_t'(place[k].valid && place[k].warp == w && place[k].epoch == 1'(e));
          end
          for (int unsigned n = 0; n < NumEntries; n++) begin
            held_count[e] += owed_t'(write_busy_i[n] && entry_warp_i[n] == w && entry_epoch_i[n] == 1'(e));
          end
          stage_count[e] = owed_t'(place[0].valid && place[0].warp == w && place[0].epoch == 1'(e));
          alloc_waits[e]  = owed_t'(hits(u_intake.alloc_event_q, w, e));
          finish_waits[e] = owed_t'(hits(u_intake.finish_event_q, w, e));
        end
      end

      for (genvar e = 0; e < 2; e++) begin : g_epoch
        h_owed : assert property (@(posedge clk_i) disable iff (!rst_ni)
          owed_q[w][e] == held_count[e]
          && owed_t'(u_intake.count_q[w][e]) + alloc_waits[e]
             == held_count[e] - stage_count[e] + finish_waits[e]);
      end

      h_stage_gen : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(place[0].valid && place[0].warp == w) || stage_gen_q == gen_q[w]);

      h_epoch : assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_intake.current_q[w] == (gen_q[w] ^ stage_fence[w])
        && waiting_q[w] == fence_count_t'(u_intake.pending_q[w]) + fence_count_t'(stage_fence[w])
        && (!u_intake.pending_q[w] || closed_q[w] == !u_intake.current_q[w])
        && (u_intake.pending_q[w] || !stage_fence[w] || closed_q[w] == u_intake.current_q[w]));
    end
  end

endmodule
