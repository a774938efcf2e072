// ============================================================================
// ttc_hazard_formal.sv
// Proof harness for register read and write order
// ============================================================================

module ttc_hazard_formal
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

  logic started;

  ttc_formal_bench #(
    .FreeGrants  (1'b1),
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
  // Checker
  // ==========================================================================

  ttc_hazard_check u_check (
    .clk_i             (clk_i),
    .rst_ni            (u_bench.dut.rst_n),
    .track_all_i       (1'b0),
    .track_warp_i      (track_warp_q),
    .track_reg_i       (track_reg_q),
    .vec_issue_valid_i (u_bench.dut.vec_issue_valid),
    .vec_issue_i       (u_bench.dut.vec_issue),
    .sca_issue_valid_i (u_bench.dut.sca_issue_valid),
    .sca_issue_i       (u_bench.dut.sca_issue),
    .vcu_alloc_i       (u_bench.dut.u_collect.vcu_alloc),
    .scu_alloc_i       (u_bench.dut.u_collect.scu_alloc),
    .rreq_valid_i      (u_bench.dut.rreq_valid),
    .rreq_i            (u_bench.dut.rreq),
    .rgnt_i            (u_bench.dut.rgnt),
    .wreq_valid_i      (u_bench.dut.wreq_valid),
    .wreq_i            (u_bench.dut.wreq),
    .wgnt_i            (u_bench.dut.wgnt)
  );

  // ==========================================================================
  // Invariants between units
  // ==========================================================================

  bind ttc_top ttc_hazard_links #(
    .AllRegisters (1'b0)
  ) u_links (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .track_warp_i (ttc_hazard_formal.track_warp_q),
    .track_reg_i  (ttc_hazard_formal.track_reg_q),
    .writer_i     (ttc_hazard_formal.u_check.writer_q),
    .warp_i       (ttc_hazard_formal.u_check.warp_q),
    .src_i        (ttc_hazard_formal.u_check.src_q),
    .read_i       (ttc_hazard_formal.u_check.read_q),
    .blocked_i    (ttc_hazard_formal.u_check.blocked_q),
    .older_i      (ttc_hazard_formal.u_check.older_q)
  );

  // The links count tokens in the execution units and scalar pipelines from
  // the ports. Here the counts meet the state of the neighbour models.
  localparam int unsigned SpipeLatency = 4;

  typedef logic [3:0] tally_t;

  typedef struct packed {
    warp_t      warp;
    reg_t       dst;
    lane_mask_t mask;
  } stage_tag_t;

  logic       [NumSpipes-1:0][SpipeLatency-1:0] stage_valid;
  stage_tag_t [NumSpipes-1:0][SpipeLatency-1:0] stage_tag;
  tally_t                                       spipe_tracked;
  tally_t     [NumSpipes-1:0]                   spipe_busy;
  logic                                         spipe_mask_ok;

  for (genvar p = 0; p < NumSpipes; p++) begin : g_stage
    assign stage_valid[p] = u_bench.dut.g_spipe[p].u_spipe.valid_q;
    assign stage_tag[p]   = u_bench.dut.g_spipe[p].u_spipe.tag_q;
  end

  always_comb begin
    spipe_tracked = '0;
    spipe_busy    = '0;
    spipe_mask_ok = 1'b1;
    for (int unsigned p = 0; p < NumSpipes; p++) begin
      for (int unsigned k = 0; k < SpipeLatency; k++) begin
        if (stage_valid[p][k]) begin
          spipe_busy[p] = spipe_busy[p] + tally_t'(1);
          if (stage_tag[p][k].warp == track_warp_q && stage_tag[p][k].dst == track_reg_q) begin
            spipe_tracked = spipe_tracked + tally_t'(1);
            spipe_mask_ok = spipe_mask_ok && stage_tag[p][k].mask != '0;
          end
        end
      end
    end
  end

  h_exec_owed : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
    u_bench.dut.u_links.exec_q[track_warp_q][track_reg_q]
      == u_bench.u_env.g_results.owed_q[track_warp_q][track_reg_q]);

  h_no_stray : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
    u_bench.dut.u_links.stray_q[track_warp_q][track_reg_q] == '0);

  h_exec_mask : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
    u_bench.u_env.g_results.owed_q[track_warp_q][track_reg_q] == '0
      || u_bench.u_env.g_results.owed_mask_q[track_warp_q][track_reg_q] != '0);

  h_spipe_tracked : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
    tally_t'(u_bench.dut.u_links.spipe_q[track_warp_q][track_reg_q]) == spipe_tracked
      && spipe_mask_ok);

  for (genvar p = 0; p < NumSpipes; p++) begin : g_spipe
    h_spipe_busy : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      tally_t'(u_bench.dut.u_links.flight_q[p]) == spipe_busy[p]);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // The covers show that the proof depths reach a read after a write and a
  // write after a read of one register.
  localparam int unsigned NumColl = TtcCfg.NumVcu + TtcCfg.NumScu;

  typedef logic [TtcCfg.NumWarps-1:0][TtcCfg.NumRegs-1:0] reg_set_t;

  reg_set_t written_q;
  reg_set_t read_q;
  reg_set_t read_now;
  logic     read_after_write;
  logic     write_after_read;

  always_comb begin
    read_now         = '0;
    read_after_write = 1'b0;
    write_after_read = 1'b0;
    for (int unsigned c = 0; c < NumColl; c++) begin
      for (int unsigned s = 0; s < NumSrc; s++) begin
        if (u_check.read_q[c][s] && u_bench.dut.rgnt[c*NumSrc+s] != '0) begin
          read_now[u_check.warp_q[c]][u_check.src_q[c][s]] = 1'b1;
          if (written_q[u_check.warp_q[c]][u_check.src_q[c][s]]) begin
            read_after_write = 1'b1;
          end
        end
      end
    end
    for (int unsigned i = 0; i < NumWrReq; i++) begin
      if (u_check.write_granted[i] && read_q[u_check.write_warp[i]][u_check.write_reg[i]]) begin
        write_after_read = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!u_bench.dut.rst_n) begin
      written_q <= '0;
      read_q    <= '0;
    end else begin
      written_q <= written_q | u_check.write_done;
      read_q    <= read_q | read_now;
    end
  end

  c_read_after_write : cover property (@(posedge clk_i) read_after_write);
  c_write_after_read : cover property (@(posedge clk_i) write_after_read);

endmodule
