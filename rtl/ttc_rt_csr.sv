// ============================================================================
// ttc_rt_csr.sv
// Traversal unit APB4 registers, errors and counters
// ============================================================================

module ttc_rt_csr
  import ttc_rt_pkg::*;
#(
  parameter ttc_rt_cfg_t Cfg = ttc_rt_pkg::RtCfg
) (
  input  logic                      clk_i,
  // The reset also disables the assertions, which read it as a sync net
  /* verilator lint_off SYNCASYNCNET */
  input  logic                      rst_ni,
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

  // Intake
  input  slot_mask_t                busy_i,
  input  logic                      ray_taken_i,
  input  logic                      no_slot_i,

  // Fetch
  input  logic                      node_fetch_i,
  input  logic                      leaf_fetch_i,
  input  logic                      beat_i,
  input  logic                      beat_dropped_i,
  input  logic                      ar_wait_i,
  input  logic                      protocol_error_i,

  // Traversal
  input  logic                      box_tested_i,
  input  logic                      box_hit_i,
  input  logic                      tri_tested_i,
  input  logic                      tri_hit_i,
  input  logic [               1:0] dropped_i,

  // Responses
  input  logic                      accept_i,
  input  logic                      accept_occluded_i,
  input  rt_err_e                   accept_error_i,
  input  rt_tag_t                   accept_tag_i,
  input  logic                      resp_stall_i,

  // Configuration and interrupt
  output rt_step_t                  step_limit_o,
  output logic                      irq_o
);

  // verilog_format: off
  localparam int unsigned OffsetWidth  = ApbAddrWidth;
  localparam int unsigned CounterWidth = Cfg.CounterWidth;
  localparam int unsigned IncWidth     = 2;
  localparam int unsigned CountWidth   = SlotWidth + 1;

  typedef logic [ApbDataWidth-1:0] data_t;
  typedef logic [OffsetWidth-1:0]  offset_t;
  typedef logic [NumErrorBits-1:0] err_t;
  typedef logic [IncWidth-1:0]     inc_t;
  typedef logic [CountWidth-1:0]   count_t;
  // verilog_format: on

  // ==========================================================================
  // Register map
  // ==========================================================================

  // verilog_format: off
  localparam data_t   RtId          = 32'h5454_5201;

  localparam offset_t RegId         = 12'h000;
  localparam offset_t RegConfig     = 12'h004;
  localparam offset_t RegStatus     = 12'h008;
  localparam offset_t RegErrStatus  = 12'h00C;
  localparam offset_t RegIrqEnable  = 12'h010;
  localparam offset_t RegCntCtrl    = 12'h014;
  localparam offset_t RegStepLimit  = 12'h018;
  localparam offset_t RegCntBase    = 12'h100;

  localparam int unsigned ConfigField      = 8;
  localparam int unsigned ConfigSlotsLsb   = 0;
  localparam int unsigned ConfigStackLsb   = 8;
  localparam int unsigned ConfigLeafLsb    = 16;
  localparam int unsigned ConfigTagLsb     = 24;
  localparam int unsigned StatusIdleBit    = 0;
  localparam int unsigned StatusFlightLsb  = 8;
  localparam int unsigned StatusFlightField = 6;
  localparam int unsigned ErrTagLsb        = 16;
  localparam int unsigned ErrTagField      = 16;
  localparam int unsigned CntCtrlEnableBit = 0;
  localparam int unsigned CntCtrlClearBit  = 1;
  // verilog_format: on

  // ==========================================================================
  // Address decode
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned CntIndexWidth = $clog2(NumCounters);
  localparam int unsigned NumRegs       = 7;
  localparam int unsigned SelId         = 0;
  localparam int unsigned SelConfig     = 1;
  localparam int unsigned SelStatus     = 2;
  localparam int unsigned SelErrStatus  = 3;
  localparam int unsigned SelIrqEnable  = 4;
  localparam int unsigned SelCntCtrl    = 5;
  localparam int unsigned SelStepLimit  = 6;

  // Highest select first
  localparam logic [NumRegs-1:0][OffsetWidth-1:0] RegOffsets = {
    RegStepLimit, RegCntCtrl, RegIrqEnable, RegErrStatus, RegStatus, RegConfig, RegId
  };
  localparam logic [NumRegs-1:0] RegReadOnly = 7'b000_0111;

  typedef logic [NumRegs-1:0]       sel_t;
  typedef logic [CntIndexWidth-1:0] cnt_index_t;
  // verilog_format: on

  sel_t                     sel;
  logic                     sel_cnt;
  cnt_index_t               cnt_index;
  logic                     cnt_high;
  logic                     write_ok;
  logic                     read_ok;
  data_t      [NumRegs-1:0] reg_data;
  data_t                    cnt_data;
  logic                     idle;
  logic                     refuse;

  // The step limit takes a write only while no slot is allocated
  assign idle   = busy_i == '0;
  assign refuse = sel[SelStepLimit] && !idle;

  ttc_apb_decode #(
    .AddrWidth   (ApbAddrWidth),
    .DataWidth   (ApbDataWidth),
    .OffsetWidth (OffsetWidth),
    .NumRegs     (NumRegs),
    .RegOffsets  (RegOffsets),
    .RegReadOnly (RegReadOnly),
    .CntBase     (RegCntBase),
    .NumCounters (NumCounters)
  ) u_decode (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .paddr_i     (paddr_i),
    .pwdata_i    (pwdata_i),
    .pstrb_i     (pstrb_i),
    .pprot_i     (pprot_i),
    .prdata_o    (prdata_o),
    .pslverr_o   (pslverr_o),
    .refuse_i    (refuse),
    .sel_o       (sel),
    .sel_cnt_o   (sel_cnt),
    .cnt_index_o (cnt_index),
    .cnt_high_o  (cnt_high),
    .write_ok_o  (write_ok),
    .read_ok_o   (read_ok),
    .reg_data_i  (reg_data),
    .cnt_data_i  (cnt_data)
  );

  // ==========================================================================
  // Errors, interrupt and counter control
  // ==========================================================================

  // A ray's error sets its bit when its response is taken, with the ray's
  // tag. The protocol bit carries tag 0.
  err_t                       err_set;
  rt_tag_t [NumErrorBits-1:0] err_tag;
  err_t                       err_status;
  rt_tag_t                    err_first_tag;
  err_t                       irq_enable;
  logic                       cnt_enable;
  logic                       cnt_clear;
  logic                       count_events;

  always_comb begin
    err_set                 = '0;
    err_set[ErrBitInvalid]  = accept_i && (accept_error_i == ErrInvalid);
    err_set[ErrBitRef]      = accept_i && (accept_error_i == ErrReference);
    err_set[ErrBitMemory]   = accept_i && (accept_error_i == ErrMemory);
    err_set[ErrBitStack]    = accept_i && (accept_error_i == ErrStack);
    err_set[ErrBitStep]     = accept_i && (accept_error_i == ErrStepLimit);
    err_set[ErrBitProtocol] = protocol_error_i;
    for (int e = 0; e < NumErrorBits; e++) begin
      err_tag[e] = (e == ErrBitProtocol) ? '0 : accept_tag_i;
    end
  end

  ttc_csr_status #(
    .DataWidth    (ApbDataWidth),
    .NumErrors    (NumErrorBits),
    .WarpWidth    (TagBits),
    .CaptureWarp  (1'b1),
    .CntEnableBit (CntCtrlEnableBit),
    .CntClearBit  (CntCtrlClearBit)
  ) u_status (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .write_i          (write_ok),
    .wdata_i          (pwdata_i),
    .sel_err_status_i (sel[SelErrStatus]),
    .sel_irq_enable_i (sel[SelIrqEnable]),
    .sel_cnt_ctrl_i   (sel[SelCntCtrl]),
    .err_set_i        (err_set),
    .err_warp_i       (err_tag),
    .err_status_o     (err_status),
    .err_warp_o       (err_first_tag),
    .irq_enable_o     (irq_enable),
    .irq_o            (irq_o),
    .cnt_enable_o     (cnt_enable),
    .cnt_clear_o      (cnt_clear),
    .count_events_o   (count_events)
  );

  // ==========================================================================
  // Step limit
  // ==========================================================================

  rt_step_t step_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_limit_q <= '1;
    end else if (write_ok && sel[SelStepLimit]) begin
      step_limit_q <= pwdata_i[StepBits-1:0];
    end
  end

  assign step_limit_o = step_limit_q;

  // ==========================================================================
  // Events and increments
  // ==========================================================================

  // Events come late in the cycle from every unit, so they are registered
  // before the adders. A clear also empties this register, so a clear wins
  // over the events of its own cycle.
  inc_t [NumCounters-1:0] event_inc;
  inc_t [NumCounters-1:0] increment_q;

  always_comb begin
    event_inc                  = '0;
    event_inc[CntRays]         = inc_t'(ray_taken_i);
    event_inc[CntOccluded]     = inc_t'(accept_i && accept_occluded_i);
    event_inc[CntErrInvalid]   = inc_t'(err_set[ErrBitInvalid]);
    event_inc[CntErrReference] = inc_t'(err_set[ErrBitRef]);
    event_inc[CntErrMemory]    = inc_t'(err_set[ErrBitMemory]);
    event_inc[CntErrStack]     = inc_t'(err_set[ErrBitStack]);
    event_inc[CntErrStep]      = inc_t'(err_set[ErrBitStep]);
    event_inc[CntNodeFetches]  = inc_t'(node_fetch_i);
    event_inc[CntLeafFetches]  = inc_t'(leaf_fetch_i);
    event_inc[CntBoxesTested]  = inc_t'(box_tested_i);
    event_inc[CntBoxesHit]     = inc_t'(box_hit_i);
    event_inc[CntTrisTested]   = inc_t'(tri_tested_i);
    event_inc[CntTrisHit]      = inc_t'(tri_hit_i);
    event_inc[CntBeats]        = inc_t'(beat_i);
    event_inc[CntBeatsDropped] = inc_t'(beat_dropped_i) + dropped_i;
    event_inc[CntNoSlot]       = inc_t'(no_slot_i);
    event_inc[CntRespStall]    = inc_t'(resp_stall_i);
    event_inc[CntArWait]       = inc_t'(ar_wait_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      increment_q <= '0;
    end else if (count_events) begin
      increment_q <= event_inc;
    end else begin
      increment_q <= '0;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic cnt_read;

  assign cnt_read = read_ok && sel_cnt;

  ttc_counter_bank #(
    .NumCounters  (NumCounters),
    .CounterWidth (CounterWidth),
    .IncWidth     (IncWidth),
    .DataWidth    (ApbDataWidth)
  ) u_counters (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (cnt_clear),
    .increment_i  (increment_q),
    .read_i       (cnt_read),
    .read_index_i (cnt_index),
    .read_high_i  (cnt_high),
    .read_data_o  (cnt_data)
  );

  // ==========================================================================
  // Status
  // ==========================================================================

  // The count of allocated slots is registered off the read path
  count_t in_flight_q;
  count_t in_flight_d;

  always_comb begin
    in_flight_d = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      in_flight_d = in_flight_d + count_t'(busy_i[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_d;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  data_t config_word;
  data_t status_word;
  data_t err_status_word;

  always_comb begin
    config_word                              = '0;
    config_word[ConfigSlotsLsb+:ConfigField] = ConfigField'(Cfg.NumSlots);
    config_word[ConfigStackLsb+:ConfigField] = ConfigField'(Cfg.StackRecords);
    config_word[ConfigLeafLsb+:ConfigField]  = ConfigField'(Cfg.MaxLeafTriangles);
    config_word[ConfigTagLsb+:ConfigField]   = ConfigField'(Cfg.TagWidth);
  end

  always_comb begin
    status_word                                      = '0;
    status_word[StatusIdleBit]                       = in_flight_q == '0;
    status_word[StatusFlightLsb+:StatusFlightField] = StatusFlightField'(in_flight_q);
  end

  // The tag field reads zero while no error bit is set
  always_comb begin
    err_status_word                   = '0;
    err_status_word[NumErrorBits-1:0] = err_status;
    if (err_status != '0) begin
      err_status_word[ErrTagLsb+:ErrTagField] = ErrTagField'(err_first_tag);
    end
  end

  always_comb begin
    reg_data                                  = '0;
    reg_data[SelId]                           = RtId;
    reg_data[SelConfig]                       = config_word;
    reg_data[SelStatus]                       = status_word;
    reg_data[SelErrStatus]                    = err_status_word;
    reg_data[SelIrqEnable][NumErrorBits-1:0]  = irq_enable;
    reg_data[SelCntCtrl][CntCtrlEnableBit]    = cnt_enable;
    reg_data[SelStepLimit][StepBits-1:0]      = step_limit_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == RtCfg)
    else $fatal(1, "ttc_rt_csr: Cfg must be the package configuration");
    assert (TagBits <= ErrTagField && StepBits <= ApbDataWidth)
    else $fatal(1, "ttc_rt_csr: the tag and the step limit must fit their fields");
    assert (Cfg.NumSlots < 2 ** StatusFlightField && Cfg.NumSlots < 2 ** ConfigField
            && Cfg.StackRecords < 2 ** ConfigField && Cfg.MaxLeafTriangles < 2 ** ConfigField
            && Cfg.TagWidth < 2 ** ConfigField)
    else $fatal(1, "ttc_rt_csr: the sizes must fit CONFIG and STATUS");
  end

  a_known_outputs : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({irq_o, step_limit_o}));

  a_step_limit_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_ok && sel[SelStepLimit] |-> busy_i == '0);

  a_step_limit_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_i != '0 |=> $stable(step_limit_q));

  a_write_refused : assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && penable_i && pwrite_i && pslverr_o
    |=> $stable(irq_enable) && $stable(cnt_enable) && $stable(step_limit_q));

  a_refused_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && penable_i && pwrite_i && sel[SelStepLimit] && busy_i != '0 |-> pslverr_o);

`ifndef FORMAL
  a_known_events : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({busy_i, ray_taken_i, no_slot_i, node_fetch_i, leaf_fetch_i, beat_i,
                 beat_dropped_i, ar_wait_i, protocol_error_i, box_tested_i, box_hit_i,
                 tri_tested_i, tri_hit_i, dropped_i, accept_i, resp_stall_i})
    && (!accept_i || !$isunknown({accept_occluded_i, accept_error_i, accept_tag_i})));
`endif
`endif
  // verilog_format: on

endmodule
