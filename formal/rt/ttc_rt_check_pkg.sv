// ============================================================================
// ttc_rt_check_pkg.sv
// Reference rules shared by the traversal checkers
// ============================================================================

package ttc_rt_check_pkg;

  import ttc_rt_pkg::*;

  // verilog_format: off
  localparam int unsigned StackRecords = RtCfg.StackRecords;
  localparam int unsigned RecordWidth  = $clog2(StackRecords + 1);
  localparam int unsigned FoundWidth   = $clog2(NodeChildren + 1);
  localparam int unsigned ChildWord    = 6;
  localparam int unsigned PageLines    = PageBytes / TriangleBytes;
  localparam int unsigned LineWidth    = $clog2(PageLines);
  // verilog_format: on

  typedef logic [RecordWidth-1:0] record_count_t;
  typedef logic [FoundWidth-1:0] found_count_t;
  typedef rt_ref_t [RecordRefs-1:0] record_t;
  typedef record_t [StackRecords-1:0] stack_t;
  typedef rt_ref_t [NodeChildren-1:0] children_t;

  // Ray states of the checker. A ray is live from its take until its end,
  // ended until its response is taken, and then free.
  typedef enum logic [1:0] {
    RayFree  = 2'd0,
    RayLive  = 2'd1,
    RayEnded = 2'd2
  } ray_state_e;

  // Where a live ray is: waiting for the intake's end or root fetch, with a
  // fetch queued for AR, using the results of its burst, or waiting for the
  // unit's step after its last result
  typedef enum logic [1:0] {
    PhaseStart  = 2'd0,
    PhaseQueued = 2'd1,
    PhaseBurst  = 2'd2,
    PhaseStep   = 2'd3
  } phase_e;

  // What ended a burst's use
  typedef enum logic [1:0] {
    CauseLast   = 2'd0,
    CauseHit    = 2'd1,
    CauseMemory = 2'd2
  } cause_e;

  // The next thing a ray does: a fetch or an end
  typedef struct packed {
    logic      finish;
    rt_fetch_t fetch;
    logic      occluded;
    rt_err_e   error;
    rt_addr_t  triangle;
  } decision_t;

  // A ray's traversal state: the hit children of the node being tested, the
  // stack as a list of records that are not empty, and the fetch count
  typedef struct packed {
    cause_e        cause;
    rt_addr_t      triangle;
    found_count_t  found_count;
    children_t     found;
    stack_t        stack;
    record_count_t records;
    rt_step_t      steps;
  } walk_t;

  // ==========================================================================
  // Reference rules
  // ==========================================================================

  function automatic logic word_nan(rt_word_t word);
    return word[30:23] == 8'hff && word[22:0] != '0;
  endfunction

  function automatic logic word_special(rt_word_t word);
    return word[30:23] == 8'hff;
  endfunction

  // Binary32 order as an unsigned key, with both zeros on one key
  function automatic logic [31:0] order_key(rt_word_t word);
    if (word[30:0] == '0) begin
      return 32'h8000_0000;
    end
    return word[31] ? ~word : {1'b1, word[30:0]};
  endfunction

  function automatic logic ref_is_empty(rt_ref_t reference);
    return reference[1:0] == 2'd0;
  endfunction

  function automatic logic ref_is_broken(rt_ref_t reference);
    logic [3:0]         count;
    logic [LineWidth:0] page_end;
    logic               high;
    count    = reference[5:2];
    page_end = (LineWidth + 1)'(reference[6+:LineWidth]) + (LineWidth + 1)'(count);
    high     = (AddrBits < RefWidth) && ((reference >> AddrBits) != '0);
    unique case (reference[1:0])
      2'd1:    return high || reference[6:2] != '0;
      2'd2: begin
        return high || count == '0 || int'(count) > RtCfg.MaxLeafTriangles
               || int'(page_end) > PageLines;
      end
      2'd3:    return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic rt_fetch_t fetch_of(slot_t slot, rt_ref_t reference);
    rt_fetch_t fetch;
    fetch.slot  = slot;
    fetch.leaf  = reference[1:0] == 2'd2;
    fetch.count = fetch.leaf ? reference[5:2] : '0;
    fetch.addr  = fetch.leaf ? (rt_addr_t'(reference) & ~rt_addr_t'(63))
                             : (rt_addr_t'(reference) & ~rt_addr_t'(127));
    return fetch;
  endfunction

  // A fetch that a reference within the rules gives
  function automatic logic fetch_legal(rt_fetch_t fetch);
    if (fetch.leaf) begin
      return fetch.addr[5:0] == '0 && fetch.count != '0
             && int'(fetch.count) <= RtCfg.MaxLeafTriangles
             && int'(fetch.addr[6+:LineWidth]) + int'(fetch.count) <= PageLines;
    end
    return fetch.addr[6:0] == '0 && fetch.count == '0;
  endfunction

  function automatic logic [7:0] burst_len(rt_fetch_t fetch);
    return fetch.leaf ? 8'(2 * fetch.count - 1) : 8'(NodeChildren - 1);
  endfunction

  function automatic decision_t end_with(rt_err_e error);
    decision_t result;
    result        = '0;
    result.finish = 1'b1;
    result.error  = error;
    return result;
  endfunction

  // The checks of a taken ray, in their order
  function automatic decision_t intake_decision(rt_req_t req, slot_t slot);
    rt_word_t [7:0] words;
    logic           invalid;
    words   = {req.tmax, req.tmin, req.dir_z, req.dir_y, req.dir_x,
               req.origin_z, req.origin_y, req.origin_x};
    invalid = (req.dir_x[30:0] == '0) && (req.dir_y[30:0] == '0) && (req.dir_z[30:0] == '0);
    for (int unsigned w = 0; w < 6; w++) begin
      invalid = invalid || word_special(words[w]);
    end
    invalid = invalid || word_nan(req.tmin) || word_nan(req.tmax);
    if (invalid) begin
      return end_with(ErrInvalid);
    end else if (order_key(req.tmin) > order_key(req.tmax) || ref_is_empty(req.root)) begin
      return end_with(ErrNone);
    end else if (ref_is_broken(req.root)) begin
      return end_with(ErrReference);
    end else begin
      decision_t result;
      result       = '0;
      result.fetch = fetch_of(slot, req.root);
      return result;
    end
  endfunction

  function automatic logic record_is_used(record_t record);
    logic used;
    used = 1'b0;
    for (int unsigned p = 0; p < RecordRefs; p++) begin
      used = used || !ref_is_empty(record[p]);
    end
    return used;
  endfunction

  // One step of the depth-first walk after a burst's last use: an end, or
  // the next fetch with the stack and count that it leaves
  function automatic decision_t walk_decision(walk_t walk, slot_t slot, rt_step_t limit,
                                              output walk_t next);
    decision_t result;
    rt_ref_t   reference;
    logic      fetch;
    record_t   top;
    logic      seen;
    next      = walk;
    result    = '0;
    reference = '0;
    fetch     = 1'b0;
    top       = '0;
    seen      = 1'b0;
    if (walk.cause == CauseMemory) begin
      result = end_with(ErrMemory);
    end else if (walk.cause == CauseHit) begin
      result          = end_with(ErrNone);
      result.occluded = 1'b1;
      result.triangle = walk.triangle;
    end else if (walk.found_count != '0) begin
      // Descend into the first hit child and push the others as a record
      reference = walk.found[0];
      if (walk.found_count > found_count_t'(1)) begin
        if (int'(walk.records) >= StackRecords) begin
          result = end_with(ErrStack);
        end else begin
          for (int unsigned p = 0; p < RecordRefs; p++) begin
            top[p] = (found_count_t'(p + 1) < walk.found_count) ? walk.found[p+1] : '0;
          end
          next.stack[walk.records[RecordWidth-2:0]] = top;
          next.records                             = walk.records + record_count_t'(1);
          fetch                                    = 1'b1;
        end
      end else begin
        fetch = 1'b1;
      end
    end else if (walk.records == '0) begin
      result = end_with(ErrNone);
    end else begin
      // Pop the first reference of the top record, dropping the record once
      // it is empty
      top = walk.stack[walk.records[RecordWidth-2:0] - 1'b1];
      for (int unsigned p = 0; p < RecordRefs; p++) begin
        if (!seen && !ref_is_empty(top[p])) begin
          reference = top[p];
          top[p]    = '0;
          seen      = 1'b1;
        end
      end
      next.stack[walk.records[RecordWidth-2:0] - 1'b1] = top;
      if (!record_is_used(top)) begin
        next.records = walk.records - record_count_t'(1);
      end
      fetch = 1'b1;
    end

    if (fetch) begin
      if (ref_is_broken(reference)) begin
        result = end_with(ErrReference);
      end else if (walk.steps >= limit) begin
        result = end_with(ErrStepLimit);
      end else begin
        result.fetch = fetch_of(slot, reference);
        next.steps   = walk.steps + rt_step_t'(1);
      end
    end
    next.found_count = '0;
    return result;
  endfunction

  // A reference as the unit keeps it: one that breaks a rule has the
  // reserved kind, which breaks the rules as well
  function automatic rt_ref_t ref_marked(rt_ref_t reference);
    return ref_is_broken(reference) ? {reference[RefWidth-1:2], 2'd3} : reference;
  endfunction

  function automatic logic records_match(record_t unit_record, record_t model_record);
    logic match;
    match = 1'b1;
    for (int unsigned p = 0; p < RecordRefs; p++) begin
      match = match && unit_record[p] == ref_marked(model_record[p]);
    end
    return match;
  endfunction

endpackage
