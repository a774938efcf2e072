// ============================================================================
// tb_rt_gate_reset.sv
// Reset of the traversal unit from an unknown state
// ============================================================================

module tb_rt_gate_reset;

  import ttc_rt_pkg::*;

  // verilog_format: off
  localparam int unsigned UnknownCycles = 4;
  localparam int unsigned ResetCycles   = 8;
  localparam int unsigned SyncEdges     = 2;
  localparam int unsigned IdleCycles    = 64;
  localparam int unsigned TailCycles    = 32;
  localparam int unsigned TakeWait      = 64;
  localparam int unsigned RespWait      = 256;
  localparam int unsigned Watchdog      = 4000;
  localparam int unsigned MaxErrors     = 20;
  localparam int unsigned NumControls   = 7;

  // Register map
  localparam logic [ApbAddrWidth-1:0] AddrId        = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrConfig    = 12'h004;
  localparam logic [ApbAddrWidth-1:0] AddrStatus    = 12'h008;
  localparam logic [ApbAddrWidth-1:0] AddrErrStatus = 12'h00c;
  localparam logic [ApbAddrWidth-1:0] AddrIrqEnable = 12'h010;
  localparam logic [ApbAddrWidth-1:0] AddrCntCtrl   = 12'h014;
  localparam logic [ApbAddrWidth-1:0] AddrStepLimit = 12'h018;
  localparam logic [ApbAddrWidth-1:0] AddrCounters  = 12'h100;

  // Reset values and the invalid ray
  localparam logic [ApbDataWidth-1:0] UnitId       = 32'h5454_5201;
  localparam logic [ApbDataWidth-1:0] UnitConfig   = {8'(RtCfg.TagWidth), 8'(RtCfg.MaxLeafTriangles),
                                                      8'(RtCfg.StackRecords), 8'(RtCfg.NumSlots)};
  localparam logic [ApbDataWidth-1:0] StatusIdle   = 32'h0000_0001;
  localparam logic [ApbDataWidth-1:0] CntCtrlReset = 32'h0000_0001;
  localparam logic [ApbDataWidth-1:0] StepReset    = 32'h0000_ffff;
  localparam rt_word_t                QuietNan     = 32'h7fc0_0000;
  localparam rt_word_t                One          = 32'h3f80_0000;
  localparam rt_tag_t                 RayTag       = rt_tag_t'(16'h5a3c);
  // verilog_format: on

  // ==========================================================================
  // Clock and unit
  // ==========================================================================

  logic clk;
  bit   clock_on;

  initial clk = 1'b0;
  always #5 clk = ~clk & clock_on;

  logic          rst_n;
  logic          req_valid;
  logic          req_ready;
  rt_req_t       req_bus;
  logic          resp_valid;
  logic          resp_ready;
  rt_resp_t      resp_bus;
  logic          arvalid;
  logic          arready;
  slot_t         arid;
  rt_addr_t      araddr;
  logic [7:0]    arlen;
  logic [2:0]    arsize;
  logic [1:0]    arburst;
  logic          rvalid;
  logic          rready;
  slot_t         rid;
  rt_beat_data_t rdata;
  logic [1:0]    rresp;
  logic          rlast;
  logic          irq;

  ttc_apb_if #(
    .AddrWidth (ApbAddrWidth),
    .DataWidth (ApbDataWidth)
  ) apb (
    .clk_i (clk)
  );

  ttc_rt_top dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .req_valid_i     (req_valid),
    .req_ready_o     (req_ready),
    .req_i           (req_bus),
    .resp_valid_o    (resp_valid),
    .resp_ready_i    (resp_ready),
    .resp_o          (resp_bus),
    .m_axi_arvalid_o (arvalid),
    .m_axi_arready_i (arready),
    .m_axi_arid_o    (arid),
    .m_axi_araddr_o  (araddr),
    .m_axi_arlen_o   (arlen),
    .m_axi_arsize_o  (arsize),
    .m_axi_arburst_o (arburst),
    .m_axi_rvalid_i  (rvalid),
    .m_axi_rready_o  (rready),
    .m_axi_rid_i     (rid),
    .m_axi_rdata_i   (rdata),
    .m_axi_rresp_i   (rresp),
    .m_axi_rlast_i   (rlast),
    .psel_i          (apb.psel),
    .penable_i       (apb.penable),
    .pwrite_i        (apb.pwrite),
    .paddr_i         (apb.paddr),
    .pwdata_i        (apb.pwdata),
    .pstrb_i         (apb.pstrb),
    .pprot_i         (apb.pprot),
    .prdata_o        (apb.prdata),
    .pready_o        (apb.pready),
    .pslverr_o       (apb.pslverr),
    .irq_o           (irq)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned errors;
  int unsigned checks;

  task automatic fail(input string message);
    errors++;
    if (errors <= MaxErrors) $error("%s at %0t", message, $time);
  endtask

  task automatic check_known(input string name, input logic value, input bit want_low,
                             input string phase);
    checks++;
    if ($isunknown(value)) begin
      fail($sformatf("%s: %s is unknown", phase, name));
    end else if (want_low && value !== 1'b0) begin
      fail($sformatf("%s: %s is high in reset", phase, name));
    end
  endtask

  // The APB error output decodes the bus, so it is checked only while the
  // bus inputs are known.
  task automatic check_controls(input bit in_reset, input string phase);
    check_known("req_ready_o", req_ready, in_reset, phase);
    check_known("resp_valid_o", resp_valid, in_reset, phase);
    check_known("m_axi_arvalid_o", arvalid, in_reset, phase);
    check_known("m_axi_rready_o", rready, in_reset, phase);
    check_known("pready_o", apb.pready, in_reset, phase);
    if (!$isunknown({apb.psel, apb.penable, apb.pwrite, apb.paddr, apb.pstrb})) begin
      check_known("pslverr_o", apb.pslverr, 1'b0, phase);
    end
    check_known("irq_o", irq, in_reset, phase);
  endtask

  function automatic int unsigned count_unknown();
    logic [NumControls-1:0] controls;
    int unsigned            count;
    controls = {req_ready, resp_valid, arvalid, rready, apb.pready, apb.pslverr, irq};
    count    = 0;
    foreach (controls[i]) count += $isunknown(controls[i]);
    return count;
  endfunction

  // Out of reset every control output is checked at every falling edge
  bit     out_of_reset;
  longint cycle;

  always @(negedge clk) begin
    if (out_of_reset) begin
      check_controls(1'b0, "out of reset");
    end
  end

  // Only differences of cycle numbers are used
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle == longint'(Watchdog)) begin
      $error("FAIL rt gate reset: watchdog, %0d cycles", Watchdog);
      $finish;
    end
  end

  // The only ray of the test is invalid and is answered without a fetch, so
  // any AR request is an error
  always @(negedge clk) begin
    if (out_of_reset && arvalid === 1'b1) begin
      fail("AR request without a fetching ray");
    end
  end

  // ==========================================================================
  // Inputs
  // ==========================================================================

  task automatic drive_unknown();
    req_valid   = 'x;
    req_bus     = 'x;
    resp_ready  = 'x;
    arready     = 'x;
    rvalid      = 'x;
    rid         = 'x;
    rdata       = 'x;
    rresp       = 'x;
    rlast       = 'x;
    apb.psel    = 'x;
    apb.penable = 'x;
    apb.pwrite  = 'x;
    apb.paddr   = 'x;
    apb.pwdata  = 'x;
    apb.pstrb   = 'x;
    apb.pprot   = 'x;
  endtask

  // Payloads carry drawn values while their valid is low
  task automatic drive_idle();
    req_valid = 1'b0;
    for (int i = 0; i < $bits(rt_req_t); i += 32) begin
      req_bus = rt_req_t'({req_bus, 32'($urandom())});
    end
    resp_ready = 1'b1;
    arready    = 1'b1;
    rvalid     = 1'b0;
    rid        = slot_t'($urandom());
    for (int i = 0; i < $bits(rt_beat_data_t); i += 32) begin
      rdata = rt_beat_data_t'({rdata, 32'($urandom())});
    end
    rresp = 2'($urandom());
    rlast = 1'b1;
    apb.idle();
  endtask

  // ==========================================================================
  // Transactions
  // ==========================================================================

  task automatic expect_register(input logic [ApbAddrWidth-1:0] address, input string name,
                                 input logic [ApbDataWidth-1:0] expected);
    logic [ApbDataWidth-1:0] value;
    logic                    error;
    apb.access(1'b0, address, '0, '0, value, error);
    if (value !== expected || error !== 1'b0) begin
      fail($sformatf("register %s read %h error %b, expected %h error 0", name, value, error,
                     expected));
    end
  endtask

  task automatic write_register(input logic [ApbAddrWidth-1:0] address, input string name,
                                input logic [ApbDataWidth-1:0] data);
    logic [ApbDataWidth-1:0] value;
    logic                    error;
    apb.access(1'b1, address, data, '1, value, error);
    if (error !== 1'b0) fail($sformatf("write of %h to %s refused", data, name));
  endtask

  // One request, taken when req_ready_o is high at the falling edge
  task automatic send(input rt_req_t request);
    int unsigned waited = 0;
    @(posedge clk);
    #1;
    req_bus   = request;
    req_valid = 1'b1;
    do begin
      @(negedge clk);
      waited++;
    end while (req_ready !== 1'b1 && waited < TakeWait);
    if (req_ready !== 1'b1) fail($sformatf("request not taken within %0d cycles", TakeWait));
    @(posedge clk);
    #1 req_valid = 1'b0;
  endtask

  // A NaN origin makes the ray invalid: no fetch, the invalid ray error, and
  // the triangle address 0
  task automatic expect_response(input rt_tag_t tag, input rt_err_e error);
    int unsigned waited = 0;
    while (waited < RespWait) begin
      @(negedge clk);
      if (resp_valid === 1'b1) break;
      waited++;
    end
    if (waited == RespWait) begin
      fail($sformatf("no response within %0d cycles", RespWait));
      return;
    end
    if (resp_bus.tag !== tag || resp_bus.occluded !== 1'b0 || resp_bus.error !== error ||
        resp_bus.triangle !== '0) begin
      fail($sformatf("response tag %h occluded %b error %0d triangle %h, expected %h 0 %0d 0",
                     resp_bus.tag, resp_bus.occluded, resp_bus.error, resp_bus.triangle, tag,
                     error));
    end
    @(posedge clk);
    #1;
  endtask

  function automatic rt_req_t invalid_ray();
    rt_req_t request;
    request          = req_bus;
    request.tag      = RayTag;
    request.origin_x = QuietNan;
    request.origin_y = '0;
    request.origin_z = '0;
    request.dir_x    = One;
    request.dir_y    = '0;
    request.dir_z    = '0;
    request.tmin     = '0;
    request.tmax     = One;
    return request;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int unsigned             unknown_at_start;
  logic [ApbDataWidth-1:0] err_expected;

  initial begin
    errors       = 0;
    checks       = 0;
    out_of_reset = 1'b0;
    rst_n        = 1'b1;
    drive_unknown();

    // At least one control output must be unknown before the reset, or the
    // start state was not unknown. The clock starts once the reset is low.
    #2 unknown_at_start = count_unknown();
    if (unknown_at_start == 0) begin
      fail("no control output is unknown before reset, so the start state was known");
    end

    // Reset with the inputs unknown, then with the ports idle
    #1 rst_n = 1'b0;
    #1 clock_on = 1'b1;
    repeat (UnknownCycles) begin
      @(negedge clk);
      check_controls(1'b1, "reset, inputs unknown");
    end
    drive_idle();
    repeat (ResetCycles) begin
      @(negedge clk);
      check_controls(1'b1, "reset");
    end

    // The unit leaves reset at the second rising edge after the release
    @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (SyncEdges) begin
      @(negedge clk);
      check_controls(1'b1, "synchronizer");
    end
    @(posedge clk);
    out_of_reset = 1'b1;
    @(negedge clk);
    if (apb.pready !== 1'b1) fail("pready_o is not high in the first cycle after reset");

    repeat (IdleCycles) begin
      @(negedge clk);
      if (resp_valid !== 1'b0 || irq !== 1'b0) begin
        fail($sformatf("idle unit shows resp_valid_o %b irq_o %b", resp_valid, irq));
      end
    end

    // Reset values of the register map
    expect_register(AddrId, "ID", UnitId);
    expect_register(AddrConfig, "CONFIG", UnitConfig);
    expect_register(AddrStatus, "STATUS", StatusIdle);
    expect_register(AddrErrStatus, "ERR_STATUS", '0);
    expect_register(AddrIrqEnable, "IRQ_ENABLE", '0);
    expect_register(AddrCntCtrl, "CNT_CTRL", CntCtrlReset);
    expect_register(AddrStepLimit, "STEP_LIMIT", StepReset);
    for (int i = 0; i < NumCounters; i++) begin
      expect_register(AddrCounters + ApbAddrWidth'(8 * i), $sformatf("CNT_LO(%0d)", i), '0);
      expect_register(AddrCounters + ApbAddrWidth'(8 * i + 4), $sformatf("CNT_HI(%0d)", i), '0);
    end

    // One invalid ray with its error interrupt enabled
    write_register(AddrIrqEnable, "IRQ_ENABLE", 32'(1 << ErrBitInvalid));
    send(invalid_ray());
    expect_response(RayTag, ErrInvalid);
    repeat (4) @(negedge clk);
    if (irq !== 1'b1) fail("irq_o is not high after the invalid ray");
    err_expected = {16'(RayTag), 16'(1 << ErrBitInvalid)};
    expect_register(AddrErrStatus, "ERR_STATUS", err_expected);
    expect_register(AddrCounters + ApbAddrWidth'(8 * CntRays), "CNT_LO(RAYS)", 32'd1);
    expect_register(AddrCounters + ApbAddrWidth'(8 * CntErrInvalid), "CNT_LO(ERR_INVALID)",
                    32'd1);
    write_register(AddrErrStatus, "ERR_STATUS", 32'(1 << ErrBitInvalid));
    expect_register(AddrErrStatus, "ERR_STATUS", '0);
    @(negedge clk);
    if (irq !== 1'b0) fail("irq_o is still high after ERR_STATUS was cleared");
    expect_register(AddrStatus, "STATUS", StatusIdle);

    repeat (TailCycles) @(negedge clk);
    if (resp_valid !== 1'b0) fail("response valid after the last expected response");

    if (errors == 0) begin
      $display("PASS rt gate reset: %0d control outputs unknown at start, %0d checks all known",
               unknown_at_start, checks);
    end else begin
      $error("FAIL rt gate reset: %0d errors, %0d control checks", errors, checks);
    end
    $finish;
  end

endmodule
