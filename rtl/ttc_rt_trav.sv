// ============================================================================
// ttc_rt_trav.sv
// Traversal steps, ray stacks and ray ends
// ============================================================================

module ttc_rt_trav
  import ttc_rt_pkg::*;
#(
  parameter ttc_rt_cfg_t Cfg = ttc_rt_pkg::RtCfg
) (
  input  logic           clk_i,
  // The assertions sample the reset for disable iff
  /* verilator lint_off SYNCASYNCNET */
  input  logic           rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Rays started by the intake with their root fetch
  input  logic           start_valid_i,
  input  rt_start_t      start_i,

  // Test pipeline results
  input  logic           box_result_valid_i,
  input  rt_box_result_t box_result_i,
  input  logic           tri_result_valid_i,
  input  rt_tri_result_t tri_result_i,

  // Next fetch into the AR queue
  output logic           next_valid_o,
  output rt_fetch_t      next_o,

  // Ray ends, to the response queue and the fetch unit
  output logic           end_valid_o,
  output rt_end_t        end_o,

  // Configuration
  input  rt_step_t       step_limit_i,

  // Events
  output logic           event_box_tested_o,
  output logic           event_box_hit_o,
  output logic           event_tri_tested_o,
  output logic           event_tri_hit_o,
  output logic [1:0]     event_dropped_o
);

  // verilog_format: off
  localparam int unsigned StackRecords   = Cfg.StackRecords;
  localparam int unsigned LevelWidth     = $clog2(StackRecords);
  localparam int unsigned RamDepth       = NumSlots * StackRecords;
  localparam int unsigned RamAddrWidth   = $clog2(RamDepth);
  localparam int unsigned FoundWidth     = $clog2(NodeChildren + 1);
  localparam int unsigned LineWidth      = AddrBits - LeafAddrLsb;
  localparam int unsigned PageLineWidth  = $clog2(PageBytes) - LeafAddrLsb;
  localparam int unsigned PageLines      = PageBytes / TriangleBytes;

  typedef logic [LevelWidth-1:0]    level_t;
  typedef logic [RamAddrWidth-1:0]  ram_addr_t;
  typedef logic [FoundWidth-1:0]    found_count_t;
  typedef logic [LineWidth-1:0]     line_t;
  typedef rt_ref_t [RecordRefs-1:0] record_t;
  // verilog_format: on

  // Where each ray is: no ray or ended, waiting for its burst's results,
  // waiting for the step pick, or in the step pipeline
  typedef enum logic [1:0] {
    RayIdle  = 2'd0,
    RayFetch = 2'd1,
    RayReady = 2'd2,
    RayStep  = 2'd3
  } ray_state_e;

  // What the step of a ready ray does
  typedef enum logic [1:0] {
    CauseNode   = 2'd0,
    CauseLeaf   = 2'd1,
    CauseHit    = 2'd2,
    CauseMemory = 2'd3
  } cause_e;

  // Second step stage: fetch a reference, fetch the first one of the record
  // read from the stack RAM, or end the ray
  typedef enum logic [1:0] {
    ActEnd      = 2'd0,
    ActFetch    = 2'd1,
    ActFetchRam = 2'd2
  } action_e;

  localparam record_t EmptyRecord = '0;

  // ==========================================================================
  // Reference helpers
  // ==========================================================================

  // Only the kind bits are read, so the reference is cut at the call
  function automatic logic ref_empty(logic [RefCountLsb-1:0] kind);
    return kind == RefEmpty;
  endfunction

  function automatic logic record_used(record_t record);
    logic used;
    used = 1'b0;
    for (int unsigned p = 0; p < RecordRefs; p++) begin
      used = used || !ref_empty(record[p][RefCountLsb-1:0]);
    end
    return used;
  endfunction

  // First place that holds a reference, one-hot
  function automatic logic [RecordRefs-1:0] first_place(record_t record);
    logic [RecordRefs-1:0] place;
    logic                  seen;
    seen = 1'b0;
    for (int unsigned p = 0; p < RecordRefs; p++) begin
      place[p] = !seen && !ref_empty(record[p][RefCountLsb-1:0]);
      seen     = seen || place[p];
    end
    return place;
  endfunction

  function automatic rt_ref_t first_ref(record_t record);
    logic [RecordRefs-1:0] place;
    rt_ref_t               reference;
    place     = first_place(record);
    reference = '0;
    for (int unsigned p = 0; p < RecordRefs; p++) begin
      reference = reference | (place[p] ? record[p] : '0);
    end
    return reference;
  endfunction

  function automatic record_t drop_first(record_t record);
    logic [RecordRefs-1:0] place;
    record_t               rest;
    place = first_place(record);
    for (int unsigned p = 0; p < RecordRefs; p++) begin
      rest[p] = place[p] ? '0 : record[p];
    end
    return rest;
  endfunction

  // An empty reference breaks no rule, because it is never fetched
  function automatic logic ref_broken(rt_ref_t reference);
    rt_ref_kind_e           kind;
    rt_leaf_count_t         count;
    logic [PageLineWidth:0] page_end;
    logic                   broken;
    kind     = rt_ref_kind_e'(reference[RefKindLsb+:2]);
    count    = reference[RefCountLsb+:LeafCountWidth];
    page_end = {1'b0, reference[LeafAddrLsb+:PageLineWidth]} + (PageLineWidth + 1)'(count);
    unique case (kind)
      RefNode: broken = reference[NodeAddrLsb-1:RefCountLsb] != '0;
      RefLeaf: begin
        broken = (count == '0) || (int'(count) > Cfg.MaxLeafTriangles)
              || (int'(page_end) > PageLines);
      end
      RefEmpty: broken = 1'b0;
      default:  broken = 1'b1;
    endcase
    if ((AddrBits < RefWidth) && (kind != RefEmpty)) begin
      broken = broken || ((reference >> AddrBits) != '0);
    end
    return broken;
  endfunction

  // A leaf never crosses a page, so the triangle index adds to the line
  // within the page only
  function automatic line_t triangle_line(line_t line, rt_index_t index);
    logic [PageLineWidth-1:0] page_line;
    page_line = line[PageLineWidth-1:0] + PageLineWidth'(index);
    return (line & ~line_t'({PageLineWidth{1'b1}})) | line_t'(page_line);
  endfunction

  // Bits above the address width only matter to the reference rules
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rt_fetch_t fetch_of(slot_t slot, rt_ref_t reference);
    rt_fetch_t fetch;
    fetch.slot = slot;
    fetch.leaf = reference[RefKindLsb+:2] == RefLeaf;
    if (fetch.leaf) begin
      fetch.addr  = rt_addr_t'({reference[AddrBits-1:LeafAddrLsb], LeafAddrLsb'(0)});
      fetch.count = reference[RefCountLsb+:LeafCountWidth];
    end else begin
      fetch.addr  = rt_addr_t'({reference[AddrBits-1:NodeAddrLsb], NodeAddrLsb'(0)});
      fetch.count = '0;
    end
    return fetch;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Ray state
  // ==========================================================================

  // Packed arrays, so no reader takes the per-slot state for a memory
  ray_state_e   [NumSlots-1:0]                   state_q;
  cause_e       [NumSlots-1:0]                   cause_q;
  rt_index_t    [NumSlots-1:0]                   hit_index_q;
  line_t        [NumSlots-1:0]                   line_q;
  rt_step_t     [NumSlots-1:0]                   steps_q;
  found_count_t [NumSlots-1:0]                   found_count_q;
  rt_ref_t      [NumSlots-1:0][NodeChildren-1:0] found_q;
  record_t      [NumSlots-1:0]                   top_q;
  rt_depth_t    [NumSlots-1:0]                   depth_q;

  slot_mask_t start_hit;
  slot_mask_t box_hit_slot;
  slot_mask_t tri_hit_slot;
  slot_mask_t pick_hit;
  slot_mask_t stage1_hit;
  slot_mask_t stage2_hit;
  slot_mask_t ready;

  logic       pick_valid;
  slot_t      pick_slot;
  logic       stage1_valid_q;
  slot_t      stage1_slot_q;
  logic       stage2_valid_q;
  slot_t      stage2_slot_q;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      start_hit[s]    = start_valid_i && (start_i.slot == slot_t'(s));
      box_hit_slot[s] = box_result_valid_i && (box_result_i.slot == slot_t'(s));
      tri_hit_slot[s] = tri_result_valid_i && (tri_result_i.slot == slot_t'(s));
      pick_hit[s]     = pick_valid && (pick_slot == slot_t'(s));
      stage1_hit[s]   = stage1_valid_q && (stage1_slot_q == slot_t'(s));
      stage2_hit[s]   = stage2_valid_q && (stage2_slot_q == slot_t'(s));
      ready[s]        = state_q[s] == RayReady;
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  // A result counts only while its ray waits for its burst. Anything of an
  // ended ray, or of a ray that already has its step pending, is dropped.
  logic   box_live;
  logic   box_keep;
  logic   box_done;
  logic   tri_live;
  logic   tri_hit;
  logic   tri_done;
  cause_e box_cause;
  cause_e tri_cause;

  assign box_live = box_result_valid_i && (state_q[box_result_i.slot] == RayFetch);
  assign tri_live = tri_result_valid_i && (state_q[tri_result_i.slot] == RayFetch);

  // A child that breaks a reference rule is kept with the reserved kind, so
  // a step tests one kind field instead of the whole rule on the stack RAM's
  // read data
  rt_ref_t box_child;

  always_comb begin
    box_child = box_result_i.child;
    if (ref_broken(box_result_i.child)) begin
      box_child[RefKindLsb+:2] = RefReserved;
    end
  end

  assign box_keep  = box_live && !box_result_i.error && box_result_i.hit
                  && !ref_empty(box_result_i.child[RefCountLsb-1:0]);
  assign box_done  = box_live && (box_result_i.error || box_result_i.last);
  assign box_cause = box_result_i.error ? CauseMemory : CauseNode;

  assign tri_hit   = tri_live && !tri_result_i.error && tri_result_i.second && tri_result_i.hit;
  assign tri_done  = tri_live && (tri_result_i.error || tri_hit || tri_result_i.last);
  assign tri_cause = tri_result_i.error ? CauseMemory : (tri_hit ? CauseHit : CauseLeaf);

  assign event_box_tested_o = box_live && !box_result_i.error;
  assign event_box_hit_o    = box_keep;
  assign event_tri_tested_o = tri_live && !tri_result_i.error && tri_result_i.second;
  assign event_tri_hit_o    = tri_hit;
  assign event_dropped_o    = 2'(box_result_valid_i && !box_live)
                            + 2'(tri_result_valid_i && !tri_live);

  // ==========================================================================
  // Step pick
  // ==========================================================================

  // Ready rays are picked in round-robin order, starting above the last pick
  slot_mask_t above_q;
  slot_mask_t ready_above;
  slot_mask_t pick_onehot;

  assign ready_above = ready & above_q;
  assign pick_onehot = (ready_above != '0) ? (ready_above & (~ready_above + slot_mask_t'(1)))
                                           : (ready & (~ready + slot_mask_t'(1)));
  assign pick_valid  = ready != '0;

  always_comb begin
    pick_slot = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (pick_onehot[s]) begin
        pick_slot = pick_slot | slot_t'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q        <= '1;
      stage1_valid_q <= 1'b0;
      stage1_slot_q  <= '0;
    end else begin
      if (pick_valid) begin
        above_q <= ~((pick_onehot - slot_mask_t'(1)) | pick_onehot);
      end
      stage1_valid_q <= pick_valid;
      if (pick_valid) begin
        stage1_slot_q <= pick_slot;
      end
    end
  end

  // The picked ray's state is copied into the first stage, so the stage's
  // logic and its write-back do not follow a read across the slots. The ray
  // waits for its step, so nothing else writes that state until it is done.
  cause_e                          pick_cause;
  found_count_t                    pick_found_count;
  rt_ref_t      [NodeChildren-1:0] pick_found;
  record_t                         pick_top;
  rt_depth_t                       pick_depth;
  line_t                           pick_triangle_line;
  logic                            pick_step_over;

  always_comb begin
    pick_cause         = CauseNode;
    pick_found_count   = '0;
    pick_found         = '0;
    pick_top           = '0;
    pick_depth         = '0;
    pick_triangle_line = '0;
    pick_step_over     = 1'b0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (pick_onehot[s]) begin
        pick_cause         = cause_e'(pick_cause | cause_q[s]);
        pick_found_count   = pick_found_count | found_count_q[s];
        pick_found         = pick_found | found_q[s];
        pick_top           = pick_top | top_q[s];
        pick_depth         = pick_depth | depth_q[s];
        pick_triangle_line = pick_triangle_line | triangle_line(line_q[s], hit_index_q[s]);
        pick_step_over     = pick_step_over | (steps_q[s] >= step_limit_i);
      end
    end
  end

  cause_e                          s1_cause_q;
  found_count_t                    s1_found_count_q;
  rt_ref_t      [NodeChildren-1:0] s1_found_q;
  record_t                         s1_top_q;
  rt_depth_t                       s1_depth_q;
  line_t                           s1_triangle_line_q;
  logic                            s1_step_over_q;

  always_ff @(posedge clk_i) begin
    if (pick_valid) begin
      s1_cause_q         <= pick_cause;
      s1_found_count_q   <= pick_found_count;
      s1_found_q         <= pick_found;
      s1_top_q           <= pick_top;
      s1_depth_q         <= pick_depth;
      s1_triangle_line_q <= pick_triangle_line;
      s1_step_over_q     <= pick_step_over;
    end
  end

  // ==========================================================================
  // Direct ends
  // ==========================================================================

  // A hit or an error mark needs no stack, so its end goes straight into the
  // second stage when no ray waits for a pick and the first stage is empty.
  // This keeps the response of a hit within its limit. Otherwise the ray
  // waits for its pick as any other.
  logic       direct_open;
  logic       direct_tri;
  logic       direct_box;
  logic       direct_valid;
  slot_mask_t direct_hit;
  rt_end_t    direct_end;

  assign direct_open  = !pick_valid && !stage1_valid_q;
  assign direct_tri   = direct_open && tri_live && (tri_result_i.error || tri_hit);
  assign direct_box   = direct_open && !direct_tri && box_live && box_result_i.error;
  assign direct_valid = direct_tri || direct_box;

  always_comb begin
    direct_end.slot     = direct_tri ? tri_result_i.slot : box_result_i.slot;
    direct_end.occluded = direct_tri && tri_hit;
    direct_end.error    = (direct_tri && tri_hit) ? ErrNone : ErrMemory;
    direct_end.triangle = '0;
    if (direct_tri && tri_hit) begin
      direct_end.triangle = rt_addr_t'({
        triangle_line(line_q[tri_result_i.slot], tri_result_i.index), LeafAddrLsb'(0)
      });
    end
    for (int unsigned s = 0; s < NumSlots; s++) begin
      direct_hit[s] = direct_valid && (direct_end.slot == slot_t'(s));
    end
  end

  // ==========================================================================
  // Step, first stage
  // ==========================================================================

  // The node's hit children and the top record decide the next reference.
  // The stack RAM is written on a push over a used top record and read on a
  // pop below an empty one, never both.
  logic                            s1_top_used;
  rt_depth_t                       s1_held;
  record_t                         s1_rest;

  action_e                         s1_action;
  rt_end_t                         s1_end;
  rt_ref_t                         s1_ref;
  record_t                         s1_top_next;
  rt_depth_t                       s1_depth_next;
  logic                            s1_ram_ce;
  logic                            s1_ram_we;
  level_t                          s1_ram_level;

  assign s1_top_used    = record_used(s1_top_q);
  assign s1_held        = s1_depth_q + rt_depth_t'(s1_top_used);

  // Children after the first, packed from place 0 and empty beyond the count
  always_comb begin
    for (int unsigned p = 0; p < RecordRefs; p++) begin
      s1_rest[p] = (FoundWidth'(p + 1) < s1_found_count_q) ? s1_found_q[p+1] : '0;
    end
  end

  always_comb begin
    s1_action       = ActEnd;
    s1_end.slot     = stage1_slot_q;
    s1_end.occluded = 1'b0;
    s1_end.error    = ErrNone;
    s1_end.triangle = '0;
    s1_ref          = s1_found_q[0];
    s1_top_next     = s1_top_q;
    s1_depth_next   = s1_depth_q;
    s1_ram_ce       = 1'b0;
    s1_ram_we       = 1'b0;
    s1_ram_level    = level_t'(s1_depth_q);

    unique case (s1_cause_q)
      CauseHit: begin
        s1_end.occluded = 1'b1;
        s1_end.triangle = rt_addr_t'({s1_triangle_line_q, LeafAddrLsb'(0)});
      end
      CauseMemory: begin
        s1_end.error = ErrMemory;
      end
      default: begin
        if ((s1_cause_q == CauseNode) && (s1_found_count_q != '0)) begin
          // Descend into the first hit child and push the others
          if (s1_found_count_q == FoundWidth'(1)) begin
            s1_action = ActFetch;
          end else if (int'(s1_held) >= StackRecords) begin
            s1_end.error = ErrStack;
          end else begin
            s1_action   = ActFetch;
            s1_top_next = s1_rest;
            if (s1_top_used) begin
              s1_ram_ce     = 1'b1;
              s1_ram_we     = 1'b1;
              s1_depth_next = s1_depth_q + rt_depth_t'(1);
            end
          end
        end else if (s1_top_used) begin
          // Pop from the top record
          s1_action   = ActFetch;
          s1_ref      = first_ref(s1_top_q);
          s1_top_next = drop_first(s1_top_q);
        end else if (s1_depth_q != '0) begin
          // Pop the record below for the second stage
          s1_action     = ActFetchRam;
          s1_ram_ce     = 1'b1;
          s1_ram_level  = level_t'(s1_depth_q - rt_depth_t'(1));
          s1_depth_next = s1_depth_q - rt_depth_t'(1);
        end
      end
    endcase
  end

  // ==========================================================================
  // Stack RAM
  // ==========================================================================

  // One row per slot and level. The top record of each ray is in flops, so
  // a slot uses at most StackRecords - 1 rows.
  ram_addr_t ram_addr;
  record_t   ram_rdata;

  assign ram_addr = {stage1_slot_q, s1_ram_level};

  ttc_ram_sp #(
    .Depth     (RamDepth),
    .Lanes     (RecordRefs),
    .WordWidth (RefWidth)
  ) u_stack_ram (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .ce_i      (stage1_valid_q && s1_ram_ce),
    .we_i      (s1_ram_we),
    .addr_i    (ram_addr),
    .lane_we_i ('1),
    .wdata_i   (s1_top_q),
    .rdata_o   (ram_rdata)
  );

  // ==========================================================================
  // Step, second stage
  // ==========================================================================

  action_e s2_action_q;
  rt_end_t s2_end_q;
  rt_ref_t s2_ref_q;
  logic    s2_step_over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
      stage2_slot_q  <= '0;
      s2_action_q    <= ActEnd;
    end else begin
      stage2_valid_q <= stage1_valid_q || direct_valid;
      if (stage1_valid_q) begin
        stage2_slot_q <= stage1_slot_q;
        s2_action_q   <= s1_action;
      end else if (direct_valid) begin
        stage2_slot_q <= direct_end.slot;
        s2_action_q   <= ActEnd;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      s2_end_q       <= s1_end;
      s2_ref_q       <= s1_ref;
      s2_step_over_q <= s1_step_over_q;
    end else if (direct_valid) begin
      s2_end_q <= direct_end;
    end
  end

  // A record popped from the RAM becomes the top record without its first
  // reference
  rt_ref_t s2_ref;
  record_t s2_top_next;
  logic    s2_fetch;
  logic    s2_broken;

  assign s2_top_next = drop_first(ram_rdata);
  assign s2_ref      = (s2_action_q == ActFetchRam) ? first_ref(ram_rdata) : s2_ref_q;
  assign s2_broken = s2_ref[RefKindLsb+:2] == RefReserved;
  assign s2_fetch  = stage2_valid_q && (s2_action_q != ActEnd) && !s2_broken && !s2_step_over_q;

  assign next_valid_o = s2_fetch;
  assign next_o       = fetch_of(stage2_slot_q, s2_ref);

  always_comb begin
    end_valid_o = stage2_valid_q && !s2_fetch;
    end_o       = s2_end_q;
    end_o.slot  = stage2_slot_q;
    if (s2_action_q != ActEnd) begin
      end_o.error = s2_broken ? ErrReference : ErrStepLimit;
    end
  end

  // ==========================================================================
  // Ray state updates
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        state_q[s]       <= RayIdle;
        found_count_q[s] <= '0;
        depth_q[s]       <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        unique case (state_q[s])
          RayIdle: begin
            if (start_hit[s]) begin
              state_q[s] <= RayFetch;
            end
          end
          RayFetch: begin
            if (direct_hit[s]) begin
              state_q[s] <= RayStep;
            end else if ((box_hit_slot[s] && box_done) || (tri_hit_slot[s] && tri_done)) begin
              state_q[s] <= RayReady;
            end
          end
          RayReady: begin
            if (pick_hit[s]) begin
              state_q[s] <= RayStep;
            end
          end
          default: begin
            if (stage2_hit[s]) begin
              state_q[s] <= s2_fetch ? RayFetch : RayIdle;
            end
          end
        endcase

        if (start_hit[s] || stage2_hit[s]) begin
          found_count_q[s] <= '0;
        end else if (box_hit_slot[s] && box_keep) begin
          found_count_q[s] <= found_count_q[s] + FoundWidth'(1);
        end

        if (start_hit[s]) begin
          depth_q[s] <= '0;
        end else if (stage1_hit[s]) begin
          depth_q[s] <= s1_depth_next;
        end
      end
    end
  end

  // Data written before it is read: a start sets the step count, the fetch
  // line and an empty top record. The second stage updates them whether or
  // not it fetches, to keep the stack RAM's read data off their enables,
  // and a ray that ends never reads them again.
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (start_hit[s]) begin
        steps_q[s] <= rt_step_t'(1);
        line_q[s]  <= start_i.root.addr[AddrBits-1:LeafAddrLsb];
      end else if (stage2_hit[s]) begin
        steps_q[s] <= steps_q[s] + rt_step_t'(1);
        line_q[s]  <= next_o.addr[AddrBits-1:LeafAddrLsb];
      end

      if (box_hit_slot[s] && box_done) begin
        cause_q[s] <= box_cause;
      end else if (tri_hit_slot[s] && tri_done) begin
        cause_q[s] <= tri_cause;
      end
      if (tri_hit_slot[s] && tri_hit) begin
        hit_index_q[s] <= tri_result_i.index;
      end

      if (box_hit_slot[s] && box_keep) begin
        found_q[s][found_count_q[s][ChildWidth-1:0]] <= box_child;
      end

      if (start_hit[s]) begin
        top_q[s] <= EmptyRecord;
      end else if (stage1_hit[s]) begin
        top_q[s] <= s1_top_next;
      end else if (stage2_hit[s] && (s2_action_q == ActFetchRam)) begin
        top_q[s] <= s2_top_next;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == RtCfg)
    else $fatal(1, "ttc_rt_trav: Cfg must be the package configuration");
    assert (StackRecords >= 2 && (StackRecords & (StackRecords - 1)) == 0)
    else $fatal(1, "ttc_rt_trav: StackRecords must be a power of two");
    assert (NumSlots >= 2 && (NumSlots & (NumSlots - 1)) == 0)
    else $fatal(1, "ttc_rt_trav: NumSlots must be a power of two");
  end

  a_start_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_valid_i |-> state_q[start_i.slot] == RayIdle);

  a_results_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    box_result_valid_i && tri_result_valid_i |-> box_result_i.slot != tri_result_i.slot);

  a_node_last_child : assert property (@(posedge clk_i) disable iff (!rst_ni)
    box_live && box_result_i.last && !box_result_i.error
      |-> box_result_i.index == rt_index_t'(NodeChildren - 1));

  a_found_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    box_keep |-> found_count_q[box_result_i.slot] < FoundWidth'(NodeChildren));

  a_triangle_in_leaf : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tri_live |-> int'(tri_result_i.index) < Cfg.MaxLeafTriangles);

  a_direct_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
    direct_valid |-> !pick_valid && !stage1_valid_q && $onehot(direct_hit)
      && state_q[direct_end.slot] == RayFetch);

  a_one_output : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(next_valid_o && end_valid_o));

  a_next_leaves_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    next_valid_o |-> state_q[next_o.slot] == RayStep && !ref_broken(s2_ref));

  a_end_leaves_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_valid_o |-> state_q[end_o.slot] == RayStep);

  a_end_then_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_valid_o |=> state_q[$past(end_o.slot)] == RayIdle);

  a_step_bounded : assert property (@(posedge clk_i) disable iff (!rst_ni)
    next_valid_o |-> steps_q[next_o.slot] < step_limit_i);

  a_popped_record_used : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage2_valid_q && (s2_action_q == ActFetchRam) |-> record_used(ram_rdata));

  a_fetch_not_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage2_valid_q && (s2_action_q != ActEnd) |-> !ref_empty(s2_ref[RefCountLsb-1:0]));

  a_end_kind : assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_valid_o |-> (end_o.occluded || end_o.triangle == '0)
      && !(end_o.occluded && end_o.error != ErrNone));

`ifndef FORMAL
  a_known_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({start_valid_i, box_result_valid_i, tri_result_valid_i,
                 next_valid_o, end_valid_o})
    && (!start_valid_i || !$isunknown(start_i))
    && (!box_result_valid_i || !$isunknown(box_result_i))
    && (!tri_result_valid_i || !$isunknown(tri_result_i))
    && (!next_valid_o || !$isunknown(next_o))
    && (!end_valid_o || !$isunknown(end_o)));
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
  // A ray in the step pipeline is in exactly one of its two stages
  slot_mask_t in_step;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      in_step[s] = state_q[s] == RayStep;
    end
  end

  // The pick is one ready ray, the first at or above the pointer when there
  // is one there
  a_pick_fair : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pick_onehot & (pick_onehot - slot_mask_t'(1))) == '0 && (pick_onehot & ~ready) == '0
    && (pick_valid == (ready != '0))
    && ((ready & above_q) == '0 || (pick_onehot & above_q) != '0)
    && ((pick_onehot - slot_mask_t'(1)) & ready & above_q) == '0);

  a_step_one_place : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_step == (stage1_hit | stage2_hit) && (stage1_hit & stage2_hit) == '0);

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_rules
    // The RAM rows and a used top record never exceed the records
    a_stack_within : assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(depth_q[s]) + int'(record_used(top_q[s])) <= StackRecords
      && int'(depth_q[s]) < StackRecords);

    // A stored reference that breaks a rule has the reserved kind
    for (genvar p = 0; p < RecordRefs; p++) begin : g_place
      a_top_marked : assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[s] == RayIdle || top_q[s][p][RefKindLsb+:2] == RefReserved
        || !ref_broken(top_q[s][p]));
    end

    a_found_within : assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(found_count_q[s]) <= NodeChildren);

    a_steps_within : assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[s] == RayIdle || steps_q[s] != '0);
  end
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
