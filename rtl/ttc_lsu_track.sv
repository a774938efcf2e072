// ============================================================================
// ttc_lsu_track.sv
// Outstanding sector requests, ordering and AXI IDs
// ============================================================================

module ttc_lsu_track
  import ttc_lsu_pkg::*;
#(
  parameter ttc_lsu_cfg_t Cfg = ttc_lsu_pkg::LsuCfg
) (
  input logic clk_i,
  // The reset also disables the assertions, which read it as a sync net
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Sector requests from the coalescer
  input  logic            sreq_valid_i,
  output logic            sreq_ready_o,
  input  lsu_sector_req_t sreq_i,

  // AXI request queues
  output logic    ar_push_o,
  output lsu_ar_t ar_o,
  input  logic    ar_full_i,
  output logic    aw_push_o,
  output lsu_aw_t aw_o,
  input  logic    aw_full_i,

  // R handshake at the port, and the registered responses
  input logic    r_arrive_i,
  input axi_id_t r_arrive_id_i,
  input logic    r_valid_i,
  input lsu_r_t  r_i,
  input logic   b_valid_i,
  input lsu_b_t b_i,

  // Gather slots
  output logic      read_alloc_o,
  output slot_t     read_alloc_slot_o,
  output logic      beat_valid_o,
  output lsu_beat_t beat_o,

  // Count events
  output lsu_count_ev_t write_alloc_o,
  output lsu_count_ev_t write_done_o,

  // Status
  output logic                      idle_o,
  output lsu_stat_t                 stat_o,
  output logic      [NumErrors-1:0] err_set_o,
  output lsu_warp_t [NumErrors-1:0] err_warp_o
);

  // verilog_format: off
  localparam int unsigned NumEntries = Cfg.NumEntries;

  typedef logic [NumEntries-1:0] entry_mask_t;

  typedef struct packed {
    logic        write;
    sector_t     sector;
    lsu_warp_t   warp;
    logic        epoch;
    slot_t       slot;
    lane_mask_t  lanes;
  } entry_t;
  // verilog_format: on

  // ==========================================================================
  // Table
  // ==========================================================================

  entry_mask_t              busy_q;
  entry_t [NumEntries-1:0]  entry_q;

  // ==========================================================================
  // Hazard check and entry pick
  // ==========================================================================

  // Both read the table as it stands at the start of the cycle. An entry
  // freed by a response in this cycle still counts as outstanding.
  entry_mask_t same_sector;
  entry_mask_t conflict;
  entry_mask_t free;
  entry_mask_t pick;
  axi_id_t     pick_id;
  logic        hazard;
  logic        any_free;
  logic        room;
  logic        allocates;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      same_sector[e] = busy_q[e] && (entry_q[e].sector == sreq_i.sector);
      conflict[e]    = same_sector[e] && (sreq_i.write || entry_q[e].write);
    end
  end

  assign hazard   = conflict != '0;
  assign free     = ~busy_q;
  assign any_free = free != '0;
  assign pick     = free & (~free + entry_mask_t'(1));

  always_comb begin
    pick_id = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (pick[e]) begin
        pick_id = pick_id | axi_id_t'(e);
      end
    end
  end

  assign room         = sreq_i.write ? !aw_full_i : !ar_full_i;
  assign sreq_ready_o = !hazard && any_free && room;
  assign allocates    = sreq_valid_i && sreq_ready_o;

  // ==========================================================================
  // AXI requests
  // ==========================================================================

  lsu_addr_t sector_addr;

  assign sector_addr = {sreq_i.sector, {SectorOffWidth{1'b0}}};

  assign ar_push_o = allocates && !sreq_i.write;
  assign aw_push_o = allocates && sreq_i.write;

  always_comb begin
    ar_o.id   = pick_id;
    ar_o.addr = sector_addr;

    aw_o.id   = pick_id;
    aw_o.addr = sector_addr;
    aw_o.data = sreq_i.data;
    aw_o.strb = sreq_i.strb;
  end

  assign read_alloc_o      = ar_push_o;
  assign read_alloc_slot_o = sreq_i.slot;

  always_comb begin
    write_alloc_o.valid = aw_push_o;
    write_alloc_o.warp  = sreq_i.warp;
    write_alloc_o.epoch = sreq_i.epoch;
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  logic       r_found_q;
  slot_t      r_slot_q;
  lane_mask_t r_lanes_q;
  lsu_warp_t  r_warp_q;
  logic       b_write;
  lsu_warp_t  b_warp;
  logic       b_epoch;
  logic       r_hit;
  logic       b_hit;
  logic       r_error;
  logic       b_error;

  // The entry of an R is read in the cycle of its handshake and registered
  // beside the beat, so that the slot select of the gather unit starts from
  // a register. The lookup then needs only the entry to be still busy, which
  // it is unless an earlier response with the same ID freed it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_found_q <= 1'b0;
    end else begin
      r_found_q <= r_arrive_i && busy_q[r_arrive_id_i] && !entry_q[r_arrive_id_i].write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_arrive_i) begin
      r_slot_q  <= entry_q[r_arrive_id_i].slot;
      r_lanes_q <= entry_q[r_arrive_id_i].lanes;
      r_warp_q  <= entry_q[r_arrive_id_i].warp;
    end
  end

  assign b_write = entry_q[b_i.id].write;
  assign b_warp  = entry_q[b_i.id].warp;
  assign b_epoch = entry_q[b_i.id].epoch;

  // A response counts only for an outstanding request of its own kind
  assign r_hit   = r_valid_i && r_found_q && busy_q[r_i.id];
  assign b_hit   = b_valid_i && busy_q[b_i.id] && b_write;
  assign r_error = r_i.resp[1];
  assign b_error = b_i.resp[1];

  assign beat_valid_o = r_hit;

  always_comb begin
    beat_o.slot  = r_slot_q;
    beat_o.lanes = r_lanes_q;
    beat_o.data  = r_i.data;
    beat_o.error = r_error;
  end

  always_comb begin
    write_done_o.valid = b_hit;
    write_done_o.warp  = b_warp;
    write_done_o.epoch = b_epoch;
  end

  entry_mask_t released;

  always_comb begin
    released = '0;
    if (r_hit) begin
      released[r_i.id] = 1'b1;
    end
    if (b_hit) begin
      released[b_i.id] = 1'b1;
    end
  end

  // ==========================================================================
  // Table update
  // ==========================================================================

  entry_mask_t taken;
  entry_t      new_entry;

  assign taken = allocates ? pick : '0;

  always_comb begin
    new_entry.write  = sreq_i.write;
    new_entry.sector = sreq_i.sector;
    new_entry.warp   = sreq_i.warp;
    new_entry.epoch  = sreq_i.epoch;
    new_entry.slot   = sreq_i.slot;
    new_entry.lanes  = sreq_i.lanes;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~released) | taken;
    end
  end

  for (genvar e = 0; e < NumEntries; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (taken[e]) begin
        entry_q[e] <= new_entry;
      end
    end
  end

  // ==========================================================================
  // Statistics and errors
  // ==========================================================================

  always_comb begin
    stat_o              = '0;
    stat_o.sector_read  = ar_push_o;
    stat_o.sector_write = aw_push_o;
    stat_o.stall_hazard = sreq_valid_i && hazard;
    stat_o.stall_full   = sreq_valid_i && !hazard && !any_free;
  end

  always_comb begin
    err_set_o                = '0;
    err_warp_o               = '0;
    err_set_o[ErrReadResp]   = r_hit && r_error;
    err_set_o[ErrWriteResp]  = b_hit && b_error;
    err_set_o[ErrStrayRead]  = r_valid_i && !r_hit;
    err_set_o[ErrStrayWrite] = b_valid_i && !b_hit;
    err_warp_o[ErrReadResp]  = err_set_o[ErrReadResp] ? r_warp_q : '0;
    err_warp_o[ErrWriteResp] = err_set_o[ErrWriteResp] ? b_warp : '0;
  end

  assign idle_o = busy_q == '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == LsuCfg)
    else $fatal(1, "ttc_lsu_track: Cfg must be the package configuration");
  end

  function automatic entry_mask_t writes_of(entry_t [NumEntries-1:0] entries);
    entry_mask_t writes;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      writes[e] = entries[e].write;
    end
    return writes;
  endfunction

  a_sreq_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sreq_valid_i && !sreq_ready_o |=> sreq_valid_i && $stable(sreq_i));

  a_ar_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_push_o |-> !ar_full_i);

  a_aw_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_push_o |-> !aw_full_i);

  a_pick_lowest : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(pick) && ((pick != '0) == any_free) && (pick & busy_q) == '0
    && ((pick - entry_mask_t'(1)) & free) == '0);

  a_id_unused : assert property (@(posedge clk_i) disable iff (!rst_ni)
    allocates |-> !busy_q[pick_id] && pick[pick_id]);

  a_read_after_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
    allocates && !sreq_i.write |-> (same_sector & writes_of(entry_q)) == '0);

  a_write_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
    allocates && sreq_i.write |-> same_sector == '0);

  a_write_has_strobe : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_push_o |-> aw_o.strb != '0);

  // A response frees the entry it names and no other, and an entry that
  // nothing frees stays outstanding
  a_response_frees : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (released & ~busy_q) == '0 && (released & taken) == '0
    && $countones(released) == 32'(r_hit) + 32'(b_hit));

  // The entry read at the handshake is the one that the lookup frees
  a_r_same_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_hit |-> $past(r_arrive_i) && $past(r_arrive_id_i) == r_i.id && !entry_q[r_i.id].write
    && r_slot_q == entry_q[r_i.id].slot && r_lanes_q == entry_q[r_i.id].lanes
    && r_warp_q == entry_q[r_i.id].warp);

  a_r_released : assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_hit |=> !busy_q[$past(r_i.id)]);

  a_b_released : assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_hit |=> !busy_q[$past(b_i.id)]);

  a_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> ($past(busy_q) & ~$past(released) & ~busy_q) == '0);

  a_known_control : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({busy_q, r_arrive_i, r_valid_i, b_valid_i, sreq_valid_i})
    && (!r_arrive_i || !$isunknown(r_arrive_id_i))
    && (!sreq_valid_i || !$isunknown({sreq_ready_o, sreq_i.write, sreq_i.sector}))
    && (!r_valid_i || !$isunknown(r_i.id)) && (!b_valid_i || !$isunknown(b_i.id)));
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
  // No two outstanding requests to one sector unless both are reads
  function automatic logic table_ordered(entry_mask_t busy, entry_t [NumEntries-1:0] entries);
    logic ordered;
    ordered = 1'b1;
    for (int unsigned i = 1; i < NumEntries; i++) begin
      for (int unsigned j = 0; j < i; j++) begin
        if (busy[i] && busy[j] && (entries[i].sector == entries[j].sector)
            && (entries[i].write || entries[j].write)) begin
          ordered = 1'b0;
        end
      end
    end
    return ordered;
  endfunction

  a_table_ordered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    table_ordered(busy_q, entry_q));
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
