// ============================================================================
// ttc_lsu_table_check.sv
// AXI IDs, entry freeing and sector order
// ============================================================================

// Bound into ttc_lsu_top, so the design state behind the invariants is
// reached by upward names. The checker keeps its own table of sector
// requests, filled at allocation from the coalescer's request and moved on
// by the handshakes at the AXI port. An entry is queued until its AR or AW
// is taken, sent until its R or B is taken, answered in the cycle after that
// and free again from the next cycle.
module ttc_lsu_table_check
  import ttc_lsu_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // Allocation
  input  lsu_sector_req_t                  sreq_i,
  input  logic                             ar_push_i,
  input  lsu_ar_t                          ar_i,
  input  logic                             aw_push_i,
  input  lsu_aw_t                          aw_i,

  // AXI port
  input  logic                             arvalid_i,
  input  logic                             arready_i,
  input  axi_id_t                          arid_i,
  input  lsu_addr_t                        araddr_i,
  input  logic                             awvalid_i,
  input  logic                             awready_i,
  input  axi_id_t                          awid_i,
  input  lsu_addr_t                        awaddr_i,
  input  logic                             wvalid_i,
  input  logic                             wready_i,
  input  logic                             rvalid_i,
  input  logic                             rready_i,
  input  axi_id_t                          rid_i,
  input  logic                             bvalid_i,
  input  logic                             bready_i,
  input  axi_id_t                          bid_i,

  // Response lookup
  input  logic                             r_valid_i,
  input  lsu_r_t                           r_i,
  input  logic                             b_valid_i,
  input  lsu_b_t                           b_i,
  input  logic                             beat_valid_i,
  input  lsu_beat_t                        beat_i,
  input  lsu_count_ev_t                    write_done_i,

  // Table state for the other checkers and the harness
  output logic      [LsuCfg.NumEntries-1:0] sent_read_o,
  output logic      [LsuCfg.NumEntries-1:0] sent_write_o,
  output logic      [LsuCfg.NumEntries-1:0] write_busy_o,
  output lsu_warp_t [LsuCfg.NumEntries-1:0] warp_o,
  output logic      [LsuCfg.NumEntries-1:0] epoch_o
);

  // verilog_format: off
  localparam int unsigned NumEntries = LsuCfg.NumEntries;
  localparam int unsigned AxiDepth   = LsuCfg.AxiDepth;
  localparam int unsigned CountWidth = $clog2(NumEntries + 1);
  // verilog_format: on

  typedef logic [NumEntries-1:0] entry_mask_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [1:0] {
    EntryFree     = 2'd0,
    EntryQueued   = 2'd1,
    EntrySent     = 2'd2,
    EntryAnswered = 2'd3
  } entry_state_e;

  function automatic sector_t sector_of(lsu_addr_t addr);
    return addr[AddrBits-1:SectorOffWidth];
  endfunction

  function automatic lsu_addr_t address_of(sector_t sector);
    return {sector, {SectorOffWidth{1'b0}}};
  endfunction

  // Queue position e is held when it lies within count of the read pointer
  function automatic logic held(int unsigned e, int unsigned read_ptr, int unsigned count,
                                int unsigned depth);
    return ((e + depth - read_ptr) % depth) < count;
  endfunction

  // ==========================================================================
  // Table
  // ==========================================================================

  entry_state_e [NumEntries-1:0] state_q;
  entry_mask_t                   write_q;
  entry_mask_t                   w_done_q;
  sector_t      [NumEntries-1:0] sector_q;
  lsu_warp_t    [NumEntries-1:0] warp_q;
  entry_mask_t                   epoch_q;
  slot_t        [NumEntries-1:0] slot_q;
  lane_mask_t   [NumEntries-1:0] lanes_q;

  // One AW sent ahead of its W, or one W ahead of its AW
  logic                          aw_wait_q;
  axi_id_t                       aw_wait_id_q;
  logic                          w_ahead_q;

  entry_mask_t                   busy;
  entry_mask_t                   sent_read;
  entry_mask_t                   sent_write;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      busy[e]       = state_q[e] != EntryFree;
      sent_read[e]  = state_q[e] == EntrySent && !write_q[e];
      sent_write[e] = state_q[e] == EntrySent && write_q[e] && w_done_q[e];
    end
  end

  assign sent_read_o  = sent_read;
  assign sent_write_o = sent_write;
  assign write_busy_o = busy & write_q;
  assign warp_o       = warp_q;
  assign epoch_o      = epoch_q;

  // ==========================================================================
  // Events
  // ==========================================================================

  logic    alloc;
  axi_id_t alloc_id;
  logic    ar_take;
  logic    aw_take;
  logic    w_take;
  logic    r_take;
  logic    b_take;
  logic    r_answers;
  logic    b_answers;
  logic    r_frees;
  logic    b_frees;
  axi_id_t w_id;
  logic    w_pairs;

  assign alloc    = ar_push_i || aw_push_i;
  assign alloc_id = aw_push_i ? aw_i.id : ar_i.id;
  assign ar_take  = arvalid_i && arready_i;
  assign aw_take  = awvalid_i && awready_i;
  assign w_take   = wvalid_i && wready_i;
  assign r_take   = rvalid_i && rready_i;
  assign b_take   = bvalid_i && bready_i;

  // Any other response is stray and changes nothing
  assign r_answers = r_take && sent_read[rid_i];
  assign b_answers = b_take && sent_write[bid_i];
  assign r_frees   = r_valid_i && state_q[r_i.id] == EntryAnswered && !write_q[r_i.id];
  assign b_frees   = b_valid_i && state_q[b_i.id] == EntryAnswered && write_q[b_i.id];

  // A W goes with the AW taken with it, the AW waiting for it, or the next AW
  assign w_pairs = w_take && (aw_take || aw_wait_q);
  assign w_id    = aw_take ? awid_i : aw_wait_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= '0;
      w_done_q     <= '0;
      aw_wait_q    <= 1'b0;
      aw_wait_id_q <= '0;
      w_ahead_q    <= 1'b0;
    end else begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (alloc && alloc_id == axi_id_t'(e)) begin
          state_q[e]  <= EntryQueued;
          w_done_q[e] <= 1'b0;
        end
        if (ar_take && arid_i == axi_id_t'(e)) begin
          state_q[e] <= EntrySent;
        end
        if (aw_take && awid_i == axi_id_t'(e)) begin
          state_q[e] <= EntrySent;
          if (w_ahead_q) begin
            w_done_q[e] <= 1'b1;
          end
        end
        if (w_pairs && w_id == axi_id_t'(e)) begin
          w_done_q[e] <= 1'b1;
        end
        if ((r_answers && rid_i == axi_id_t'(e)) || (b_answers && bid_i == axi_id_t'(e))) begin
          state_q[e] <= EntryAnswered;
        end
        if ((r_frees && r_i.id == axi_id_t'(e)) || (b_frees && b_i.id == axi_id_t'(e))) begin
          state_q[e] <= EntryFree;
        end
      end

      if (aw_take && !w_take && !w_ahead_q) begin
        aw_wait_q    <= 1'b1;
        aw_wait_id_q <= awid_i;
      end else if (w_take && !aw_take && aw_wait_q) begin
        aw_wait_q <= 1'b0;
      end

      if (w_take && !aw_take && !aw_wait_q) begin
        w_ahead_q <= 1'b1;
      end else if (aw_take && w_ahead_q) begin
        w_ahead_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (alloc && alloc_id == axi_id_t'(e)) begin
        write_q[e]  <= aw_push_i;
        sector_q[e] <= sreq_i.sector;
        warp_q[e]   <= sreq_i.warp;
        epoch_q[e]  <= sreq_i.epoch;
        slot_q[e]   <= sreq_i.slot;
        lanes_q[e]  <= sreq_i.lanes;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // verilog_format: off
  // IDs: an entry is taken only while free, and each request leaves on its
  // channel once, with the sector it was allocated for
  p_alloc_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !alloc || (!(ar_push_i && aw_push_i) && state_q[alloc_id] == EntryFree));

  p_ar_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ar_take || (state_q[arid_i] == EntryQueued && !write_q[arid_i]
                 && araddr_i == address_of(sector_q[arid_i])));

  p_aw_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !aw_take || (state_q[awid_i] == EntryQueued && write_q[awid_i]
                 && awaddr_i == address_of(sector_q[awid_i])));

  p_w_paired : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(aw_take && aw_wait_q) && !(w_take && w_ahead_q));

  // Freeing: a response frees the entry it names at the end of the cycle
  // after its handshake, and the design table holds exactly the busy entries
  p_busy_named : assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_track.busy_q == busy);

  p_beat_named : assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i == r_frees
    && (!r_frees || (beat_i.slot == slot_q[r_i.id] && beat_i.lanes == lanes_q[r_i.id])));

  p_write_done_named : assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_done_i.valid == b_frees
    && (!b_frees || (write_done_i.warp == warp_q[b_i.id] && write_done_i.epoch == epoch_q[b_i.id])));
  // verilog_format: on

  // Sector order at allocation and at the port. A read waits for every write
  // to its sector, and a write for every request to its sector.
  entry_mask_t same_alloc;
  entry_mask_t same_ar;
  entry_mask_t same_aw;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      same_alloc[e] = busy[e] && sector_q[e] == sreq_i.sector;
      same_ar[e]    = busy[e] && e != int'(arid_i) && sector_q[e] == sector_of(araddr_i);
      same_aw[e]    = busy[e] && e != int'(awid_i) && sector_q[e] == sector_of(awaddr_i);
    end
  end

  // verilog_format: off
  p_read_after_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ar_push_i || (same_alloc & write_q) == '0);

  p_write_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !aw_push_i || same_alloc == '0);

  p_ar_hazard : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ar_take || (same_ar & write_q) == '0);

  p_aw_hazard : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !aw_take || same_aw == '0);
  // verilog_format: on

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Entries against the design table
  for (genvar e = 0; e < NumEntries; e++) begin : g_entry
    h_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy[e] || (u_track.entry_q[e].write == write_q[e]
                   && u_track.entry_q[e].sector == sector_q[e]
                   && u_track.entry_q[e].warp == warp_q[e]
                   && u_track.entry_q[e].epoch == epoch_q[e]
                   && u_track.entry_q[e].slot == slot_q[e]
                   && u_track.entry_q[e].lanes == lanes_q[e]));

    // A sent write without its W is the one the AW waits for
    h_w_done : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q[e] == EntrySent && write_q[e] && !w_done_q[e]) == (aw_wait_q && aw_wait_id_q == axi_id_t'(e))
      && (!(w_done_q[e] && busy[e]) || (write_q[e] && state_q[e] != EntryQueued)));

    // An answered entry is the response register of its kind
    h_answered : assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[e] != EntryAnswered
      || (write_q[e] ? (b_valid_i && b_i.id == axi_id_t'(e)) : (r_valid_i && r_i.id == axi_id_t'(e))));
  end

  // A registered response that answers nothing finds no entry of its kind
  // verilog_format: off
  h_stray : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!r_valid_i || state_q[r_i.id] == EntryAnswered || busy == '0)
    && (!b_valid_i || state_q[b_i.id] == EntryAnswered || busy == '0));
  // verilog_format: on

  // AR queue: every held entry is a queued read, once, and every queued read
  // is held
  count_t queued_reads;
  count_t queued_writes;

  always_comb begin
    queued_reads  = '0;
    queued_writes = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      queued_reads  += count_t'(state_q[e] == EntryQueued && !write_q[e]);
      queued_writes += count_t'(state_q[e] == EntryQueued && write_q[e]);
    end
  end

  // verilog_format: off
  h_ar_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_t'(u_axi.u_ar_queue.count_q) == queued_reads);

  h_aw_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_t'(u_axi.u_aw_queue.count_q) == queued_writes + count_t'(aw_wait_q)
    && aw_wait_q == u_axi.aw_taken_q && w_ahead_q == u_axi.w_taken_q
    && (!aw_wait_q || aw_wait_id_q == u_axi.aw_head.id));
  // verilog_format: on

  for (genvar k = 0; k < AxiDepth; k++) begin : g_queue
    logic    ar_held;
    logic    aw_held;
    logic    aw_head;
    axi_id_t ar_id;
    axi_id_t aw_id;

    assign ar_held = held(k, u_axi.u_ar_queue.read_ptr_q, u_axi.u_ar_queue.count_q, AxiDepth);
    assign aw_held = held(k, u_axi.u_aw_queue.read_ptr_q, u_axi.u_aw_queue.count_q, AxiDepth);
    assign aw_head = aw_held && k == int'(u_axi.u_aw_queue.read_ptr_q);
    assign ar_id   = u_axi.u_ar_queue.entry_q[k].id;
    assign aw_id   = u_axi.u_aw_queue.entry_q[k].id;

    h_ar_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ar_held || (state_q[ar_id] == EntryQueued && !write_q[ar_id]
                   && u_axi.u_ar_queue.entry_q[k].addr == address_of(sector_q[ar_id])));

    h_aw_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !aw_held || (write_q[aw_id] && u_axi.u_aw_queue.entry_q[k].addr == address_of(sector_q[aw_id])
                   && state_q[aw_id] == ((aw_head && aw_wait_q) ? EntrySent : EntryQueued)));

    for (genvar j = 0; j < k; j++) begin : g_pair
      h_ar_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(ar_held && g_queue[j].ar_held) || ar_id != g_queue[j].ar_id);

      h_aw_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(aw_held && g_queue[j].aw_held) || aw_id != g_queue[j].aw_id);
    end
  end

endmodule
