// ============================================================================
// ttc_rt_checkers.sv
// Ray, slot, beat and visit order checks of the traversal unit
// ============================================================================

// Bound into ttc_rt_top. The checker keeps its own model of every slot: the
// ray's state and tag, the fetch it expects next, the burst outstanding under
// the slot's ID with its beat count, the beats in each test pipeline, and a
// depth-first reference traversal with its own stack. The test outcomes are
// taken from the outputs of the two arithmetic cores, and everything else
// from the ports.
module ttc_rt_checkers
  import ttc_rt_pkg::*;
  import ttc_rt_check_pkg::*;
(
  input logic           clk_i,
  input logic           rst_ni,

  // Ports
  input logic           req_valid_i,
  input logic           req_ready_i,
  input rt_req_t        req_i,
  input logic           resp_valid_i,
  input logic           resp_ready_i,
  input rt_resp_t       resp_i,
  input logic           arvalid_i,
  input logic           arready_i,
  input slot_t          arid_i,
  input rt_addr_t       araddr_i,
  input logic [7:0]     arlen_i,
  input logic           rvalid_i,
  input logic           rready_i,
  input slot_t          rid_i,
  input rt_beat_data_t  rdata_i,
  input logic [1:0]     rresp_i,
  input logic           rlast_i,
  input rt_step_t       step_limit_i,

  // Slot of a taken ray and of the response at the port
  input slot_t          alloc_slot_i,
  input slot_t          resp_slot_i,

  // Ray actions: fetches and ends
  input logic           root_valid_i,
  input rt_fetch_t      root_i,
  input logic           next_valid_i,
  input rt_fetch_t      next_i,
  input logic           end_a_valid_i,
  input rt_end_t        end_a_i,
  input logic           end_b_valid_i,
  input rt_end_t        end_b_i,

  // Beats into the test pipelines and their results
  input logic           box_beat_valid_i,
  input rt_beat_t       box_beat_i,
  input logic           tri_beat_valid_i,
  input rt_beat_t       tri_beat_i,
  input logic           box_result_valid_i,
  input rt_box_result_t box_result_i,
  input logic           tri_result_valid_i,
  input rt_tri_result_t tri_result_i
);

  // A beat between the R port and the pipelines, and a beat in a pipeline
  typedef struct packed {
    logic           valid;
    logic           known;
    slot_t          slot;
    rt_beat_count_t position;
    rt_index_t      index;
    logic           second;
    logic           last;
    logic           error;
    logic           leaf;
    rt_beat_data_t  data;
  } r_beat_t;

  typedef struct packed {
    logic      valid;
    slot_t     slot;
    rt_index_t index;
    logic      second;
    logic      last;
    logic      error;
  } shadow_t;

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  logic take;
  logic accept;
  logic ar_fire;
  logic r_fire;

  assign take    = req_valid_i && req_ready_i;
  assign accept  = resp_valid_i && resp_ready_i;
  assign ar_fire = arvalid_i && arready_i;
  assign r_fire  = rvalid_i && rready_i;

  // ==========================================================================
  // Slot model
  // ==========================================================================

  ray_state_e     [NumSlots-1:0] ray_q;
  phase_e         [NumSlots-1:0] phase_q;
  rt_tag_t        [NumSlots-1:0] tag_q;
  decision_t      [NumSlots-1:0] first_q;
  rt_fetch_t      [NumSlots-1:0] fetch_q;
  decision_t      [NumSlots-1:0] outcome_q;
  logic           [NumSlots-1:0] busy_q;
  logic           [NumSlots-1:0] leaf_q;
  rt_beat_count_t [NumSlots-1:0] beats_q;
  rt_beat_count_t [NumSlots-1:0] received_q;
  rt_beat_count_t [NumSlots-1:0] used_q;
  rt_beat_count_t [NumSlots-1:0] delivered_q;
  children_t      [NumSlots-1:0] child_q;
  walk_t          [NumSlots-1:0] walk_q;

  rt_step_t limit;

  assign limit = (step_limit_i == '0) ? rt_step_t'(1) : step_limit_i;

  // ==========================================================================
  // R beats
  // ==========================================================================

  // The beat as the unit must route it, one cycle after the port
  r_beat_t        r_now;
  r_beat_t        r_q;
  rt_beat_count_t r_received;
  logic           r_expected_last;

  assign r_received      = received_q[rid_i];
  assign r_expected_last = r_received + rt_beat_count_t'(1) == beats_q[rid_i];

  always_comb begin
    r_now.valid    = r_fire;
    r_now.known    = r_fire && busy_q[rid_i];
    r_now.slot     = rid_i;
    r_now.position = r_received;
    r_now.leaf     = leaf_q[rid_i];
    r_now.index    = leaf_q[rid_i] ? rt_index_t'(r_received >> 1) : rt_index_t'(r_received);
    r_now.second   = leaf_q[rid_i] && r_received[0];
    r_now.last     = rlast_i || r_expected_last;
    r_now.error    = rresp_i[1] || (rlast_i != r_expected_last);
    r_now.data     = rdata_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_q <= '0;
    end else begin
      r_q <= r_now;
    end
  end

  logic     forward;
  rt_beat_t forward_beat;

  assign forward      = box_beat_valid_i || tri_beat_valid_i;
  assign forward_beat = box_beat_valid_i ? box_beat_i : tri_beat_i;

  // ==========================================================================
  // Pipelines
  // ==========================================================================

  shadow_t box_shadow_q [BoxLatency+1];
  shadow_t tri_shadow_q [TriLatency+1];
  shadow_t r_shadow;

  always_comb begin
    r_shadow.valid  = 1'b1;
    r_shadow.slot   = r_q.slot;
    r_shadow.index  = r_q.index;
    r_shadow.second = r_q.second;
    r_shadow.last   = r_q.last;
    r_shadow.error  = r_q.error;
  end

  always_comb begin
    box_shadow_q[0]       = r_shadow;
    box_shadow_q[0].valid = box_beat_valid_i;
    tri_shadow_q[0]       = r_shadow;
    tri_shadow_q[0].valid = tri_beat_valid_i;
  end

  for (genvar p = 0; p < BoxLatency; p++) begin : g_box_shadow
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        box_shadow_q[p+1] <= '0;
      end else begin
        box_shadow_q[p+1] <= box_shadow_q[p];
      end
    end
  end

  for (genvar p = 0; p < TriLatency; p++) begin : g_tri_shadow
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tri_shadow_q[p+1] <= '0;
      end else begin
        tri_shadow_q[p+1] <= tri_shadow_q[p];
      end
    end
  end

  shadow_t box_out;
  shadow_t tri_out;

  assign box_out = box_shadow_q[BoxLatency];
  assign tri_out = tri_shadow_q[TriLatency];

  // Beats of each slot between the R port and the ends of the pipelines
  localparam int unsigned InflightWidth = $clog2(BoxLatency + TriLatency + 2);

  typedef logic [InflightWidth-1:0] inflight_t;

  inflight_t [NumSlots-1:0] inflight;
  logic      [NumSlots-1:0] in_pipeline;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      inflight[s] = '0;
      for (int unsigned p = 1; p <= BoxLatency; p++) begin
        inflight[s] += inflight_t'(box_shadow_q[p].valid && box_shadow_q[p].slot == slot_t'(s));
      end
      for (int unsigned p = 1; p <= TriLatency; p++) begin
        inflight[s] += inflight_t'(tri_shadow_q[p].valid && tri_shadow_q[p].slot == slot_t'(s));
      end
      in_pipeline[s] = (r_q.known && r_q.slot == slot_t'(s)) || inflight[s] != '0;
    end
  end

  // ==========================================================================
  // Burst use
  // ==========================================================================

  // A ray uses the results of its burst until one of them ends the use.
  // Results of a ray past that point, or of an older ray of the slot, are
  // the unit's to drop.
  logic box_use;
  logic tri_use;
  logic found_add;

  assign box_use   = box_out.valid && ray_q[box_out.slot] == RayLive
                  && phase_q[box_out.slot] == PhaseBurst;
  assign tri_use   = tri_out.valid && ray_q[tri_out.slot] == RayLive
                  && phase_q[tri_out.slot] == PhaseBurst;
  // The test outcomes are those that the pipelines give
  logic box_hit;
  logic tri_hit;

  assign box_hit   = box_result_i.hit;
  assign tri_hit   = tri_result_i.hit;
  assign found_add = box_use && !box_out.error && box_hit
                  && !ref_is_empty(child_q[box_out.slot][box_out.index]);

  // ==========================================================================
  // Ray actions
  // ==========================================================================

  logic      [NumSlots-1:0] act_fetch;
  logic      [NumSlots-1:0] act_end;
  rt_fetch_t [NumSlots-1:0] act_fetch_data;
  rt_end_t   [NumSlots-1:0] act_end_data;
  decision_t [NumSlots-1:0] expected;
  walk_t     [NumSlots-1:0] walk_next;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      act_fetch[s]      = (root_valid_i && root_i.slot == slot_t'(s))
                       || (next_valid_i && next_i.slot == slot_t'(s));
      act_fetch_data[s] = (root_valid_i && root_i.slot == slot_t'(s)) ? root_i : next_i;
      act_end[s]        = (end_a_valid_i && end_a_i.slot == slot_t'(s))
                       || (end_b_valid_i && end_b_i.slot == slot_t'(s));
      act_end_data[s]   = (end_a_valid_i && end_a_i.slot == slot_t'(s)) ? end_a_i : end_b_i;
      if (phase_q[s] == PhaseStart) begin
        expected[s]  = first_q[s];
        walk_next[s] = walk_q[s];
      end else begin
        expected[s] = walk_decision(walk_q[s], slot_t'(s), limit, walk_next[s]);
      end
    end
  end

  // A ray acts only when it has decided, and as it decided
  logic [NumSlots-1:0] act_ok;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      act_ok[s] = 1'b1;
      if (act_fetch[s] || act_end[s]) begin
        act_ok[s] = ray_q[s] == RayLive && (phase_q[s] == PhaseStart || phase_q[s] == PhaseStep)
                 && !(act_fetch[s] && act_end[s]);
      end
      if (act_fetch[s]) begin
        act_ok[s] = act_ok[s] && !expected[s].finish && expected[s].fetch == act_fetch_data[s];
      end
      if (act_end[s]) begin
        act_ok[s] = act_ok[s] && expected[s].finish
                 && expected[s].occluded == act_end_data[s].occluded
                 && expected[s].error == act_end_data[s].error
                 && expected[s].triangle == act_end_data[s].triangle;
      end
    end
  end

  // ==========================================================================
  // Model update
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ray_q       <= '0;
      phase_q     <= '0;
      tag_q       <= '0;
      first_q     <= '0;
      fetch_q     <= '0;
      outcome_q   <= '0;
      busy_q      <= '0;
      leaf_q      <= '0;
      beats_q     <= '0;
      received_q  <= '0;
      used_q      <= '0;
      delivered_q <= '0;
      child_q     <= '0;
      walk_q      <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        // Take, with the decision of the intake checks
        if (take && alloc_slot_i == slot_t'(s)) begin
          ray_q[s]               <= RayLive;
          phase_q[s]             <= PhaseStart;
          tag_q[s]               <= req_i.tag;
          first_q[s]             <= intake_decision(req_i, alloc_slot_i);
          walk_q[s].found_count  <= '0;
          walk_q[s].records      <= '0;
          walk_q[s].steps        <= rt_step_t'(1);
        end

        // The unit acts on the decision
        if (act_fetch[s]) begin
          phase_q[s] <= PhaseQueued;
          fetch_q[s] <= act_fetch_data[s];
          walk_q[s]  <= walk_next[s];
        end
        if (act_end[s]) begin
          ray_q[s]     <= RayEnded;
          outcome_q[s] <= expected[s];
        end
        if (accept && resp_slot_i == slot_t'(s)) begin
          ray_q[s] <= RayFree;
        end

        // Burst under the slot's ID
        if (ar_fire && arid_i == slot_t'(s)) begin
          phase_q[s]     <= PhaseBurst;
          busy_q[s]      <= 1'b1;
          leaf_q[s]      <= fetch_q[s].leaf;
          beats_q[s]     <= rt_beat_count_t'(burst_len(fetch_q[s])) + rt_beat_count_t'(1);
          used_q[s]      <= '0;
          delivered_q[s] <= '0;
        end
        if ((box_use && box_out.slot == slot_t'(s)) || (tri_use && tri_out.slot == slot_t'(s))) begin
          used_q[s] <= used_q[s] + rt_beat_count_t'(1);
        end
        if (r_now.known && rid_i == slot_t'(s)) begin
          delivered_q[s] <= r_received + rt_beat_count_t'(1);
          received_q[s]  <= r_now.last ? '0 : r_received + rt_beat_count_t'(1);
          if (r_now.last) begin
            busy_q[s] <= 1'b0;
          end
        end
        if (forward && forward_beat.slot == slot_t'(s) && !r_q.leaf) begin
          child_q[s][r_q.index] <= r_q.data[ChildWord*WordWidth+:RefWidth];
        end

        // Results, and the end of the burst's use
        if (found_add && box_out.slot == slot_t'(s)) begin
          walk_q[s].found[walk_q[s].found_count[1:0]] <= child_q[s][box_out.index];
          walk_q[s].found_count                       <= walk_q[s].found_count + found_count_t'(1);
        end
        if (box_use && box_out.slot == slot_t'(s) && (box_out.error || box_out.last)) begin
          phase_q[s]      <= PhaseStep;
          walk_q[s].cause <= box_out.error ? CauseMemory : CauseLast;
        end
        if (tri_use && tri_out.slot == slot_t'(s)
            && (tri_out.error || (tri_out.second && tri_hit) || tri_out.last)) begin
          phase_q[s]         <= PhaseStep;
          walk_q[s].cause    <= tri_out.error ? CauseMemory
                              : ((tri_out.second && tri_hit) ? CauseHit : CauseLast);
          walk_q[s].triangle <= fetch_q[s].addr
                              + rt_addr_t'(tri_out.index) * rt_addr_t'(TriangleBytes);
        end
      end
    end
  end

  // ==========================================================================
  // Property 1: one response per taken ray
  // ==========================================================================

  // verilog_format: off
  p_take_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !take || ray_q[alloc_slot_i] == RayFree);

  p_end_live : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!end_a_valid_i || ray_q[end_a_i.slot] == RayLive)
    && (!end_b_valid_i || ray_q[end_b_i.slot] == RayLive)
    && !(end_a_valid_i && end_b_valid_i && end_a_i.slot == end_b_i.slot));

  p_resp_ended : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !resp_valid_i || ray_q[resp_slot_i] == RayEnded);

  p_resp_tag : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !resp_valid_i || resp_i.tag == tag_q[resp_slot_i]);

  // ==========================================================================
  // Property 2: slots and bursts
  // ==========================================================================

  p_ar_single : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ar_fire || !busy_q[arid_i]);

  p_ar_own : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ar_fire || (ray_q[arid_i] == RayLive && phase_q[arid_i] == PhaseQueued));

  p_alloc_settled : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !take || (!busy_q[alloc_slot_i] && !in_pipeline[alloc_slot_i]));

  // ==========================================================================
  // Property 3: beats
  // ==========================================================================

  // A beat of a burst whose ray still uses it enters its pipeline in the
  // next cycle, as the beat's place in the burst says
  p_beat_used : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(r_q.known && ray_q[r_q.slot] == RayLive && phase_q[r_q.slot] == PhaseBurst)
    || (r_q.leaf ? tri_beat_valid_i : box_beat_valid_i));

  p_beat_source : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !forward || (r_q.known && !(box_beat_valid_i && tri_beat_valid_i)
                 && tri_beat_valid_i == r_q.leaf
                 && forward_beat.slot == r_q.slot && forward_beat.index == r_q.index
                 && forward_beat.second == r_q.second && forward_beat.last == r_q.last
                 && forward_beat.error == r_q.error && forward_beat.data == r_q.data));

  p_box_result : assert property (@(posedge clk_i) disable iff (!rst_ni)
    box_result_valid_i == box_out.valid
    && (!box_out.valid || (box_result_i.slot == box_out.slot
                           && box_result_i.index == box_out.index
                           && box_result_i.last == box_out.last
                           && box_result_i.error == box_out.error
                           && box_result_i.child == child_q[box_out.slot][box_out.index])));

  p_tri_result : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tri_result_valid_i == tri_out.valid
    && (!tri_out.valid || (tri_result_i.slot == tri_out.slot
                           && tri_result_i.index == tri_out.index
                           && tri_result_i.second == tri_out.second
                           && tri_result_i.last == tri_out.last
                           && tri_result_i.error == tri_out.error)));

  // ==========================================================================
  // Property 4: visit order
  // ==========================================================================

  p_act_decided : assert property (@(posedge clk_i) disable iff (!rst_ni)
    act_ok == '1);

  p_ar_fetch : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ar_fire || (araddr_i == fetch_q[arid_i].addr && arlen_i == burst_len(fetch_q[arid_i])));

  p_resp_outcome : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !resp_valid_i || (resp_i.occluded == outcome_q[resp_slot_i].occluded
                      && resp_i.error == outcome_q[resp_slot_i].error
                      && resp_i.triangle == outcome_q[resp_slot_i].triangle));
  // verilog_format: on

endmodule
