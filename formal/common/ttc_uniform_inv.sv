// ============================================================================
// ttc_uniform_inv.sv
// Invariants across units behind the uniform tags
// ============================================================================

// Placed inside ttc_top by a bind, so the units are reached by upward names.
// Every invariant is stated for one register, the tracked one. A result of
// that register sits in exactly one place between its issue and its last
// subarray write, and the pending-write bit is set for exactly that time.
// Places outside the block (the dispatched instruction and the scalar
// pipeline stages) are counted by the proof harness, and simulation, which
// cannot see them, checks the one-sided form.
module ttc_uniform_inv
  import ttc_pkg::*;
  import ttc_formal_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  warp_t       track_warp_i,
  input  reg_t        track_reg_i,

  // Results of the tracked register held outside the block's own state
  input  logic        outside_known_i,
  input  logic  [3:0] outside_i,

  // Quad 0 of the tracked register as the register file holds it, its U
  // bit and its pending write
  output quad_data_t  stored_o,
  output logic        track_u_o,
  output logic        track_pending_o
);

  localparam int unsigned NumVcu    = TtcCfg.NumVcu;
  localparam int unsigned NumScu    = TtcCfg.NumScu;
  localparam int unsigned NumColl   = NumVcu + NumScu;
  localparam int unsigned NumBanks  = TtcCfg.NumBanks;
  localparam int unsigned QuadLanes = TtcCfg.NumLanes / TtcCfg.NumQuads;
  localparam int unsigned Slots     = TtcCfg.WbQueueDepth + 1;
  localparam int unsigned FifoDepth = TtcCfg.SpipeQueueDepth;

  // Counts stay narrow, because the proofs bit-blast every operator
  typedef logic [5:0] count_t;

  // Warp scheduler state encoding of a free warp
  localparam logic [1:0] WarpFree = 2'd0;

  // Write lane states
  localparam logic [2:0] LaneIdle     = 3'b000;
  localparam logic [2:0] LaneWrite    = 3'b001;
  localparam logic [2:0] LaneExpRead  = 3'b011;
  localparam logic [2:0] LaneExpMerge = 3'b100;

  function automatic logic lanes_equal(quad_data_t data);
    logic equal;
    equal = 1'b1;
    for (int unsigned l = 1; l < QuadLanes; l++) begin
      equal = equal && data[l] == data[0];
    end
    return equal;
  endfunction

  // ==========================================================================
  // Tracked register
  // ==========================================================================

  bank_t track_bank;
  row_t  track_row;
  logic  track_u;
  logic  track_written;
  logic  track_recorded;
  logic  track_pending;

  assign track_bank = home_bank(track_warp_i, track_reg_i);
  assign track_row  = home_row(track_warp_i, track_reg_i);

  always_comb begin
    track_u        = u_scoreboard.uniform_q[track_warp_i][track_reg_i];
    track_written  = u_scoreboard.write_q[track_warp_i][track_reg_i];
    track_recorded = 1'b0;
    for (int unsigned k = 0; k < NumIssue; k++) begin
      track_recorded = track_recorded || (u_scoreboard.rec_valid_q[k]
                                          && u_scoreboard.rec_q[k].dst_valid
                                          && u_scoreboard.rec_q[k].warp == track_warp_i
                                          && u_scoreboard.rec_q[k].dst == track_reg_i);
    end
    track_pending = track_written || track_recorded;
  end

  assign track_u_o       = track_u;
  assign track_pending_o = track_pending;

  // Quad 0 of every bank at the tracked row, and the last read of quad 0
  quad_data_t [NumBanks-1:0] bank_stored;
  quad_data_t [NumBanks-1:0] bank_read;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign bank_stored[b] = u_vrf.g_bank[b].g_quad[0].u_ram.mem_q[track_row];
    assign bank_read[b]   = u_vrf.sub_rdata_o[b][0];
  end

  assign stored_o = bank_stored[track_bank];

  // ==========================================================================
  // Places of a result
  // ==========================================================================

  // Collectors, the scalar request stage, the scalar result queues, the
  // waiting port queue slots, the write lanes and the completions
  count_t places;

  logic [NumColl-1:0]      coll_valid;
  logic [NumColl-1:0]      coll_released;
  warp_t [NumColl-1:0]     coll_warp;
  logic [NumColl-1:0][OpWidth-1:0] coll_op;
  reg_t [NumColl-1:0]      coll_dst;
  logic [NumColl-1:0][NumSrc-1:0][RegWidth-1:0] coll_src;
  logic [NumColl-1:0][NumSrc-1:0] coll_src_reg;
  logic [NumColl-1:0][NumSrc-1:0] coll_src_u;
  quad_mask_t [NumColl-1:0][NumSrc-1:0] coll_want;
  quad_mask_t [NumColl-1:0][NumSrc-1:0] coll_pend;
  bank_t [NumColl-1:0][NumSrc-1:0] coll_bank;
  row_t [NumColl-1:0][NumSrc-1:0] coll_row;

  for (genvar c = 0; c < NumVcu; c++) begin : g_vcu
    assign coll_valid[c]    = u_collect.g_vcu[c].u_vcu.valid_q;
    assign coll_released[c] = u_collect.g_vcu[c].u_vcu.released_q;
    assign coll_warp[c]     = u_collect.g_vcu[c].u_vcu.warp_q;
    assign coll_op[c]       = u_collect.g_vcu[c].u_vcu.op_q;
    assign coll_dst[c]      = u_collect.g_vcu[c].u_vcu.dst_q;
    assign coll_src[c]      = u_collect.g_vcu[c].u_vcu.src_q;
    assign coll_src_reg[c]  = u_collect.g_vcu[c].u_vcu.src_reg_q;
    assign coll_src_u[c]    = u_collect.g_vcu[c].u_vcu.src_u_q;
    assign coll_want[c]     = u_collect.g_vcu[c].u_vcu.want_q;
    assign coll_pend[c]     = u_collect.g_vcu[c].u_vcu.pend_q;
    assign coll_bank[c]     = u_collect.g_vcu[c].u_vcu.bank_q;
    assign coll_row[c]      = u_collect.g_vcu[c].u_vcu.row_q;
  end

  for (genvar c = 0; c < NumScu; c++) begin : g_scu
    assign coll_valid[NumVcu+c]    = u_collect.g_scu[c].u_scu.valid_q;
    assign coll_released[NumVcu+c] = u_collect.g_scu[c].u_scu.released_q;
    assign coll_warp[NumVcu+c]     = u_collect.g_scu[c].u_scu.warp_q;
    assign coll_op[NumVcu+c]       = u_collect.g_scu[c].u_scu.op_q;
    assign coll_dst[NumVcu+c]      = u_collect.g_scu[c].u_scu.dst_q;
    assign coll_src[NumVcu+c]      = u_collect.g_scu[c].u_scu.src_q;
    assign coll_src_reg[NumVcu+c]  = u_collect.g_scu[c].u_scu.src_reg_q;
    assign coll_src_u[NumVcu+c]    = u_collect.g_scu[c].u_scu.src_u_q;
    assign coll_want[NumVcu+c]     = u_collect.g_scu[c].u_scu.want_q;
    assign coll_pend[NumVcu+c]     = u_collect.g_scu[c].u_scu.pend_q;
    assign coll_bank[NumVcu+c]     = u_collect.g_scu[c].u_scu.bank_q;
    assign coll_row[NumVcu+c]      = u_collect.g_scu[c].u_scu.row_q;
  end

  count_t in_collect;
  count_t in_sreq;
  count_t in_result_queue;
  count_t in_port_queue;
  count_t in_lane;
  count_t in_done;

  always_comb begin
    in_collect = '0;
    for (int unsigned c = 0; c < NumColl; c++) begin
      if (coll_valid[c] && writes_register(coll_op[c]) && coll_warp[c] == track_warp_i
          && coll_dst[c] == track_reg_i) begin
        in_collect = in_collect + count_t'(1);
      end
    end

    in_sreq = '0;
    for (int unsigned p = 0; p < NumSpipes; p++) begin
      if (u_collect.sreq_valid_q[p] && u_collect.sreq_q[p].warp == track_warp_i
          && u_collect.sreq_q[p].dst == track_reg_i) begin
        in_sreq = in_sreq + count_t'(1);
      end
    end
  end

  count_t [NumSpipes-1:0]  queued_result;
  count_t [NumWbPorts-1:0] queued_port;

  // Entries and slots held, counted from the oldest
  for (genvar s = 0; s < NumSpipes; s++) begin : g_result_queue
    always_comb begin
      queued_result[s] = '0;
      for (int unsigned e = 0; e < FifoDepth; e++) begin
        count_t offset;
        count_t read_ptr;
        read_ptr = count_t'(u_wb.g_spipe[s].u_queue.read_ptr_q);
        offset   = (count_t'(e) >= read_ptr) ? count_t'(e) - read_ptr
                                             : count_t'(e) + count_t'(FifoDepth) - read_ptr;
        if (offset < count_t'(u_wb.g_spipe[s].u_queue.count_q)
            && u_wb.g_spipe[s].u_queue.entry_q[e].warp == track_warp_i
            && u_wb.g_spipe[s].u_queue.entry_q[e].dst == track_reg_i) begin
          queued_result[s] = queued_result[s] + count_t'(1);
        end
      end
    end
  end

  for (genvar p = 0; p < NumWbPorts; p++) begin : g_port_queue
    always_comb begin
      count_t held;
      count_t used;
      count_t oldest;
      used   = count_t'(u_wb.g_port[p].u_queue.used_q);
      held   = used - count_t'(u_wb.g_port[p].u_queue.waiting_q);
      oldest = count_t'(u_wb.g_port[p].u_queue.oldest_ptr_q);
      queued_port[p] = '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        count_t offset;
        offset = (count_t'(s) >= oldest) ? count_t'(s) - oldest
                                         : count_t'(s) + count_t'(Slots) - oldest;
        if (offset >= held && offset < used
            && u_wb.g_port[p].u_queue.tag_q[s].warp == track_warp_i
            && u_wb.g_port[p].u_queue.tag_q[s].dst == track_reg_i) begin
          queued_port[p] = queued_port[p] + count_t'(1);
        end
      end
    end
  end

  logic [NumWrSources-1:0] lane_busy;
  logic [NumWrSources-1:0] lane_track;
  logic [NumWrSources-1:0] lane_write;
  logic [NumWrSources-1:0] lane_uniform;
  logic [NumWrSources-1:0] lane_quad0_left;
  logic [NumWrSources-1:0] done_track;

  for (genvar i = 0; i < NumWrSources; i++) begin : g_lane
    assign lane_busy[i]       = u_wb.g_lane[i].u_lane.state_q != LaneIdle;
    assign lane_write[i]      = u_wb.g_lane[i].u_lane.state_q == LaneWrite;
    assign lane_track[i]      = u_wb.g_lane[i].u_lane.warp_q == track_warp_i
                             && u_wb.g_lane[i].u_lane.dst_q == track_reg_i;
    assign lane_uniform[i]    = u_wb.g_lane[i].u_lane.uniform_q;
    assign lane_quad0_left[i] = u_wb.g_lane[i].u_lane.quads_q[0];
    assign done_track[i]      = u_wb.g_lane[i].u_lane.done_valid_q
                             && u_wb.g_lane[i].u_lane.done_q.warp == track_warp_i
                             && u_wb.g_lane[i].u_lane.done_q.dst == track_reg_i;
  end

  always_comb begin
    in_result_queue = '0;
    for (int unsigned s = 0; s < NumSpipes; s++) begin
      in_result_queue = in_result_queue + queued_result[s];
    end
    in_port_queue = '0;
    for (int unsigned p = 0; p < NumWbPorts; p++) begin
      in_port_queue = in_port_queue + queued_port[p];
    end
    in_lane = '0;
    in_done = '0;
    for (int unsigned i = 0; i < NumWrSources; i++) begin
      in_lane = in_lane + count_t'(lane_busy[i] && lane_track[i]);
      in_done = in_done + count_t'(done_track[i]);
    end
    places = in_collect + in_sreq + in_result_queue + in_lane + in_done;

    // A testbench may offer a result that no instruction owes, to check that
    // it is dropped, so the one-sided form leaves the port queues out.
    if (outside_known_i) begin
      places = places + in_port_queue;
    end
  end

  // ==========================================================================
  // Readers of the tracked register
  // ==========================================================================

  // Collectors that still hold a read of the register, each counted once
  // however many of its sources name it, against the pending-read count and
  // the issue records that have not reached it yet
  count_t readers;
  count_t counted;

  always_comb begin
    readers = '0;
    for (int unsigned c = 0; c < NumColl; c++) begin
      logic names;
      names = 1'b0;
      for (int unsigned s = 0; s < NumSrc; s++) begin
        names = names || (coll_src_reg[c][s] && coll_src[c][s] == track_reg_i);
      end
      if (coll_valid[c] && !coll_released[c] && coll_warp[c] == track_warp_i && names) begin
        readers = readers + count_t'(1);
      end
    end

    counted = count_t'(u_scoreboard.reads_q[track_warp_i][track_reg_i]);
    for (int unsigned k = 0; k < NumIssue; k++) begin
      logic names;
      names = 1'b0;
      for (int unsigned s = 0; s < NumSrc; s++) begin
        names = names || (u_scoreboard.rec_q[k].src_reg[s]
                          && u_scoreboard.rec_q[k].src[s] == track_reg_i);
      end
      if (u_scoreboard.rec_valid_q[k] && u_scoreboard.rec_q[k].warp == track_warp_i && names) begin
        counted = counted + count_t'(1);
      end
    end
  end

  // ==========================================================================
  // Issue records
  // ==========================================================================

  // The record of an issue names the collector that the issue allocated
  logic [NumIssue-1:0] record_held;

  always_comb begin
    record_held = '0;
    for (int unsigned c = 0; c < NumColl; c++) begin
      int unsigned k;
      k = (c < NumVcu) ? 0 : 1;
      if (coll_valid[c] && !coll_released[c]
          && coll_warp[c] == u_scoreboard.rec_q[k].warp
          && coll_src[c] == u_scoreboard.rec_q[k].src
          && coll_src_reg[c] == u_scoreboard.rec_q[k].src_reg) begin
        record_held[k] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // One place per pending write
  a_places : assert property (@(posedge clk_i) disable iff (!rst_ni)
    outside_known_i ? (places + count_t'(outside_i) == count_t'(track_pending))
                    : (places <= count_t'(track_pending)));

  a_record_after_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(track_written && track_recorded));

  for (genvar k = 0; k < NumIssue; k++) begin : g_assert_record
    a_record_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_scoreboard.rec_valid_q[k] || record_held[k]);
  end

  // One issue per warp and cycle, so the records of a cycle name two warps.
  // The scheduler's greedy picks stay single, which keeps its picks single.
  for (genvar k = 0; k < NumIssue; k++) begin : g_assert_greedy
    a_greedy_single : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_warp_sched.greedy_q[k] & (u_warp_sched.greedy_q[k] - 1'b1)) == '0);
  end

  a_records_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(&u_scoreboard.rec_valid_q) || u_scoreboard.rec_q[0].warp != u_scoreboard.rec_q[1].warp);

  // Pending reads
  a_readers : assert property (@(posedge clk_i) disable iff (!rst_ni) counted == readers);

  // A free warp has no collector, no pending read and no pending write
  a_free_warp : assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_warp_sched.state_q[track_warp_i] != WarpFree || (readers == 0 && counted == 0
                                                       && !track_pending && places == 0));

  // Quad 0 of a U register is uniform while no write lane holds it
  a_stored : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !track_u || in_lane != 0 || in_done != 0 || lanes_equal(stored_o));

  // A uniform write keeps quad 0 uniform once quad 0 is written, and until
  // its completion reaches the U bit
  for (genvar i = 0; i < NumWrSources; i++) begin : g_assert_lane
    a_lane_written : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(lane_write[i] && lane_track[i] && lane_uniform[i] && !lane_quad0_left[i])
      || lanes_equal(stored_o));

    a_done_written : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(done_track[i] && u_wb.g_lane[i].u_lane.done_q.uniform) || lanes_equal(stored_o));
  end

  // An expansion belongs to a U register, and merges the value that quad 0
  // holds
  for (genvar i = 0; i < NumWrSources; i++) begin : g_assert_expansion
    logic expanding;
    logic merging;

    assign expanding = lane_track[i] && (u_wb.g_lane[i].u_lane.state_q == LaneExpRead
                                         || u_wb.g_lane[i].u_lane.state_q == LaneExpMerge);
    assign merging   = lane_track[i] && u_wb.g_lane[i].u_lane.state_q == LaneExpMerge;

    a_expansion_u : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !expanding || (track_u && lanes_equal(stored_o)));

    a_expansion_word : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !merging || u_wb.g_lane[i].u_lane.merge_word_o == stored_o[0]);
  end

  // A source that reads the register under U finds U set, no write in
  // flight, the request at the register's home quad 0, and after the grant
  // uniform read data
  for (genvar c = 0; c < NumColl; c++) begin : g_assert_coll
    for (genvar s = 0; s < NumSrc; s++) begin : g_src
      logic reading;

      assign reading = coll_valid[c] && coll_src_reg[c][s] && coll_src_u[c][s]
                    && coll_warp[c] == track_warp_i && coll_src[c][s] == track_reg_i
                    && (coll_want[c][s] != '0 || coll_pend[c][s] != '0);

      // The only write in flight may be the reader's own result
      a_reader_u : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !reading || (track_u && !coll_released[c]
                     && (!track_pending || (writes_register(coll_op[c])
                                            && coll_dst[c] == track_reg_i))));

      a_reader_home : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !reading || (coll_bank[c][s] == track_bank && coll_row[c][s] == track_row
                     && (coll_want[c][s] | coll_pend[c][s]) == quad_mask_t'(1)));

      a_reader_data : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(reading && coll_pend[c][s][0]) || lanes_equal(bank_read[track_bank]));
    end
  end

endmodule
