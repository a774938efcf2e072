// ============================================================================
// ttc_hazard_links.sv
// Invariants between units behind the order proof
// ============================================================================

// Bound into ttc_top, so the design state is reached by upward names from
// the instance. The order checker's state comes in through ports. Every
// check is one clocked expression, so the proofs read them as well.
//
// A writer of a register holds one token from its issue to its last subarray
// write. The token sits in exactly one place: a vector or scalar collector,
// a scalar request, a scalar pipeline, an execution unit, a writeback queue
// or a writeback lane. Tokens in the pipelines and execution units are
// counted from the ports around them.
module ttc_hazard_links
  import ttc_pkg::*;
  import ttc_formal_pkg::*;
#(
  // Check every register (simulation) or the tracked one (proofs)
  parameter bit AllRegisters = 1'b1
) (
  input  logic                                                       clk_i,
  input  logic                                                       rst_ni,
  input  warp_t                                                      track_warp_i,
  input  reg_t                                                       track_reg_i,

  // Order checker state
  input  logic [TtcCfg.NumWarps-1:0][TtcCfg.NumRegs-1:0]             writer_i,
  input  warp_t [TtcCfg.NumVcu+TtcCfg.NumScu-1:0]                    warp_i,
  input  logic [TtcCfg.NumVcu+TtcCfg.NumScu-1:0][NumSrc-1:0][RegWidth-1:0] src_i,
  input  logic [TtcCfg.NumVcu+TtcCfg.NumScu-1:0][NumSrc-1:0]         read_i,
  input  logic [TtcCfg.NumVcu+TtcCfg.NumScu-1:0][NumSrc-1:0]         blocked_i,
  input  logic [TtcCfg.NumVcu+TtcCfg.NumScu-1:0][NumSrc-1:0]         older_i
);

  localparam int unsigned NumWarps   = TtcCfg.NumWarps;
  localparam int unsigned NumRegs    = TtcCfg.NumRegs;
  localparam int unsigned NumVcu     = TtcCfg.NumVcu;
  localparam int unsigned NumScu     = TtcCfg.NumScu;
  localparam int unsigned NumColl    = NumVcu + NumScu;
  localparam int unsigned NumPorts   = 4;
  localparam int unsigned QueueSlots = TtcCfg.WbQueueDepth + 1;
  localparam int unsigned FifoDepth  = TtcCfg.SpipeQueueDepth;
  localparam int unsigned CountWidth = TtcCfg.ReadCountWidth;

  // Token places: collectors, scalar requests, scalar result queues,
  // writeback port queue slots and writeback lanes
  localparam int unsigned PlaceSreq  = NumColl;
  localparam int unsigned PlaceFifo  = PlaceSreq + NumSpipes;
  localparam int unsigned PlaceQueue = PlaceFifo + NumSpipes * FifoDepth;
  localparam int unsigned PlaceLane  = PlaceQueue + NumWbPorts * QueueSlots;
  localparam int unsigned NumPlaces  = PlaceLane + NumWrSources;

  typedef logic [1:0]            transit_t;
  typedef logic [3:0]            flight_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [NumRegs-1:0]    reg_vec_t;

  // ==========================================================================
  // Collectors
  // ==========================================================================

  (* keep *) logic [NumColl-1:0] coll_valid;
  (* keep *) logic [NumColl-1:0] coll_released;
  warp_t      [NumColl-1:0]                           coll_warp;
  opcode_t    [NumColl-1:0]                           coll_op;
  reg_t       [NumColl-1:0]                           coll_dst;
  lane_mask_t [NumColl-1:0]                           coll_mask;
  logic       [NumColl-1:0][NumSrc-1:0][RegWidth-1:0] coll_src;
  logic       [NumColl-1:0][NumSrc-1:0]               coll_src_reg;
  quad_mask_t [NumColl-1:0][NumSrc-1:0]               coll_want;
  bank_t      [NumColl-1:0][NumSrc-1:0]               coll_bank;
  row_t       [NumColl-1:0][NumSrc-1:0]               coll_row;
  logic       [NumColl-1:0][NumSrc-1:0]               coll_rvalid;

  for (genvar c = 0; c < NumVcu; c++) begin : g_vcu
    assign coll_valid[c]    = u_collect.g_vcu[c].u_vcu.valid_q;
    assign coll_released[c] = u_collect.g_vcu[c].u_vcu.released_q;
    assign coll_warp[c]     = u_collect.g_vcu[c].u_vcu.warp_q;
    assign coll_op[c]       = u_collect.g_vcu[c].u_vcu.op_q;
    assign coll_dst[c]      = u_collect.g_vcu[c].u_vcu.dst_q;
    assign coll_mask[c]     = u_collect.g_vcu[c].u_vcu.mask_q;
    assign coll_src[c]      = u_collect.g_vcu[c].u_vcu.src_q;
    assign coll_src_reg[c]  = u_collect.g_vcu[c].u_vcu.src_reg_q;
    assign coll_want[c]     = u_collect.g_vcu[c].u_vcu.want_q;
    assign coll_bank[c]     = u_collect.g_vcu[c].u_vcu.bank_q;
    assign coll_row[c]      = u_collect.g_vcu[c].u_vcu.row_q;
    assign coll_rvalid[c]   = u_collect.g_vcu[c].u_vcu.rvalid_q;
  end

  for (genvar c = 0; c < NumScu; c++) begin : g_scu
    assign coll_valid[NumVcu+c]    = u_collect.g_scu[c].u_scu.valid_q;
    assign coll_released[NumVcu+c] = u_collect.g_scu[c].u_scu.released_q;
    assign coll_warp[NumVcu+c]     = u_collect.g_scu[c].u_scu.warp_q;
    assign coll_op[NumVcu+c]       = u_collect.g_scu[c].u_scu.op_q;
    assign coll_dst[NumVcu+c]      = u_collect.g_scu[c].u_scu.dst_q;
    assign coll_mask[NumVcu+c]     = u_collect.g_scu[c].u_scu.mask_q;
    assign coll_src[NumVcu+c]      = u_collect.g_scu[c].u_scu.src_q;
    assign coll_src_reg[NumVcu+c]  = u_collect.g_scu[c].u_scu.src_reg_q;
    assign coll_want[NumVcu+c]     = u_collect.g_scu[c].u_scu.want_q;
    assign coll_bank[NumVcu+c]     = u_collect.g_scu[c].u_scu.bank_q;
    assign coll_row[NumVcu+c]      = u_collect.g_scu[c].u_scu.row_q;
    assign coll_rvalid[NumVcu+c]   = u_collect.g_scu[c].u_scu.rvalid_q;
  end

  // ==========================================================================
  // Writeback queues and lanes
  // ==========================================================================

  typedef logic [$clog2(QueueSlots)-1:0] slot_ptr_t;
  typedef logic [$clog2(FifoDepth)-1:0]  fifo_ptr_t;

  slot_ptr_t  [NumWbPorts-1:0]                  queue_write;
  slot_ptr_t  [NumWbPorts-1:0]                  queue_head;
  slot_ptr_t  [NumWbPorts-1:0]                  queue_oldest;
  logic       [NumWbPorts-1:0][2:0]             queue_used;
  logic       [NumWbPorts-1:0][2:0]             queue_waiting;
  warp_t      [NumWbPorts-1:0][QueueSlots-1:0]  queue_warp;
  reg_t       [NumWbPorts-1:0][QueueSlots-1:0]  queue_dst;
  lane_mask_t [NumWbPorts-1:0][QueueSlots-1:0]  queue_mask;
  logic       [NumWbPorts-1:0][QueueSlots-1:0]  queue_wait;

  for (genvar p = 0; p < NumWbPorts; p++) begin : g_queue
    assign queue_write[p]   = u_wb.g_port[p].u_queue.write_ptr_q;
    assign queue_head[p]    = u_wb.g_port[p].u_queue.head_ptr_q;
    assign queue_oldest[p]  = u_wb.g_port[p].u_queue.oldest_ptr_q;
    assign queue_used[p]    = 3'(u_wb.g_port[p].u_queue.used_q);
    assign queue_waiting[p] = 3'(u_wb.g_port[p].u_queue.waiting_q);
    for (genvar s = 0; s < QueueSlots; s++) begin : g_slot
      slot_ptr_t distance;
      assign queue_warp[p][s] = u_wb.g_port[p].u_queue.tag_q[s].warp;
      assign queue_dst[p][s]  = u_wb.g_port[p].u_queue.tag_q[s].dst;
      assign queue_mask[p][s] = u_wb.g_port[p].u_queue.tag_q[s].mask;
      assign distance         = (slot_ptr_t'(s) >= queue_head[p])
                              ? slot_ptr_t'(s) - queue_head[p]
                              : slot_ptr_t'(s) + slot_ptr_t'(QueueSlots) - queue_head[p];
      assign queue_wait[p][s] = 3'(distance) < queue_waiting[p];
    end
  end

  fifo_ptr_t  [NumSpipes-1:0]                 fifo_write;
  fifo_ptr_t  [NumSpipes-1:0]                 fifo_read;
  logic       [NumSpipes-1:0][4:0]            fifo_count;
  ttc_sres_t  [NumSpipes-1:0][FifoDepth-1:0]  fifo_entry;
  logic       [NumSpipes-1:0][FifoDepth-1:0]  fifo_held;
  logic       [NumSpipes-1:0][3:0]            credit_collect;
  logic       [NumSpipes-1:0]                 credit_return;

  for (genvar p = 0; p < NumSpipes; p++) begin : g_fifo
    assign fifo_write[p]     = u_wb.g_spipe[p].u_queue.write_ptr_q;
    assign fifo_read[p]      = u_wb.g_spipe[p].u_queue.read_ptr_q;
    assign fifo_count[p]     = 5'(u_wb.g_spipe[p].u_queue.count_q);
    assign credit_collect[p] = 4'(u_collect.credit_q[p]);
    assign credit_return[p]  = u_wb.credit_q[p];
    for (genvar e = 0; e < FifoDepth; e++) begin : g_entry
      fifo_ptr_t distance;
      assign fifo_entry[p][e] = u_wb.g_spipe[p].u_queue.entry_q[e];
      assign distance         = fifo_ptr_t'(e) - fifo_read[p];
      assign fifo_held[p][e]  = 5'(distance) < fifo_count[p];
    end
  end

  logic       [NumWrSources-1:0] lane_active;
  logic       [NumWrSources-1:0] lane_write;
  logic       [NumWrSources-1:0] lane_exp_read;
  quad_mask_t [NumWrSources-1:0] lane_quads;
  bank_t      [NumWrSources-1:0] lane_bank;
  row_t       [NumWrSources-1:0] lane_row;
  warp_t      [NumWrSources-1:0] lane_warp;
  reg_t       [NumWrSources-1:0] lane_dst;
  logic       [NumWrSources-1:0] done_valid;
  warp_t      [NumWrSources-1:0] done_warp;
  reg_t       [NumWrSources-1:0] done_dst;

  // Lane states: idle 000, write 001, expansion read 011, expansion merge 100
  logic       [NumWrSources-1:0] lane_legal;

  for (genvar i = 0; i < NumWrSources; i++) begin : g_lane
    logic [2:0] state;
    assign state            = 3'(u_wb.g_lane[i].u_lane.state_q);
    assign lane_legal[i]    = state inside {3'b000, 3'b001, 3'b011, 3'b100};
    assign lane_active[i]   = state != 3'b000;
    assign lane_write[i]    = state == 3'b001;
    assign lane_exp_read[i] = state == 3'b011;
    assign lane_quads[i]    = u_wb.g_lane[i].u_lane.quads_q;
    assign lane_bank[i]     = u_wb.g_lane[i].u_lane.bank_q;
    assign lane_row[i]      = u_wb.g_lane[i].u_lane.row_q;
    assign lane_warp[i]     = u_wb.g_lane[i].u_lane.warp_q;
    assign lane_dst[i]      = u_wb.g_lane[i].u_lane.dst_q;
    assign done_valid[i]    = u_wb.g_lane[i].u_lane.done_valid_q;
    assign done_warp[i]     = u_wb.g_lane[i].u_lane.done_q.warp;
    assign done_dst[i]      = u_wb.g_lane[i].u_lane.done_q.dst;
  end

  // ==========================================================================
  // Tokens in transit, counted from the ports
  // ==========================================================================

  // Execution units: a dispatch with a destination adds one, a result taken
  // by a writeback port removes it. Scalar pipelines: a request adds one, a
  // result removes it.
  logic          [NumPorts-1:0]   port_hs;
  ttc_dispatch_t [NumPorts-1:0]   port_payload;
  logic          [NumWbPorts-1:0] wb_push;
  ttc_wb_t       [NumWbPorts-1:0] wb_data;
  logic          [NumSpipes-1:0]  sreq_valid;
  ttc_sreq_t     [NumSpipes-1:0]  sreq;
  logic          [NumSpipes-1:0]  sres_valid;
  ttc_sres_t     [NumSpipes-1:0]  sres;

  assign port_hs      = u_collect.port_hs;
  assign port_payload = u_collect.port_payload;
  assign wb_push      = u_wb.wb_valid_i & u_wb.wb_ready_o;
  assign wb_data      = u_wb.wb_i;
  assign sreq_valid   = u_collect.sreq_valid_o;
  assign sreq         = u_collect.sreq_o;
  assign sres_valid   = u_wb.sres_valid_i;
  assign sres         = u_wb.sres_i;

  transit_t [NumWarps-1:0][NumRegs-1:0] exec_q;
  transit_t [NumWarps-1:0][NumRegs-1:0] stray_q;
  transit_t [NumWarps-1:0][NumRegs-1:0] spipe_q;
  flight_t  [NumSpipes-1:0]             flight_q;

  // A result that no dispatch owes breaks the writeback rule, and the block
  // drops it. It is counted apart until the drop, and the token checks of
  // its register wait for that.
  logic  [NumWrSources-1:0] drop;
  warp_t [NumWrSources-1:0] drop_warp;
  reg_t  [NumWrSources-1:0] drop_dst;

  assign drop      = u_wb.drop;
  assign drop_warp = u_wb.head_warp;
  assign drop_dst  = u_wb.head_dst;

  function automatic transit_t exec_next(warp_t warp, reg_t register, transit_t count);
    transit_t next;
    next = count;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (port_hs[p] && writes_register(port_payload[p].op) && port_payload[p].warp == warp
          && port_payload[p].dst == register) begin
        next = next + transit_t'(1);
      end
    end
    for (int unsigned p = 0; p < NumWbPorts; p++) begin
      if (wb_push[p] && wb_data[p].warp == warp && wb_data[p].dst == register
          && count != '0) begin
        next = next - transit_t'(1);
      end
    end
    return next;
  endfunction

  function automatic transit_t stray_next(warp_t warp, reg_t register, transit_t exec,
                                          transit_t count);
    transit_t next;
    next = count;
    for (int unsigned p = 0; p < NumWbPorts; p++) begin
      if (wb_push[p] && wb_data[p].warp == warp && wb_data[p].dst == register
          && exec == '0 && next != '1) begin
        next = next + transit_t'(1);
      end
    end
    for (int unsigned i = 0; i < NumWrSources; i++) begin
      if (drop[i] && drop_warp[i] == warp && drop_dst[i] == register && next != '0) begin
        next = next - transit_t'(1);
      end
    end
    return next;
  endfunction

  function automatic transit_t spipe_next(warp_t warp, reg_t register, transit_t count);
    transit_t next;
    next = count;
    for (int unsigned p = 0; p < NumSpipes; p++) begin
      if (sreq_valid[p] && sreq[p].warp == warp && sreq[p].dst == register) begin
        next = next + transit_t'(1);
      end
      if (sres_valid[p] && sres[p].warp == warp && sres[p].dst == register) begin
        next = next - transit_t'(1);
      end
    end
    return next;
  endfunction

  // Only the registers that an event names change, so simulation updates
  // those alone. The proofs follow the tracked register.
  localparam int unsigned NumEvents = NumPorts + NumWbPorts + 2 * NumSpipes + NumWrSources;

  transit_t [NumWarps-1:0][NumRegs-1:0] exec_d;
  transit_t [NumWarps-1:0][NumRegs-1:0] stray_d;
  transit_t [NumWarps-1:0][NumRegs-1:0] spipe_d;
  logic     [NumEvents-1:0]             event_valid;
  warp_t    [NumEvents-1:0]             event_warp;
  reg_t     [NumEvents-1:0]             event_reg;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      event_valid[p] = port_hs[p];
      event_warp[p]  = port_payload[p].warp;
      event_reg[p]   = port_payload[p].dst;
    end
    for (int unsigned p = 0; p < NumWbPorts; p++) begin
      event_valid[NumPorts+p] = wb_push[p];
      event_warp[NumPorts+p]  = wb_data[p].warp;
      event_reg[NumPorts+p]   = wb_data[p].dst;
    end
    for (int unsigned p = 0; p < NumSpipes; p++) begin
      event_valid[NumPorts+NumWbPorts+2*p]   = sreq_valid[p];
      event_warp[NumPorts+NumWbPorts+2*p]    = sreq[p].warp;
      event_reg[NumPorts+NumWbPorts+2*p]     = sreq[p].dst;
      event_valid[NumPorts+NumWbPorts+2*p+1] = sres_valid[p];
      event_warp[NumPorts+NumWbPorts+2*p+1]  = sres[p].warp;
      event_reg[NumPorts+NumWbPorts+2*p+1]   = sres[p].dst;
    end
    for (int unsigned i = 0; i < NumWrSources; i++) begin
      event_valid[NumPorts+NumWbPorts+2*NumSpipes+i] = drop[i];
      event_warp[NumPorts+NumWbPorts+2*NumSpipes+i]  = drop_warp[i];
      event_reg[NumPorts+NumWbPorts+2*NumSpipes+i]   = drop_dst[i];
    end

    exec_d  = exec_q;
    stray_d = stray_q;
    spipe_d = spipe_q;
    if (AllRegisters) begin
      for (int unsigned e = 0; e < NumEvents; e++) begin
        if (event_valid[e]) begin
          exec_d[event_warp[e]][event_reg[e]] =
            exec_next(event_warp[e], event_reg[e], exec_q[event_warp[e]][event_reg[e]]);
          stray_d[event_warp[e]][event_reg[e]] =
            stray_next(event_warp[e], event_reg[e], exec_q[event_warp[e]][event_reg[e]],
                       stray_q[event_warp[e]][event_reg[e]]);
          spipe_d[event_warp[e]][event_reg[e]] =
            spipe_next(event_warp[e], event_reg[e], spipe_q[event_warp[e]][event_reg[e]]);
        end
      end
    end else begin
      exec_d[track_warp_i][track_reg_i] =
        exec_next(track_warp_i, track_reg_i, exec_q[track_warp_i][track_reg_i]);
      stray_d[track_warp_i][track_reg_i] =
        stray_next(track_warp_i, track_reg_i, exec_q[track_warp_i][track_reg_i],
                   stray_q[track_warp_i][track_reg_i]);
      spipe_d[track_warp_i][track_reg_i] =
        spipe_next(track_warp_i, track_reg_i, spipe_q[track_warp_i][track_reg_i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exec_q   <= '0;
      stray_q  <= '0;
      spipe_q  <= '0;
      flight_q <= '0;
    end else begin
      exec_q  <= exec_d;
      stray_q <= stray_d;
      spipe_q <= spipe_d;
      for (int unsigned p = 0; p < NumSpipes; p++) begin
        flight_q[p] <= flight_q[p] + flight_t'(sreq_valid[p]) - flight_t'(sres_valid[p]);
      end
    end
  end

  // ==========================================================================
  // Token places
  // ==========================================================================

  logic       [NumPlaces-1:0] place_valid;
  warp_t      [NumPlaces-1:0] place_warp;
  reg_t       [NumPlaces-1:0] place_reg;
  logic       [NumPlaces-1:0] place_mask_ok;

  always_comb begin
    place_valid   = '0;
    place_warp    = '0;
    place_reg     = '0;
    place_mask_ok = '1;
    // Every scalar collector instruction writes its destination
    for (int unsigned c = 0; c < NumColl; c++) begin
      place_valid[c]   = coll_valid[c] && (c >= NumVcu || writes_register(coll_op[c]));
      place_warp[c]    = coll_warp[c];
      place_reg[c]     = coll_dst[c];
      place_mask_ok[c] = coll_mask[c] != '0;
    end
    for (int unsigned p = 0; p < NumSpipes; p++) begin
      place_valid[PlaceSreq+p]   = sreq_valid[p];
      place_warp[PlaceSreq+p]    = sreq[p].warp;
      place_reg[PlaceSreq+p]     = sreq[p].dst;
      place_mask_ok[PlaceSreq+p] = sreq[p].mask != '0;
      for (int unsigned e = 0; e < FifoDepth; e++) begin
        place_valid[PlaceFifo+p*FifoDepth+e]   = fifo_held[p][e];
        place_warp[PlaceFifo+p*FifoDepth+e]    = fifo_entry[p][e].warp;
        place_reg[PlaceFifo+p*FifoDepth+e]     = fifo_entry[p][e].dst;
        place_mask_ok[PlaceFifo+p*FifoDepth+e] = fifo_entry[p][e].mask != '0;
      end
    end
    for (int unsigned p = 0; p < NumWbPorts; p++) begin
      for (int unsigned s = 0; s < QueueSlots; s++) begin
        place_valid[PlaceQueue+p*QueueSlots+s]   = queue_wait[p][s];
        place_warp[PlaceQueue+p*QueueSlots+s]    = queue_warp[p][s];
        place_reg[PlaceQueue+p*QueueSlots+s]     = queue_dst[p][s];
        place_mask_ok[PlaceQueue+p*QueueSlots+s] = queue_mask[p][s] != '0;
      end
    end
    for (int unsigned i = 0; i < NumWrSources; i++) begin
      place_valid[PlaceLane+i]   = lane_active[i];
      place_warp[PlaceLane+i]    = lane_warp[i];
      place_reg[PlaceLane+i]     = lane_dst[i];
      place_mask_ok[PlaceLane+i] = !lane_write[i] || lane_quads[i] != '0;
    end
  end

  // Places that hold the tracked register, for reading proof traces
  (* keep *) logic [NumPlaces-1:0] place_tracked;

  always_comb begin
    for (int unsigned l = 0; l < NumPlaces; l++) begin
      place_tracked[l] = place_valid[l] && place_warp[l] == track_warp_i
                      && place_reg[l] == track_reg_i;
    end
  end

  (* keep *) logic [NumColl-1:0] reader_tracked;

  always_comb begin
    for (int unsigned c = 0; c < NumColl; c++) begin
      reader_tracked[c] = 1'b0;
      for (int unsigned s = 0; s < NumSrc; s++) begin
        reader_tracked[c] = reader_tracked[c]
                         || (coll_src_reg[c][s] && coll_src[c][s] == track_reg_i);
      end
      reader_tracked[c] = reader_tracked[c] && coll_valid[c] && !coll_released[c]
                       && coll_warp[c] == track_warp_i;
    end
  end

  // ==========================================================================
  // Per-register checks
  // ==========================================================================

  // Bits of a failed check, in the order of the assertions below
  localparam int unsigned NumRegChecks = 7;

  typedef logic [NumRegChecks-1:0] reg_fail_t;

  typedef logic [5:0] tally_t;

  function automatic reg_fail_t check_register(warp_t warp, reg_t register);
    reg_fail_t fail;
    tally_t    tokens;
    tally_t    done;
    tally_t    readers;
    tally_t    coll_tokens;
    logic      record_dst;
    logic      record_src;
    logic      pending;
    logic      mask_ok;

    tokens      = tally_t'(exec_q[warp][register]) + tally_t'(spipe_q[warp][register]);
    coll_tokens = '0;
    mask_ok     = 1'b1;
    for (int unsigned l = 0; l < NumPlaces; l++) begin
      if (place_valid[l] && place_warp[l] == warp && place_reg[l] == register) begin
        tokens  = tokens + tally_t'(1);
        mask_ok = mask_ok && place_mask_ok[l];
        if (l < NumColl) begin
          coll_tokens = coll_tokens + tally_t'(1);
        end
      end
    end

    done = '0;
    for (int unsigned i = 0; i < NumWrSources; i++) begin
      if (done_valid[i] && done_warp[i] == warp && done_dst[i] == register) begin
        done = done + tally_t'(1);
      end
    end

    readers = '0;
    for (int unsigned c = 0; c < NumColl; c++) begin
      logic names;
      names = 1'b0;
      for (int unsigned s = 0; s < NumSrc; s++) begin
        names = names || (coll_src_reg[c][s] && coll_src[c][s] == register);
      end
      if (coll_valid[c] && !coll_released[c] && coll_warp[c] == warp && names) begin
        readers = readers + tally_t'(1);
      end
    end

    record_dst = 1'b0;
    record_src = 1'b0;
    for (int unsigned k = 0; k < NumIssue; k++) begin
      if (u_scoreboard.rec_valid_q[k] && u_scoreboard.rec_q[k].warp == warp) begin
        record_dst = record_dst
                  || (u_scoreboard.rec_q[k].dst_valid && u_scoreboard.rec_q[k].dst == register);
        for (int unsigned s = 0; s < NumSrc; s++) begin
          record_src = record_src || (u_scoreboard.rec_q[k].src_reg[s]
                                      && u_scoreboard.rec_q[k].src[s] == register);
        end
      end
    end
    pending = u_scoreboard.write_q[warp][register] || record_dst;

    // One writer token at most, held exactly while the order checker has a
    // writer with a write left
    fail[0] = tokens + done > tally_t'(1);
    fail[1] = writer_i[warp][register] != (tokens != '0);
    // The pending-write bit covers the writer and the cycle of its completion
    fail[2] = pending != (writer_i[warp][register] || done != '0);
    fail[3] = record_dst && (u_scoreboard.write_q[warp][register] || coll_tokens != tally_t'(1));
    fail[4] = done != '0 && !u_scoreboard.write_q[warp][register];
    // Every token place has a result with active lanes
    fail[5] = !mask_ok;
    // The pending-read count is the collectors of the warp that still have to
    // read the register
    fail[6] = tally_t'(u_scoreboard.reads_q[warp][register]) + tally_t'(record_src) != readers;
    if (stray_q[warp][register] != '0) begin
      fail[5:0] = '0;
    end
    return fail;
  endfunction

  // Simulation checks a window of registers each cycle and moves it on, so
  // every register is checked once every few dozen cycles at the full size.
  localparam int unsigned NumAll    = NumWarps * NumRegs;
  localparam int unsigned PerCycle  = (NumAll < 32) ? NumAll : 32;
  localparam int unsigned ScanWidth = $clog2(NumAll);

  typedef logic [ScanWidth-1:0] scan_t;

  reg_fail_t reg_fail;
  scan_t     scan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
    end else begin
      scan_q <= scan_q + scan_t'(PerCycle);
    end
  end

  always_comb begin
    reg_fail = '0;
    if (AllRegisters) begin
      for (int unsigned k = 0; k < PerCycle; k++) begin
        scan_t index;
        index    = scan_q + scan_t'(k);
        reg_fail = reg_fail | check_register(warp_t'(index >> RegWidth), reg_t'(index));
      end
    end else begin
      reg_fail = check_register(track_warp_i, track_reg_i);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  p_token_single  : assert property (@(posedge clk_i) disable iff (!rst_ni) !reg_fail[0]);
  p_token_writer  : assert property (@(posedge clk_i) disable iff (!rst_ni) !reg_fail[1]);
  p_pending_write : assert property (@(posedge clk_i) disable iff (!rst_ni) !reg_fail[2]);
  p_record_write  : assert property (@(posedge clk_i) disable iff (!rst_ni) !reg_fail[3]);
  p_done_pending  : assert property (@(posedge clk_i) disable iff (!rst_ni) !reg_fail[4]);
  p_token_mask    : assert property (@(posedge clk_i) disable iff (!rst_ni) !reg_fail[5]);
  p_pending_reads : assert property (@(posedge clk_i) disable iff (!rst_ni) !reg_fail[6]);

  // Collector sources
  for (genvar c = 0; c < NumColl; c++) begin : g_coll
    p_coll_record : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !coll_valid[c] || (warp_i[c] == coll_warp[c] && src_i[c] == coll_src[c]));

    p_coll_mask : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !coll_valid[c] || coll_mask[c] != '0);

    for (genvar s = 0; s < NumSrc; s++) begin : g_src
      logic wanted;
      logic in_scope;

      assign wanted   = coll_want[c][s] != '0;
      assign in_scope = AllRegisters
                     || (coll_warp[c] == track_warp_i && coll_src[c][s] == track_reg_i);

      p_read_state : assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_i[c][s] == (coll_valid[c] && wanted && in_scope));

      p_read_home : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !wanted || (coll_valid[c] && !coll_released[c] && coll_src_reg[c][s]
                    && coll_rvalid[c][s]
                    && coll_bank[c][s] == home_bank(coll_warp[c], coll_src[c][s])
                    && coll_row[c][s] == home_row(coll_warp[c], coll_src[c][s])));

      p_read_quiet : assert property (@(posedge clk_i) disable iff (!rst_ni)
        wanted || !coll_rvalid[c][s]);

      p_read_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(read_i[c][s] && blocked_i[c][s]));

      // A source older than the writer of its register belongs to that writer
      p_older_own : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !older_i[c][s] || (read_i[c][s] && writes_register(coll_op[c])
                           && coll_dst[c] == coll_src[c][s]));
    end
  end

  // Dispatch ports keep a released collector of their class
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic [NumVcu-1:0] bound;
    logic [NumVcu-1:0] class_ok;

    assign bound = u_collect.port_bind_q[p];

    always_comb begin
      for (int unsigned c = 0; c < NumVcu; c++) begin
        class_ok[c] = (p == 2) ? u_collect.vcu_class[c] == CLS_SFU
                    : (p == 3) ? u_collect.vcu_class[c] == CLS_MEM
                    :            u_collect.vcu_class[c] == CLS_ALU;
      end
    end

    p_bind_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bound & (bound - 1'b1)) == '0 && (bound & ~(u_collect.vcu_ready & class_ok)) == '0);
  end

  p_bind_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_collect.port_bind_q[0] & u_collect.port_bind_q[1]) == '0);

  // Scalar collector ages form an order, so a complete collector always has
  // an oldest one to take the next scalar issue
  logic scu_order;

  always_comb begin
    scu_order = 1'b1;
    for (int unsigned i = 0; i < NumScu; i++) begin
      for (int unsigned j = 0; j < NumScu; j++) begin
        for (int unsigned k = 0; k < NumScu; k++) begin
          if (u_collect.scu_older[i][j] && u_collect.scu_older[j][k] && !u_collect.scu_older[i][k]) begin
            scu_order = 1'b0;
          end
        end
      end
    end
  end

  p_scu_order : assert property (@(posedge clk_i) disable iff (!rst_ni) scu_order);

  // Writeback port queues: one slot under request while the lane is busy
  for (genvar p = 0; p < NumWbPorts; p++) begin : g_assert_queue
    p_queue_counts : assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_used[p] <= 3'(QueueSlots) && queue_waiting[p] <= queue_used[p]
      && queue_used[p] - queue_waiting[p] == 3'(lane_active[p]));

    p_queue_pointers : assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_write[p] < slot_ptr_t'(QueueSlots) && queue_head[p] < slot_ptr_t'(QueueSlots)
      && queue_oldest[p] < slot_ptr_t'(QueueSlots)
      && 3'(queue_write[p]) == (3'(queue_head[p]) + queue_waiting[p]) % 3'(QueueSlots)
      && 3'(queue_head[p]) == (3'(queue_oldest[p]) + 3'(lane_active[p])) % 3'(QueueSlots));
  end

  // Scalar result queues and the credits around the pipelines
  for (genvar p = 0; p < NumSpipes; p++) begin : g_assert_fifo
    p_fifo_pointers : assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_count[p] <= 5'(FifoDepth) && fifo_write[p] == fifo_read[p] + fifo_ptr_t'(fifo_count[p]));

    p_credit_sum : assert property (@(posedge clk_i) disable iff (!rst_ni)
      5'(credit_collect[p]) + 5'(sreq_valid[p]) + 5'(flight_q[p]) + fifo_count[p]
      + 5'(credit_return[p]) == 5'(FifoDepth));
  end

  // Writeback lanes write the home row of their register
  for (genvar i = 0; i < NumWrSources; i++) begin : g_assert_lane
    p_lane_state : assert property (@(posedge clk_i) disable iff (!rst_ni) lane_legal[i]);

    p_lane_home : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lane_active[i] || (lane_bank[i] == home_bank(lane_warp[i], lane_dst[i])
                          && lane_row[i] == home_row(lane_warp[i], lane_dst[i])
                          && (!lane_exp_read[i] || lane_quads[i] == quad_mask_t'(1))));
  end

endmodule
