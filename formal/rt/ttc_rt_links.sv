// ============================================================================
// ttc_rt_links.sv
// Invariants between the traversal units and the checkers
// ============================================================================

// Bound into ttc_rt_top beside ttc_rt_checkers. They tie the state of each
// unit to the checkers' model of the same slot, so the induction needs no
// look back over a pipeline. A slot in the step pipeline is left to the
// induction depth, which spans its step from the pick.
module ttc_rt_links
  import ttc_fp_pkg::*;
  import ttc_rt_pkg::*;
  import ttc_rt_check_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  // verilog_format: off
  localparam int unsigned LevelWidth = $clog2(StackRecords);
  localparam int unsigned WriteAge   = RcpLatency + ExtMulLatency + 2;
  localparam int unsigned Interval   = 3;
  localparam int unsigned NumEntries = WriteAge / Interval + 1;
  localparam int unsigned QueueDepth = NumSlots;

  // Unit encodings of the slot states in traversal and in the response queue
  localparam logic [1:0] TravIdle    = 2'd0;
  localparam logic [1:0] TravFetch   = 2'd1;
  localparam logic [1:0] TravReady   = 2'd2;
  localparam logic [1:0] TravNode    = 2'd0;
  localparam logic [1:0] TravLeaf    = 2'd1;
  localparam logic [1:0] TravHit     = 2'd2;
  localparam logic [1:0] TravMemory  = 2'd3;
  localparam logic [1:0] RespFree    = 2'd0;
  localparam logic [1:0] RespBusy    = 2'd1;
  localparam logic [1:0] RespQueued  = 2'd2;
  // verilog_format: on

  typedef logic [LevelWidth-1:0] level_t;

  // ==========================================================================
  // Intake stage and setup
  // ==========================================================================

  logic [WriteAge:0]   age_valid;
  slot_t [WriteAge:0]  age_slot;
  rt_fetch_t [WriteAge:0] age_root;

  // The setup schedule is restated here, and a ray past its last age shows
  // a change of it
  h_setup_ages : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_intake.u_setup.age_valid_q >> (WriteAge + 1)) == '0);

  always_comb begin
    for (int unsigned g = 0; g <= WriteAge; g++) begin
      age_valid[g] = u_intake.u_setup.age_valid_q[g];
      age_root[g]  = u_intake.u_setup.info_q[u_intake.u_setup.age_entry_q[g]].root;
      age_slot[g]  = age_root[g].slot;
    end
  end

  // Rays in setup are at least the setup interval apart, each in an entry
  // of its own that the next accept does not take
  for (genvar g = 0; g <= WriteAge; g++) begin : g_age
    for (genvar h = g + 1; h <= WriteAge; h++) begin : g_later
      h_ages_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(age_valid[g] && age_valid[h])
        || (h - g >= Interval && age_slot[g] != age_slot[h]
            && u_intake.u_setup.age_entry_q[g] != u_intake.u_setup.age_entry_q[h]));
    end

    // Entries are taken in turn, so a ray's entry is the one before those of
    // the younger rays
    int unsigned younger;

    always_comb begin
      younger = 0;
      for (int unsigned h = 0; h < g; h++) begin
        younger += int'(age_valid[h]);
      end
    end

    h_entry_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !age_valid[g]
      || int'(u_intake.u_setup.age_entry_q[g])
         == (int'(u_intake.u_setup.alloc_q) + 2 * NumEntries - 1 - younger) % NumEntries);

    h_setup_ray : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !age_valid[g]
      || (u_checkers.ray_q[age_slot[g]] == RayLive && u_checkers.phase_q[age_slot[g]] == PhaseStart
          && !u_checkers.first_q[age_slot[g]].finish
          && u_checkers.first_q[age_slot[g]].fetch == age_root[g]));
  end

  logic  stage_valid;
  slot_t stage_slot;

  assign stage_valid = u_intake.stage_valid_q;
  assign stage_slot  = u_intake.stage_slot_q;

  h_stage_ray : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !stage_valid
    || (u_checkers.ray_q[stage_slot] == RayLive && u_checkers.phase_q[stage_slot] == PhaseStart
        && u_checkers.first_q[stage_slot] == intake_decision(u_intake.stage_q, stage_slot)));

  // ==========================================================================
  // Per slot
  // ==========================================================================

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    logic live;
    logic ended;
    logic starting;
    logic in_setup;
    logic walking;
    logic stepping;
    logic [1:0] trav_state;
    logic [1:0] resp_state;

    assign live       = u_checkers.ray_q[s] == RayLive;
    assign ended      = u_checkers.ray_q[s] == RayEnded;
    assign starting   = live && u_checkers.phase_q[s] == PhaseStart;
    assign walking    = live && (u_checkers.phase_q[s] == PhaseQueued
                                 || u_checkers.phase_q[s] == PhaseBurst);
    assign stepping   = live && u_checkers.phase_q[s] == PhaseStep;
    assign trav_state = u_trav.state_q[s];
    assign resp_state = u_resp.state_q[s];

    always_comb begin
      in_setup = 1'b0;
      for (int unsigned g = 0; g <= WriteAge; g++) begin
        in_setup = in_setup || (age_valid[g] && age_slot[g] == slot_t'(s));
      end
    end

    // ------------------------------------------------------------------------
    // Slot states
    // ------------------------------------------------------------------------

    h_resp_state : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (resp_state == RespBusy) == live && (resp_state == RespQueued) == ended
      && u_intake.busy_q[s] == (resp_state != RespFree));

    h_tag : assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_checkers.ray_q[s] == RayFree || u_resp.tag_q[s] == u_checkers.tag_q[s]);

    h_start : assert property (@(posedge clk_i) disable iff (!rst_ni)
      starting == ((stage_valid && stage_slot == slot_t'(s)) || in_setup)
      && !(stage_valid && stage_slot == slot_t'(s) && in_setup));

    h_trav_state : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trav_state == TravFetch) == walking
      && (trav_state == TravReady || trav_state == 2'd3) == stepping);

    // A free slot has nothing left in the unit
    h_free_quiet : assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_intake.busy_q[s] || (!u_checkers.busy_q[s] && !u_checkers.in_pipeline[s]));

    // ------------------------------------------------------------------------
    // Fetch and burst
    // ------------------------------------------------------------------------

    logic r_here;

    assign r_here = u_checkers.r_q.known && u_checkers.r_q.slot == slot_t'(s);

    h_queued : assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_fetch.queued_q[s] == (live && u_checkers.phase_q[s] == PhaseQueued));

    h_ended_mark : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(walking || stepping) || !u_fetch.ended_q[s]);

    // The unit counts a beat one cycle after the port, when it leaves the R
    // register
    h_outstanding : assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_here ? (u_fetch.outstanding_q[s] && u_fetch.received_q[s] == u_checkers.r_q.position
                && u_checkers.busy_q[s] == !u_checkers.r_q.last
                && u_checkers.received_q[s]
                   == (u_checkers.r_q.last ? '0 : u_checkers.r_q.position + rt_beat_count_t'(1)))
             : (u_fetch.outstanding_q[s] == u_checkers.busy_q[s]
                && u_fetch.received_q[s] == u_checkers.received_q[s]));

    h_burst : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_fetch.outstanding_q[s]
      || (u_fetch.beats_q[s] == u_checkers.beats_q[s] && u_fetch.leaf_q[s] == u_checkers.leaf_q[s]
          && u_checkers.received_q[s] < u_checkers.beats_q[s]
          && !(live && (u_checkers.phase_q[s] == PhaseStart
                        || u_checkers.phase_q[s] == PhaseQueued))));

    h_found_received : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(live && u_checkers.phase_q[s] == PhaseBurst && u_checkers.busy_q[s])
      || int'(u_checkers.walk_q[s].found_count) <= int'(u_checkers.received_q[s]));

    // While the ray uses its burst, every beat is used, in the unit or still
    // to come
    h_burst_use : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(live && u_checkers.phase_q[s] == PhaseBurst)
      || (int'(u_checkers.inflight[s]) + int'(r_here) + int'(u_checkers.used_q[s])
          == int'(u_checkers.delivered_q[s])
          && (u_checkers.busy_q[s] || u_checkers.used_q[s] < u_checkers.delivered_q[s])
          && (!u_checkers.busy_q[s] || u_checkers.delivered_q[s] == u_checkers.received_q[s])));

    // The last beat delivered of a burst in use closes it once it is complete
    h_r_closing : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(r_here && live && u_checkers.phase_q[s] == PhaseBurst)
      || (int'(u_checkers.r_q.position) + 1 == int'(u_checkers.delivered_q[s])
          && int'(u_checkers.r_q.position) >= int'(u_checkers.used_q[s])
          && u_checkers.r_q.last == !u_checkers.busy_q[s]));

    // Beats of the slot in the unit and still to come fit the last burst
    h_burst_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(u_checkers.inflight[s]) + int'(r_here)
      + (u_checkers.busy_q[s] ? int'(u_checkers.beats_q[s]) - int'(u_checkers.received_q[s]) : 0)
      <= int'(u_checkers.beats_q[s]));

    // The burst in the unit is the one of the ray's last fetch
    h_burst_size : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_checkers.busy_q[s] || u_checkers.in_pipeline[s])
      || (u_checkers.leaf_q[s] == u_checkers.fetch_q[s].leaf
          && int'(u_checkers.beats_q[s]) == (u_checkers.fetch_q[s].leaf
                                             ? 2 * int'(u_checkers.fetch_q[s].count)
                                             : NodeChildren)
          && fetch_legal(u_checkers.fetch_q[s])));

    h_leaf_found : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(walking || stepping)
      || ((!u_checkers.fetch_q[s].leaf && u_checkers.phase_q[s] != PhaseQueued)
          || u_checkers.walk_q[s].found_count == '0));

    h_fetch_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(walking || stepping) || (fetch_legal(u_checkers.fetch_q[s])
                                  && u_checkers.fetch_q[s].slot == slot_t'(s)))
      && (!starting || u_checkers.first_q[s].finish
          || (fetch_legal(u_checkers.first_q[s].fetch)
              && u_checkers.first_q[s].fetch.slot == slot_t'(s))));

    // A burst used to its last beat has left the unit by the step
    h_burst_done : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(starting || (live && u_checkers.phase_q[s] == PhaseQueued)
        || (stepping && u_checkers.walk_q[s].cause == CauseLast))
      || (!u_checkers.busy_q[s] && !u_checkers.in_pipeline[s]));

    h_inflight : assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(u_fetch.inflight_q[s]) == int'(u_checkers.inflight[s]));

    // ------------------------------------------------------------------------
    // Traversal state
    // ------------------------------------------------------------------------

    logic   in_step;
    logic   top_used;
    level_t depth;

    assign in_step  = (u_trav.stage1_valid_q && u_trav.stage1_slot_q == slot_t'(s))
                   || (u_trav.stage2_valid_q && u_trav.stage2_slot_q == slot_t'(s));
    assign top_used = record_is_used(u_trav.top_q[s]);
    assign depth    = level_t'(u_trav.depth_q[s]);

    h_steps : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(walking || stepping) || u_trav.steps_q[s] == u_checkers.walk_q[s].steps);

    h_found : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(walking || stepping)
      || (int'(u_trav.found_count_q[s]) == int'(u_checkers.walk_q[s].found_count)));

    for (genvar c = 0; c < NodeChildren; c++) begin : g_found
      h_found_ref : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(walking || stepping) || c >= int'(u_checkers.walk_q[s].found_count)
        || (u_trav.found_q[s][c] == ref_marked(u_checkers.walk_q[s].found[c])
            && !ref_is_empty(u_checkers.walk_q[s].found[c])));
    end

    h_line : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(walking || stepping)
      || {u_trav.line_q[s], LeafAddrLsb'(0)} == u_checkers.fetch_q[s].addr);

    h_cause : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(stepping && trav_state == TravReady)
      || (u_checkers.walk_q[s].cause == CauseMemory) == (u_trav.cause_q[s] == TravMemory)
         && (u_checkers.walk_q[s].cause == CauseHit) == (u_trav.cause_q[s] == TravHit)
         && (u_trav.cause_q[s] != TravLeaf || u_trav.found_count_q[s] == '0));

    h_hit_triangle : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(stepping && trav_state == TravReady && u_checkers.walk_q[s].cause == CauseHit)
      || {u_trav.line_q[s] + u_trav.hit_index_q[s], LeafAddrLsb'(0)}
         == u_checkers.walk_q[s].triangle);

    // The top record in flops and the rows below it hold the model's stack
    h_stack_depth : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(walking || (stepping && !in_step))
      || int'(u_checkers.walk_q[s].records) == int'(u_trav.depth_q[s]) + int'(top_used));

    h_stack_top : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(walking || (stepping && !in_step)) || !top_used
      || records_match(u_trav.top_q[s], u_checkers.walk_q[s].stack[depth]));

    for (genvar r = 0; r < StackRecords - 1; r++) begin : g_row
      h_stack_row : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(walking || (stepping && !in_step)) || r >= int'(u_trav.depth_q[s])
        || records_match(u_trav.u_stack_ram.mem_q[{slot_t'(s), level_t'(r)}],
                         u_checkers.walk_q[s].stack[r]));
    end

    // ------------------------------------------------------------------------
    // Model
    // ------------------------------------------------------------------------

    for (genvar r = 0; r < StackRecords; r++) begin : g_record
      h_record_used : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(walking || stepping) || r >= int'(u_checkers.walk_q[s].records)
        || record_is_used(u_checkers.walk_q[s].stack[r]));
    end

    h_records_within : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(walking || stepping) || int'(u_checkers.walk_q[s].records) <= StackRecords
      && int'(u_checkers.walk_q[s].found_count) <= NodeChildren);

    h_start_walk : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !starting || (u_checkers.walk_q[s].found_count == '0 && u_checkers.walk_q[s].records == '0
                    && u_checkers.walk_q[s].steps == rt_step_t'(1)));

    h_ray_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_checkers.ray_q[s] inside {RayFree, RayLive, RayEnded});

    h_cause_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stepping || u_checkers.walk_q[s].cause inside {CauseLast, CauseHit, CauseMemory});

    h_steps_within : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(walking || stepping) || u_checkers.walk_q[s].steps != '0);
  end

  // ==========================================================================
  // AR queue
  // ==========================================================================

  for (genvar k = 0; k < QueueDepth; k++) begin : g_queue
    rt_fetch_t entry;

    assign entry = u_fetch.queue_q[(int'(u_fetch.read_ptr_q) + k) % QueueDepth];

    h_queue_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
      k >= int'(u_fetch.count_q)
      || (u_fetch.queued_q[entry.slot] && u_checkers.fetch_q[entry.slot] == entry));

    for (genvar j = k + 1; j < QueueDepth; j++) begin : g_other
      h_queue_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
        j >= int'(u_fetch.count_q)
        || entry.slot != u_fetch.queue_q[(int'(u_fetch.read_ptr_q) + j) % QueueDepth].slot);
    end
  end

  h_queue_pointers : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(u_fetch.read_ptr_q) + int'(u_fetch.count_q)) % QueueDepth == int'(u_fetch.write_ptr_q));

  // ==========================================================================
  // R register and pipelines
  // ==========================================================================

  // Traversal takes the results that the model uses, and no others
  h_box_use : assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_trav.box_live == u_checkers.box_use && u_trav.box_keep == u_checkers.found_add);

  h_tri_use : assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_trav.tri_live == u_checkers.tri_use);

  h_r_register : assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_fetch.r_valid_q == u_checkers.r_q.valid
    && (!u_fetch.r_valid_q
        || (u_fetch.r_id_q == u_checkers.r_q.slot && u_fetch.r_data_q == u_checkers.r_q.data
            && u_fetch.known == u_checkers.r_q.known
            && (!u_fetch.known || (u_fetch.error == u_checkers.r_q.error
                                   && u_fetch.complete == u_checkers.r_q.last)))));

  for (genvar p = 1; p <= BoxLatency; p++) begin : g_box
    h_box_stage : assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_box.meta_valid[p] == u_checkers.box_shadow_q[p].valid
      && (!u_box.meta_valid[p]
          || (u_box.meta[p].slot == u_checkers.box_shadow_q[p].slot
              && u_box.meta[p].index == u_checkers.box_shadow_q[p].index
              && u_box.meta[p].last == u_checkers.box_shadow_q[p].last
              && u_box.meta[p].error == u_checkers.box_shadow_q[p].error
              && u_box.meta[p].child
                 == u_checkers.child_q[u_box.meta[p].slot][u_box.meta[p].index])));
  end

  // Beats of one slot in a pipeline are of one burst, in burst order, and
  // before the next beat that the burst still owes
  function automatic int unsigned place(logic [IndexWidth-1:0] index, logic second, logic leaf);
    return leaf ? 2 * int'(index) + int'(second) : int'(index);
  endfunction

  h_r_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_checkers.r_q.known
    || (int'(u_checkers.r_q.position) < int'(u_checkers.beats_q[u_checkers.r_q.slot])
        && (u_checkers.r_q.error
            || u_checkers.r_q.last == (int'(u_checkers.r_q.position) + 1
                                       == int'(u_checkers.beats_q[u_checkers.r_q.slot])))));

  h_r_found : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_checkers.r_q.known || u_checkers.r_q.leaf || u_checkers.ray_q[u_checkers.r_q.slot] != RayLive
    || u_checkers.phase_q[u_checkers.r_q.slot] != PhaseBurst
    || int'(u_checkers.walk_q[u_checkers.r_q.slot].found_count) <= int'(u_checkers.r_q.position));

  for (genvar p = 1; p <= BoxLatency; p++) begin : g_box_order
    slot_t slot;
    logic  r_same;

    assign slot   = u_checkers.box_shadow_q[p].slot;
    assign r_same = u_checkers.r_q.known && u_checkers.r_q.slot == slot;

    h_box_owed : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_checkers.box_shadow_q[p].valid || !(u_checkers.busy_q[slot] || r_same)
      || (!u_checkers.box_shadow_q[p].last
          && int'(u_checkers.box_shadow_q[p].index)
             < int'(r_same ? u_checkers.r_q.position : u_checkers.received_q[slot])));

    h_box_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_checkers.box_shadow_q[p].valid
      || (int'(u_checkers.box_shadow_q[p].index) < int'(u_checkers.beats_q[slot])
          && (u_checkers.box_shadow_q[p].error
              || u_checkers.box_shadow_q[p].last
                 == (int'(u_checkers.box_shadow_q[p].index) + 1 == int'(u_checkers.beats_q[slot])))
          && !u_checkers.leaf_q[slot]));

    // Children are found only in beats before those still in the pipeline
    h_box_found : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_checkers.box_shadow_q[p].valid || u_checkers.ray_q[slot] != RayLive
      || u_checkers.phase_q[slot] != PhaseBurst
      || int'(u_checkers.walk_q[slot].found_count) <= int'(u_checkers.box_shadow_q[p].index));

    h_box_in_use : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_checkers.box_shadow_q[p].valid || u_checkers.ray_q[slot] != RayLive
      || u_checkers.phase_q[slot] != PhaseBurst
      || (int'(u_checkers.box_shadow_q[p].index) >= int'(u_checkers.used_q[slot])
          && int'(u_checkers.box_shadow_q[p].index) < int'(u_checkers.delivered_q[slot])
          && (u_checkers.busy_q[slot] || r_same
              || u_checkers.box_shadow_q[p].last
                 == (int'(u_checkers.box_shadow_q[p].index) + 1 == int'(u_checkers.delivered_q[slot])))));

    for (genvar q = p + 1; q <= BoxLatency; q++) begin : g_older
      h_box_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(u_checkers.box_shadow_q[p].valid && u_checkers.box_shadow_q[q].valid
          && u_checkers.box_shadow_q[p].slot == u_checkers.box_shadow_q[q].slot)
        || (u_checkers.box_shadow_q[q].index < u_checkers.box_shadow_q[p].index
            && !u_checkers.box_shadow_q[q].last));
    end
  end

  for (genvar p = 1; p <= TriLatency; p++) begin : g_tri_order
    slot_t slot;
    logic  r_same;

    assign slot   = u_checkers.tri_shadow_q[p].slot;
    assign r_same = u_checkers.r_q.known && u_checkers.r_q.slot == slot;

    h_tri_owed : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_checkers.tri_shadow_q[p].valid || !(u_checkers.busy_q[slot] || r_same)
      || (!u_checkers.tri_shadow_q[p].last
          && place(u_checkers.tri_shadow_q[p].index, u_checkers.tri_shadow_q[p].second, 1'b1)
             < int'(r_same ? u_checkers.r_q.position : u_checkers.received_q[slot])));

    h_tri_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_checkers.tri_shadow_q[p].valid
      || (place(u_checkers.tri_shadow_q[p].index, u_checkers.tri_shadow_q[p].second, 1'b1)
          < int'(u_checkers.beats_q[slot])
          && (u_checkers.tri_shadow_q[p].error
              || u_checkers.tri_shadow_q[p].last
                 == (place(u_checkers.tri_shadow_q[p].index, u_checkers.tri_shadow_q[p].second, 1'b1)
                     + 1 == int'(u_checkers.beats_q[slot])))
          && u_checkers.leaf_q[slot]));

    h_tri_in_use : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_checkers.tri_shadow_q[p].valid || u_checkers.ray_q[slot] != RayLive
      || u_checkers.phase_q[slot] != PhaseBurst
      || (place(u_checkers.tri_shadow_q[p].index, u_checkers.tri_shadow_q[p].second, 1'b1) >= int'(u_checkers.used_q[slot])
          && place(u_checkers.tri_shadow_q[p].index, u_checkers.tri_shadow_q[p].second, 1'b1) < int'(u_checkers.delivered_q[slot])
          && (u_checkers.busy_q[slot] || r_same
              || u_checkers.tri_shadow_q[p].last
                 == (place(u_checkers.tri_shadow_q[p].index, u_checkers.tri_shadow_q[p].second, 1'b1) + 1 == int'(u_checkers.delivered_q[slot])))));

    for (genvar q = p + 1; q <= TriLatency; q++) begin : g_older
      h_tri_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(u_checkers.tri_shadow_q[p].valid && u_checkers.tri_shadow_q[q].valid
          && u_checkers.tri_shadow_q[p].slot == u_checkers.tri_shadow_q[q].slot)
        || (place(u_checkers.tri_shadow_q[q].index, u_checkers.tri_shadow_q[q].second, 1'b1)
            < place(u_checkers.tri_shadow_q[p].index, u_checkers.tri_shadow_q[p].second, 1'b1)
            && !u_checkers.tri_shadow_q[q].last));
    end
  end

  for (genvar p = 1; p <= TriLatency; p++) begin : g_tri
    h_tri_stage : assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_tri.meta_valid_q[p] == u_checkers.tri_shadow_q[p].valid
      && (!u_tri.meta_valid_q[p]
          || (u_tri.meta_q[p].slot == u_checkers.tri_shadow_q[p].slot
              && u_tri.meta_q[p].index == u_checkers.tri_shadow_q[p].index
              && u_tri.meta_q[p].second == u_checkers.tri_shadow_q[p].second
              && u_tri.meta_q[p].last == u_checkers.tri_shadow_q[p].last
              && u_tri.meta_q[p].error == u_checkers.tri_shadow_q[p].error)));
  end

  // ==========================================================================
  // Response queue
  // ==========================================================================

  for (genvar k = 0; k < NumSlots; k++) begin : g_resp
    rt_end_t entry;

    assign entry = u_resp.entry_q[slot_t'(u_resp.head_q + slot_t'(k))];

    h_resp_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
      k >= int'(u_resp.count_q)
      || (entry.occluded == u_checkers.outcome_q[entry.slot].occluded
          && entry.error == u_checkers.outcome_q[entry.slot].error
          && entry.triangle == u_checkers.outcome_q[entry.slot].triangle));
  end

  h_resp_out : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_resp.out_valid_q
    || (u_resp.out_tag_q == u_checkers.tag_q[u_resp.out_end_q.slot]
        && u_resp.out_end_q.occluded == u_checkers.outcome_q[u_resp.out_end_q.slot].occluded
        && u_resp.out_end_q.error == u_checkers.outcome_q[u_resp.out_end_q.slot].error
        && u_resp.out_end_q.triangle == u_checkers.outcome_q[u_resp.out_end_q.slot].triangle));

endmodule
