// ============================================================================
// ttc_lsu_links.sv
// Invariants between the global path units
// ============================================================================

// Bound into ttc_lsu_top beside the other checkers. Each unit's own
// invariants sit at the end of its module. These tie the coalescer, the
// outstanding table and the gather slots together, so they sit here.
module ttc_lsu_links
  import ttc_lsu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  // verilog_format: off
  localparam int unsigned NumEntries = LsuCfg.NumEntries;
  localparam int unsigned NumSlots   = LsuCfg.NumSlots;
  localparam int unsigned CountWidth = $clog2(NumEntries + 1);
  // verilog_format: on

  typedef logic [CountWidth-1:0] count_t;

  // ==========================================================================
  // Coalescer and gather slots
  // ==========================================================================

  logic  loop_load;
  logic  m_load;
  slot_t loop_slot;
  slot_t m_slot;

  assign loop_load = u_coalesce.loop_valid_q && !u_coalesce.loop_op_q.store;
  assign m_load    = u_coalesce.m_valid_q && !u_coalesce.m_op_q.store;
  assign loop_slot = u_coalesce.loop_op_q.slot;
  assign m_slot    = u_coalesce.m_op_q.slot;

  // A slot is busy and unfinished exactly while its load is in the loop or
  // in stage M, and counts the reads outstanding for it
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    count_t reads;

    always_comb begin
      reads = '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        reads += count_t'(u_track.busy_q[e] && !u_track.entry_q[e].write
                          && u_track.entry_q[e].slot == slot_t'(s));
      end
    end

    h_slot_open : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_gather.busy_q[s] && !u_gather.fin_q[s])
      == ((loop_load && loop_slot == slot_t'(s)) || (m_load && m_slot == slot_t'(s))));

    h_slot_reads : assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_t'(u_gather.read_count_q[s]) == reads && (reads == '0 || u_gather.busy_q[s]));
  end

endmodule
