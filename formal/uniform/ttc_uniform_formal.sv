// ============================================================================
// ttc_uniform_formal.sv
// Proof harness for uniform register reads
// ============================================================================

module ttc_uniform_formal
  import ttc_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic        [1:0]             dec_valid_i,
  input  ttc_decode_t [1:0]             dec_slot_i,
  input  logic                          launch_valid_i,
  input  warp_t                         launch_warp_i,
  input  gen_t                          launch_gen_i,
  input  logic        [TtcCfg.NumWarps-1:0] bar_release_i,
  input  logic        [3:0]             port_ready_i,
  input  logic        [NumWbPorts-1:0]  wb_valid_i,
  input  ttc_wb_t     [NumWbPorts-1:0]  wb_i,
  input  logic                          psel_i,
  input  logic                          penable_i,
  input  logic                          pwrite_i,
  input  logic        [ApbAddrWidth-1:0] paddr_i,
  input  logic        [ApbDataWidth-1:0] pwdata_i,
  input  logic        [ApbDataWidth/8-1:0] pstrb_i,
  input  logic        [2:0]             pprot_i
);

  localparam int unsigned NumVcu  = TtcCfg.NumVcu;
  localparam int unsigned NumScu  = TtcCfg.NumScu;
  localparam int unsigned NumColl = NumVcu + NumScu;

  logic started;

  ttc_formal_bench #(
    .FreeGrants  (1'b0),
    .ResultRules (1'b1),
    .ResetCut    (1'b1)
  ) u_bench (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .dec_valid_i    (dec_valid_i),
    .dec_slot_i     (dec_slot_i),
    .launch_valid_i (launch_valid_i),
    .launch_warp_i  (launch_warp_i),
    .launch_gen_i   (launch_gen_i),
    .bar_release_i  (bar_release_i),
    .port_ready_i   (port_ready_i),
    .wb_valid_i     (wb_valid_i),
    .wb_i           (wb_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .started_o      (started)
  );

  // ==========================================================================
  // Tracked register
  // ==========================================================================

  // No reset and no load, so each run picks its register freely and keeps it
  warp_t track_warp_q;
  reg_t  track_reg_q;

  always_ff @(posedge clk_i) begin
    track_warp_q <= track_warp_q;
    track_reg_q  <= track_reg_q;
  end

  // ==========================================================================
  // Probes
  // ==========================================================================

  logic       [NumColl-1:0]                            valid;
  warp_t      [NumColl-1:0]                            warp;
  lane_mask_t [NumColl-1:0]                            mask;
  logic       [NumColl-1:0][NumSrc-1:0][RegWidth-1:0]  src;
  logic       [NumColl-1:0][NumSrc-1:0]                src_reg;
  logic       [NumColl-1:0][NumSrc-1:0]                src_u;
  quad_mask_t [NumColl-1:0][NumSrc-1:0]                pend;
  quad_mask_t [NumVcu-1:0][NumSrc-1:0]                 load;
  vec_t       [NumVcu-1:0][NumSrc-1:0]                 load_data;

  for (genvar c = 0; c < NumVcu; c++) begin : g_vcu
    assign valid[c]   = u_bench.dut.u_collect.g_vcu[c].u_vcu.valid_q;
    assign warp[c]    = u_bench.dut.u_collect.g_vcu[c].u_vcu.warp_q;
    assign mask[c]    = u_bench.dut.u_collect.g_vcu[c].u_vcu.mask_q;
    assign src[c]     = u_bench.dut.u_collect.g_vcu[c].u_vcu.src_q;
    assign src_reg[c] = u_bench.dut.u_collect.g_vcu[c].u_vcu.src_reg_q;
    assign src_u[c]   = u_bench.dut.u_collect.g_vcu[c].u_vcu.src_u_q;
    assign pend[c]    = u_bench.dut.u_collect.g_vcu[c].u_vcu.pend_q;

    for (genvar s = 0; s < NumSrc; s++) begin : g_src
      for (genvar q = 0; q < TtcCfg.NumQuads; q++) begin : g_quad
        assign load[c][s][q] = u_bench.dut.u_collect.g_vcu[c].u_vcu.g_operand[s].g_quad[q].load;
        assign load_data[c][s][q*LanesPerQuad+:LanesPerQuad] =
          u_bench.dut.u_collect.g_vcu[c].u_vcu.g_operand[s].g_quad[q].data;
      end
    end
  end

  for (genvar c = 0; c < NumScu; c++) begin : g_scu
    assign valid[NumVcu+c]   = u_bench.dut.u_collect.g_scu[c].u_scu.valid_q;
    assign warp[NumVcu+c]    = u_bench.dut.u_collect.g_scu[c].u_scu.warp_q;
    assign mask[NumVcu+c]    = u_bench.dut.u_collect.g_scu[c].u_scu.mask_q;
    assign src[NumVcu+c]     = u_bench.dut.u_collect.g_scu[c].u_scu.src_q;
    assign src_reg[NumVcu+c] = u_bench.dut.u_collect.g_scu[c].u_scu.src_reg_q;
    assign src_u[NumVcu+c]   = u_bench.dut.u_collect.g_scu[c].u_scu.src_u_q;
    assign pend[NumVcu+c]    = u_bench.dut.u_collect.g_scu[c].u_scu.pend_q;
  end

  // Results of the tracked register in the scalar pipeline model and owed
  // by the execution neighbours
  logic [3:0]                          outside;
  logic [NumSpipes-1:0][3:0]           in_pipe;

  for (genvar p = 0; p < NumSpipes; p++) begin : g_pipe
    always_comb begin
      in_pipe[p] = '0;
      for (int unsigned k = 0; k < 4; k++) begin
        if (u_bench.dut.g_spipe[p].u_spipe.valid_q[k]
            && u_bench.dut.g_spipe[p].u_spipe.tag_q[k].warp == track_warp_q
            && u_bench.dut.g_spipe[p].u_spipe.tag_q[k].dst == track_reg_q) begin
          in_pipe[p] = in_pipe[p] + 4'd1;
        end
      end
    end
  end

  always_comb begin
    outside = 4'(u_bench.u_env.g_results.owed_q[track_warp_q][track_reg_q]);
    for (int unsigned p = 0; p < NumSpipes; p++) begin
      outside = outside + in_pipe[p];
    end
  end

  // Grants cover requested quads only and give each subarray to one
  // requester, as the grant proof shows on the arbiter
  ttc_grant_rules #(
    .Assume (1'b0)
  ) u_grant_rules (
    .clk_i        (clk_i),
    .rst_ni       (u_bench.dut.rst_n),
    .rreq_valid_i (u_bench.dut.rreq_valid),
    .rreq_i       (u_bench.dut.rreq),
    .rgnt_i       (u_bench.dut.rgnt),
    .wreq_valid_i (u_bench.dut.wreq_valid),
    .wreq_i       (u_bench.dut.wreq),
    .wgnt_i       (u_bench.dut.wgnt)
  );

  // Every scalar result queue entry is a credit of the collectors, in use
  // from the scalar request to the return of the credit
  for (genvar p = 0; p < NumSpipes; p++) begin : g_credit
    logic [4:0] held;

    always_comb begin
      held = 5'(u_bench.dut.u_collect.credit_q[p]) + 5'(u_bench.dut.u_collect.sreq_valid_q[p])
           + 5'(u_bench.dut.u_wb.g_spipe[p].u_queue.count_q) + 5'(u_bench.dut.u_wb.credit_q[p]);
      for (int unsigned k = 0; k < 4; k++) begin
        held = held + 5'(u_bench.dut.g_spipe[p].u_spipe.valid_q[k]);
      end
    end

    a_credits : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      held == 5'(TtcCfg.SpipeQueueDepth));
  end

  // The harness counts at most to its last start step
  a_env_step : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
    u_bench.u_env.step_q <= 2'd2);

  // Invariants across the units, inside the block
  bind ttc_top ttc_uniform_inv u_uniform_inv (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .track_warp_i    (ttc_uniform_formal.track_warp_q),
    .track_reg_i     (ttc_uniform_formal.track_reg_q),
    .outside_known_i (1'b1),
    .outside_i       (ttc_uniform_formal.outside),
    .stored_o        (),
    .track_u_o       (),
    .track_pending_o ()
  );

  // ==========================================================================
  // Checker
  // ==========================================================================

  ttc_uniform_check u_check (
    .clk_i        (clk_i),
    .rst_ni       (u_bench.dut.rst_n),
    .track_all_i  (1'b0),
    .track_warp_i (track_warp_q),
    .track_reg_i  (track_reg_q),
    .valid_i      (valid),
    .warp_i       (warp),
    .mask_i       (mask),
    .src_i        (src),
    .src_reg_i    (src_reg),
    .src_u_i      (src_u),
    .pend_i       (pend),
    .rdata_i      (u_bench.dut.rdata),
    .load_i          (load),
    .load_data_i     (load_data),
    .track_u_i       (u_bench.dut.u_uniform_inv.track_u_o),
    .track_pending_i (u_bench.dut.u_uniform_inv.track_pending_o),
    .stored_i        (u_bench.dut.u_uniform_inv.stored_o)
  );

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // The covers show where the tracked register first has U set with no write
  // in flight, and where a vector and a scalar collector first capture it
  // as a U source.
  logic [NumColl-1:0] captured;

  for (genvar c = 0; c < NumColl; c++) begin : g_capture
    assign captured[c] = u_check.g_coll[c].g_src[0].capture || u_check.g_coll[c].g_src[1].capture
                      || u_check.g_coll[c].g_src[2].capture;
  end

  c_stored : cover property (@(posedge clk_i) u_bench.dut.u_uniform_inv.track_u_o
                                              && !u_bench.dut.u_uniform_inv.track_pending_o);
  c_vector : cover property (@(posedge clk_i) captured[NumVcu-1:0] != '0);
  c_scalar : cover property (@(posedge clk_i) captured[NumColl-1:NumVcu] != '0);

endmodule
