// ============================================================================
// tb_lsu_csr.sv
// Unit testbench of the load-store unit registers
// ============================================================================

module tb_lsu_csr;
  import ttc_lsu_pkg::*;

  localparam ttc_lsu_cfg_t Cfg = LsuCfg;

  // verilog_format: off
  localparam int unsigned CounterWidth  = Cfg.CounterWidth;
  localparam int unsigned MaxErrors     = 20;
  localparam int unsigned MaxCycles     = 400000;
  localparam int unsigned RandomCycles  = 20000;

  // Register map of the datasheet, typed in here and not taken from the design
  localparam int unsigned OffId         = 'h000;
  localparam int unsigned OffStatus     = 'h008;
  localparam int unsigned OffErrStatus  = 'h00c;
  localparam int unsigned OffIrqEnable  = 'h010;
  localparam int unsigned OffCntCtrl    = 'h014;
  localparam int unsigned OffConfig0    = 'h018;
  localparam int unsigned OffConfig1    = 'h01c;
  localparam int unsigned OffCntBase    = 'h100;
  localparam int unsigned IdValue       = 32'h5454_4c01;
  localparam int unsigned ErrMask       = 32'h0000_007f;
  localparam int unsigned ErrWarpLsb    = 16;
  localparam int unsigned EnableBit     = 0;
  localparam int unsigned ClearBit      = 1;

  localparam int unsigned Unmapped[15] = '{
    'h001, 'h002, 'h003, 'h004, 'h00d, 'h020, 'h0fc, 'h101,
    'h102, 'h106, 'h1b0, 'h1fc, 'h200, 'h800, 'hffc
  };

  localparam longint unsigned CountMask = (CounterWidth == 64) ? '1 : ((64'd1 << CounterWidth) - 1);

  typedef logic [ApbAddrWidth-1:0]   addr_t;
  typedef logic [ApbDataWidth-1:0]   data_t;
  typedef logic [ApbDataWidth/8-1:0] strb_t;
  // verilog_format: on

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                        idle;
  lsu_stat_t                   stat;
  logic      [NumErrors-1:0]   err_set;
  lsu_warp_t [NumErrors-1:0]   err_warp;
  logic                        irq;

  ttc_apb_if #(
    .AddrWidth (ApbAddrWidth),
    .DataWidth (ApbDataWidth)
  ) apb (
    .clk_i (clk)
  );

  ttc_lsu_csr #(
    .Cfg (Cfg)
  ) dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .psel_i     (apb.psel),
    .penable_i  (apb.penable),
    .pwrite_i   (apb.pwrite),
    .paddr_i    (apb.paddr),
    .pwdata_i   (apb.pwdata),
    .pstrb_i    (apb.pstrb),
    .pprot_i    (apb.pprot),
    .prdata_o   (apb.prdata),
    .pslverr_o  (apb.pslverr),
    .idle_i     (idle),
    .stat_i     (stat),
    .err_set_i  (err_set),
    .err_warp_i (err_warp),
    .irq_o      (irq)
  );

  // The register block has no wait states
  assign apb.pready = rst_n;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  logic            [NumErrors-1:0] model_err_status;
  int unsigned                     model_err_warp;
  logic            [NumErrors-1:0] model_irq_enable;
  logic                            model_irq;
  logic                            model_cnt_enable;
  longint unsigned                 model_count   [NumCounters];
  longint unsigned                 model_latch   [NumCounters];
  longint unsigned                 model_pending [NumCounters];
  bit                              model_wrapped [NumCounters];

  int     errors;
  longint cycle;
  int     reads_checked;
  int     slverr_seen;
  int     race_seen;
  int     clear_with_events;
  int     high_reads_nonzero;
  int     reads_after_wrap;
  int     latch_on_carry;
  int     warp_loads;

  task automatic fail(string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $display("ERROR: too many errors");
      $finish;
    end
  endtask

  function automatic bit counter_slot(int unsigned offset, output int index, output bit high);
    index = (int'(offset) - int'(OffCntBase)) / 8;
    high  = ((offset - OffCntBase) % 8) == 4;
    return offset >= OffCntBase && offset < OffCntBase + 8 * NumCounters && (offset % 4) == 0;
  endfunction

  function automatic bit is_mapped(int unsigned offset);
    int index;
    bit high;
    return offset inside {OffId, OffStatus, OffErrStatus, OffIrqEnable, OffCntCtrl,
                          OffConfig0, OffConfig1} || counter_slot(offset, index, high);
  endfunction

  function automatic bit is_writable(int unsigned offset);
    return offset inside {OffErrStatus, OffIrqEnable, OffCntCtrl};
  endfunction

  function automatic bit expect_error(int unsigned offset, bit write, strb_t strobe);
    if (!is_mapped(offset)) return 1'b1;
    if (write && (!is_writable(offset) || strobe != 4'hf)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic data_t expect_read(int unsigned offset);
    int index;
    bit high;
    data_t value = '0;
    case (offset)
      OffId:        value = IdValue;
      OffStatus:    value = data_t'(idle);
      OffErrStatus: begin
        value = data_t'(model_err_status);
        if (model_err_status != '0) value |= data_t'(model_err_warp) << ErrWarpLsb;
      end
      OffIrqEnable: value = data_t'(model_irq_enable);
      OffCntCtrl:   value = data_t'(model_cnt_enable);
      OffConfig0:   value = {8'(Cfg.SectorBytes), 8'(Cfg.NumBanks), 8'(Cfg.NumLanes),
                             8'(Cfg.NumWarps)};
      OffConfig1:   value = {8'(Cfg.NumSlots), 8'(Cfg.NumEntries), 16'(Cfg.BankWords)};
      default: begin
        if (counter_slot(offset, index, high)) begin
          value = high ? data_t'(model_latch[index]) : data_t'(model_count[index]);
        end
      end
    endcase
    return value;
  endfunction

  // Increments of one cycle's statistics and errors, by counter index
  function automatic void event_increments(lsu_stat_t s, logic [NumErrors-1:0] e,
                                           ref longint unsigned increment[NumCounters]);
    foreach (increment[i]) increment[i] = 0;
    increment[CntSharedLoads]  = s.shared_load;
    increment[CntSharedStores] = s.shared_store;
    increment[CntGlobalLoads]  = s.global_load;
    increment[CntGlobalStores] = s.global_store;
    increment[CntFences]       = s.fence;
    increment[CntSharedPasses] = s.shared_pass;
    increment[CntConflictPass] = s.conflict_pass;
    increment[CntRmwPasses]    = s.rmw_pass;
    increment[CntSectorReads]  = s.sector_read;
    increment[CntSectorWrites] = s.sector_write;
    increment[CntGlobalLanes]  = s.lanes_served;
    increment[CntHazardStalls] = s.stall_hazard;
    increment[CntFullStalls]   = s.stall_full;
    increment[CntSlotStalls]   = s.stall_slot;
    increment[CntWbStalls]     = s.stall_wb;
    for (int k = 0; k < NumErrors; k++) increment[CntErrorBase+k] = e[k];
  endfunction

  task automatic model_reset();
    model_err_status = '0;
    model_err_warp   = 0;
    model_irq_enable = '0;
    model_irq        = 1'b0;
    model_cnt_enable = 1'b1;
    foreach (model_count[i]) begin
      model_count[i]   = 0;
      model_latch[i]   = 0;
      model_pending[i] = 0;
      model_wrapped[i] = 1'b0;
    end
  endtask

  // The model steps at every rising edge on the inputs of the ending cycle.
  // A counter read returns the events of cycles at least two cycles old, and
  // a clear drops the events of its own access cycle and of the cycle before,
  // which are still on their way to the counters.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      automatic bit                     access = apb.psel && apb.penable;
      automatic int unsigned            offset = int'(apb.paddr);
      automatic bit                     error = expect_error(offset, apb.pwrite, apb.pstrb);
      automatic bit                     write_ok = access && apb.pwrite && !error;
      automatic bit                     read_ok = access && !apb.pwrite && !error;
      automatic logic [NumErrors-1:0]   clear_bits = '0;
      automatic logic [NumErrors-1:0]   survivors;
      automatic bit                     cnt_clear;
      automatic longint unsigned        increment[NumCounters];
      automatic int                     index;
      automatic bit                     high;

      // High half latch
      if (read_ok && counter_slot(offset, index, high) && !high) begin
        model_latch[index] = (CounterWidth > 32) ? (model_count[index] >> 32) : 0;
        if (model_wrapped[index]) latch_on_carry++;
      end

      // Errors and interrupt
      if (write_ok && offset == OffErrStatus) clear_bits = apb.pwdata[NumErrors-1:0];
      if (clear_bits & err_set) race_seen++;
      survivors = model_err_status & ~clear_bits;
      if (survivors == '0 && err_set != '0) begin
        for (int k = NumErrors - 1; k >= 0; k--) begin
          if (err_set[k]) model_err_warp = int'(err_warp[k]);
        end
        warp_loads++;
      end
      model_err_status = survivors | err_set;
      if (write_ok && offset == OffIrqEnable) model_irq_enable = apb.pwdata[NumErrors-1:0];
      model_irq = |(model_err_status & model_irq_enable);

      // Counters
      cnt_clear = write_ok && offset == OffCntCtrl && apb.pwdata[ClearBit];
      event_increments(stat, err_set, increment);
      if (cnt_clear) begin
        foreach (model_count[i]) begin
          if (model_pending[i] != 0 || increment[i] != 0) clear_with_events++;
          model_count[i]   = 0;
          model_latch[i]   = 0;
          model_pending[i] = 0;
          model_wrapped[i] = 1'b0;
        end
      end else begin
        foreach (model_count[i]) begin
          model_wrapped[i] = ((model_count[i] & 64'hffff_ffff) + model_pending[i]) >> 32 != 0;
          model_count[i]   = (model_count[i] + model_pending[i]) & CountMask;
          model_pending[i] = model_cnt_enable ? increment[i] : 0;
        end
      end
      if (write_ok && offset == OffCntCtrl) model_cnt_enable = apb.pwdata[EnableBit];
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Every cycle: interrupt and, in an access phase, the response
  always @(negedge clk) begin
    cycle++;
    if (cycle > MaxCycles) begin
      fail("watchdog: the test did not end");
      $finish;
    end
    if (rst_n) begin
      if (irq !== model_irq) fail($sformatf("irq %b, expected %b", irq, model_irq));
      if (apb.psel && apb.penable) begin
        automatic int unsigned offset = int'(apb.paddr);
        automatic bit          error = expect_error(offset, apb.pwrite, apb.pstrb);
        if (apb.pslverr !== error) begin
          fail($sformatf("pslverr %b for a %s of %03h (strobes %b), expected %b", apb.pslverr,
                         apb.pwrite ? "write" : "read", offset, apb.pstrb, error));
        end
        if (error) slverr_seen++;
        if (!apb.pwrite && !error) begin
          automatic data_t expected = expect_read(offset);
          automatic int    index;
          automatic bit    high;
          reads_checked++;
          if (apb.prdata !== expected) begin
            fail($sformatf("read of %03h: %08h, expected %08h", offset, apb.prdata, expected));
          end
          if (counter_slot(offset, index, high) && high && expected != 0) high_reads_nonzero++;
        end
      end
    end else if (irq !== 1'b0) begin
      fail("irq high in reset");
    end
  end

  // ==========================================================================
  // Block-side stimulus
  // ==========================================================================

  // Modes of the stimulus
  bit                   drive_events;
  bit                   race_next;
  logic [NumErrors-1:0] race_bits;
  bit                   burst_next;
  logic [NumErrors-1:0] burst_bits;
  int unsigned          event_percent;

  function automatic lsu_stat_t random_stat();
    lsu_stat_t s = '0;
    s.shared_load   = ($urandom_range(99) < event_percent);
    s.shared_store  = ($urandom_range(99) < event_percent);
    s.global_load   = ($urandom_range(99) < event_percent);
    s.global_store  = ($urandom_range(99) < event_percent);
    s.fence         = ($urandom_range(99) < event_percent);
    s.shared_pass   = ($urandom_range(99) < event_percent);
    s.conflict_pass = ($urandom_range(99) < event_percent);
    s.rmw_pass      = ($urandom_range(99) < event_percent);
    s.sector_read   = ($urandom_range(99) < event_percent);
    s.sector_write  = ($urandom_range(99) < event_percent);
    s.lanes_served  = lane_count_t'(($urandom_range(99) < event_percent)
                                    ? $urandom_range(Cfg.NumLanes) : 0);
    s.stall_hazard  = ($urandom_range(99) < event_percent);
    s.stall_full    = ($urandom_range(99) < event_percent);
    s.stall_slot    = ($urandom_range(99) < event_percent);
    s.stall_wb      = ($urandom_range(99) < event_percent);
    return s;
  endfunction

  // Inputs change 2 time units after the rising edge, after the APB driver,
  // so that a race can be aimed at the access phase that the driver set up
  always @(posedge clk) begin
    #2;
    idle     = 1'($urandom());
    stat     = '0;
    err_set  = '0;
    err_warp = '0;
    for (int k = 0; k < NumErrors; k++) err_warp[k] = lsu_warp_t'($urandom());
    if (rst_n && drive_events) begin
      stat = random_stat();
      for (int k = 0; k < NumErrors; k++) err_set[k] = ($urandom_range(99) < event_percent / 4);
    end
    if (burst_next) begin
      err_set    = err_set | burst_bits;
      burst_next = 1'b0;
    end
    if (race_next && apb.psel && apb.penable && apb.pwrite
        && int'(apb.paddr) == OffErrStatus) begin
      err_set   = err_set | race_bits;
      race_next = 1'b0;
    end
  end

  // ==========================================================================
  // Bus helpers
  // ==========================================================================

  task automatic write(int unsigned offset, data_t data, strb_t strobe = '1);
    data_t rdata;
    logic  error;
    apb.access(1'b1, addr_t'(offset), data, strobe, rdata, error);
  endtask

  task automatic read(int unsigned offset, output data_t data);
    logic error;
    apb.access(1'b0, addr_t'(offset), '0, '0, data, error);
  endtask

  task automatic read_all();
    data_t data;
    foreach (model_count[i]) begin
      read(OffCntBase + 8 * i, data);
      read(OffCntBase + 8 * i + 4, data);
    end
    foreach (model_count[i]) begin
      read(OffCntBase + 8 * i + 4, data);
    end
    read(OffId, data);
    read(OffStatus, data);
    read(OffErrStatus, data);
    read(OffIrqEnable, data);
    read(OffCntCtrl, data);
    read(OffConfig0, data);
    read(OffConfig1, data);
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Places the low half of a counter near its wrap. The model takes the same
  // value, so the carry into the high half and the latch can be reached
  // without 2^32 events.
  logic [NumCounters-1:0][ApbDataWidth-1:0] preset_state;

  task automatic preset_low(int index, longint unsigned low);
    @(negedge clk);
    preset_state        = dut.u_counters.low_q;
    preset_state[index] = ApbDataWidth'(low);
    force dut.u_counters.low_q = preset_state;
    release dut.u_counters.low_q;
    model_count[index] = (model_count[index] & ~64'hffff_ffff) | (low & 64'hffff_ffff);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    data_t data;
    logic  error;
    int    seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_lsu_csr: seed %0d, %0d warps, %0d lanes, %0d counters of %0d bits", seed,
             Cfg.NumWarps, Cfg.NumLanes, NumCounters, CounterWidth);

    errors        = 0;
    cycle         = 0;
    drive_events  = 1'b0;
    race_next     = 1'b0;
    race_bits     = '0;
    burst_next    = 1'b0;
    burst_bits    = '0;
    event_percent = 30;
    apb.idle();
    apb.wait_states = 0;
    rst_n = 1'b0;
    wait_cycles(4);
    #3;
    rst_n = 1'b1;

    // Reset values
    read_all();

    // Writes and read back
    repeat (20) begin
      write(OffIrqEnable, $urandom());
      read(OffIrqEnable, data);
      write(OffCntCtrl, $urandom() & ~(1 << ClearBit));
      read(OffCntCtrl, data);
      if (data[ClearBit] !== 1'b0) fail("CNT_CTRL.CLEAR reads one");
    end
    write(OffCntCtrl, 32'h1);

    // Refused accesses
    foreach (Unmapped[k]) begin
      read(Unmapped[k], data);
      write(Unmapped[k], $urandom());
    end
    read(OffCntBase + 8 * NumCounters, data);
    read(OffCntBase + 8 * NumCounters + 4, data);
    foreach (model_count[i]) begin
      write(OffCntBase + 8 * i, $urandom());
      write(OffCntBase + 8 * i + 4, $urandom());
    end
    write(OffId, $urandom());
    write(OffStatus, $urandom());
    write(OffConfig0, $urandom());
    write(OffConfig1, $urandom());
    for (int strobe = 0; strobe < 15; strobe++) begin
      write(OffIrqEnable, $urandom(), strb_t'(strobe));
      write(OffCntCtrl, 32'h2, strb_t'(strobe));
      write(OffErrStatus, ErrMask, strb_t'(strobe));
    end
    read_all();

    // Counters and errors under random events and random accesses
    drive_events = 1'b1;
    for (int n = 0; n < RandomCycles / 8; n++) begin
      automatic int unsigned pick = $urandom_range(99);
      automatic int unsigned offset;
      automatic strb_t       strobe = ($urandom_range(9) == 0) ? strb_t'($urandom()) : '1;
      if ($urandom_range(3) == 0) event_percent = $urandom_range(100);
      if (pick < 40) begin
        offset = OffCntBase + 4 * $urandom_range(2 * NumCounters + 1);
      end else if (pick < 90) begin
        offset = 4 * $urandom_range(8);
      end else begin
        offset = $urandom_range(12'hfff);
      end
      if ($urandom_range(4) == 0) begin
        // Clears are kept rare so that the counters grow
        automatic data_t value = $urandom();
        if (offset == OffCntCtrl && $urandom_range(7) != 0) value[ClearBit] = 1'b0;
        if (offset == OffCntCtrl && $urandom_range(3) != 0) value[EnableBit] = 1'b1;
        write(offset, value, strobe);
      end else begin
        read(offset, data);
      end
      wait_cycles($urandom_range(3));
    end
    read_all();

    // Clear while events arrive, then count from zero
    repeat (10) begin
      wait_cycles($urandom_range(5));
      write(OffCntCtrl, 32'h3);
      read_all();
    end

    // Counting stops while disabled
    write(OffCntCtrl, 32'h0);
    wait_cycles(50);
    read_all();
    write(OffCntCtrl, 32'h1);

    // W1C against a new error of the same kind in the same cycle
    for (int k = 0; k < NumErrors; k++) begin
      drive_events = 1'b0;
      wait_cycles(2);
      write(OffErrStatus, ErrMask);
      race_bits = NumErrors'(1) << k;
      race_next = 1'b1;
      write(OffErrStatus, ErrMask);
      if (race_next) fail("the race with a new error was not driven");
      read(OffErrStatus, data);
      if (data[k] !== 1'b1) fail($sformatf("error bit %0d cleared in the cycle it was set", k));
      write(OffErrStatus, ErrMask);
      read(OffErrStatus, data);
      if (data !== '0) fail($sformatf("ERR_STATUS %08h after a clear of every bit", data));
    end

    // Warp of the first error, held while any bit stays set
    repeat (20) begin
      write(OffErrStatus, ErrMask);
      burst_bits = NumErrors'($urandom_range(1, 2 ** NumErrors - 1));
      burst_next = 1'b1;
      wait_cycles(2);
      burst_bits = NumErrors'($urandom_range(1, 2 ** NumErrors - 1));
      burst_next = 1'b1;
      wait_cycles(2);
      read(OffErrStatus, data);
      write(OffErrStatus, data & ~(32'h1 << $urandom_range(NumErrors - 1)));
      read(OffErrStatus, data);
    end
    drive_events = 1'b1;

    // High halves: carries, the latch and its hold until the next low read
    if (CounterWidth > 32) begin
      for (int round = 0; round < 4; round++) begin
        for (int i = 0; i < NumCounters; i++) begin
          preset_low(i, 64'hffff_ffff - $urandom_range(40));
        end
        for (int step = 0; step < 40; step++) begin
          automatic int index = $urandom_range(NumCounters - 1);
          read(OffCntBase + 8 * index, data);
          if (model_latch[index] != 0 && data < 64) reads_after_wrap++;
          wait_cycles($urandom_range(2));
          read(OffCntBase + 8 * index + 4, data);
        end
        read_all();
      end

      // A low read in the cycle after the low half wraps, while its carry is
      // still on the way to the high half
      event_percent = 100;
      for (int distance = 0; distance < 6; distance++) begin
        preset_low(CntFences, 64'hffff_ffff - distance);
        repeat (4) begin
          read(OffCntBase + 8 * CntFences, data);
          read(OffCntBase + 8 * CntFences + 4, data);
        end
      end
    end else begin
      // Narrow counters wrap by events alone
      event_percent = 100;
      wait_cycles(1 << CounterWidth);
      read_all();
    end

    drive_events = 1'b0;
    wait_cycles(4);
    read_all();

    // Scenario counts, so that no part above passed without running
    if (reads_checked < 1000) fail($sformatf("only %0d reads checked", reads_checked));
    if (slverr_seen < 100) fail($sformatf("only %0d refused accesses", slverr_seen));
    if (race_seen < NumErrors) fail($sformatf("%0d W1C races", race_seen));
    if (clear_with_events == 0) fail("no clear met a pending event");
    if (warp_loads < 20) fail($sformatf("only %0d error warp loads", warp_loads));
    if (CounterWidth > 32 && high_reads_nonzero < 10) begin
      fail($sformatf("only %0d nonzero high-half reads", high_reads_nonzero));
    end
    if (CounterWidth > 32 && latch_on_carry == 0) fail("no low-half read met a pending carry");
    if (CounterWidth > 32 && reads_after_wrap == 0) fail("no low-half read soon after a wrap");
    if (apb.wait_states != 0) fail($sformatf("%0d accesses had wait states", apb.wait_states));

    $display("tb_lsu_csr: %0d reads checked, %0d refused accesses, %0d races, %0d cycles",
             reads_checked, slverr_seen, race_seen, cycle);
    if (errors == 0) begin
      $display("tb_lsu_csr: PASS");
    end else begin
      $display("ERROR: tb_lsu_csr: %0d errors", errors);
    end
    $finish;
  end

endmodule
