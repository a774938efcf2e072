// ============================================================================
// ttc_collect.sv
// Operand collector pools, releases and dispatch
// ============================================================================

module ttc_collect
  import ttc_pkg::*;
#(
  parameter ttc_cfg_t Cfg        = ttc_pkg::TtcCfg,
  parameter type      dispatch_t = ttc_pkg::ttc_dispatch_t
) (
  input  logic                                                   clk_i,
  // The assertions sample the reset in their disable condition.
  // verilator lint_off SYNCASYNCNET
  input  logic                                                   rst_ni,
  // verilator lint_on SYNCASYNCNET
  // Only the subnormal mode reaches the payloads.
  // verilator lint_off UNUSEDSIGNAL
  input  ttc_mode_t                                              mode_i,
  // verilator lint_on UNUSEDSIGNAL

  // Issue
  input  logic                                                   vec_issue_valid_i,
  input  ttc_issue_t                                             vec_issue_i,
  input  logic                                                   sca_issue_valid_i,
  input  ttc_issue_t                                             sca_issue_i,

  // Collector availability
  output logic                                                   vcu_free_alu_o,
  output logic                                                   vcu_free_sfu_o,
  output logic                                                   vcu_free_lsu_o,
  output logic                                                   scu_free_o,
  output logic         [Cfg.NumWarps-1:0]                        warp_mem_pending_o,
  output logic         [Cfg.NumWarps-1:0]                        warp_busy_o,

  // Register file reads
  output logic         [(Cfg.NumVcu+Cfg.NumScu)*NumSrc-1:0]      rreq_valid_o,
  output ttc_rreq_t    [(Cfg.NumVcu+Cfg.NumScu)*NumSrc-1:0]      rreq_o,
  input  quad_mask_t   [(Cfg.NumVcu+Cfg.NumScu)*NumSrc-1:0]      rgnt_i,
  input  vec_t         [(Cfg.NumVcu+Cfg.NumScu)*NumSrc-1:0]      rdata_i,

  // Read releases
  output logic         [NumRelease-1:0]                          release_valid_o,
  output ttc_release_t [NumRelease-1:0]                          release_o,

  // Dispatch
  output logic         [1:0]                                     simd_valid_o,
  output dispatch_t    [1:0]                                     simd_o,
  input  logic         [1:0]                                     simd_ready_i,
  output logic                                                   sfu_valid_o,
  output dispatch_t                                              sfu_o,
  input  logic                                                   sfu_ready_i,
  output logic                                                   lsu_valid_o,
  output dispatch_t                                              lsu_o,
  input  logic                                                   lsu_ready_i,

  // Scalar pipelines
  output logic         [NumSpipes-1:0]                           sreq_valid_o,
  output ttc_sreq_t    [NumSpipes-1:0]                           sreq_o,
  input  logic         [NumSpipes-1:0]                           spipe_credit_i,

  // Status
  output logic                                                   retire_o,
  output logic                                                   idle_o
);

  // verilog_format: off
  localparam int unsigned NumVcu      = Cfg.NumVcu;
  localparam int unsigned NumScu      = Cfg.NumScu;
  localparam int unsigned ScuReqBase  = Cfg.NumVcu * NumSrc;
  localparam int unsigned CountWidth  = $clog2(Cfg.NumVcu + 1);
  localparam int unsigned CreditWidth = $clog2(Cfg.SpipeQueueDepth + 1);

  localparam logic [CountWidth-1:0]  SfuCap      = CountWidth'(Cfg.SfuCap);
  localparam logic [CountWidth-1:0]  LsuCap      = CountWidth'(Cfg.LsuCap);
  localparam logic [CreditWidth-1:0] CreditReset = CreditWidth'(Cfg.SpipeQueueDepth);
  // verilog_format: on

  // Dispatch ports
  // verilog_format: off
  localparam int unsigned NumPorts  = 4;
  localparam int unsigned PortSimd0 = 0;
  localparam int unsigned PortSimd1 = 1;
  localparam int unsigned PortSfu   = 2;
  localparam int unsigned PortLsu   = 3;

  typedef logic [NumVcu-1:0] vcu_set_t;
  typedef logic [NumScu-1:0] scu_set_t;
  // verilog_format: on

  // ==========================================================================
  // Issue decode
  // ==========================================================================

  // The immediate slot is the register slot that imm_valid takes away
  ttc_class_e        vec_class;
  logic [NumSrc-1:0] vec_imm_slot;
  logic [NumSrc-1:0] sca_imm_slot;

  assign vec_class    = op_class(vec_issue_i.op);
  assign vec_imm_slot = op_src_regs(vec_issue_i.op, 1'b0)
                      & ~op_src_regs(vec_issue_i.op, vec_issue_i.imm_valid);
  assign sca_imm_slot = op_src_regs(sca_issue_i.op, 1'b0)
                      & ~op_src_regs(sca_issue_i.op, sca_issue_i.imm_valid);

  // ==========================================================================
  // Vector collectors
  // ==========================================================================

  vcu_set_t                    vcu_valid;
  vcu_set_t                    vcu_ready;
  vcu_set_t                    vcu_open;
  vcu_set_t                    vcu_alloc;
  vcu_set_t                    vcu_free;
  vcu_set_t                    vcu_release_wait;
  vcu_set_t                    vcu_release_take;
  ttc_class_e   [NumVcu-1:0]   vcu_class;
  warp_t        [NumVcu-1:0]   vcu_warp;
  logic         [NumVcu-1:0][OpWidth-1:0] vcu_op;
  ttc_release_t [NumVcu-1:0]   vcu_release;
  dispatch_t    [NumVcu-1:0]   vcu_payload;
  logic         [NumVcu-1:0][NumVcu-1:0] vcu_older;

  // Lowest free collector takes the issue
  assign vcu_open  = ~vcu_valid;
  assign vcu_alloc = vec_issue_valid_i ? (vcu_open & (~vcu_open + vcu_set_t'(1))) : '0;

  for (genvar c = 0; c < NumVcu; c++) begin : g_vcu
    ttc_vcu #(
      .Cfg        (Cfg),
      .dispatch_t (dispatch_t)
    ) u_vcu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (vcu_alloc[c]),
      .issue_i        (vec_issue_i),
      .class_i        (vec_class),
      .imm_slot_i     (vec_imm_slot),
      .rreq_valid_o   (rreq_valid_o[c*NumSrc+:NumSrc]),
      .rreq_o         (rreq_o[c*NumSrc+:NumSrc]),
      .rgnt_i         (rgnt_i[c*NumSrc+:NumSrc]),
      .rdata_i        (rdata_i[c*NumSrc+:NumSrc]),
      .release_wait_o (vcu_release_wait[c]),
      .release_o      (vcu_release[c]),
      .release_take_i (vcu_release_take[c]),
      .ftz_i          (mode_i.ftz),
      .valid_o        (vcu_valid[c]),
      .ready_o        (vcu_ready[c]),
      .class_o        (vcu_class[c]),
      .warp_o         (vcu_warp[c]),
      .op_o           (vcu_op[c]),
      .payload_o      (vcu_payload[c]),
      .free_i         (vcu_free[c])
    );
  end

  ttc_collect_age #(
    .NumEntries(NumVcu)
  ) u_vcu_age (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .alloc_i (vcu_alloc),
    .older_o (vcu_older)
  );

  // ==========================================================================
  // SFU and memory caps
  // ==========================================================================

  logic [CountWidth-1:0] sfu_count_q;
  logic [CountWidth-1:0] lsu_count_q;
  logic                  sfu_enter;
  logic                  sfu_leave;
  logic                  lsu_enter;
  logic                  lsu_leave;
  logic [NumPorts-1:0]   port_hs;

  assign sfu_enter = (vcu_alloc != '0) && (vec_class == CLS_SFU);
  assign lsu_enter = (vcu_alloc != '0) && (vec_class == CLS_MEM);
  assign sfu_leave = port_hs[PortSfu];
  assign lsu_leave = port_hs[PortLsu];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sfu_count_q <= '0;
      lsu_count_q <= '0;
    end else begin
      if (sfu_enter && !sfu_leave) begin
        sfu_count_q <= sfu_count_q + CountWidth'(1);
      end else if (sfu_leave && !sfu_enter) begin
        sfu_count_q <= sfu_count_q - CountWidth'(1);
      end
      if (lsu_enter && !lsu_leave) begin
        lsu_count_q <= lsu_count_q + CountWidth'(1);
      end else if (lsu_leave && !lsu_enter) begin
        lsu_count_q <= lsu_count_q - CountWidth'(1);
      end
    end
  end

  assign vcu_free_alu_o = |vcu_open;
  assign vcu_free_sfu_o = |vcu_open && (sfu_count_q < SfuCap);
  assign vcu_free_lsu_o = |vcu_open && (lsu_count_q < LsuCap);

  // ==========================================================================
  // Scalar collectors
  // ==========================================================================

  scu_set_t                  scu_valid;
  scu_set_t                  scu_complete;
  scu_set_t                  scu_alloc;
  scu_set_t                  scu_go;
  scu_set_t                  scu_first;
  scu_set_t                  scu_second;
  scu_set_t                  scu_release_wait;
  scu_set_t                  scu_release_take;
  warp_t        [NumScu-1:0] scu_warp;
  ttc_release_t [NumScu-1:0] scu_release;
  ttc_sreq_t    [NumScu-1:0] scu_sreq;
  logic         [NumScu-1:0][NumScu-1:0] scu_older;
  logic         [NumSpipes-1:0]          credit_ok;

  for (genvar c = 0; c < NumScu; c++) begin : g_scu
    ttc_scu #(
      .Cfg(Cfg)
    ) u_scu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (scu_alloc[c]),
      .issue_i        (sca_issue_i),
      .imm_slot_i     (sca_imm_slot),
      .rreq_valid_o   (rreq_valid_o[ScuReqBase+c*NumSrc+:NumSrc]),
      .rreq_o         (rreq_o[ScuReqBase+c*NumSrc+:NumSrc]),
      .rgnt_i         (rgnt_i[ScuReqBase+c*NumSrc+:NumSrc]),
      .rdata_i        (rdata_i[ScuReqBase+c*NumSrc+:NumSrc]),
      .release_wait_o (scu_release_wait[c]),
      .release_o      (scu_release[c]),
      .release_take_i (scu_release_take[c]),
      .ftz_i          (mode_i.ftz),
      .valid_o        (scu_valid[c]),
      .complete_o     (scu_complete[c]),
      .warp_o         (scu_warp[c]),
      .sreq_o         (scu_sreq[c]),
      .go_i           (scu_go[c])
    );
  end

  ttc_collect_age #(
    .NumEntries(NumScu)
  ) u_scu_age (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .alloc_i (scu_alloc),
    .older_o (scu_older)
  );

  // Scalar collectors release oldest first and ahead of vector collectors.
  // The two oldest complete collectors have therefore sent their release by
  // the end of this cycle, so the pipe picks and the free flag need not wait
  // for the release arbiter.
  ttc_collect_oldest #(
    .NumEntries(NumScu)
  ) u_scu_first (
    .cand_i   (scu_complete),
    .older_i  (scu_older),
    .oldest_o (scu_first)
  );

  ttc_collect_oldest #(
    .NumEntries(NumScu)
  ) u_scu_second (
    .cand_i   (scu_complete & ~scu_first),
    .older_i  (scu_older),
    .oldest_o (scu_second)
  );

  // A collector that goes to a pipe this cycle takes the scalar issue when
  // no collector is empty.
  assign scu_free_o = (scu_valid != '1) || ((scu_complete != '0) && (credit_ok != '0));

  always_comb begin
    scu_alloc = '0;
    if (sca_issue_valid_i) begin
      if (scu_valid != '1) begin
        scu_alloc = ~scu_valid & (scu_valid + scu_set_t'(1));
      end else begin
        scu_alloc = scu_first;
      end
    end
  end

  // ==========================================================================
  // Read releases
  // ==========================================================================

  scu_set_t                  scu_release_first;
  scu_set_t                  scu_release_second;
  vcu_set_t                  vcu_release_first;
  vcu_set_t                  vcu_release_second;
  scu_set_t [NumRelease-1:0] release_scu;
  vcu_set_t [NumRelease-1:0] release_vcu;

  ttc_collect_oldest #(
    .NumEntries(NumScu)
  ) u_scu_release_first (
    .cand_i   (scu_release_wait),
    .older_i  (scu_older),
    .oldest_o (scu_release_first)
  );

  ttc_collect_oldest #(
    .NumEntries(NumScu)
  ) u_scu_release_second (
    .cand_i   (scu_release_wait & ~scu_release_first),
    .older_i  (scu_older),
    .oldest_o (scu_release_second)
  );

  ttc_collect_rr #(
    .NumReq(NumVcu)
  ) u_vcu_release_rr (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (vcu_release_wait),
    .take_i   (vcu_release_take),
    .first_o  (vcu_release_first),
    .second_o (vcu_release_second)
  );

  // Scalar issue is at most one per cycle, so the vector collectors keep at
  // least one release port per cycle on average.
  always_comb begin
    release_scu    = '0;
    release_vcu    = '0;
    release_scu[0] = scu_release_first;
    if (scu_release_first == '0) begin
      release_vcu[0] = vcu_release_first;
      release_vcu[1] = vcu_release_second;
    end else if (scu_release_second == '0) begin
      release_vcu[1] = vcu_release_first;
    end else begin
      release_scu[1] = scu_release_second;
    end
  end

  assign scu_release_take = release_scu[0] | release_scu[1];
  assign vcu_release_take = release_vcu[0] | release_vcu[1];

  always_comb begin
    for (int unsigned p = 0; p < NumRelease; p++) begin
      release_valid_o[p] = (release_scu[p] != '0) || (release_vcu[p] != '0);
      release_o[p]       = '0;
      for (int unsigned c = 0; c < NumVcu; c++) begin
        if (release_vcu[p][c]) begin
          release_o[p] |= vcu_release[c];
        end
      end
      for (int unsigned c = 0; c < NumScu; c++) begin
        if (release_scu[p][c]) begin
          release_o[p] |= scu_release[c];
        end
      end
    end
  end

  // ==========================================================================
  // Vector dispatch
  // ==========================================================================

  // A memory collector waits for every older memory collector of its warp
  vcu_set_t vcu_alu_ready;
  vcu_set_t vcu_sfu_ready;
  vcu_set_t vcu_lsu_ready;
  vcu_set_t vcu_mem;
  vcu_set_t vcu_mem_blocked;

  always_comb begin
    for (int unsigned c = 0; c < NumVcu; c++) begin
      vcu_alu_ready[c] = vcu_ready[c] && (vcu_class[c] == CLS_ALU);
      vcu_sfu_ready[c] = vcu_ready[c] && (vcu_class[c] == CLS_SFU);
      vcu_lsu_ready[c] = vcu_ready[c] && (vcu_class[c] == CLS_MEM);
      vcu_mem[c]       = vcu_valid[c] && (vcu_class[c] == CLS_MEM);
    end

    for (int unsigned c = 0; c < NumVcu; c++) begin
      vcu_mem_blocked[c] = 1'b0;
      for (int unsigned j = 0; j < NumVcu; j++) begin
        vcu_mem_blocked[c] |= vcu_mem[j] && vcu_older[j][c] && (vcu_warp[j] == vcu_warp[c]);
      end
    end
  end

  // A port keeps the collector that it offered until the handshake. SIMD
  // port 0 takes the oldest unbound collector and port 1 the oldest after it.
  vcu_set_t [NumPorts-1:0] port_bind_q;
  vcu_set_t [NumPorts-1:0] port_sel;
  logic     [NumPorts-1:0] port_valid;
  logic     [NumPorts-1:0] port_ready;
  vcu_set_t                simd0_cand;
  vcu_set_t                simd0_fresh;
  vcu_set_t                simd0_sel;
  vcu_set_t                simd1_cand;
  vcu_set_t                simd1_fresh;
  vcu_set_t                sfu_fresh;
  vcu_set_t                lsu_fresh;

  assign simd0_cand = vcu_alu_ready & ~port_bind_q[PortSimd0] & ~port_bind_q[PortSimd1];
  assign simd0_sel  = (port_bind_q[PortSimd0] != '0) ? port_bind_q[PortSimd0] : simd0_fresh;
  assign simd1_cand = simd0_cand & ~simd0_sel;

  ttc_collect_oldest #(
    .NumEntries(NumVcu)
  ) u_simd0_oldest (
    .cand_i   (simd0_cand),
    .older_i  (vcu_older),
    .oldest_o (simd0_fresh)
  );

  ttc_collect_oldest #(
    .NumEntries(NumVcu)
  ) u_simd1_oldest (
    .cand_i   (simd1_cand),
    .older_i  (vcu_older),
    .oldest_o (simd1_fresh)
  );

  ttc_collect_oldest #(
    .NumEntries(NumVcu)
  ) u_sfu_oldest (
    .cand_i   (vcu_sfu_ready),
    .older_i  (vcu_older),
    .oldest_o (sfu_fresh)
  );

  ttc_collect_oldest #(
    .NumEntries(NumVcu)
  ) u_lsu_oldest (
    .cand_i   (vcu_lsu_ready & ~vcu_mem_blocked),
    .older_i  (vcu_older),
    .oldest_o (lsu_fresh)
  );

  always_comb begin
    port_sel[PortSimd0] = simd0_sel;
    port_sel[PortSimd1] = (port_bind_q[PortSimd1] != '0) ? port_bind_q[PortSimd1] : simd1_fresh;
    port_sel[PortSfu]   = (port_bind_q[PortSfu] != '0) ? port_bind_q[PortSfu] : sfu_fresh;
    port_sel[PortLsu]   = (port_bind_q[PortLsu] != '0) ? port_bind_q[PortLsu] : lsu_fresh;
  end

  assign port_ready = {lsu_ready_i, sfu_ready_i, simd_ready_i[1], simd_ready_i[0]};

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign port_valid[p] = (port_sel[p] != '0);
    assign port_hs[p]    = port_valid[p] && port_ready[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_bind_q[p] <= '0;
      end else begin
        port_bind_q[p] <= port_hs[p] ? '0 : port_sel[p];
      end
    end
  end

  // Payload select
  dispatch_t [NumPorts-1:0] port_payload;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_payload[p] = '0;
      for (int unsigned c = 0; c < NumVcu; c++) begin
        if (port_sel[p][c]) begin
          port_payload[p] |= vcu_payload[c];
        end
      end
    end
  end

  // Handshakes free their collectors
  always_comb begin
    vcu_free = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (port_hs[p]) begin
        vcu_free |= port_sel[p];
      end
    end
  end

  assign simd_valid_o = port_valid[PortSimd1:PortSimd0];
  assign simd_o[0]    = port_payload[PortSimd0];
  assign simd_o[1]    = port_payload[PortSimd1];
  assign sfu_valid_o  = port_valid[PortSfu];
  assign sfu_o        = port_payload[PortSfu];
  assign lsu_valid_o  = port_valid[PortLsu];
  assign lsu_o        = port_payload[PortLsu];

  // Stores retire at the load-store port
  vcu_set_t vcu_store;

  always_comb begin
    for (int unsigned c = 0; c < NumVcu; c++) begin
      vcu_store[c] = (vcu_op[c] == OP_ST);
    end
  end

  assign retire_o = port_hs[PortLsu] && ((port_sel[PortLsu] & vcu_store) != '0);

  // ==========================================================================
  // Scalar dispatch
  // ==========================================================================

  // A collector goes in the cycle in which its last source is captured and
  // its release is sent, so its operands come from the capture bypass.
  scu_set_t [NumSpipes-1:0]                  pipe_pick;
  logic     [NumSpipes-1:0][CreditWidth-1:0] credit_q;

  always_comb begin
    for (int unsigned p = 0; p < NumSpipes; p++) begin
      credit_ok[p] = (credit_q[p] != '0);
    end
    pipe_pick[0] = credit_ok[0] ? scu_first : '0;
    pipe_pick[1] = !credit_ok[1] ? '0 : credit_ok[0] ? scu_second : scu_first;
  end

  assign scu_go = pipe_pick[0] | pipe_pick[1];

  // Scalar requests and credits
  logic      [NumSpipes-1:0] sreq_valid_q;
  ttc_sreq_t [NumSpipes-1:0] sreq_q;

  for (genvar p = 0; p < NumSpipes; p++) begin : g_spipe
    logic      spend;
    ttc_sreq_t sreq_next;

    assign spend = (pipe_pick[p] != '0);

    always_comb begin
      sreq_next = '0;
      for (int unsigned c = 0; c < NumScu; c++) begin
        if (pipe_pick[p][c]) begin
          sreq_next |= scu_sreq[c];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sreq_valid_q[p] <= 1'b0;
        credit_q[p]     <= CreditReset;
      end else begin
        sreq_valid_q[p] <= spend;
        if (spend && !spipe_credit_i[p]) begin
          credit_q[p] <= credit_q[p] - CreditWidth'(1);
        end else if (spipe_credit_i[p] && !spend) begin
          credit_q[p] <= credit_q[p] + CreditWidth'(1);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (spend) begin
        sreq_q[p] <= sreq_next;
      end
    end
  end

  assign sreq_valid_o = sreq_valid_q;
  assign sreq_o       = sreq_q;

  // ==========================================================================
  // Warp status and idle
  // ==========================================================================

  always_comb begin
    warp_busy_o        = '0;
    warp_mem_pending_o = '0;
    for (int unsigned c = 0; c < NumVcu; c++) begin
      if (vcu_valid[c]) begin
        warp_busy_o[vcu_warp[c]] = 1'b1;
      end
      if (vcu_mem[c]) begin
        warp_mem_pending_o[vcu_warp[c]] = 1'b1;
      end
    end
    for (int unsigned c = 0; c < NumScu; c++) begin
      if (scu_valid[c]) begin
        warp_busy_o[scu_warp[c]] = 1'b1;
      end
    end
    for (int unsigned p = 0; p < NumSpipes; p++) begin
      if (sreq_valid_q[p]) begin
        warp_busy_o[sreq_q[p].warp] = 1'b1;
      end
    end
  end

  assign idle_o = (vcu_valid == '0) && (scu_valid == '0) && (sreq_valid_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // Each assertion is one expression, so the proofs read them as well.
  vcu_set_t              vcu_sfu;
  logic [CountWidth-1:0] sfu_held;
  logic [CountWidth-1:0] lsu_held;

  always_comb begin
    sfu_held = '0;
    lsu_held = '0;
    for (int unsigned c = 0; c < NumVcu; c++) begin
      vcu_sfu[c] = vcu_valid[c] && (vcu_class[c] == CLS_SFU);
      sfu_held   = sfu_held + CountWidth'(vcu_sfu[c]);
      lsu_held   = lsu_held + CountWidth'(vcu_mem[c]);
    end
  end

  // Issue only into room that was offered
  a_vec_room  : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !vec_issue_valid_i || vcu_free_alu_o);
  a_vec_sfu   : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(vec_issue_valid_i && vec_class == CLS_SFU) || vcu_free_sfu_o);
  a_vec_lsu   : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(vec_issue_valid_i && vec_class == CLS_MEM) || vcu_free_lsu_o);
  a_vec_class : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !vec_issue_valid_i || vec_class != CLS_CTRL);
  a_sca_room  : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sca_issue_valid_i || scu_free_o);
  a_sca_class : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sca_issue_valid_i || op_is_scalar(sca_issue_i.op));
  a_two_warps : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(vec_issue_valid_i && sca_issue_valid_i) || vec_issue_i.warp != sca_issue_i.warp);

  // Caps
  a_sfu_cap   : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sfu_count_q <= SfuCap);
  a_lsu_cap   : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_count_q <= LsuCap);
  a_sfu_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sfu_count_q == sfu_held);
  a_lsu_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_count_q == lsu_held);

  // Dispatch ports. A bound port offers its binding, so these also check
  // that a binding names a collector that is valid and ready for the port.
  for (genvar p = 0; p < NumPorts; p++) begin : g_assert_port
    a_port_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (port_sel[p] & (port_sel[p] - 1'b1)) == '0);
    a_port_ready  : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (port_sel[p] & ~vcu_ready) == '0);
`ifndef FORMAL
    a_port_hold   : assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_valid[p] && !port_ready[p] |=> port_valid[p] && $stable(port_payload[p])
                                          && $stable(port_sel[p]));
`endif
  end

  a_simd_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (port_sel[PortSimd0] & port_sel[PortSimd1]) == '0);
  a_simd_class : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((port_sel[PortSimd0] | port_sel[PortSimd1]) & ~vcu_alu_ready) == '0);
  a_sfu_class  : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (port_sel[PortSfu] & ~vcu_sfu_ready) == '0);
  a_lsu_order  : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (port_sel[PortLsu] & (~vcu_lsu_ready | vcu_mem_blocked)) == '0);

  // Releases
  a_release_apart  : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (release_scu[0] & release_scu[1]) == '0 && (release_vcu[0] & release_vcu[1]) == '0);
  a_release_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (release_scu[0] == '0 || release_vcu[0] == '0)
    && (release_scu[1] == '0 || release_vcu[1] == '0));
  a_release_scu    : assert property (@(posedge clk_i) disable iff (!rst_ni)
    scu_release_wait == '0 || release_scu[0] != '0);

  // Scalar pipelines and credits
  a_pipe_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pipe_pick[0] & pipe_pick[1]) == '0);
  a_scu_picks  : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (scu_first & (scu_first - 1'b1)) == '0 && (scu_second & (scu_second - 1'b1)) == '0
    && (scu_first & scu_second) == '0 && (scu_complete != '0) == (scu_first != '0));
  a_scu_free   : assert property (@(posedge clk_i) disable iff (!rst_ni)
    scu_free_o == ((~scu_valid | scu_go) != '0));
  a_scu_alloc  : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (scu_alloc & (scu_alloc - 1'b1)) == '0 && (scu_alloc & scu_valid & ~scu_go) == '0);

  for (genvar p = 0; p < NumSpipes; p++) begin : g_assert_spipe
    a_pipe_onehot   : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pipe_pick[p] & (pipe_pick[p] - 1'b1)) == '0);
    a_credit_range  : assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_q[p] <= CreditReset);
    a_credit_spend  : assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_pick[p] == '0 || credit_q[p] != '0);
    a_credit_return : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(spipe_credit_i[p] && pipe_pick[p] == '0) || credit_q[p] < CreditReset);
  end
`endif
// verilog_format: on

endmodule
