// ============================================================================
// ttc_dispatch_formal.sv
// Proof harness for exactly-once dispatch
// ============================================================================

// The tracked instruction is the one decode slot that rounds toward zero.
// Every other slot rounds to nearest even. The rounding mode only travels
// with the payload, so this leaves every control path of the block free.
// The proof script replaces the scoreboard, writeback, arbiter and register
// file outputs with free values (grants under the arbiter contract, credits
// one per outstanding scalar result), which only adds behaviour, so the
// property is proved for every issue order and timing. With DISPATCH_BOUND
// the dispatch ports are always ready, the grants keep the read bound and
// credits come back within CreditDelay, and every collector and scalar
// request carries a wait counter that must stay within its bound.
module ttc_dispatch_formal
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

  localparam int unsigned NumWarps = TtcCfg.NumWarps;
  localparam int unsigned NumVcu   = TtcCfg.NumVcu;
  localparam int unsigned NumScu   = TtcCfg.NumScu;

  logic started;

  ttc_formal_bench #(
    .FreeGrants  (1'b1),
    .ResultRules (1'b0),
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
  // Tracked slot
  // ==========================================================================

  logic       sent_q;
  logic [1:0] slot_marked;

  always_ff @(posedge clk_i) begin
    if (!u_bench.dut.rst_n) begin
      sent_q <= 1'b0;
    end else if ((slot_marked & dec_valid_i & u_bench.dec_ready) != '0) begin
      sent_q <= 1'b1;
    end
  end

  assign slot_marked[0] = dec_valid_i[0] && dec_slot_i[0].rm == RM_RTZ;
  assign slot_marked[1] = dec_valid_i[1] && dec_slot_i[1].rm == RM_RTZ;

  assume property (@(posedge clk_i) slot_marked != 2'b11 && (!sent_q || slot_marked == '0));

  // ==========================================================================
  // Probes
  // ==========================================================================

  logic          issue;
  warp_t         issue_warp;
  ttc_decode_t   issue_head;
  logic          issue_scalar;
  logic [NumVcu-1:0] vcu_hold;
  logic [NumScu-1:0] scu_hold;
  logic [3:0]    port_mark;
  logic [NumSpipes-1:0] sreq_mark;

  always_comb begin
    issue      = 1'b0;
    issue_warp = '0;
    issue_head = u_bench.dut.head[0];
    for (int unsigned w = 0; w < NumWarps; w++) begin
      if (u_bench.dut.head_pop[w] && u_bench.dut.head[w].rm == RM_RTZ) begin
        issue      = 1'b1;
        issue_warp = warp_t'(w);
        issue_head = u_bench.dut.head[w];
      end
    end
    issue_scalar = u_bench.dut.sca_issue_valid && u_bench.dut.sca_issue.rm == RM_RTZ;

    for (int unsigned p = 0; p < 4; p++) begin
      port_mark[p] = u_bench.port[p].rm == RM_RTZ;
    end
    for (int unsigned p = 0; p < NumSpipes; p++) begin
      sreq_mark[p] = u_bench.dut.sreq[p].rm == RM_RTZ;
    end
  end

  for (genvar c = 0; c < NumVcu; c++) begin : g_vcu
    assign vcu_hold[c] = u_bench.dut.u_collect.g_vcu[c].u_vcu.valid_q
                      && u_bench.dut.u_collect.g_vcu[c].u_vcu.rm_q == RM_RTZ;
  end

  for (genvar c = 0; c < NumScu; c++) begin : g_scu
    assign scu_hold[c] = u_bench.dut.u_collect.g_scu[c].u_scu.valid_q
                      && u_bench.dut.u_collect.g_scu[c].u_scu.rm_q == RM_RTZ;
  end

`ifndef DISPATCH_BOUND
  // ==========================================================================
  // Checker
  // ==========================================================================

  ttc_dispatch_check u_check (
    .clk_i          (clk_i),
    .rst_ni         (u_bench.dut.rst_n),
    .restart_i      (1'b0),
    .issue_i        (issue),
    .issue_scalar_i (issue_scalar),
    .issue_warp_i   (issue_warp),
    .issue_head_i   (issue_head),
    .vcu_hold_i     (vcu_hold),
    .scu_hold_i     (scu_hold),
    .port_valid_i   (u_bench.port_valid),
    .port_ready_i   (port_ready_i),
    .port_i         (u_bench.port),
    .port_mark_i    (port_mark),
    .sreq_valid_i   (u_bench.dut.sreq_valid),
    .sreq_i         (u_bench.dut.sreq),
    .sreq_mark_i    (sreq_mark)
  );
`endif

  // ==========================================================================
  // Scalar credits
  // ==========================================================================

  // The writeback side returns one credit per scalar result that it holds
  localparam int unsigned CreditDepth = TtcCfg.SpipeQueueDepth;
  localparam int unsigned CreditWidth = $clog2(CreditDepth + 1);

  typedef logic [CreditWidth-1:0] credit_t;

  logic    [NumSpipes-1:0] credit_back;
  logic    [NumSpipes-1:0] sreq_sent;
  credit_t [NumSpipes-1:0] owed_q;

  assign credit_back = u_bench.dut.spipe_credit;
  assign sreq_sent   = u_bench.dut.u_collect.sreq_valid_q;

  always_ff @(posedge clk_i) begin
    if (!u_bench.dut.rst_n) begin
      owed_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumSpipes; p++) begin
        owed_q[p] <= owed_q[p] + credit_t'(sreq_sent[p]) - credit_t'(credit_back[p]);
      end
    end
  end

  for (genvar p = 0; p < NumSpipes; p++) begin : g_credit
    assume property (@(posedge clk_i) !credit_back[p] || owed_q[p] != '0);

    h_credit : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      32'(u_bench.dut.u_collect.credit_q[p]) + 32'(owed_q[p]) + 32'(sreq_sent[p])
      == 32'(CreditDepth));
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================

  localparam int unsigned Depth = TtcCfg.IbufDepth;

  typedef logic [$clog2(NumWarps*Depth+1)-1:0] mark_count_t;

  // A marked slot waits in the buffer between its acceptance and its issue,
  // and nowhere else
  logic [NumWarps-1:0][Depth-1:0] buf_mark;
  mark_count_t                    buf_marks;

  always_comb begin
    buf_marks = '0;
    for (int unsigned w = 0; w < NumWarps; w++) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        buf_mark[w][i] = u_bench.dut.u_ibuf.valid_q[w][i]
                      && u_bench.dut.u_ibuf.entry_q[w][i].rm == RM_RTZ;
        buf_marks      = buf_marks + mark_count_t'(buf_mark[w][i]);
      end
    end
  end

`ifndef DISPATCH_BOUND
  h_buf_mark : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
    buf_marks == '0 || (buf_marks == mark_count_t'(1) && sent_q && !u_check.issued_q));
  h_sent     : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
    !u_check.issued_q || sent_q);
`endif

  for (genvar w = 0; w < NumWarps; w++) begin : g_buf
    h_buf_fill : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      ((u_bench.dut.u_ibuf.valid_q[w] + 1'b1) & u_bench.dut.u_ibuf.valid_q[w]) == '0);
  end

  for (genvar k = 0; k < 2; k++) begin : g_greedy
    h_greedy : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      (u_bench.dut.u_warp_sched.greedy_q[k] & (u_bench.dut.u_warp_sched.greedy_q[k] - 1'b1))
      == '0);
  end

`ifndef DISPATCH_BOUND
  // Every place that holds the tracked instruction agrees with the record
  for (genvar c = 0; c < NumVcu; c++) begin : g_vcu_record
    h_vcu_record : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      !vcu_hold[c] || (!u_check.scalar_q
                       && u_bench.dut.u_collect.g_vcu[c].u_vcu.warp_q == u_check.warp_q
                       && u_bench.dut.u_collect.g_vcu[c].u_vcu.op_q == u_check.op_q
                       && u_bench.dut.u_collect.g_vcu[c].u_vcu.dst_q == u_check.dst_q
                       && u_bench.dut.u_collect.g_vcu[c].u_vcu.mask_q == u_check.mask_q));
  end

  for (genvar c = 0; c < NumScu; c++) begin : g_scu_record
    h_scu_record : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      !scu_hold[c] || (u_check.scalar_q
                       && u_bench.dut.u_collect.g_scu[c].u_scu.warp_q == u_check.warp_q
                       && u_bench.dut.u_collect.g_scu[c].u_scu.op_q == u_check.op_q
                       && u_bench.dut.u_collect.g_scu[c].u_scu.dst_q == u_check.dst_q
                       && u_bench.dut.u_collect.g_scu[c].u_scu.mask_q == u_check.mask_q));
  end

  for (genvar p = 0; p < NumSpipes; p++) begin : g_sreq_record
    h_sreq_record : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      !(sreq_sent[p] && sreq_mark[p]) || u_check.scalar_q);
  end
`endif

`ifdef DISPATCH_BOUND
  // ==========================================================================
  // Dispatch within a bound
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned NumRead     = NumRdReq;
  localparam int unsigned NumVecRead  = NumVcu * NumSrc;
  localparam int unsigned ScuReqBase  = NumVcu * NumSrc;
  localparam int unsigned ReadLimit   = TtcCfg.ReadStarveLimit;
  localparam int unsigned WriteLimit  = TtcCfg.WriteStarveLimit;
  localparam int unsigned ReadBound   = ReadLimit + NumRead + (NumRead - 1) / WriteLimit;
  localparam int unsigned WriteBound  = NumWrReq * (WriteLimit + 1) - 1;

  // The credit delay that formal-credit proves on the writeback unit: an
  // expansion read and a write, each granted by cycle WriteBound + 1
  localparam int unsigned CreditDelay = 2 * (WriteBound + 1);

  // Every read is captured by ReadDone. A vector collector is released by
  // ReleaseDone, because each cycle in which it waits either moves the
  // release pointer one collector closer or releases two scalar collectors
  // while at most one is allocated.
  localparam int unsigned ReadDone    = ReadBound + 2;
  localparam int unsigned ReleaseDone = ReadDone + 2 * (NumVcu - 1) + NumScu;
  localparam int unsigned AluBound    = ReleaseDone + 1 + (NumVcu - 1) / 2;
  localparam int unsigned SfuBound    = ReleaseDone + 1 + TtcCfg.SfuCap - 1;
  localparam int unsigned LsuBound    = ReleaseDone + 1 + TtcCfg.LsuCap - 1;
  localparam int unsigned ScaGo       = ReadDone + NumScu * (CreditDelay + 1) - 1;
  localparam int unsigned ScaBound    = ScaGo + 1;
  localparam int unsigned VecBound    = (AluBound > LsuBound) ? AluBound : LsuBound;
  localparam int unsigned AgeWidth    = 9;
  localparam int unsigned ScuWidth    = $clog2(NumScu + 1);
  localparam int unsigned VcuWidth    = $clog2(NumVcu + 1);
  localparam int unsigned PtrWidth    = $clog2(NumVcu);
  // verilog_format: on

  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [ScuWidth-1:0] scu_count_t;
  typedef logic [VcuWidth-1:0] vcu_count_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  // Neighbours ready
  assume property (@(posedge clk_i) port_ready_i == '1);

  // Read bound of the arbiter, as formal-arb states and proves it
  logic [NumRead-1:0] read_open;
  age_t [NumRead-1:0] read_mon_q;

  always_comb begin
    for (int unsigned k = 0; k < NumRead; k++) begin
      if (k >= NumVecRead && u_bench.dut.rreq[k].flex) begin
        read_open[k] = u_bench.dut.rreq_valid[k] && u_bench.dut.rgnt[k] == '0;
      end else begin
        read_open[k] = u_bench.dut.rreq_valid[k]
                    && (u_bench.dut.rreq[k].quads & ~u_bench.dut.rgnt[k]) != '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < NumRead; k++) begin
      if (!u_bench.dut.rst_n || !read_open[k]) begin
        read_mon_q[k] <= '0;
      end else begin
        read_mon_q[k] <= read_mon_q[k] + 1'b1;
      end
    end
  end

  for (genvar k = 0; k < NumRead; k++) begin : g_read_bound
    assume property (@(posedge clk_i) !u_bench.dut.rst_n || !read_open[k]
                                      || read_mon_q[k] < age_t'(ReadBound));
    h_read_mon : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      read_mon_q[k] <= age_t'(ReadBound));
  end

  // Credit delay: a pipeline with every credit spent gets one back within
  // CreditDelay cycles
  logic [NumSpipes-1:0] spent;
  age_t [NumSpipes-1:0] spent_run_q;
  age_t                 starve_q;

  for (genvar p = 0; p < NumSpipes; p++) begin : g_spent
    assign spent[p] = 32'(owed_q[p]) + 32'(sreq_sent[p]) == 32'(CreditDepth);

    always_ff @(posedge clk_i) begin
      if (!u_bench.dut.rst_n || !spent[p]) begin
        spent_run_q[p] <= '0;
      end else begin
        spent_run_q[p] <= spent_run_q[p] + 1'b1;
      end
    end

    assume property (@(posedge clk_i) !u_bench.dut.rst_n || !spent[p]
                                      || spent_run_q[p] < age_t'(CreditDelay - 1)
                                      || credit_back[p]);

    h_spent_run : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      spent_run_q[p] < age_t'(CreditDelay) || (spent_run_q[p] == age_t'(CreditDelay) && !spent[p]));
    h_starve    : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      starve_q <= spent_run_q[p]);
  end

  always_ff @(posedge clk_i) begin
    if (!u_bench.dut.rst_n || spent != '1) begin
      starve_q <= '0;
    end else begin
      starve_q <= starve_q + 1'b1;
    end
  end

  // Wait counters: cycles since issue, for every collector and request
  logic [NumVcu-1:0]    vcu_valid;
  logic [NumVcu-1:0]    vcu_alloc;
  logic [NumVcu-1:0]    vcu_free;
  logic [NumScu-1:0]    scu_valid;
  logic [NumScu-1:0]    scu_alloc;
  logic [NumScu-1:0]    scu_go;
  age_t [NumVcu-1:0]    vcu_age_q;
  age_t [NumScu-1:0]    scu_age_q;
  age_t [NumSpipes-1:0] sreq_age_q;
  age_t [NumSpipes-1:0] sreq_age_d;

  assign vcu_valid = u_bench.dut.u_collect.vcu_valid;
  assign vcu_alloc = u_bench.dut.u_collect.vcu_alloc;
  assign vcu_free  = u_bench.dut.u_collect.vcu_free;
  assign scu_valid = u_bench.dut.u_collect.scu_valid;
  assign scu_alloc = u_bench.dut.u_collect.scu_alloc;
  assign scu_go    = u_bench.dut.u_collect.scu_go;

  always_comb begin
    for (int unsigned p = 0; p < NumSpipes; p++) begin
      sreq_age_d[p] = '0;
      for (int unsigned c = 0; c < NumScu; c++) begin
        if (u_bench.dut.u_collect.pipe_pick[p][c]) begin
          sreq_age_d[p] |= scu_age_q[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!u_bench.dut.rst_n) begin
      vcu_age_q  <= '0;
      scu_age_q  <= '0;
      sreq_age_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumVcu; c++) begin
        vcu_age_q[c] <= vcu_alloc[c] ? age_t'(1)
                      : (vcu_valid[c] && !vcu_free[c] && vcu_age_q[c] != '1) ? vcu_age_q[c] + 1'b1
                      : (vcu_valid[c] && !vcu_free[c]) ? vcu_age_q[c]
                      : '0;
      end
      for (int unsigned c = 0; c < NumScu; c++) begin
        scu_age_q[c] <= scu_alloc[c] ? age_t'(1)
                      : (scu_valid[c] && !scu_go[c] && scu_age_q[c] != '1) ? scu_age_q[c] + 1'b1
                      : (scu_valid[c] && !scu_go[c]) ? scu_age_q[c]
                      : '0;
      end
      sreq_age_q <= sreq_age_d;
    end
  end

  // Release pointer and the scalar collectors that still owe a release
  ptr_t       release_ptr;
  scu_count_t scu_unreleased;

  always_comb begin
    logic [NumVcu-1:0] high;
    high        = u_bench.dut.u_collect.u_vcu_release_rr.high_q;
    release_ptr = '0;
    for (int i = NumVcu - 1; i >= 0; i--) begin
      if (high[i]) begin
        release_ptr = ptr_t'(i);
      end
    end
  end

  logic [NumScu-1:0] scu_released;

  for (genvar c = 0; c < NumScu; c++) begin : g_scu_released
    assign scu_released[c] = u_bench.dut.u_collect.g_scu[c].u_scu.released_q;
  end

  always_comb begin
    scu_unreleased = '0;
    for (int unsigned c = 0; c < NumScu; c++) begin
      scu_unreleased = scu_unreleased + scu_count_t'(scu_valid[c] && !scu_released[c]);
    end
  end

  h_unbound : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
    u_bench.dut.u_collect.port_bind_q == '0);

  // Vector collectors
  for (genvar c = 0; c < NumVcu; c++) begin : g_vcu_wait
    logic             reading;
    logic             releasing;
    logic             ready;
    ttc_class_e       kind;
    vcu_count_t       older_alu;
    vcu_count_t       older_sfu;
    vcu_count_t       older_mem;
    logic [AgeWidth+1:0] release_left;

    assign reading   = vcu_valid[c] && u_bench.dut.u_collect.g_vcu[c].u_vcu.want_q != '0;
    assign releasing = vcu_valid[c] && !reading
                    && !u_bench.dut.u_collect.g_vcu[c].u_vcu.released_q;
    assign ready     = vcu_valid[c] && u_bench.dut.u_collect.g_vcu[c].u_vcu.released_q;
    assign kind      = u_bench.dut.u_collect.vcu_class[c];

    always_comb begin
      older_alu = '0;
      older_sfu = '0;
      older_mem = '0;
      for (int unsigned j = 0; j < NumVcu; j++) begin
        if (vcu_valid[j] && u_bench.dut.u_collect.vcu_older[j][c]) begin
          older_alu = older_alu + vcu_count_t'(u_bench.dut.u_collect.vcu_class[j] == CLS_ALU);
          older_sfu = older_sfu + vcu_count_t'(u_bench.dut.u_collect.vcu_class[j] == CLS_SFU);
          older_mem = older_mem + vcu_count_t'(u_bench.dut.u_collect.vcu_class[j] == CLS_MEM);
        end
      end
    end

    assign release_left = (AgeWidth + 2)'(2 * ptr_t'(ptr_t'(c) - release_ptr))
                        + (AgeWidth + 2)'(scu_unreleased);

    h_vcu_age     : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      vcu_valid[c] == (vcu_age_q[c] != '0));
    h_vcu_release : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      !releasing || (AgeWidth + 2)'(vcu_age_q[c]) + release_left <= (AgeWidth + 2)'(ReleaseDone));
    h_vcu_alu     : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      !(ready && kind == CLS_ALU) || vcu_age_q[c] + age_t'(older_alu / 2) <= age_t'(AluBound));
    h_vcu_sfu     : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      !(ready && kind == CLS_SFU) || vcu_age_q[c] + age_t'(older_sfu) <= age_t'(SfuBound));
    h_vcu_lsu     : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      !(ready && kind == CLS_MEM) || vcu_age_q[c] + age_t'(older_mem) <= age_t'(LsuBound));

    for (genvar j = 0; j < NumVcu; j++) begin : g_order
      if (j != c) begin : g_other
        h_vcu_order : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
          !(vcu_valid[c] && vcu_valid[j] && u_bench.dut.u_collect.vcu_older[j][c])
          || vcu_age_q[j] > vcu_age_q[c]);
      end
    end

    for (genvar s = 0; s < NumSrc; s++) begin : g_src
      h_vcu_read : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
        read_mon_q[c*NumSrc+s]
        == ((u_bench.dut.u_collect.g_vcu[c].u_vcu.want_q[s] != '0) ? vcu_age_q[c] - 1'b1 : '0));
    end

    p_vcu_bound : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      vcu_age_q[c] <= age_t'(VecBound));
  end

  // Scalar collectors
  for (genvar c = 0; c < NumScu; c++) begin : g_scu_wait
    logic                complete;
    scu_count_t          older_scu;
    logic [AgeWidth+3:0] go_left;

    assign complete = scu_valid[c] && u_bench.dut.u_collect.g_scu[c].u_scu.want_q == '0;

    always_comb begin
      older_scu = '0;
      for (int unsigned j = 0; j < NumScu; j++) begin
        older_scu = older_scu + scu_count_t'(scu_valid[j] && u_bench.dut.u_collect.scu_older[j][c]);
      end
    end

    assign go_left = (AgeWidth + 4)'(CreditDelay + 1) * (AgeWidth + 4)'(older_scu + 1'b1)
                   - (AgeWidth + 4)'(starve_q) - (AgeWidth + 4)'(1);

    h_scu_age  : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      scu_valid[c] == (scu_age_q[c] != '0));
    h_scu_go   : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      !complete || (AgeWidth + 4)'(scu_age_q[c]) + go_left <= (AgeWidth + 4)'(ScaGo));

    for (genvar s = 0; s < NumSrc; s++) begin : g_src
      h_scu_read : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
        read_mon_q[ScuReqBase+c*NumSrc+s]
        == ((u_bench.dut.u_collect.g_scu[c].u_scu.want_q[s] != '0) ? scu_age_q[c] - 1'b1 : '0));
    end

    p_scu_bound : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      scu_age_q[c] <= age_t'(ScaGo));
  end

  for (genvar p = 0; p < NumSpipes; p++) begin : g_sreq_wait
    h_sreq_age   : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      sreq_sent[p] == (sreq_age_q[p] != '0));
    p_sreq_bound : assert property (@(posedge clk_i) disable iff (!u_bench.dut.rst_n)
      sreq_age_q[p] <= age_t'(ScaBound));
  end

  // The covers show that the assumptions leave dispatches on both paths and
  // waits of at least the read promotion limit
  logic [NumVcu-1:0] vcu_waited;
  logic [NumScu-1:0] scu_waited;

  for (genvar c = 0; c < NumVcu; c++) begin : g_vcu_waited
    assign vcu_waited[c] = vcu_free[c] && vcu_age_q[c] > age_t'(ReadLimit);
  end

  for (genvar c = 0; c < NumScu; c++) begin : g_scu_waited
    assign scu_waited[c] = scu_go[c] && scu_age_q[c] > age_t'(ReadLimit);
  end

  c_bound_vector : cover property (@(posedge clk_i) u_bench.port_valid != '0);
  c_bound_scalar : cover property (@(posedge clk_i) sreq_sent != '0);
  c_bound_vec_wait : cover property (@(posedge clk_i) vcu_waited != '0);
  c_bound_sca_wait : cover property (@(posedge clk_i) scu_waited != '0);
`endif

`ifndef DISPATCH_BOUND
  // ==========================================================================
  // Reachability
  // ==========================================================================

  // The covers show that the proof depth reaches a dispatch on every path,
  // an overflow issue and a retirement at issue of the tracked instruction.
  c_simd0    : cover property (@(posedge clk_i) u_check.sink[0]);
  c_simd1    : cover property (@(posedge clk_i) u_check.sink[1]);
  c_sfu      : cover property (@(posedge clk_i) u_check.sink[2]);
  c_lsu      : cover property (@(posedge clk_i) u_check.sink[3]);
  c_spipe0   : cover property (@(posedge clk_i) u_check.sink[4]);
  c_spipe1   : cover property (@(posedge clk_i) u_check.sink[5]);
  c_overflow : cover property (@(posedge clk_i) (u_check.sink[1:0] != '0)
                                                && ttc_formal_pkg::is_scalar_set(u_check.op_q)
                                                && u_bench.dut.mode.overflow_en);
  c_retired  : cover property (@(posedge clk_i) u_check.issued_q && u_check.retired_q);
`endif

endmodule
