// ============================================================================
// ttc_rt_cover.sv
// Functional cover points of the traversal unit
// ============================================================================

module ttc_rt_cover
  import ttc_rt_pkg::*;
#(
  localparam int unsigned StackRecords = RtCfg.StackRecords,
  localparam int unsigned MaxLeaf      = RtCfg.MaxLeafTriangles
) (
  input logic                                          clk_i,
  input logic                                          rst_n,

  // Ports
  input logic                                          req_valid_i,
  input logic                                          req_ready_o,
  input logic           [1:0]                          req_root_kind,
  input logic                                          resp_valid_o,
  input logic                                          resp_ready_i,
  input logic                                          arvalid,
  input logic                                          arready,
  input logic           [1:0]                          rresp,
  input logic                                          rvalid,

  // Slots, fetches and ends
  input slot_mask_t                                    busy,
  input slot_t                                         alloc_slot,
  input logic                                          root_valid,
  input rt_fetch_t                                     root,
  input logic                                          next_valid,
  input rt_fetch_t                                     next,
  input logic                                          start_valid,
  input rt_start_t                                     start,
  input logic                                          intake_end_valid,
  input rt_end_t                                       intake_end,
  input logic                                          trav_end_valid,
  input rt_end_t                                       trav_end,

  // Beats at the R register of the fetch unit
  input logic                                          beat_valid,
  input logic                                          beat_known,
  input slot_t                                         beat_id,
  input logic                                          beat_leaf,
  input rt_beat_count_t                                beat_received,
  input logic                                          beat_expected_last,
  input logic                                          beat_rlast,
  input logic                                          beat_rresp_error,
  input logic                                          beat_dropped,
  input slot_mask_t                                    outstanding,
  input rt_beat_count_t [NumSlots-1:0]                 received,

  // Pipeline results and their use by traversal
  input logic                                          box_result_valid,
  input rt_box_result_t                                box_result,
  input logic                                          box_live,
  input logic                                          tri_result_valid,
  input rt_tri_result_t                                tri_result,
  input logic                                          tri_live,

  // Ray stacks
  input rt_depth_t      [NumSlots-1:0]                 depth,
  input rt_ref_t        [NumSlots-1:0][RecordRefs-1:0] top
);

  // ==========================================================================
  // Encodings
  // ==========================================================================

  typedef enum int unsigned {
    END_CLEAR,
    END_OCCLUDED,
    END_INVALID,
    END_REFERENCE,
    END_MEMORY,
    END_STACK,
    END_STEP_LIMIT
  } end_kind_e;

  typedef enum int unsigned {
    FAULT_SLVERR,
    FAULT_DECERR,
    FAULT_RLAST_EARLY,
    FAULT_RLAST_MISSING
  } fault_e;

  typedef enum int unsigned {
    POS_FIRST,
    POS_MIDDLE,
    POS_LAST
  } position_e;

  typedef enum int unsigned {
    BEAT_NODE,
    BEAT_LEAF_FIRST,
    BEAT_LEAF_SECOND
  } beat_kind_e;

  typedef enum int unsigned {
    PREVIOUS_NONE,
    PREVIOUS_SAME_ID,
    PREVIOUS_OTHER_ID
  } previous_e;

  typedef enum int unsigned {
    DROP_UNKNOWN_ID,
    DROP_AT_R,
    DROP_AT_BOX,
    DROP_AT_TRI
  } drop_place_e;

  typedef enum int unsigned {
    CONTENT_PLAIN,
    CONTENT_ERROR,
    CONTENT_HIT
  } content_e;

  typedef enum int unsigned {
    PORT_REQ,
    PORT_RESP,
    PORT_AR
  } port_e;

  // A leaf that ends without a hit is sampled at this position
  localparam int unsigned LeafMiss = MaxLeaf;
  localparam int unsigned Overflow = StackRecords + 1;

  // ==========================================================================
  // Covergroups
  // ==========================================================================

  // verilog_format: off
  covergroup cg_rt_end with function sample(end_kind_e kind, int unsigned root_kind);
    cp_end  : coverpoint kind {
      bins clear      = {END_CLEAR};
      bins occluded   = {END_OCCLUDED};
      bins invalid    = {END_INVALID};
      bins reference  = {END_REFERENCE};
      bins memory     = {END_MEMORY};
      bins stack      = {END_STACK};
      bins step_limit = {END_STEP_LIMIT};
    }
    cp_root : coverpoint root_kind {
      bins empty    = {RefEmpty};
      bins node     = {RefNode};
      bins leaf     = {RefLeaf};
      bins reserved = {RefReserved};
    }
    x_end_root : cross cp_end, cp_root;
  endgroup

  // Records held at once by a ray, sampled where traversal ends it
  covergroup cg_rt_depth with function sample(int unsigned records);
    cp_depth : coverpoint records {
      bins none     = {0};
      bins one      = {1};
      bins some     = {[2:StackRecords-1]};
      bins full     = {StackRecords};
      bins overflow = {Overflow};
    }
  endgroup

  // A leaf is named by the index of its last triangle, so that its bins and
  // the hit bins are numbered alike
  covergroup cg_rt_leaf with function sample(int unsigned last_index, int unsigned position);
    cp_last     : coverpoint last_index {
      bins last[] = {[0:MaxLeaf-1]};
    }
    cp_position : coverpoint position {
      bins hit[] = {[0:MaxLeaf-1]};
      bins miss  = {LeafMiss};
    }
    x_last_position : cross cp_last, cp_position;
  endgroup

  covergroup cg_rt_error with function sample(fault_e fault, position_e position, logic leaf,
                                              logic dropped);
    cp_fault    : coverpoint fault {
      bins slverr        = {FAULT_SLVERR};
      bins decerr        = {FAULT_DECERR};
      bins rlast_early   = {FAULT_RLAST_EARLY};
      bins rlast_missing = {FAULT_RLAST_MISSING};
    }
    cp_position : coverpoint position {
      bins first  = {POS_FIRST};
      bins middle = {POS_MIDDLE};
      bins last   = {POS_LAST};
    }
    cp_burst    : coverpoint leaf {
      bins node = {1'b0};
      bins leaf = {1'b1};
    }
    cp_fate     : coverpoint dropped {
      bins forwarded = {1'b0};
      bins dropped   = {1'b1};
    }
    x_fault_position : cross cp_fault, cp_position;
    x_fault_burst    : cross cp_fault, cp_burst;
    x_fault_fate     : cross cp_fault, cp_fate;
  endgroup

  covergroup cg_rt_interleave with function sample(beat_kind_e kind, logic interleaved,
                                                   previous_e previous, int unsigned open);
    cp_kind        : coverpoint kind {
      bins node        = {BEAT_NODE};
      bins leaf_first  = {BEAT_LEAF_FIRST};
      bins leaf_second = {BEAT_LEAF_SECOND};
    }
    cp_interleaved : coverpoint interleaved {
      bins alone       = {1'b0};
      bins interleaved = {1'b1};
    }
    cp_previous    : coverpoint previous {
      bins none     = {PREVIOUS_NONE};
      bins same_id  = {PREVIOUS_SAME_ID};
      bins other_id = {PREVIOUS_OTHER_ID};
    }
    cp_open        : coverpoint open {
      bins one  = {1};
      bins two  = {2};
      bins some = {[3:NumSlots-1]};
      bins all  = {NumSlots};
    }
    x_kind_interleaved_previous : cross cp_kind, cp_interleaved, cp_previous;
  endgroup

  covergroup cg_rt_drop with function sample(drop_place_e place, content_e content);
    cp_place   : coverpoint place {
      bins unknown_id = {DROP_UNKNOWN_ID};
      bins at_r       = {DROP_AT_R};
      bins at_box     = {DROP_AT_BOX};
      bins at_tri     = {DROP_AT_TRI};
    }
    cp_content : coverpoint content {
      bins plain = {CONTENT_PLAIN};
      bins error = {CONTENT_ERROR};
      bins hit   = {CONTENT_HIT};
    }
    x_place_content : cross cp_place, cp_content;
  endgroup

  covergroup cg_rt_stall with function sample(port_e port, logic full);
    cp_port : coverpoint port {
      bins req  = {PORT_REQ};
      bins resp = {PORT_RESP};
      bins ar   = {PORT_AR};
    }
    cp_full : coverpoint full {
      bins room = {1'b0};
      bins full = {1'b1};
    }
    x_port_full : cross cp_port, cp_full;
  endgroup
  // verilog_format: on

  cg_rt_end        end_cov        = new;
  cg_rt_depth      depth_cov      = new;
  cg_rt_leaf       leaf_cov       = new;
  cg_rt_error      error_cov      = new;
  cg_rt_interleave interleave_cov = new;
  cg_rt_drop       drop_cov       = new;
  cg_rt_stall      stall_cov      = new;

  // ==========================================================================
  // Ray ends by root kind
  // ==========================================================================

  logic [1:0] root_kind_q [NumSlots];

  function automatic end_kind_e end_kind(rt_end_t ray_end);
    if (ray_end.occluded) return END_OCCLUDED;
    case (ray_end.error)
      ErrInvalid:   return END_INVALID;
      ErrReference: return END_REFERENCE;
      ErrMemory:    return END_MEMORY;
      ErrStack:     return END_STACK;
      ErrStepLimit: return END_STEP_LIMIT;
      default:      return END_CLEAR;
    endcase
  endfunction

  always @(posedge clk_i) begin
    if (rst_n) begin
      if (req_valid_i && req_ready_o) root_kind_q[alloc_slot] <= req_root_kind;
      if (intake_end_valid) end_cov.sample(end_kind(intake_end), root_kind_q[intake_end.slot]);
      if (trav_end_valid) end_cov.sample(end_kind(trav_end), root_kind_q[trav_end.slot]);
    end
  end

  // ==========================================================================
  // Stack depth
  // ==========================================================================

  // Records held are the RAM rows plus a top record with a reference in it
  int unsigned most_held_q [NumSlots];

  function automatic int unsigned held(int unsigned slot);
    int unsigned used;
    used = 0;
    for (int unsigned p = 0; p < RecordRefs; p++) begin
      if (top[slot][p][1:0] != RefEmpty) used = 1;
    end
    return int'(depth[slot]) + used;
  endfunction

  always @(posedge clk_i) begin
    if (rst_n) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (start_valid && start.slot == slot_t'(s)) begin
          most_held_q[s] <= 0;
        end else if (busy[s] && held(s) > most_held_q[s]) begin
          most_held_q[s] <= held(s);
        end
      end
      if (trav_end_valid) begin
        if (trav_end.error == ErrStack) begin
          depth_cov.sample(Overflow);
        end else if (held(int'(trav_end.slot)) > most_held_q[trav_end.slot]) begin
          depth_cov.sample(held(int'(trav_end.slot)));
        end else begin
          depth_cov.sample(most_held_q[trav_end.slot]);
        end
      end
    end
  end

  // ==========================================================================
  // Leaf size by hit position
  // ==========================================================================

  // A slot has one fetch queued or outstanding, so its last fetch is the
  // leaf whose results arrive
  int unsigned leaf_count_q [NumSlots];

  always @(posedge clk_i) begin
    if (rst_n) begin
      if (root_valid) leaf_count_q[root.slot] <= int'(root.count);
      if (next_valid) leaf_count_q[next.slot] <= int'(next.count);
      if (tri_live && !tri_result.error) begin
        if (tri_result.second && tri_result.hit) begin
          leaf_cov.sample(leaf_count_q[tri_result.slot] - 1, int'(tri_result.index));
        end else if (tri_result.last) begin
          leaf_cov.sample(leaf_count_q[tri_result.slot] - 1, LeafMiss);
        end
      end
    end
  end

  // ==========================================================================
  // Error beats by burst position
  // ==========================================================================

  // The fetch unit keeps only bit 1 of RRESP, so the response is registered
  // here beside its R register
  logic [1:0] rresp_q;

  always @(posedge clk_i) begin
    if (rvalid) rresp_q <= rresp;
  end

  position_e position;

  assign position = beat_expected_last ? POS_LAST : (beat_received == '0) ? POS_FIRST : POS_MIDDLE;

  always @(posedge clk_i) begin
    if (rst_n && beat_known) begin
      if (beat_rresp_error) begin
        error_cov.sample(rresp_q[0] ? FAULT_DECERR : FAULT_SLVERR, position, beat_leaf,
                         beat_dropped);
      end
      if (beat_rlast && !beat_expected_last) begin
        error_cov.sample(FAULT_RLAST_EARLY, position, beat_leaf, beat_dropped);
      end
      if (!beat_rlast && beat_expected_last) begin
        error_cov.sample(FAULT_RLAST_MISSING, position, beat_leaf, beat_dropped);
      end
    end
  end

  // ==========================================================================
  // Interleaved beats
  // ==========================================================================

  // Interleaved means that another ID is in the middle of its burst
  logic  previous_valid_q;
  slot_t previous_id_q;

  always @(posedge clk_i) begin
    logic        others;
    int unsigned open;
    beat_kind_e  kind;
    previous_e   previous;
    if (!rst_n) begin
      previous_valid_q <= 1'b0;
    end else begin
      previous_valid_q <= beat_known;
      if (beat_known) begin
        previous_id_q <= beat_id;
        others = 1'b0;
        open   = 0;
        for (int unsigned s = 0; s < NumSlots; s++) begin
          if (outstanding[s]) open++;
          if (outstanding[s] && received[s] != '0 && slot_t'(s) != beat_id) others = 1'b1;
        end
        kind     = !beat_leaf ? BEAT_NODE
                 : beat_received[0] ? BEAT_LEAF_SECOND : BEAT_LEAF_FIRST;
        previous = !previous_valid_q ? PREVIOUS_NONE
                 : (previous_id_q == beat_id) ? PREVIOUS_SAME_ID : PREVIOUS_OTHER_ID;
        interleave_cov.sample(kind, others, previous, open);
      end
    end
  end

  // ==========================================================================
  // Dropped beats and results
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n) begin
      if (beat_valid && !beat_known) begin
        drop_cov.sample(DROP_UNKNOWN_ID, beat_rresp_error ? CONTENT_ERROR : CONTENT_PLAIN);
      end
      if (beat_known && beat_dropped) begin
        drop_cov.sample(DROP_AT_R, (beat_rresp_error || (beat_rlast != beat_expected_last))
                                   ? CONTENT_ERROR : CONTENT_PLAIN);
      end
      if (box_result_valid && !box_live) begin
        drop_cov.sample(DROP_AT_BOX, box_result.error ? CONTENT_ERROR
                                   : box_result.hit ? CONTENT_HIT : CONTENT_PLAIN);
      end
      if (tri_result_valid && !tri_live) begin
        drop_cov.sample(DROP_AT_TRI, tri_result.error ? CONTENT_ERROR
                                   : (tri_result.second && tri_result.hit) ? CONTENT_HIT
                                   : CONTENT_PLAIN);
      end
    end
  end

  // ==========================================================================
  // Back-pressure
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n) begin
      if (req_valid_i && !req_ready_o) stall_cov.sample(PORT_REQ, busy == '1);
      if (resp_valid_o && !resp_ready_i) stall_cov.sample(PORT_RESP, busy == '1);
      if (arvalid && !arready) stall_cov.sample(PORT_AR, busy == '1);
    end
  end

endmodule

// Every instance of the unit carries the cover points
bind ttc_rt_top ttc_rt_cover u_cover (
  .clk_i              (clk_i),
  .rst_n              (rst_n),
  .req_valid_i        (req_valid_i),
  .req_ready_o        (req_ready_o),
  .req_root_kind      (req_i.root[1:0]),
  .resp_valid_o       (resp_valid_o),
  .resp_ready_i       (resp_ready_i),
  .arvalid            (m_axi_arvalid_o),
  .arready            (m_axi_arready_i),
  .rresp              (m_axi_rresp_i),
  .rvalid             (m_axi_rvalid_i),
  .busy               (busy),
  .alloc_slot         (alloc_slot),
  .root_valid         (root_valid),
  .root               (root),
  .next_valid         (next_valid),
  .next               (next),
  .start_valid        (start_valid),
  .start              (start),
  .intake_end_valid   (intake_end_valid),
  .intake_end         (intake_end),
  .trav_end_valid     (trav_end_valid),
  .trav_end           (trav_end),
  .beat_valid         (u_fetch.r_valid_q),
  .beat_known         (u_fetch.known),
  .beat_id            (u_fetch.r_id_q),
  .beat_leaf          (u_fetch.leaf),
  .beat_received      (u_fetch.received),
  .beat_expected_last (u_fetch.expected_last),
  .beat_rlast         (u_fetch.r_last_q),
  .beat_rresp_error   (u_fetch.r_error_q),
  .beat_dropped       (u_fetch.dropped),
  .outstanding        (u_fetch.outstanding_q),
  .received           (u_fetch.received_q),
  .box_result_valid   (box_result_valid),
  .box_result         (box_result),
  .box_live           (u_trav.box_live),
  .tri_result_valid   (tri_result_valid),
  .tri_result         (tri_result),
  .tri_live           (u_trav.tri_live),
  .depth              (u_trav.depth_q),
  .top                (u_trav.top_q)
);
