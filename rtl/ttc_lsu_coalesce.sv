// ============================================================================
// ttc_lsu_coalesce.sv
// Global instruction queue, sector coalescing and store merge
// ============================================================================

module ttc_lsu_coalesce
  import ttc_lsu_pkg::*;
#(
  parameter ttc_lsu_cfg_t Cfg = ttc_lsu_pkg::LsuCfg
) (
  input logic clk_i,
  // The reset also disables the assertions, which read it as a sync net
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Global instructions from the intake
  input  logic           op_valid_i,
  output logic           op_ready_o,
  input  lsu_global_op_t op_i,

  // Gather slot allocation
  input  logic           slot_free_i,
  input  slot_t          slot_id_i,
  output logic           slot_alloc_o,
  output lsu_slot_info_t slot_info_o,

  // Sector requests to the outstanding table
  output logic            sreq_valid_o,
  input  logic            sreq_ready_i,
  output lsu_sector_req_t sreq_o,

  // Completion
  output logic          slot_fin_o,
  output slot_t         slot_fin_id_o,
  output lsu_count_ev_t store_fin_o,

  output logic      idle_o,
  output lsu_stat_t stat_o
);

  // verilog_format: off
  localparam int unsigned NumLanes   = LaneCount;
  localparam int unsigned NumBytes   = SectorSize;
  localparam int unsigned NumPairs   = NumLanes * (NumLanes - 1) / 2;
  localparam int unsigned WordSelect = SectorOffWidth - BankLsb;

  typedef logic [NumPairs-1:0]   pair_mask_t;
  typedef logic [WordBytes-1:0]  byte_mask_t;
  typedef logic [WordSelect-1:0] word_select_t;
  typedef logic [7:0]            byte_value_t;
  // verilog_format: on

  // Instruction as the loop and stage M hold it. Store data is replicated
  // across its word so that every byte lane of the merge reads its own byte.
  typedef struct packed {
    lsu_warp_t                    warp;
    logic                         store;
    lsu_size_e                    size;
    logic                         epoch;
    slot_t                        slot;
    sector_off_t [NumLanes-1:0]   offset;
    lsu_word_t [NumLanes-1:0]     data;
  } stage_op_t;

  // Position of the lane pair (i, j), i > j, in the relation vector
  function automatic int unsigned pair(int unsigned i, int unsigned j);
    return i * (i - 1) / 2 + j;
  endfunction

  // Bytes of its word that a store lane writes
  function automatic byte_mask_t bytes_of(lsu_size_e size, logic [1:0] offset);
    case (size)
      Size8:   return byte_mask_t'(1) << offset;
      Size16:  return offset[1] ? byte_mask_t'(4'b1100) : byte_mask_t'(4'b0011);
      default: return '1;
    endcase
  endfunction

  function automatic lsu_word_t replicate(lsu_size_e size, lsu_word_t data);
    case (size)
      Size8:   return {4{data[7:0]}};
      Size16:  return {2{data[15:0]}};
      default: return data;
    endcase
  endfunction

  // ==========================================================================
  // Instruction queue
  // ==========================================================================

  logic           queue_full;
  logic           head_valid;
  logic           head_pop;
  lsu_global_op_t head;

  ttc_fifo #(
    .entry_t (lsu_global_op_t),
    .Depth   (Cfg.GlobalDepth)
  ) u_queue (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (op_valid_i && !queue_full),
    .data_i  (op_i),
    .full_o  (queue_full),
    .pop_i   (head_pop),
    .valid_o (head_valid),
    .data_o  (head)
  );

  assign op_ready_o = !queue_full;

  // ==========================================================================
  // Queue head: slot and lane relations
  // ==========================================================================

  pair_mask_t                same_sector;
  stage_op_t                 head_op;
  sector_t    [NumLanes-1:0] head_sector;
  logic                      loop_frees;
  logic                      enter;

  always_comb begin
    for (int unsigned i = 0; i < NumLanes; i++) begin
      head_sector[i] = head.addr[i][AddrBits-1:SectorOffWidth];
    end

    for (int unsigned i = 1; i < NumLanes; i++) begin
      for (int unsigned j = 0; j < i; j++) begin
        same_sector[pair(i, j)] = head_sector[i] == head_sector[j];
      end
    end

    head_op.warp  = head.warp;
    head_op.store = head.store;
    head_op.size  = head.size;
    head_op.epoch = head.epoch;
    head_op.slot  = head.store ? '0 : slot_id_i;
    for (int unsigned i = 0; i < NumLanes; i++) begin
      head_op.offset[i] = head.addr[i][SectorOffWidth-1:0];
      head_op.data[i]   = replicate(head.size, head.data[i]);
    end
  end

  // A load enters only together with its gather slot
  assign enter    = head_valid && loop_frees && (head.store || slot_free_i);
  assign head_pop = enter;

  assign slot_alloc_o = enter && !head.store;

  always_comb begin
    slot_info_o.warp  = head.warp;
    slot_info_o.dst   = head.dst;
    slot_info_o.epoch = head.epoch;
    slot_info_o.size  = head.size;
    slot_info_o.sign  = head.sign;
    slot_info_o.mask  = head.mask;
    slot_info_o.fail  = head.fail;
    for (int unsigned i = 0; i < NumLanes; i++) begin
      slot_info_o.offset[i] = head_op.offset[i];
    end
  end

  // ==========================================================================
  // Sector loop
  // ==========================================================================

  logic                      loop_valid_q;
  lane_mask_t                pending_q;
  pair_mask_t                same_q;
  stage_op_t                 loop_op_q;
  sector_t    [NumLanes-1:0] sector_q;

  lane_mask_t                leader;
  lane_mask_t                served;
  lane_mask_t                remaining;
  logic                      last;
  sector_t                   leader_sector;
  logic                      m_moves;

  // The leader is the lowest pending lane, and every pending lane in its
  // sector is served
  always_comb begin
    logic below;
    below = 1'b0;
    for (int unsigned i = 0; i < NumLanes; i++) begin
      leader[i] = pending_q[i] && !below;
      below |= pending_q[i];
    end

    for (int unsigned i = 0; i < NumLanes; i++) begin
      logic on_leader;
      on_leader = leader[i];
      for (int unsigned j = 0; j < i; j++) begin
        on_leader |= leader[j] && same_q[pair(i, j)];
      end
      served[i] = pending_q[i] && on_leader;
    end

    remaining = pending_q & ~served;
    last      = remaining == '0;
  end

  always_comb begin
    leader_sector = '0;
    for (int unsigned i = 0; i < NumLanes; i++) begin
      leader_sector |= leader[i] ? sector_q[i] : '0;
    end
  end

  assign loop_frees = !loop_valid_q || (m_moves && last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_valid_q <= 1'b0;
      pending_q    <= '0;
    end else if (enter) begin
      loop_valid_q <= 1'b1;
      pending_q    <= head.live;
    end else if (loop_valid_q && m_moves) begin
      loop_valid_q <= !last;
      pending_q    <= remaining;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enter) begin
      same_q    <= same_sector;
      loop_op_q <= head_op;
      sector_q  <= head_sector;
    end
  end

  // ==========================================================================
  // Stage M: sector request and store merge
  // ==========================================================================

  logic       m_valid_q;
  logic       m_empty_q;
  logic       m_last_q;
  lane_mask_t m_served_q;
  sector_t    m_sector_q;
  stage_op_t  m_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q  <= 1'b0;
      m_empty_q  <= 1'b0;
      m_last_q   <= 1'b0;
      m_served_q <= '0;
    end else if (m_moves) begin
      m_valid_q  <= loop_valid_q;
      m_empty_q  <= loop_valid_q && (pending_q == '0);
      m_last_q   <= loop_valid_q && last;
      m_served_q <= loop_valid_q ? served : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_moves && loop_valid_q) begin
      m_sector_q <= leader_sector;
      m_op_q     <= loop_op_q;
    end
  end

  // Highest served lane wins each byte. The writers of a byte are reduced by
  // a tree of pairs in which the higher lane wins, log2(NumLanes) levels deep,
  // because a scan down from the top lane does not fit the cycle at full size.
  byte_mask_t   [NumLanes-1:0]               lane_bytes;
  word_select_t [NumBytes-1:0]               byte_word;
  logic         [NumBytes-1:0][NumLanes-1:0] writers;
  sector_data_t                              merged_data;
  sector_strb_t                              merged_strb;

  always_comb begin
    for (int unsigned i = 0; i < NumLanes; i++) begin
      lane_bytes[i] = '0;
      if (m_op_q.store && m_served_q[i]) begin
        lane_bytes[i] = bytes_of(m_op_q.size, m_op_q.offset[i][1:0]);
      end
    end

    for (int unsigned b = 0; b < NumBytes; b++) begin
      byte_word[b] = word_select_t'(b / WordBytes);
    end

    for (int unsigned b = 0; b < NumBytes; b++) begin
      for (int unsigned i = 0; i < NumLanes; i++) begin
        writers[b][i] = lane_bytes[i][b%WordBytes]
           && (m_op_q.offset[i][SectorOffWidth-1:BankLsb] == byte_word[b]);
      end
    end
  end

  always_comb begin
    logic        [NumLanes-1:0] found;
    byte_value_t [NumLanes-1:0] value;
    for (int unsigned b = 0; b < NumBytes; b++) begin
      for (int unsigned i = 0; i < NumLanes; i++) begin
        found[i] = writers[b][i];
        value[i] = m_op_q.data[i][8*(b%WordBytes)+:8];
      end
      for (int unsigned width = NumLanes / 2; width >= 1; width = width >> 1) begin
        for (int unsigned i = 0; i < width; i++) begin
          value[i] = found[2*i+1] ? value[2*i+1] : value[2*i];
          found[i] = found[2*i+1] || found[2*i];
        end
      end
      merged_data[8*b+:8] = value[0];
      merged_strb[b]      = found[0];
    end
  end

  assign m_moves      = !m_valid_q || m_empty_q || sreq_ready_i;
  assign sreq_valid_o = m_valid_q && !m_empty_q;

  always_comb begin
    sreq_o.write  = m_op_q.store;
    sreq_o.sector = m_sector_q;
    sreq_o.warp   = m_op_q.warp;
    sreq_o.epoch  = m_op_q.epoch;
    sreq_o.slot   = m_op_q.slot;
    sreq_o.lanes  = m_served_q;
    sreq_o.data   = merged_data;
    sreq_o.strb   = merged_strb;
  end

  // ==========================================================================
  // Completion
  // ==========================================================================

  // An instruction finishes with the allocation of its last sector request,
  // never before, so a gather slot cannot complete with a read still to come
  logic allocates;
  logic finishes;

  assign allocates = sreq_valid_o && sreq_ready_i;
  assign finishes  = m_valid_q && m_last_q && m_moves;

  assign slot_fin_o    = finishes && !m_op_q.store;
  assign slot_fin_id_o = m_op_q.slot;

  always_comb begin
    store_fin_o.valid = finishes && m_op_q.store;
    store_fin_o.warp  = m_op_q.warp;
    store_fin_o.epoch = m_op_q.epoch;
  end

  // ==========================================================================
  // Statistics
  // ==========================================================================

  lane_count_t served_count;

  always_comb begin
    served_count = '0;
    for (int unsigned i = 0; i < NumLanes; i++) begin
      served_count += lane_count_t'(m_served_q[i]);
    end
  end

  always_comb begin
    stat_o              = '0;
    stat_o.lanes_served = allocates ? served_count : '0;
    stat_o.stall_slot   = head_valid && !head.store && !slot_free_i;
  end

  assign idle_o = !head_valid && !loop_valid_q && !m_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == LsuCfg)
    else $fatal(1, "ttc_lsu_coalesce: Cfg must be the package configuration");
    assert (NumLanes >= 2 && (NumLanes & (NumLanes - 1)) == 0)
    else $fatal(1, "ttc_lsu_coalesce: the merge tree needs a power-of-two lane count");
  end

  // Every lane of the request lies in its sector, and no pending lane of
  // that sector is left behind
  function automatic logic served_legal(lane_mask_t serve, lane_mask_t pend,
                                        sector_t [NumLanes-1:0] sectors, sector_t sector);
    logic legal;
    legal = 1'b1;
    for (int unsigned i = 0; i < NumLanes; i++) begin
      if (pend[i] && (sectors[i] == sector) && !serve[i]) legal = 1'b0;
      if (serve[i] && (sectors[i] != sector)) legal = 1'b0;
    end
    return legal;
  endfunction

  a_op_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid_i && !op_ready_o |=> op_valid_i && $stable(op_i));

  a_sreq_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sreq_valid_o && !sreq_ready_i |=> sreq_valid_o && $stable(sreq_o));

  a_pop_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_pop |-> head_valid);

  a_slot_with_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_alloc_o |-> slot_free_i && head_pop);

  a_leader_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    loop_valid_q |-> $onehot0(leader) && (leader & ~pending_q) == '0
    && ((leader != '0) == (pending_q != '0))
    && ((leader - lane_mask_t'(1)) & pending_q) == '0);

  a_served_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
    loop_valid_q |-> (served & ~pending_q) == '0 && (leader & ~served) == '0);

  a_served_sector : assert property (@(posedge clk_i) disable iff (!rst_ni)
    loop_valid_q && pending_q != '0 |-> served_legal(served, pending_q, sector_q, leader_sector));

  a_request_lanes : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sreq_valid_o |-> sreq_o.lanes != '0 && (!sreq_o.write || sreq_o.strb != '0));

  a_empty_silent : assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_valid_q && m_empty_q |-> !sreq_valid_o && m_last_q);

  a_fin_with_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_fin_o || store_fin_o.valid |-> m_valid_q && m_last_q && (m_empty_q || allocates));

  a_fin_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(slot_fin_o && store_fin_o.valid));

  a_known_control : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({op_ready_o, head_pop, slot_alloc_o, sreq_valid_o, slot_fin_o,
                 store_fin_o.valid, loop_valid_q, m_valid_q}));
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
  a_loop_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
    loop_valid_q || pending_q == '0);

  a_m_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_valid_q || (m_served_q == '0 && !m_empty_q && !m_last_q));

  a_m_lanes : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !m_valid_q || (m_empty_q == (m_served_q == '0)));

  // A request that is not the last of its instruction has the rest of the
  // instruction behind it in the loop, on other lanes
  a_m_rest_in_loop : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !m_valid_q || m_last_q || (loop_valid_q && pending_q != '0
                               && (pending_q & m_served_q) == '0));

  // The loop behind a request before the last holds the same instruction,
  // and any other load there has a slot of its own
  a_m_same_op : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !m_valid_q || m_last_q || m_op_q == loop_op_q);

  a_slots_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(m_valid_q && m_last_q && !m_op_q.store && loop_valid_q && !loop_op_q.store)
    || m_op_q.slot != loop_op_q.slot);
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
