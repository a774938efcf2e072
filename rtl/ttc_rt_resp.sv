// ============================================================================
// ttc_rt_resp.sv
// Response queue, ray tags and slot release
// ============================================================================

module ttc_rt_resp
  import ttc_rt_pkg::*;
#(
  parameter ttc_rt_cfg_t Cfg    = ttc_rt_pkg::RtCfg,
  parameter type         resp_t = ttc_rt_pkg::rt_resp_t
) (
  input  logic       clk_i,
  // The assertions sample the reset for disable iff
  /* verilator lint_off SYNCASYNCNET */
  input  logic       rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Slot allocation by the intake
  input  logic       alloc_valid_i,
  input  slot_t      alloc_slot_i,
  input  rt_tag_t    alloc_tag_i,

  // Ray ends: the intake's immediate ends first, then traversal
  input  logic       end_a_valid_i,
  input  rt_end_t    end_a_i,
  input  logic       end_b_valid_i,
  input  rt_end_t    end_b_i,

  // Response port
  output logic       resp_valid_o,
  input  logic       resp_ready_i,
  output resp_t      resp_o,

  // Slot release
  input  slot_mask_t quiet_i,
  output slot_mask_t release_o,

  // Events
  output logic       event_accept_o,
  output logic       event_occluded_o,
  output rt_err_e    event_error_o,
  output rt_tag_t    event_tag_o,
  output logic       event_stall_o
);

  // verilog_format: off
  localparam int unsigned CountWidth = SlotWidth + 1;

  typedef logic [CountWidth-1:0] count_t;
  // verilog_format: on

  // Where each slot is: free, holding a ray, holding its end in the queue or
  // at the port, or waiting for its last beat after the response
  typedef enum logic [1:0] {
    SlotFree   = 2'd0,
    SlotBusy   = 2'd1,
    SlotQueued = 2'd2,
    SlotDone   = 2'd3
  } slot_state_e;

  // ==========================================================================
  // Slot state
  // ==========================================================================

  slot_state_e [NumSlots-1:0] state_q;
  rt_tag_t     [NumSlots-1:0] tag_q;

  slot_mask_t  alloc_hit;
  slot_mask_t  end_hit;
  slot_mask_t  accept_hit;
  slot_mask_t  done;

  logic        out_valid_q;
  rt_end_t     out_end_q;
  rt_tag_t     out_tag_q;
  logic        accept;

  assign accept = out_valid_q && resp_ready_i;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      alloc_hit[s]  = alloc_valid_i && (alloc_slot_i == slot_t'(s));
      end_hit[s]    = (end_a_valid_i && (end_a_i.slot == slot_t'(s)))
                   || (end_b_valid_i && (end_b_i.slot == slot_t'(s)));
      accept_hit[s] = accept && (out_end_q.slot == slot_t'(s));
      done[s]       = state_q[s] == SlotDone;
    end
  end

  // A slot is freed once its response is taken and the fetch unit reports
  // it quiet, so no beat of the old ray can reach its next ray
  assign release_o = done & quiet_i;

  // An immediate end may come in the cycle of its allocation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        state_q[s] <= SlotFree;
      end
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        unique case (state_q[s])
          SlotFree: begin
            if (alloc_hit[s]) begin
              state_q[s] <= end_hit[s] ? SlotQueued : SlotBusy;
            end
          end
          SlotBusy: begin
            if (end_hit[s]) begin
              state_q[s] <= SlotQueued;
            end
          end
          SlotQueued: begin
            if (accept_hit[s]) begin
              state_q[s] <= SlotDone;
            end
          end
          default: begin
            if (release_o[s]) begin
              state_q[s] <= SlotFree;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (alloc_hit[s]) begin
        tag_q[s] <= alloc_tag_i;
      end
    end
  end

  // ==========================================================================
  // Queue
  // ==========================================================================

  // Ends are queued in completion order. Each slot has at most one end in
  // the queue or at the port, so NumSlots entries never overflow, and both
  // ends of a cycle are written side by side.
  rt_end_t [NumSlots-1:0] entry_q;
  slot_t                  head_q;
  slot_t                  tail_q;
  count_t                 count_q;

  logic                   out_free;
  logic                   from_queue;
  logic                   from_input;
  logic                   bypass_open;
  logic                   out_load;
  rt_end_t                in_first;
  rt_end_t                in_second;
  logic      [1:0]        in_count;
  rt_end_t                push_first;
  rt_end_t                push_second;
  logic      [1:0]        push_count;
  logic                   pop;
  rt_end_t                out_end_d;
  rt_tag_t                out_tag_d;

  assign in_count  = 2'(end_a_valid_i) + 2'(end_b_valid_i);
  assign in_first  = end_a_valid_i ? end_a_i : end_b_i;
  assign in_second = end_b_i;

  // The port register loads from the queue head, or straight from an end
  // when the queue is empty. Traversal's end valid comes late in the cycle,
  // so it selects no data here and only sets the valid bits and the counts.
  assign out_free    = !out_valid_q || resp_ready_i;
  assign bypass_open = out_free && (count_q == '0);
  assign from_queue  = out_free && (count_q != '0);
  assign from_input  = bypass_open && (in_count != '0);
  assign out_load    = from_queue || from_input;
  assign pop         = from_queue;

  assign push_first  = bypass_open ? in_second : in_first;
  assign push_second = in_second;
  assign push_count  = in_count - 2'(from_input);

  always_comb begin
    out_end_d = from_queue ? entry_q[head_q] : in_first;
    out_tag_d = tag_q[out_end_d.slot];
    if (bypass_open && alloc_valid_i && (alloc_slot_i == in_first.slot)) begin
      out_tag_d = alloc_tag_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < NumSlots; e++) begin
      if ((push_count != '0) && (tail_q == slot_t'(e))) begin
        entry_q[e] <= push_first;
      end else if ((push_count == 2'd2) && (tail_q + slot_t'(1) == slot_t'(e))) begin
        entry_q[e] <= push_second;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + slot_t'(pop);
      tail_q  <= tail_q + slot_t'(push_count);
      count_q <= count_q + count_t'(push_count) - count_t'(pop);
    end
  end

  // ==========================================================================
  // Response port
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= out_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_end_q <= out_end_d;
      out_tag_q <= out_tag_d;
    end
  end

  always_comb begin
    resp_o          = '0;
    resp_o.tag      = out_tag_q;
    resp_o.occluded = out_end_q.occluded;
    resp_o.error    = out_end_q.error;
    resp_o.triangle = out_end_q.triangle;
  end

  assign resp_valid_o = out_valid_q;

  assign event_accept_o   = accept;
  assign event_occluded_o = out_end_q.occluded;
  assign event_error_o    = out_end_q.error;
  assign event_tag_o      = out_tag_q;
  assign event_stall_o    = out_valid_q && !resp_ready_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == RtCfg)
    else $fatal(1, "ttc_rt_resp: Cfg must be the package configuration");
    assert (NumSlots >= 2 && (NumSlots & (NumSlots - 1)) == 0)
    else $fatal(1, "ttc_rt_resp: NumSlots must be a power of two");
  end

  a_resp_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_valid_o && !resp_ready_i |=> resp_valid_o && $stable(resp_o));

  a_alloc_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i |-> state_q[alloc_slot_i] == SlotFree);

  a_end_a_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_a_valid_i |-> state_q[end_a_i.slot] == SlotBusy
      || (state_q[end_a_i.slot] == SlotFree && alloc_hit[end_a_i.slot]));

  a_end_b_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_b_valid_i |-> state_q[end_b_i.slot] == SlotBusy);

  a_ends_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_a_valid_i && end_b_valid_i |-> end_a_i.slot != end_b_i.slot);

  a_release_quiet_accepted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (release_o & ~(done & quiet_i)) == '0);

  for (genvar s = 0; s < NumSlots; s++) begin : g_release
    a_released_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_o[s] |=> state_q[s] == SlotFree);
  end

  a_idle_in_reset : assert property (@(posedge clk_i)
    !rst_ni |-> !resp_valid_o);

`ifndef FORMAL
  a_known_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({alloc_valid_i, end_a_valid_i, end_b_valid_i, resp_valid_o, release_o})
    && (!resp_valid_o || !$isunknown({resp_ready_i, resp_o}))
    && (!alloc_valid_i || !$isunknown({alloc_slot_i, alloc_tag_i}))
    && (!end_a_valid_i || !$isunknown(end_a_i))
    && (!end_b_valid_i || !$isunknown(end_b_i)));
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
  // Every queued slot has exactly one end, in the queue or at the port
  slot_mask_t queued;
  slot_mask_t held;

  always_comb begin
    held = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      queued[s] = state_q[s] == SlotQueued;
    end
    for (int unsigned k = 0; k < NumSlots; k++) begin
      if (count_t'(k) < count_q) begin
        held = held | (slot_mask_t'(1) << entry_q[head_q+slot_t'(k)].slot);
      end
    end
    if (out_valid_q) begin
      held = held | (slot_mask_t'(1) << out_end_q.slot);
    end
  end

  a_queue_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(count_q) + int'(out_valid_q) == $countones(queued)
    && int'(count_q) <= NumSlots && tail_q == head_q + slot_t'(count_q));

  a_one_place : assert property (@(posedge clk_i) disable iff (!rst_ni)
    held == queued);
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
