// ============================================================================
// ttc_wb.sv
// Writeback queues, uniform detection and write requests
// ============================================================================

module ttc_wb
  import ttc_pkg::*;
#(
  parameter ttc_cfg_t Cfg  = ttc_pkg::TtcCfg,
  parameter type      wb_t = ttc_pkg::ttc_wb_t
) (
  input logic      clk_i,
  // The reset also disables the assertions, which reads it as a sync net.
  /* verilator lint_off SYNCASYNCNET */
  input logic      rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input ttc_mode_t mode_i,

  // Writeback ports
  input  logic [NumWbPorts-1:0] wb_valid_i,
  input  wb_t  [NumWbPorts-1:0] wb_i,
  output logic [NumWbPorts-1:0] wb_ready_o,

  // Scalar pipeline results
  input  logic      [NumSpipes-1:0] sres_valid_i,
  input  ttc_sres_t [NumSpipes-1:0] sres_i,
  output logic      [NumSpipes-1:0] spipe_credit_o,

  // Scoreboard lookups
  output warp_t [NumWrSources-1:0] lookup_warp_o,
  output reg_t  [NumWrSources-1:0] lookup_reg_o,
  input  logic  [NumWrSources-1:0] lookup_pending_i,
  input  logic  [NumWrSources-1:0] lookup_u_i,

  // Register file
  output logic       [    NumWrReq-1:0]                   wreq_valid_o,
  output ttc_wreq_t  [    NumWrReq-1:0]                   wreq_o,
  input  quad_mask_t [    NumWrReq-1:0]                   wgnt_i,
  input  quad_data_t [Cfg.NumBanks-1:0][Cfg.NumQuads-1:0] sub_rdata_i,

  // Completion
  output logic       [          NumWrSources-1:0] wdone_valid_o,
  output ttc_wdone_t [          NumWrSources-1:0] wdone_o,
  output logic       [$clog2(NumWrSources+1)-1:0] retire_o,
  output logic                                    err_wb_o,
  output logic                                    idle_o
);

  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned NumBanks = Cfg.NumBanks;
  localparam int unsigned RetireWidth = $clog2(NumWrSources + 1);

  // ==========================================================================
  // Mode
  // ==========================================================================

  logic detect;
  logic compress;

  assign detect   = (mode_i.scal_mode == SCAL_HINT_U) || mode_i.compress_en;
  assign compress = mode_i.compress_en;

  // Overflow and subnormal modes do not affect writeback.
  /* verilator lint_off UNUSEDSIGNAL */
  ttc_mode_t mode_unused;
  assign mode_unused = mode_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Expansion read data
  // ==========================================================================

  word_t [NumBanks-1:0] exp_word;

  for (genvar b = 0; b < NumBanks; b++) begin : g_exp_word
    assign exp_word[b] = sub_rdata_i[b][0][0];
  end

  // Only lane 0 of quad 0 carries the old value of a uniform register.
  /* verilator lint_off UNUSEDSIGNAL */
  quad_data_t [NumBanks-1:0][Cfg.NumQuads-1:0] sub_rdata_unused;
  assign sub_rdata_unused = sub_rdata_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Per-source nets
  // ==========================================================================

  logic       [NumWrSources-1:0] head_valid;
  warp_t      [NumWrSources-1:0] head_warp;
  reg_t       [NumWrSources-1:0] head_dst;
  lane_mask_t [NumWrSources-1:0] head_mask;
  logic       [NumWrSources-1:0] head_equal;
  logic       [NumWrSources-1:0] take;
  logic       [NumWrSources-1:0] drop;
  // A pipe entry leaves its queue when it is taken, so the pipes do not
  // read their last grant.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NumWrSources-1:0] last_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [NumWrSources-1:0] merge;
  lane_mask_t [NumWrSources-1:0] merge_keep;
  word_t      [NumWrSources-1:0] merge_word;
  vec_t       [NumWrSources-1:0] request_data;
  logic       [NumWrSources-1:0] busy;

  // ==========================================================================
  // Writeback ports
  // ==========================================================================

  // The equality tree works on the result as it enters the queue, and the
  // queue keeps the outcome with the result. The mode changes only while the
  // block is idle, so the outcome stays valid until the result is written.
  for (genvar p = 0; p < NumWbPorts; p++) begin : g_port
    logic push;
    logic push_equal;
    logic advance;
    logic detect_enable;

    assign push          = wb_valid_i[p] && wb_ready_o[p];
    assign advance       = take[p] || drop[p];
    assign detect_enable = push && (&wb_i[p].mask) && detect;

    ttc_uniform_detect #(
      .Cfg(Cfg)
    ) u_detect (
      .enable_i(detect_enable),
      .data_i  (wb_i[p].data),
      .equal_o (push_equal)
    );

    ttc_wb_port_queue #(
      .Cfg  (Cfg),
      .Depth(Cfg.WbQueueDepth)
    ) u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (push),
      .push_warp_i      (wb_i[p].warp),
      .push_dst_i       (wb_i[p].dst),
      .push_mask_i      (wb_i[p].mask),
      .push_data_i      (wb_i[p].data),
      .push_equal_i     (push_equal),
      .ready_o          (wb_ready_o[p]),
      .head_valid_o     (head_valid[p]),
      .head_warp_o      (head_warp[p]),
      .head_dst_o       (head_dst[p]),
      .head_mask_o      (head_mask[p]),
      .head_equal_o     (head_equal[p]),
      .advance_i        (advance),
      .current_data_o   (request_data[p]),
      .release_current_i(last_grant[p]),
      .release_head_i   (drop[p]),
      .merge_i          (merge[p]),
      .merge_keep_i     (merge_keep[p]),
      .merge_word_i     (merge_word[p])
    );
  end

  // ==========================================================================
  // Scalar pipes
  // ==========================================================================

  // No back-pressure: the collectors hold one credit per queue entry. The
  // request keeps one value, and after a merge the old uniform value and the
  // lanes that take it. The take loads only the value and one flag, which
  // keeps the fan-out of the late grant small.
  for (genvar s = 0; s < NumSpipes; s++) begin : g_spipe
    localparam int unsigned Source = NumWbPorts + s;

    ttc_sres_t  head;
    logic       pop;
    word_t      value_q;
    word_t      old_q;
    lane_mask_t keep_q;
    logic       merged_q;

    // Read only by the overflow assertion.
    /* verilator lint_off UNUSEDSIGNAL */
    logic       full;
    /* verilator lint_on UNUSEDSIGNAL */

    assign pop = take[Source] || drop[Source];

    ttc_fifo #(
      .entry_t(ttc_sres_t),
      .Depth  (Cfg.SpipeQueueDepth)
    ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (sres_valid_i[s]),
      .data_i (sres_i[s]),
      .full_o (full),
      .pop_i  (pop),
      .valid_o(head_valid[Source]),
      .data_o (head)
    );

    assign head_warp[Source]  = head.warp;
    assign head_dst[Source]   = head.dst;
    assign head_mask[Source]  = head.mask;
    assign head_equal[Source] = 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        merged_q <= 1'b0;
      end else if (take[Source]) begin
        merged_q <= 1'b0;
      end else if (merge[Source]) begin
        merged_q <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take[Source]) begin
        value_q <= head.value;
      end
      if (merge[Source]) begin
        old_q  <= merge_word[Source];
        keep_q <= merge_keep[Source];
      end
    end

    for (genvar l = 0; l < NumLanes; l++) begin : g_lane
      assign request_data[Source][l] = (merged_q && keep_q[l]) ? old_q : value_q;
    end

    // verilog_format: off
