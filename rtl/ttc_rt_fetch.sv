// ============================================================================
// ttc_rt_fetch.sv
// AR queue, R intake and beat routing
// ============================================================================

module ttc_rt_fetch
  import ttc_rt_pkg::*;
#(
  parameter ttc_rt_cfg_t Cfg = ttc_rt_pkg::RtCfg
) (
  input  logic          clk_i,
  // The assertions sample the reset, and RREADY follows it
  /* verilator lint_off SYNCASYNCNET */
  input  logic          rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Fetch requests
  input  logic          root_valid_i,
  input  rt_fetch_t     root_i,
  input  logic          next_valid_i,
  input  rt_fetch_t     next_i,

  // Read address
  output logic          m_axi_arvalid_o,
  input  logic          m_axi_arready_i,
  output slot_t         m_axi_arid_o,
  output rt_addr_t      m_axi_araddr_o,
  output logic [7:0]    m_axi_arlen_o,
  output logic [2:0]    m_axi_arsize_o,
  output logic [1:0]    m_axi_arburst_o,

  // Read data
  input  logic          m_axi_rvalid_i,
  output logic          m_axi_rready_o,
  input  slot_t         m_axi_rid_i,
  input  rt_beat_data_t m_axi_rdata_i,
  // Only bit 1 of RRESP, set for SLVERR and DECERR, is an error
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [1:0]    m_axi_rresp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic          m_axi_rlast_i,

  // Beats to the test pipelines
  output logic          box_beat_valid_o,
  output rt_beat_t      box_beat_o,
  output logic          tri_beat_valid_o,
  output rt_beat_t      tri_beat_o,

  // Ray ends and results leaving the pipelines
  input  logic          end_valid_i,
  input  slot_t         end_slot_i,
  input  logic          box_done_valid_i,
  input  slot_t         box_done_slot_i,
  input  logic          tri_done_valid_i,
  input  slot_t         tri_done_slot_i,
  output slot_mask_t    quiet_o,

  // Events
  output logic          event_node_fetch_o,
  output logic          event_leaf_fetch_o,
  output logic          event_beat_o,
  output logic          event_drop_o,
  output logic          event_ar_wait_o,
  output logic          event_protocol_o
);

  // verilog_format: off
  localparam int unsigned QueueDepth      = NumSlots;
  localparam int unsigned PtrWidth        = SlotWidth;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned InflightWidth   = BeatCountWidth + 1;
  localparam int unsigned ArLenWidth      = 8;
  // verilog_format: on

  typedef logic [PtrWidth-1:0] queue_ptr_t;
  typedef logic [PtrWidth:0] queue_sum_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;
  typedef logic [InflightWidth-1:0] inflight_t;
  typedef logic [ArLenWidth-1:0] ar_len_t;

  localparam queue_count_t QueueFull = queue_count_t'(QueueDepth);
  localparam rt_beat_count_t NodeBeats = rt_beat_count_t'(NodeChildren);

  // Pointer step of one or two entries, safe for a depth that is not a power
  // of two
  function automatic queue_ptr_t advance(queue_ptr_t ptr, logic [1:0] steps);
    queue_sum_t sum;
    sum = queue_sum_t'(ptr) + queue_sum_t'(steps);
    if (sum >= queue_sum_t'(QueueDepth)) begin
      sum = sum - queue_sum_t'(QueueDepth);
    end
    return sum[PtrWidth-1:0];
  endfunction

  // ==========================================================================
  // AR queue
  // ==========================================================================

  // One entry per slot is enough, as a ray has at most one fetch queued or
  // outstanding. A root fetch and a traversal fetch can arrive together, so
  // the queue takes two pushes in a cycle, the root first.
  rt_fetch_t  [QueueDepth-1:0] queue_q;
  queue_ptr_t                  write_ptr_q;
  queue_ptr_t                  read_ptr_q;
  queue_count_t                count_q;

  logic        first_push;
  logic        second_push;
  rt_fetch_t   first_fetch;
  queue_ptr_t  second_ptr;
  logic [1:0]  pushes;
  logic        ar_fire;
  rt_fetch_t   head;

  assign first_push  = root_valid_i || next_valid_i;
  assign second_push = root_valid_i && next_valid_i;
  assign first_fetch = root_valid_i ? root_i : next_i;
  assign second_ptr  = advance(write_ptr_q, 2'd1);
  assign pushes      = {1'b0, first_push} + {1'b0, second_push};

  for (genvar e = 0; e < QueueDepth; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (first_push && write_ptr_q == queue_ptr_t'(e)) begin
        queue_q[e] <= first_fetch;
      end else if (second_push && second_ptr == queue_ptr_t'(e)) begin
        queue_q[e] <= next_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= advance(write_ptr_q, pushes);
      read_ptr_q  <= advance(read_ptr_q, {1'b0, ar_fire});
      count_q     <= count_q + queue_count_t'(pushes) - queue_count_t'(ar_fire);
    end
  end

  // ==========================================================================
  // AR issue
  // ==========================================================================

  ar_len_t head_len;

  always_comb begin
    head = queue_q[0];
    for (int unsigned e = 1; e < QueueDepth; e++) begin
      if (read_ptr_q == queue_ptr_t'(e)) begin
        head = queue_q[e];
      end
    end
  end

  assign head_len = head.leaf ? ar_len_t'({head.count, 1'b0}) - ar_len_t'(1)
                              : ar_len_t'(NodeChildren - 1);

  assign m_axi_arvalid_o = count_q != '0;
  assign m_axi_arid_o    = head.slot;
  assign m_axi_araddr_o  = head.addr;
  assign m_axi_arlen_o   = head_len;
  assign m_axi_arsize_o  = AxiSize;
  assign m_axi_arburst_o = AxiBurst;

  assign ar_fire = m_axi_arvalid_o && m_axi_arready_i;

  assign event_node_fetch_o = ar_fire && !head.leaf;
  assign event_leaf_fetch_o = ar_fire && head.leaf;
  assign event_ar_wait_o    = m_axi_arvalid_o && !m_axi_arready_i;

  // ==========================================================================
  // R register
  // ==========================================================================

  // RREADY is the synchronized reset, high outside reset and low in it
  logic          r_valid_q;
  slot_t         r_id_q;
  rt_beat_data_t r_data_q;
  logic          r_error_q;
  logic          r_last_q;

  assign m_axi_rready_o = rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i) begin
      r_id_q    <= m_axi_rid_i;
      r_data_q  <= m_axi_rdata_i;
      r_error_q <= m_axi_rresp_i[1];
      r_last_q  <= m_axi_rlast_i;
    end
  end

  assign event_beat_o = r_valid_q;

  // ==========================================================================
  // Per-slot burst state
  // ==========================================================================

  slot_mask_t                    queued_q;
  slot_mask_t                    outstanding_q;
  slot_mask_t                    leaf_q;
  slot_mask_t                    ended_q;
  rt_beat_count_t [NumSlots-1:0] beats_q;
  rt_beat_count_t [NumSlots-1:0] received_q;
  inflight_t      [NumSlots-1:0] inflight_q;

  // ==========================================================================
  // Beat checks
  // ==========================================================================

  // The ID selects the slot, and the slot's count of received beats gives
  // the child, or the triangle and its half.
  logic           id_known;
  logic           known;
  rt_beat_count_t received;
  rt_beat_count_t received_next;
  logic           leaf;
  logic           expected_last;
  logic           rlast_error;
  logic           complete;
  logic           error;
  logic           dropped;
  logic           forward;
  rt_beat_t       beat;

  assign id_known      = {1'b0, r_id_q} < (SlotWidth + 1)'(NumSlots);
  assign known         = r_valid_q && id_known && outstanding_q[r_id_q];
  assign received      = received_q[r_id_q];
  assign received_next = received + rt_beat_count_t'(1);
  assign leaf          = leaf_q[r_id_q];
  assign expected_last = received_next == beats_q[r_id_q];

  // A wrong RLAST marks the beat as an error. Early RLAST ends the burst at
  // the beat, and a missing one at the expected count.
  assign rlast_error = r_last_q != expected_last;
  assign complete    = r_last_q || expected_last;
  assign error       = r_error_q || rlast_error;

  // A beat of an ended ray is dropped here, including a ray that ends in this
  // cycle
  assign dropped = ended_q[r_id_q] || (end_valid_i && end_slot_i == r_id_q);
  assign forward = known && !dropped;

  always_comb begin
    beat.slot   = r_id_q;
    beat.index  = leaf ? rt_index_t'(received >> 1) : rt_index_t'(received);
    beat.second = leaf && received[0];
    beat.last   = complete;
    beat.error  = error;
    beat.data   = r_data_q;
  end

  assign box_beat_valid_o = forward && !leaf;
  assign box_beat_o       = beat;
  assign tri_beat_valid_o = forward && leaf;
  assign tri_beat_o       = beat;

  assign event_drop_o     = known && dropped;
  assign event_protocol_o = r_valid_q && (!known || rlast_error);

  // ==========================================================================
  // Burst state update
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q      <= '0;
      outstanding_q <= '0;
      ended_q       <= '0;
      leaf_q        <= '0;
      beats_q       <= '0;
      received_q    <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if ((root_valid_i && root_i.slot == slot_t'(s))
            || (next_valid_i && next_i.slot == slot_t'(s))) begin
          queued_q[s] <= 1'b1;
        end else if (ar_fire && head.slot == slot_t'(s)) begin
          queued_q[s] <= 1'b0;
        end

        if (ar_fire && head.slot == slot_t'(s)) begin
          outstanding_q[s] <= 1'b1;
          leaf_q[s]        <= head.leaf;
          beats_q[s]       <= head.leaf ? rt_beat_count_t'({head.count, 1'b0}) : NodeBeats;
        end else if (known && r_id_q == slot_t'(s) && complete) begin
          outstanding_q[s] <= 1'b0;
        end

        if (known && r_id_q == slot_t'(s)) begin
          received_q[s] <= complete ? '0 : received_next;
        end

        // A new ray in the slot clears the mark of the last one
        if (root_valid_i && root_i.slot == slot_t'(s)) begin
          ended_q[s] <= 1'b0;
        end else if (end_valid_i && end_slot_i == slot_t'(s)) begin
          ended_q[s] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Beats in the pipelines
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        inflight_q[s] <= inflight_q[s]
                       + inflight_t'(forward && r_id_q == slot_t'(s))
                       - inflight_t'(box_done_valid_i && box_done_slot_i == slot_t'(s))
                       - inflight_t'(tri_done_valid_i && tri_done_slot_i == slot_t'(s));
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      quiet_o[s] = !queued_q[s] && !outstanding_q[s] && inflight_q[s] == '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == RtCfg)
    else $fatal(1, "ttc_rt_fetch: Cfg must be the package configuration");
  end

  a_rready_low_in_reset : assert property (@(posedge clk_i)
    !rst_ni |-> !m_axi_rready_o && !m_axi_arvalid_o && !box_beat_valid_o && !tri_beat_valid_o);

  // Sampled reset rather than disable iff, which would see the released
  // reset against the sampled RREADY in the first cycle
  a_rready_high : assert property (@(posedge clk_i)
    rst_ni |-> m_axi_rready_o);

  a_ar_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o
      && $stable({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}));

  a_ar_fields : assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o |-> m_axi_arsize_o == AxiSize && m_axi_arburst_o == AxiBurst
      && (head.leaf ? head.count != '0 && head.count <= rt_leaf_count_t'(Cfg.MaxLeafTriangles)
                    : m_axi_arlen_o == ar_len_t'(NodeChildren - 1)));

  // At most one fetch per slot queued or outstanding
  a_root_single : assert property (@(posedge clk_i) disable iff (!rst_ni)
    root_valid_i |-> !queued_q[root_i.slot] && !outstanding_q[root_i.slot]
      && inflight_q[root_i.slot] == '0);

  a_next_single : assert property (@(posedge clk_i) disable iff (!rst_ni)
    next_valid_i |-> !queued_q[next_i.slot] && !outstanding_q[next_i.slot]
      && !ended_q[next_i.slot]);

  a_pushes_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    root_valid_i && next_valid_i |-> root_i.slot != next_i.slot);

  a_queue_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (QueueCountWidth + 1)'(count_q) + (QueueCountWidth + 1)'(pushes)
      <= (QueueCountWidth + 1)'(QueueFull));

  a_issue_queued : assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o |-> queued_q[m_axi_arid_o] && !outstanding_q[m_axi_arid_o]);

  // A ray never ends with a fetch queued
  a_end_unqueued : assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_valid_i |-> !queued_q[end_slot_i]);

  a_one_pipeline : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(box_beat_valid_o && tri_beat_valid_o));

  a_box_done_inflight : assert property (@(posedge clk_i) disable iff (!rst_ni)
    box_done_valid_i |-> inflight_q[box_done_slot_i] != '0);

  a_tri_done_inflight : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tri_done_valid_i |-> inflight_q[tri_done_slot_i] != '0);

  a_done_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    box_done_valid_i && tri_done_valid_i |-> box_done_slot_i != tri_done_slot_i);

  a_beat_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    known |-> received < beats_q[r_id_q]);

`ifndef FORMAL
  a_known_control : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({root_valid_i, next_valid_i, m_axi_rvalid_i, end_valid_i,
                 box_done_valid_i, tri_done_valid_i, m_axi_arvalid_o})
    && (!m_axi_arvalid_o || !$isunknown({m_axi_arready_i, m_axi_arid_o, m_axi_araddr_o}))
    && (!m_axi_rvalid_i || !$isunknown({m_axi_rid_i, m_axi_rresp_i, m_axi_rlast_i}))
    && (!root_valid_i || !$isunknown(root_i))
    && (!next_valid_i || !$isunknown(next_i)));
`endif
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
  // The queue holds exactly the queued slots
  queue_count_t queued_count;

  always_comb begin
    queued_count = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      queued_count = queued_count + queue_count_t'(queued_q[s]);
    end
  end

  a_queue_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q == queued_count && count_q <= QueueFull);

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_invariants
    a_queued_or_outstanding : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(queued_q[s] && outstanding_q[s]));

    a_received_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q[s] ? received_q[s] < beats_q[s] : received_q[s] == '0);

    a_inflight_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      inflight_q[s] <= inflight_t'(MaxBurstBeats));
  end
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
