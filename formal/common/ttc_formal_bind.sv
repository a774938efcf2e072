// ============================================================================
// ttc_formal_bind.sv
// Proved properties as simulation assertions on the block
// ============================================================================

// Bound into every ttc_top of a testbench. Internal nets are reached by
// upward names from the bound instance. The order and uniform checks cover
// every register. Dispatch is followed for one instruction at a time, with
// shadow state in place of the marked instruction of the proof.
module ttc_formal_bind
  import ttc_pkg::*;
  import ttc_formal_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // Issue and buffer heads
  input  ttc_decode_t [TtcCfg.NumWarps-1:0] head,
  input  logic                          vec_issue_valid,
  input  ttc_issue_t                    vec_issue,
  input  logic                          sca_issue_valid,
  input  ttc_issue_t                    sca_issue,

  // Register file
  input  logic        [NumRdReq-1:0]    rreq_valid,
  input  ttc_rreq_t   [NumRdReq-1:0]    rreq,
  input  quad_mask_t  [NumRdReq-1:0]    rgnt,
  input  vec_t        [NumRdReq-1:0]    rdata,
  input  logic        [NumWrReq-1:0]    wreq_valid,
  input  ttc_wreq_t   [NumWrReq-1:0]    wreq,
  input  quad_mask_t  [NumWrReq-1:0]    wgnt,
  input  ttc_sub_cmd_t [TtcCfg.NumBanks-1:0][TtcCfg.NumQuads-1:0] sub_cmd,

  // Dispatch
  input  logic        [3:0]             port_valid,
  input  logic        [3:0]             port_ready,
  input  ttc_dispatch_t [3:0]           port_payload,
  input  logic        [NumSpipes-1:0]   sreq_valid,
  input  ttc_sreq_t   [NumSpipes-1:0]   sreq
);

  localparam int unsigned NumWarps = TtcCfg.NumWarps;
  localparam int unsigned NumVcu   = TtcCfg.NumVcu;
  localparam int unsigned NumScu   = TtcCfg.NumScu;
  localparam int unsigned NumColl  = NumVcu + NumScu;
  localparam int unsigned NumPorts = 4;

  // ==========================================================================
  // Read and write order, every register
  // ==========================================================================

  ttc_hazard_check u_hazard (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .track_all_i       (1'b1),
    .track_warp_i      ('0),
    .track_reg_i       ('0),
    .vec_issue_valid_i (vec_issue_valid),
    .vec_issue_i       (vec_issue),
    .sca_issue_valid_i (sca_issue_valid),
    .sca_issue_i       (sca_issue),
    .vcu_alloc_i       (u_collect.vcu_alloc),
    .scu_alloc_i       (u_collect.scu_alloc),
    .rreq_valid_i      (rreq_valid),
    .rreq_i            (rreq),
    .rgnt_i            (rgnt),
    .wreq_valid_i      (wreq_valid),
    .wreq_i            (wreq),
    .wgnt_i            (wgnt)
  );

  ttc_hazard_links u_links (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .track_warp_i ('0),
    .track_reg_i  ('0),
    .writer_i     (u_hazard.writer_q),
    .warp_i       (u_hazard.warp_q),
    .src_i        (u_hazard.src_q),
    .read_i       (u_hazard.read_q),
    .blocked_i    (u_hazard.blocked_q),
    .older_i      (u_hazard.older_q)
  );

  // ==========================================================================
  // Collector probes
  // ==========================================================================

  logic       [NumColl-1:0]                           coll_valid;
  warp_t      [NumColl-1:0]                           coll_warp;
  lane_mask_t [NumColl-1:0]                           coll_mask;
  logic       [NumColl-1:0][NumSrc-1:0][RegWidth-1:0] coll_src;
  logic       [NumColl-1:0][NumSrc-1:0]               coll_src_reg;
  logic       [NumColl-1:0][NumSrc-1:0]               coll_src_u;
  quad_mask_t [NumColl-1:0][NumSrc-1:0]               coll_pend;
  quad_mask_t [NumVcu-1:0][NumSrc-1:0]                vcu_load;
  vec_t       [NumVcu-1:0][NumSrc-1:0]                vcu_load_data;

  for (genvar c = 0; c < NumVcu; c++) begin : g_vcu
    assign coll_valid[c]   = u_collect.g_vcu[c].u_vcu.valid_q;
    assign coll_warp[c]    = u_collect.g_vcu[c].u_vcu.warp_q;
    assign coll_mask[c]    = u_collect.g_vcu[c].u_vcu.mask_q;
    assign coll_src[c]     = u_collect.g_vcu[c].u_vcu.src_q;
    assign coll_src_reg[c] = u_collect.g_vcu[c].u_vcu.src_reg_q;
    assign coll_src_u[c]   = u_collect.g_vcu[c].u_vcu.src_u_q;
    assign coll_pend[c]    = u_collect.g_vcu[c].u_vcu.pend_q;

    for (genvar s = 0; s < NumSrc; s++) begin : g_src
      for (genvar q = 0; q < TtcCfg.NumQuads; q++) begin : g_quad
        assign vcu_load[c][s][q] = u_collect.g_vcu[c].u_vcu.g_operand[s].g_quad[q].load;
        assign vcu_load_data[c][s][q*LanesPerQuad+:LanesPerQuad] =
          u_collect.g_vcu[c].u_vcu.g_operand[s].g_quad[q].data;
      end
    end
  end

  for (genvar c = 0; c < NumScu; c++) begin : g_scu
    assign coll_valid[NumVcu+c]   = u_collect.g_scu[c].u_scu.valid_q;
    assign coll_warp[NumVcu+c]    = u_collect.g_scu[c].u_scu.warp_q;
    assign coll_mask[NumVcu+c]    = u_collect.g_scu[c].u_scu.mask_q;
    assign coll_src[NumVcu+c]     = u_collect.g_scu[c].u_scu.src_q;
    assign coll_src_reg[NumVcu+c] = u_collect.g_scu[c].u_scu.src_reg_q;
    assign coll_src_u[NumVcu+c]   = u_collect.g_scu[c].u_scu.src_u_q;
    assign coll_pend[NumVcu+c]    = u_collect.g_scu[c].u_scu.pend_q;
  end

  // ==========================================================================
  // Uniform reads, every register
  // ==========================================================================

  ttc_uniform_check u_uniform (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .track_all_i  (1'b1),
    .track_warp_i ('0),
    .track_reg_i  ('0),
    .valid_i      (coll_valid),
    .warp_i       (coll_warp),
    .mask_i       (coll_mask),
    .src_i        (coll_src),
    .src_reg_i    (coll_src_reg),
    .src_u_i      (coll_src_u),
    .pend_i       (coll_pend),
    .rdata_i      (rdata),
    .load_i          (vcu_load),
    .load_data_i     (vcu_load_data),
    .track_u_i       (1'b0),
    .track_pending_i (1'b1),
    .stored_i        ('0)
  );

  // Stored value of a few registers, drawn from the seed among the low
  // warps and registers that the traces use
  localparam int unsigned NumTracked = 8;
  localparam int unsigned DrawWarps  = (NumWarps < 8) ? NumWarps : 8;
  localparam int unsigned DrawRegs   = (TtcCfg.NumRegs < 16) ? TtcCfg.NumRegs : 16;

  warp_t [NumTracked-1:0] track_warp;
  reg_t  [NumTracked-1:0] track_reg;

  initial begin
    for (int unsigned i = 0; i < NumTracked; i++) begin
      track_warp[i] = warp_t'($urandom % DrawWarps);
      track_reg[i]  = reg_t'($urandom % DrawRegs);
    end
  end

  for (genvar i = 0; i < NumTracked; i++) begin : g_stored
    ttc_uniform_inv u_inv (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .track_warp_i    (track_warp[i]),
      .track_reg_i     (track_reg[i]),
      .outside_known_i (1'b0),
      .outside_i       ('0),
      .stored_o        (),
      .track_u_o       (),
      .track_pending_o ()
    );

    ttc_uniform_check u_stored (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .track_all_i     (1'b0),
      .track_warp_i    (track_warp[i]),
      .track_reg_i     (track_reg[i]),
      .valid_i         (coll_valid),
      .warp_i          (coll_warp),
      .mask_i          (coll_mask),
      .src_i           (coll_src),
      .src_reg_i       (coll_src_reg),
      .src_u_i         (coll_src_u),
      .pend_i          (coll_pend),
      .rdata_i         (rdata),
      .load_i          (vcu_load),
      .load_data_i     (vcu_load_data),
      .track_u_i       (u_inv.track_u_o),
      .track_pending_i (u_inv.track_pending_o),
      .stored_i        (u_inv.stored_o)
    );
  end

  // ==========================================================================
  // Exactly-once dispatch, one instruction at a time
  // ==========================================================================

  // A tracked instruction is taken at its issue from the buffer and followed
  // by its collector index through the collector and pipe selections. The
  // checker then states that it stays in its collector until the dispatch
  // that carries it, and that the dispatch is single and carries the issued
  // fields.
  typedef enum logic [1:0] {
    TRACK_IDLE = 2'd0,
    TRACK_VCU  = 2'd1,
    TRACK_SCU  = 2'd2,
    TRACK_PIPE = 2'd3
  } track_e;

  localparam int unsigned VcuIndexWidth = $clog2(NumVcu);
  localparam int unsigned ScuIndexWidth = $clog2(NumScu);

  track_e                     place_q;
  logic [VcuIndexWidth-1:0]   vcu_index_q;
  logic [ScuIndexWidth-1:0]   scu_index_q;
  logic                       pipe_index_q;
  logic                       restart;
  logic                       start;
  warp_t                      start_warp;
  logic                       start_scalar;
  logic [NumVcu-1:0]          vcu_hold;
  logic [NumScu-1:0]          scu_hold;
  logic [NumPorts-1:0]        port_mark;
  logic [NumSpipes-1:0]       sreq_mark;
  logic                       tracking;

  // Start on the vector slot issue, or else the scalar slot issue, of a
  // cycle in which no instruction is tracked
  always_comb begin
    start        = 1'b0;
    start_warp   = '0;
    start_scalar = 1'b0;
    if (place_q == TRACK_IDLE && !restart) begin
      if (vec_issue_valid) begin
        start      = 1'b1;
        start_warp = vec_issue.warp;
      end else if (sca_issue_valid) begin
        start        = 1'b1;
        start_warp   = sca_issue.warp;
        start_scalar = 1'b1;
      end
    end
  end

  assign tracking = place_q != TRACK_IDLE && !restart;

  always_comb begin
    for (int unsigned c = 0; c < NumVcu; c++) begin
      vcu_hold[c] = tracking && place_q == TRACK_VCU && vcu_index_q == VcuIndexWidth'(c)
                 && coll_valid[c];
    end
    for (int unsigned c = 0; c < NumScu; c++) begin
      scu_hold[c] = tracking && place_q == TRACK_SCU && scu_index_q == ScuIndexWidth'(c)
                 && coll_valid[NumVcu+c];
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_mark[p] = tracking && place_q == TRACK_VCU && u_collect.port_sel[p][vcu_index_q];
    end
    for (int unsigned p = 0; p < NumSpipes; p++) begin
      sreq_mark[p] = tracking && place_q == TRACK_PIPE && pipe_index_q == 1'(p);
    end
  end

  // Leaves the tracked state once its dispatch has been seen
  assign restart = u_dispatch.dispatched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_q      <= TRACK_IDLE;
      vcu_index_q  <= '0;
      scu_index_q  <= '0;
      pipe_index_q <= 1'b0;
    end else if (restart) begin
      place_q <= TRACK_IDLE;
    end else if (start) begin
      if (start_scalar) begin
        place_q <= TRACK_SCU;
        for (int unsigned c = 0; c < NumScu; c++) begin
          if (u_collect.scu_alloc[c]) begin
            scu_index_q <= ScuIndexWidth'(c);
          end
        end
      end else begin
        place_q <= TRACK_VCU;
        for (int unsigned c = 0; c < NumVcu; c++) begin
          if (u_collect.vcu_alloc[c]) begin
            vcu_index_q <= VcuIndexWidth'(c);
          end
        end
      end
    end else if (place_q == TRACK_SCU) begin
      for (int unsigned p = 0; p < NumSpipes; p++) begin
        if (u_collect.pipe_pick[p][scu_index_q]) begin
          place_q      <= TRACK_PIPE;
          pipe_index_q <= 1'(p);
        end
      end
    end
  end

  ttc_dispatch_check u_dispatch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .restart_i      (restart),
    .issue_i        (start),
    .issue_scalar_i (start_scalar),
    .issue_warp_i   (start_warp),
    .issue_head_i   (head[start_warp]),
    .vcu_hold_i     (vcu_hold),
    .scu_hold_i     (scu_hold),
    .port_valid_i   (port_valid),
    .port_ready_i   (port_ready),
    .port_i         (port_payload),
    .port_mark_i    (port_mark),
    .sreq_valid_i   (sreq_valid),
    .sreq_i         (sreq),
    .sreq_mark_i    (sreq_mark)
  );

endmodule

bind ttc_top ttc_formal_bind u_formal_bind (
  .clk_i           (clk_i),
  .rst_ni          (rst_n),
  .head            (head),
  .vec_issue_valid (vec_issue_valid),
  .vec_issue       (vec_issue),
  .sca_issue_valid (sca_issue_valid),
  .sca_issue       (sca_issue),
  .rreq_valid      (rreq_valid),
  .rreq            (rreq),
  .rgnt            (rgnt),
  .rdata           (rdata),
  .wreq_valid      (wreq_valid),
  .wreq            (wreq),
  .wgnt            (wgnt),
  .sub_cmd         (sub_cmd),
  .port_valid      ({lsu_valid_o, sfu_valid_o, simd1_valid_o, simd0_valid_o}),
  .port_ready      ({lsu_ready_i, sfu_ready_i, simd1_ready_i, simd0_ready_i}),
  .port_payload    ({lsu_o, sfu_o, simd1_o, simd0_o}),
  .sreq_valid      (sreq_valid),
  .sreq            (sreq)
);
