// ============================================================================
// ttc_wb_port_queue.sv
// Writeback port queue that also holds the request data
// ============================================================================

module ttc_wb_port_queue
  import ttc_pkg::*;
#(
  parameter ttc_cfg_t    Cfg   = ttc_pkg::TtcCfg,
  parameter int unsigned Depth = 2
) (
  input logic clk_i,
  // The reset also disables the assertions, which reads it as a sync net.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Port side
  input  logic       push_i,
  input  warp_t      push_warp_i,
  input  reg_t       push_dst_i,
  input  lane_mask_t push_mask_i,
  input  vec_t       push_data_i,
  input  logic       push_equal_i,
  output logic       ready_o,

  // Next result to prepare
  output logic       head_valid_o,
  output warp_t      head_warp_o,
  output reg_t       head_dst_o,
  output lane_mask_t head_mask_o,
  output logic       head_equal_o,
  input  logic       advance_i,

  // Result held by the write request
  output vec_t       current_data_o,
  input  logic       release_current_i,
  input  logic       release_head_i,
  input  logic       merge_i,
  input  lane_mask_t merge_keep_i,
  input  word_t      merge_word_i
);

  // One slot beyond the queue depth holds the result under request, so the
  // request data never moves out of its slot. Only the pointers depend on
  // the grant.
  // verilog_format: off
  localparam int unsigned Slots = Depth + 1;
  localparam int unsigned PtrWidth = $clog2(Slots);
  localparam int unsigned CountWidth = $clog2(Slots + 1);
  localparam int unsigned NumLanes = Cfg.NumLanes;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam count_t SlotCount = count_t'(Slots);
  // verilog_format: on

  typedef struct packed {
    warp_t      warp;
    reg_t       dst;
    lane_mask_t mask;
    logic       equal;
  } tag_t;

  // Wrapping add of 0, 1 or 2 slots
  function automatic ptr_t ptr_add(ptr_t ptr, logic [1:0] step);
    logic [PtrWidth:0] sum;
    sum = {1'b0, ptr} + (PtrWidth + 1)'(step);
    if (sum >= (PtrWidth + 1)'(Slots)) begin
      sum = sum - (PtrWidth + 1)'(Slots);
    end
    return sum[PtrWidth-1:0];
  endfunction

  // ==========================================================================
  // Pointers and counts
  // ==========================================================================

  // Slots from oldest_ptr up to head_ptr are under request (none or one),
  // slots from head_ptr up to write_ptr wait.
  ptr_t         write_ptr_q;
  ptr_t         head_ptr_q;
  ptr_t         oldest_ptr_q;
  count_t       used_q;
  count_t       waiting_q;
  logic   [1:0] release_count;

  assign release_count = {1'b0, release_current_i} + {1'b0, release_head_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      head_ptr_q   <= '0;
      oldest_ptr_q <= '0;
      used_q       <= '0;
      waiting_q    <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= ptr_add(write_ptr_q, 2'd1);
      end
      if (advance_i) begin
        head_ptr_q <= ptr_add(head_ptr_q, 2'd1);
      end
      if (release_count != 2'd0) begin
        oldest_ptr_q <= ptr_add(oldest_ptr_q, release_count);
      end
      if (push_i || (release_count != 2'd0)) begin
        used_q <= used_q + count_t'(push_i) - count_t'(release_count);
      end
      if (push_i != advance_i) begin
        waiting_q <= push_i ? waiting_q + count_t'(1) : waiting_q - count_t'(1);
      end
    end
  end

  assign ready_o      = (used_q != SlotCount);
  assign head_valid_o = (waiting_q != '0);

  // ==========================================================================
  // Slots
  // ==========================================================================

  tag_t [Slots-1:0] tag_q;
  vec_t [Slots-1:0] data_q;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic write;
    logic merge;

    assign write = push_i && (write_ptr_q == ptr_t'(s));
    assign merge = merge_i && (oldest_ptr_q == ptr_t'(s));

    always_ff @(posedge clk_i) begin
      if (write) begin
        tag_q[s].warp  <= push_warp_i;
        tag_q[s].dst   <= push_dst_i;
        tag_q[s].mask  <= push_mask_i;
        tag_q[s].equal <= push_equal_i;
      end
    end

    // Expansion merge in place: inactive lanes take the old uniform value
    for (genvar l = 0; l < NumLanes; l++) begin : g_lane
      always_ff @(posedge clk_i) begin
        if (write) begin
          data_q[s][l] <= push_data_i[l];
        end else if (merge && merge_keep_i[l]) begin
          data_q[s][l] <= merge_word_i;
        end
      end
    end
  end

  // Read muxes
  // Slots is not a power of two, so the muxes compare every slot rather
  // than index past the last one.
  tag_t head_tag;
  vec_t current_data;

  always_comb begin
    head_tag     = tag_q[0];
    current_data = data_q[0];
    for (int unsigned s = 1; s < Slots; s++) begin
      if (head_ptr_q == ptr_t'(s)) begin
        head_tag = tag_q[s];
      end
      if (oldest_ptr_q == ptr_t'(s)) begin
        current_data = data_q[s];
      end
    end
  end

  assign head_warp_o    = head_tag.warp;
  assign head_dst_o     = head_tag.dst;
  assign head_mask_o    = head_tag.mask;
  assign head_equal_o   = head_tag.equal;
  assign current_data_o = current_data;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> ready_o);

  a_advance_needs_head : assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance_i |-> head_valid_o);

  a_release_current_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_current_i |-> used_q > waiting_q);

  a_release_head_advances : assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_head_i |-> advance_i);

  a_one_under_request : assert property (@(posedge clk_i) disable iff (!rst_ni)
    used_q - waiting_q <= count_t'(1));

  a_merge_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_i |-> used_q > waiting_q);

  a_current_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (used_q > waiting_q) && !release_current_i && !merge_i |=> $stable(current_data_o));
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
  // Slots held, counted from the oldest
  count_t [Slots-1:0] slot_offset;

  for (genvar s = 0; s < Slots; s++) begin : g_offset
    assign slot_offset[s] = (ptr_t'(s) >= oldest_ptr_q) ? count_t'(ptr_t'(s) - oldest_ptr_q)
                                                        : count_t'(s) + SlotCount
                                                          - count_t'(oldest_ptr_q);
  end

  a_counts : assert property (@(posedge clk_i) disable iff (!rst_ni)
    waiting_q <= used_q && used_q - waiting_q <= count_t'(1) && count_t'(oldest_ptr_q) < SlotCount);

  a_pointers : assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_ptr_q == ptr_add(oldest_ptr_q, 2'(used_q - waiting_q))
    && write_ptr_q == ptr_add(oldest_ptr_q, 2'(used_q)));

  // A held result marked equal has a full mask and one value in every lane
  for (genvar s = 0; s < Slots; s++) begin : g_invariant_slot
    logic lanes_equal;

    always_comb begin
      lanes_equal = 1'b1;
      for (int unsigned l = 1; l < NumLanes; l++) begin
        lanes_equal = lanes_equal && data_q[s][l] == data_q[s][0];
      end
    end

    a_equal_slot : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(slot_offset[s] < used_q && tag_q[s].equal) || ((&tag_q[s].mask) && lanes_equal));
  end
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