`ifndef SYNTHESIS
    a_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
      sres_valid_i[s] |-> !full);
`endif
    // verilog_format: on
  end

  assign lookup_warp_o = head_warp;
  assign lookup_reg_o  = head_dst;

  // ==========================================================================
  // Request lanes
  // ==========================================================================

  for (genvar i = 0; i < NumWrSources; i++) begin : g_lane
    ttc_wb_lane #(
      .Cfg(Cfg)
    ) u_lane (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .detect_i        (detect),
      .compress_i      (compress),
      .head_valid_i    (head_valid[i]),
      .head_warp_i     (head_warp[i]),
      .head_dst_i      (head_dst[i]),
      .head_mask_i     (head_mask[i]),
      .head_equal_i    (head_equal[i]),
      .take_o          (take[i]),
      .drop_o          (drop[i]),
      .lookup_pending_i(lookup_pending_i[i]),
      .lookup_u_i      (lookup_u_i[i]),
      .data_i          (request_data[i]),
      .last_grant_o    (last_grant[i]),
      .merge_o         (merge[i]),
      .merge_keep_o    (merge_keep[i]),
      .merge_word_o    (merge_word[i]),
      .wreq_valid_o    (wreq_valid_o[i]),
      .wreq_o          (wreq_o[i]),
      .wgnt_i          (wgnt_i[i]),
      .exp_word_i      (exp_word),
      .wdone_valid_o   (wdone_valid_o[i]),
      .wdone_o         (wdone_o[i]),
      .busy_o          (busy[i])
    );
  end

  // ==========================================================================
  // Credits, errors and retirement
  // ==========================================================================

  logic [NumSpipes-1:0] credit_q;
  logic                 err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      err_q    <= 1'b0;
    end else begin
      credit_q <= take[NumWbPorts+:NumSpipes] | drop[NumWbPorts+:NumSpipes];
      err_q    <= |drop;
    end
  end

  assign spipe_credit_o = credit_q;
  assign err_wb_o       = err_q;

  always_comb begin
    retire_o = '0;
    for (int unsigned i = 0; i < NumWrSources; i++) begin
      retire_o = retire_o + RetireWidth'(wdone_valid_o[i]);
    end
  end

  assign idle_o = !(|head_valid) && !(|busy) && !(|credit_q) && !err_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // Only one result per register is in flight, so two requests never name
  // the same row of the same bank.
  for (genvar i = 0; i < NumWrSources; i++) begin : g_assert_pair
    for (genvar j = i + 1; j < NumWrSources; j++) begin : g_other
      a_distinct_rows : assert property (@(posedge clk_i) disable iff (!rst_ni)
        wreq_valid_o[i] && wreq_valid_o[j]
        |-> (wreq_o[i].bank != wreq_o[j].bank) || (wreq_o[i].row != wreq_o[j].row));
    end
  end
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
  // Only an expansion merges, and an expansion result is never uniform
  for (genvar s = 0; s < NumSpipes; s++) begin : g_invariant_spipe
    a_merged_partial : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !g_spipe[s].merged_q || !g_lane[NumWbPorts+s].u_lane.uniform_q);
  end

  // A port's write lane holds the oldest slot of its queue, with the tag of
  // that slot
  for (genvar p = 0; p < NumWbPorts; p++) begin : g_invariant_port
    logic lane_active;
    logic lane_exp;
    logic held;
    logic tag_match;

    assign lane_active = wreq_valid_o[p] || merge[p];
    assign lane_exp    = (wreq_valid_o[p] && wreq_o[p].exp_read) || merge[p];
    assign held        = g_port[p].u_queue.used_q != g_port[p].u_queue.waiting_q;

    always_comb begin
      tag_match = 1'b0;
      for (int unsigned s = 0; s <= Cfg.WbQueueDepth; s++) begin
        if (int'(g_port[p].u_queue.oldest_ptr_q) == s) begin
          tag_match = g_lane[p].u_lane.warp_q == g_port[p].u_queue.tag_q[s].warp
                   && g_lane[p].u_lane.dst_q == g_port[p].u_queue.tag_q[s].dst
                   && (!g_lane[p].u_lane.uniform_q || g_port[p].u_queue.tag_q[s].equal)
                   && (!lane_exp
                       || g_lane[p].u_lane.lane_we_q == g_port[p].u_queue.tag_q[s].mask);
        end
      end
    end

    a_lane_holds_slot : assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_active == held);

    a_lane_tag : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lane_active || tag_match);
  end
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
