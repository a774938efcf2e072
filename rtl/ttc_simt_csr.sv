// ============================================================================
// ttc_simt_csr.sv
// SIMT unit APB4 registers, errors and counters
// ============================================================================

module ttc_simt_csr
  import ttc_simt_pkg::*;
#(
  parameter ttc_simt_cfg_t Cfg = ttc_simt_pkg::SimtCfg
) (
  input logic clk_i,
  // The reset also disables the assertions, which read it as a sync net
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // APB4
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [  ApbAddrWidth-1:0] paddr_i,
  input  logic [  ApbDataWidth-1:0] pwdata_i,
  input  logic [ApbDataWidth/8-1:0] pstrb_i,
  input  logic [               2:0] pprot_i,
  output logic [  ApbDataWidth-1:0] prdata_o,
  output logic                      pslverr_o,

  // Pass settings
  output simt_policy_e policy_o,
  output limit_t       limit_o,

  // Block state and statistics
  input  logic                         idle_i,
  input  simt_stat_t                   stat_i,
  input  logic       [NumErrors-1:0]   err_set_i,
  input  simt_warp_t [NumErrors-1:0]   err_warp_i,
  output logic                         irq_o
);

  // verilog_format: off
  localparam int unsigned OffsetWidth  = ApbAddrWidth;
  localparam int unsigned HalfWidth    = ApbDataWidth;
  localparam int unsigned CounterWidth = Cfg.CounterWidth;
  localparam bit          HasHighHalf  = CounterWidth > HalfWidth;
  localparam int unsigned LowWidth     = HasHighHalf ? HalfWidth : CounterWidth;
  localparam int unsigned HighWidth    = HasHighHalf ? CounterWidth - HalfWidth : 1;
  localparam int unsigned LimitWidth   = Cfg.LimitWidth;
  localparam int unsigned IncWidth     = (ActiveWidth > ReleaseWidth) ? ActiveWidth : ReleaseWidth;

  typedef logic [OffsetWidth-1:0]  offset_t;
  typedef logic [ApbDataWidth-1:0] data_t;
  typedef logic [NumErrors-1:0]    err_t;
  typedef logic [LowWidth-1:0]     low_t;
  typedef logic [HighWidth-1:0]    high_t;
  typedef logic [IncWidth-1:0]     inc_t;
  // verilog_format: on

  // ==========================================================================
  // Register fields
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned CtrlPolicyBit     = 0;
  localparam int unsigned CtrlLimitLsb      = 8;
  localparam int unsigned CtrlLimitField    = 8;
  localparam int unsigned StatusIdleBit     = 0;
  localparam int unsigned ErrWarpLsb        = 16;
  localparam int unsigned ErrWarpField      = 5;
  localparam int unsigned CntCtrlEnableBit  = 0;
  localparam int unsigned CntCtrlClearBit   = 1;
  localparam int unsigned ConfigField       = 8;
  localparam int unsigned ConfigWarpsLsb    = 0;
  localparam int unsigned ConfigThreadsLsb  = 8;
  localparam int unsigned ConfigBarriersLsb = 16;
  localparam int unsigned ConfigPcLsb       = 24;

  localparam limit_t LimitMax = limit_t'((2 ** LimitWidth) - 1);
  // verilog_format: on

  // Counter window: index in offset bits [7:3], high half in bit 2
  // verilog_format: off
  localparam int unsigned CntIndexLsb    = 3;
  localparam int unsigned CntIndexWidth  = $clog2(NumCounters);
  localparam int unsigned CntHighBit     = 2;
  localparam int unsigned CntWindowLsb   = 8;
  localparam int unsigned CntWindowWidth = OffsetWidth - CntWindowLsb;
  localparam logic [CntWindowWidth-1:0] CntWindow = RegCntBase[OffsetWidth-1:CntWindowLsb];

  typedef logic [CntIndexWidth-1:0] cnt_index_t;
  // verilog_format: on

  // ==========================================================================
  // Address decode
  // ==========================================================================

  offset_t    offset;
  cnt_index_t cnt_index;
  logic       cnt_high;
  logic       access;
  logic       sel_id;
  logic       sel_ctrl;
  logic       sel_status;
  logic       sel_err_status;
  logic       sel_irq_enable;
  logic       sel_cnt_ctrl;
  logic       sel_config;
  logic       sel_cnt;
  logic       mapped;
  logic       read_only;
  logic       ctrl_refused;
  logic       error;
  logic       write_ok;
  logic       read_ok;

  assign offset    = paddr_i;
  assign cnt_index = offset[CntIndexLsb+:CntIndexWidth];
  assign cnt_high  = offset[CntHighBit];
  assign access    = psel_i && penable_i;

  // Full-offset compares also refuse misaligned addresses
  assign sel_id         = (offset == RegId);
  assign sel_ctrl       = (offset == RegCtrl);
  assign sel_status     = (offset == RegStatus);
  assign sel_err_status = (offset == RegErrStatus);
  assign sel_irq_enable = (offset == RegIrqEnable);
  assign sel_cnt_ctrl   = (offset == RegCntCtrl);
  assign sel_config     = (offset == RegConfig);
  assign sel_cnt        = (offset[OffsetWidth-1:CntWindowLsb] == CntWindow)
                       && (offset[1:0] == 2'b00)
                       && (cnt_index < CntIndexWidth'(NumCounters));

  assign mapped    = sel_id || sel_ctrl || sel_status || sel_err_status || sel_irq_enable
                  || sel_cnt_ctrl || sel_config || sel_cnt;
  assign read_only = sel_id || sel_status || sel_config || sel_cnt;

  // Bits of LIMIT above the limit width are dropped before the zero check
  assign ctrl_refused = sel_ctrl && (pwdata_i[CtrlLimitLsb+:LimitWidth] == '0);

  assign error = !mapped || (pwrite_i && (read_only || (pstrb_i != '1) || ctrl_refused));

  assign write_ok = access && pwrite_i && !error;
  assign read_ok  = access && !pwrite_i && !error;

  // ==========================================================================
  // Control
  // ==========================================================================

  simt_policy_e policy_q;
  limit_t       limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      policy_q <= PolicyMinPc;
      limit_q  <= LimitMax;
    end else if (write_ok && sel_ctrl) begin
      policy_q <= simt_policy_e'(pwdata_i[CtrlPolicyBit]);
      limit_q  <= pwdata_i[CtrlLimitLsb+:LimitWidth];
    end
  end

  assign policy_o = policy_q;
  assign limit_o  = limit_q;

  // ==========================================================================
  // Errors and interrupt
  // ==========================================================================

  err_t       err_status_q;
  err_t       err_status_d;
  err_t       irq_enable_q;
  err_t       irq_enable_d;
  err_t       err_clear;
  simt_warp_t err_warp_q;
  simt_warp_t err_first_warp;
  logic       err_warp_load;
  logic       irq_q;

  assign err_clear = (write_ok && sel_err_status) ? pwdata_i[NumErrors-1:0] : '0;

  // A new error wins over a clear of its own cycle
  assign err_status_d = (err_status_q & ~err_clear) | err_set_i;
  assign irq_enable_d = (write_ok && sel_irq_enable) ? pwdata_i[NumErrors-1:0] : irq_enable_q;

  // Lowest-numbered error of the cycle
  always_comb begin
    err_first_warp = err_warp_i[0];
    for (int e = NumErrors - 1; e >= 0; e--) begin
      if (err_set_i[e]) begin
        err_first_warp = err_warp_i[e];
      end
    end
  end

  // The warp loads only when no older error bit survives this cycle's clear
  assign err_warp_load = ((err_status_q & ~err_clear) == '0) && (err_set_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
      irq_enable_q <= '0;
      err_warp_q   <= '0;
      irq_q        <= 1'b0;
    end else begin
      err_status_q <= err_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(err_status_d & irq_enable_d);
      if (err_warp_load) begin
        err_warp_q <= err_first_warp;
      end
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Counter control
  // ==========================================================================

  logic cnt_enable_q;
  logic cnt_clear;
  logic count_events;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_enable_q <= 1'b1;
    end else if (write_ok && sel_cnt_ctrl) begin
      cnt_enable_q <= pwdata_i[CntCtrlEnableBit];
    end
  end

  assign cnt_clear    = write_ok && sel_cnt_ctrl && pwdata_i[CntCtrlClearBit];
  assign count_events = cnt_enable_q && !cnt_clear;

  // ==========================================================================
  // Statistics register
  // ==========================================================================

  // The statistics leave the intake and group select late in the cycle, so
  // they are registered before the adders. A clear also empties this
  // register, so a clear wins over the statistics of its own cycle.
  simt_stat_t stat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else if (count_events) begin
      stat_q <= stat_i;
    end else begin
      stat_q <= '0;
    end
  end

  // ==========================================================================
  // Increments
  // ==========================================================================

  inc_t [NumCounters-1:0] increment;

  always_comb begin
    increment               = '0;
    increment[CntLaunches]  = inc_t'(stat_q.launch);
    for (int op = 0; op < NumOps; op++) begin
      increment[CntEventBase+op] = inc_t'(stat_q.event_valid
                                          && (stat_q.event_op == simt_op_e'(op)));
    end
    increment[CntDivergent] = inc_t'(stat_q.divergent);
    increment[CntReleases]  = inc_t'(stat_q.releases);
    increment[CntRotations] = inc_t'(stat_q.rotation);
    increment[CntEarly]     = inc_t'(stat_q.early_release);
    increment[CntGroups]    = inc_t'(stat_q.group);
    increment[CntActive]    = inc_t'(stat_q.active);
    increment[CntFaults]    = inc_t'(stat_q.fault);
    increment[CntDrops]     = inc_t'(stat_q.drop);
  end

  // ==========================================================================
  // Counters and high-half latches
  // ==========================================================================

  // The low half adds the increment and registers its carry, and the high
  // half takes the carry one cycle later, because a 64-bit add in one cycle
  // missed the clock at the slow corner. The counter value is the high half plus the pending
  // carry, which is what a low-half read latches.
  low_t  [NumCounters-1:0] low_q;
  data_t [NumCounters-1:0] low_word;
  data_t [NumCounters-1:0] high_word;

  for (genvar c = 0; c < NumCounters; c++) begin : g_counter
    logic [LowWidth:0] low_sum;

    assign low_sum = {1'b0, low_q[c]} + (LowWidth + 1)'(increment[c]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_q[c] <= '0;
      end else if (cnt_clear) begin
        low_q[c] <= '0;
      end else if (increment[c] != '0) begin
        low_q[c] <= low_sum[LowWidth-1:0];
      end
    end

    assign low_word[c] = data_t'(low_q[c]);

    if (HasHighHalf) begin : g_high
      logic  carry_q;
      high_t high_q;
      high_t high_now;
      high_t high_latch_q;
      logic  latch;

      assign high_now = high_q + high_t'(carry_q);
      assign latch    = read_ok && sel_cnt && !cnt_high && (cnt_index == CntIndexWidth'(c));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          carry_q      <= 1'b0;
          high_q       <= '0;
          high_latch_q <= '0;
        end else if (cnt_clear) begin
          carry_q      <= 1'b0;
          high_q       <= '0;
          high_latch_q <= '0;
        end else begin
          carry_q <= low_sum[LowWidth];
          if (carry_q) begin
            high_q <= high_now;
          end
          if (latch) begin
            high_latch_q <= high_now;
          end
        end
      end

      assign high_word[c] = data_t'(high_latch_q);
    end else begin : g_no_high
      // Counters of the proof size wrap, so their carry is dropped
      /* verilator lint_off UNUSEDSIGNAL */
      logic carry_unused;
      assign carry_unused = low_sum[LowWidth];
      /* verilator lint_on UNUSEDSIGNAL */

      assign high_word[c] = '0;
    end
  end

  // ==========================================================================
  // Read data and response
  // ==========================================================================

  data_t read_data;
  data_t config_word;
  data_t err_status_word;

  always_comb begin
    config_word                                 = '0;
    config_word[ConfigWarpsLsb+:ConfigField]    = ConfigField'(Cfg.NumWarps);
    config_word[ConfigThreadsLsb+:ConfigField]  = ConfigField'(Cfg.NumThreads);
    config_word[ConfigBarriersLsb+:ConfigField] = ConfigField'(Cfg.NumBarriers);
    config_word[ConfigPcLsb+:ConfigField]       = ConfigField'(Cfg.PcWidth);
  end

  // The warp field reads zero while no error bit is set
  always_comb begin
    err_status_word                = '0;
    err_status_word[NumErrors-1:0] = err_status_q;
    if (err_status_q != '0) begin
      err_status_word[ErrWarpLsb+:ErrWarpField] = ErrWarpField'(err_warp_q);
    end
  end

  always_comb begin
    read_data = '0;
    if (sel_id) begin
      read_data = SimtId;
    end
    if (sel_ctrl) begin
      read_data[CtrlPolicyBit]                = policy_q;
      read_data[CtrlLimitLsb+:CtrlLimitField] = CtrlLimitField'(limit_q);
    end
    if (sel_status) begin
      read_data[StatusIdleBit] = idle_i;
    end
    if (sel_err_status) begin
      read_data = err_status_word;
    end
    if (sel_irq_enable) begin
      read_data[NumErrors-1:0] = irq_enable_q;
    end
    if (sel_cnt_ctrl) begin
      read_data[CntCtrlEnableBit] = cnt_enable_q;
    end
    if (sel_config) begin
      read_data = config_word;
    end
    for (int c = 0; c < NumCounters; c++) begin
      if (sel_cnt && (cnt_index == CntIndexWidth'(c))) begin
        read_data = cnt_high ? high_word[c] : low_word[c];
      end
    end
  end

  assign prdata_o  = read_ok ? read_data : '0;
  assign pslverr_o = access && error;

  // Protection is not checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] pprot_unused;
  assign pprot_unused = pprot_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == SimtCfg)
    else $fatal(1, "ttc_simt_csr: Cfg must be the package configuration");
    assert (CounterWidth <= 2 * HalfWidth)
    else $fatal(1, "ttc_simt_csr: CounterWidth must be at most 64");
    assert (LimitWidth >= 1 && LimitWidth <= CtrlLimitField)
    else $fatal(1, "ttc_simt_csr: LimitWidth must lie in 1..8");
    assert (WarpWidth <= ErrWarpField)
    else $fatal(1, "ttc_simt_csr: the warp must fit ERR_STATUS.WARP");
    assert (NumCounters <= 2 ** (CntWindowLsb - CntIndexLsb))
    else $fatal(1, "ttc_simt_csr: the counters must fit the counter window");
  end

  a_enable_needs_select : assert property (@(posedge clk_i) disable iff (!rst_ni)
    penable_i |-> psel_i);

  a_setup_then_access : assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i |=> psel_i && penable_i);

  a_access_then_idle_or_setup : assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && penable_i |=> !penable_i);

  a_access_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i
    |=> $stable(paddr_i) && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i));

  a_known_outputs : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({policy_o, limit_o, irq_o}));

  a_known_response : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access |-> !$isunknown({prdata_o, pslverr_o}));

  a_ctrl_write_refused : assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && pwrite_i && pslverr_o |=> $stable(policy_q) && $stable(limit_q)
                                        && $stable(irq_enable_q) && $stable(cnt_enable_q));

  // Statistics from the intake and group select
  a_one_take : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({stat_i.launch, stat_i.event_valid, stat_i.drop}));

  a_drop_has_error : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stat_i.drop == (err_set_i[ErrEventDrop] || err_set_i[ErrLaunchDrop]));

  a_group_active : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stat_i.group == (stat_i.active != '0));

  a_active_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(stat_i.active) <= Cfg.NumThreads);

  a_releases_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(stat_i.releases) <= Cfg.NumBarriers + 1);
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
  a_limit_nonzero : assert property (@(posedge clk_i) disable iff (!rst_ni)
    limit_q != '0);

  a_irq_tracks_status : assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_q == |(err_status_q & irq_enable_q));
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
