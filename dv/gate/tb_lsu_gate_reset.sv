// ============================================================================
// tb_lsu_gate_reset.sv
// Reset of the load-store unit from an unknown state
// ============================================================================

module tb_lsu_gate_reset;

  import ttc_lsu_pkg::*;
  import ttc_lsu_model_pkg::*;

  // verilog_format: off
  localparam int unsigned UnknownCycles = 4;
  localparam int unsigned ResetCycles   = 8;
  localparam int unsigned SyncEdges     = 2;
  localparam int unsigned IdleCycles    = 64;
  localparam int unsigned TailCycles    = 32;
  localparam int unsigned TakeWait      = 64;
  localparam int unsigned WbWait        = 256;
  localparam int unsigned Watchdog      = 4000;
  localparam int unsigned MaxErrors     = 20;
  localparam int unsigned NumControls   = 10;
  // verilog_format: on

  // ==========================================================================
  // Clock and unit
  // ==========================================================================

  logic clk;
  bit   clock_on;

  initial clk = 1'b0;
  always #5 clk = ~clk & clock_on;

  logic         rst_n;
  logic         req_valid;
  logic         req_ready;
  lsu_req_t     req_bus;
  logic         wb_valid;
  logic         wb_ready;
  lsu_wb_t      wb_bus;
  logic         arvalid;
  logic         arready;
  axi_id_t      arid;
  lsu_addr_t    araddr;
  logic [7:0]   arlen;
  logic [2:0]   arsize;
  logic [1:0]   arburst;
  logic         rvalid;
  logic         rready;
  axi_id_t      rid;
  sector_data_t rdata;
  logic [1:0]   rresp;
  logic         rlast;
  logic         awvalid;
  logic         awready;
  axi_id_t      awid;
  lsu_addr_t    awaddr;
  logic [7:0]   awlen;
  logic [2:0]   awsize;
  logic [1:0]   awburst;
  logic         wvalid;
  logic         wready;
  sector_data_t wdata;
  sector_strb_t wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  axi_id_t      bid;
  logic [1:0]   bresp;
  logic         irq;

  ttc_apb_if #(
    .AddrWidth (ApbAddrWidth),
    .DataWidth (ApbDataWidth)
  ) apb (
    .clk_i (clk)
  );

  ttc_lsu_top dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .req_valid_i     (req_valid),
    .req_ready_o     (req_ready),
    .req_i           (req_bus),
    .wb_valid_o      (wb_valid),
    .wb_ready_i      (wb_ready),
    .wb_o            (wb_bus),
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
    .m_axi_awvalid_o (awvalid),
    .m_axi_awready_i (awready),
    .m_axi_awid_o    (awid),
    .m_axi_awaddr_o  (awaddr),
    .m_axi_awlen_o   (awlen),
    .m_axi_awsize_o  (awsize),
    .m_axi_awburst_o (awburst),
    .m_axi_wvalid_o  (wvalid),
    .m_axi_wready_i  (wready),
    .m_axi_wdata_o   (wdata),
    .m_axi_wstrb_o   (wstrb),
    .m_axi_wlast_o   (wlast),
    .m_axi_bvalid_i  (bvalid),
    .m_axi_bready_o  (bready),
    .m_axi_bid_i     (bid),
    .m_axi_bresp_i   (bresp),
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
    check_known("wb_valid_o", wb_valid, in_reset, phase);
    check_known("m_axi_arvalid_o", arvalid, in_reset, phase);
    check_known("m_axi_rready_o", rready, in_reset, phase);
    check_known("m_axi_awvalid_o", awvalid, in_reset, phase);
    check_known("m_axi_wvalid_o", wvalid, in_reset, phase);
    check_known("m_axi_bready_o", bready, in_reset, phase);
    check_known("pready_o", apb.pready, in_reset, phase);
    if (!$isunknown({apb.psel, apb.penable, apb.pwrite, apb.paddr, apb.pstrb})) begin
      check_known("pslverr_o", apb.pslverr, 1'b0, phase);
    end
    check_known("irq_o", irq, in_reset, phase);
  endtask

  function automatic int unsigned count_unknown();
    logic [NumControls-1:0] controls;
    int unsigned            count;
    controls = {req_ready, wb_valid, arvalid, rready, awvalid, wvalid, bready, apb.pready,
                apb.pslverr, irq};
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
      $error("FAIL lsu gate reset: watchdog, %0d cycles", Watchdog);
      $finish;
    end
  end

  // The test issues no global access, so any AXI request is an error
  always @(negedge clk) begin
    if (out_of_reset && (arvalid === 1'b1 || awvalid === 1'b1 || wvalid === 1'b1)) begin
      fail($sformatf("AXI request arvalid %b awvalid %b wvalid %b without a global access",
                     arvalid, awvalid, wvalid));
    end
  end

  // ==========================================================================
  // Inputs
  // ==========================================================================

  task automatic drive_unknown();
    req_valid   = 'x;
    req_bus     = 'x;
    wb_ready    = 'x;
    arready     = 'x;
    rvalid      = 'x;
    rid         = 'x;
    rdata       = 'x;
    rresp       = 'x;
    rlast       = 'x;
    awready     = 'x;
    wready      = 'x;
    bvalid      = 'x;
    bid         = 'x;
    bresp       = 'x;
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
    for (int i = 0; i < $bits(lsu_req_t); i += 32) begin
      req_bus = lsu_req_t'({req_bus, 32'($urandom())});
    end
    wb_ready = 1'b1;
    arready  = 1'b1;
    rvalid   = 1'b0;
    rid      = axi_id_t'($urandom());
    for (int i = 0; i < $bits(sector_data_t); i += 32) begin
      rdata = sector_data_t'({rdata, 32'($urandom())});
    end
    rresp   = 2'($urandom());
    rlast   = 1'b1;
    awready = 1'b1;
    wready  = 1'b1;
    bvalid  = 1'b0;
    bid     = axi_id_t'($urandom());
    bresp   = 2'($urandom());
    apb.idle();
  endtask

  // ==========================================================================
  // Transactions
  // ==========================================================================

  lsu_model    model;
  int unsigned next_id;

  task automatic read_register(input logic [ApbAddrWidth-1:0] address, input string name);
    logic [ApbDataWidth-1:0] value;
    logic [ApbDataWidth-1:0] expected;
    logic                    error;
    bit                      expected_error;
    expected_error = model.apb_read(address, 1'b1, expected);
    apb.access(1'b0, address, '0, '0, value, error);
    if (value !== expected || error !== expected_error) begin
      fail($sformatf("register %s read %h error %b, expected %h error %b", name, value, error,
                     expected, expected_error));
    end
  endtask

  // One request, taken when req_ready_o is high at the falling edge
  task automatic send(input lsu_req_t request, output lsu_instr taken);
    int unsigned waited = 0;
    @(posedge clk);
    #1;
    req_bus   = request;
    req_valid = 1'b1;
    do begin
      @(negedge clk);
      waited++;
    end while (req_ready !== 1'b1 && waited < TakeWait);
    if (req_ready !== 1'b1) begin
      fail($sformatf("request not taken within %0d cycles", TakeWait));
      taken = null;
    end else begin
      taken = model.accept(request, next_id);
      next_id++;
    end
    @(posedge clk);
    #1 req_valid = 1'b0;
  endtask

  // Writeback of one instruction, compared with the model
  task automatic expect_writeback(input lsu_instr it);
    int unsigned waited = 0;
    if (it == null) return;
    if (!it.has_wb) begin
      fail("the model gives no writeback for the instruction");
      return;
    end
    while (waited < WbWait) begin
      @(negedge clk);
      if (wb_valid === 1'b1) break;
      waited++;
    end
    if (waited == WbWait) begin
      fail($sformatf("no writeback within %0d cycles", WbWait));
      return;
    end
    if (wb_bus.warp !== it.wb.warp || wb_bus.kind !== it.wb.kind || wb_bus.dst !== it.wb.dst ||
        wb_bus.mask !== it.wb.mask || wb_bus.error !== it.wb.error) begin
      fail($sformatf("writeback warp %0d kind %0d dst %0d mask %h error %b, expected %s",
                     wb_bus.warp, wb_bus.kind, wb_bus.dst, wb_bus.mask, wb_bus.error,
                     $sformatf("%0d %0d %0d %h %b", it.wb.warp, it.wb.kind, it.wb.dst,
                               it.wb.mask, it.wb.error)));
    end
    for (int i = 0; i < LaneCount; i++) begin
      if (it.wb.kind == WbLoad && !it.compare[i]) continue;
      if (wb_bus.data[i] !== it.wb.data[i]) begin
        fail($sformatf("writeback lane %0d is %h, expected %h", i, wb_bus.data[i],
                       it.wb.data[i]));
      end
    end
    @(posedge clk);
    #1;
  endtask

  // Word access of every lane to its own word of shared memory
  function automatic lsu_req_t shared_request(input lsu_op_e op, input lsu_warp_t warp,
                                              input lsu_reg_t dst);
    lsu_req_t request;
    request        = req_bus;
    request.warp   = warp;
    request.op     = op;
    request.space  = SpaceShared;
    request.size   = Size32;
    request.sign   = 1'b0;
    request.dst    = dst;
    request.mask   = '1;
    request.offset = '0;
    for (int i = 0; i < LaneCount; i++) begin
      request.base[i] = lsu_addr_t'(WordBytes * i);
      request.data[i] = lsu_word_t'($urandom());
    end
    return request;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int unsigned unknown_at_start;
  lsu_req_t    request;
  lsu_instr    taken;

  initial begin
    errors       = 0;
    checks       = 0;
    next_id      = 0;
    out_of_reset = 1'b0;
    model        = new();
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
    model.reset();
    @(negedge clk);
    if (apb.pready !== 1'b1) fail("pready_o is not high in the first cycle after reset");

    repeat (IdleCycles) begin
      @(negedge clk);
      if (wb_valid !== 1'b0 || irq !== 1'b0) begin
        fail($sformatf("idle unit shows wb_valid_o %b irq_o %b", wb_valid, irq));
      end
    end

    // Registers
    read_register(RegId, "ID");
    read_register(RegStatus, "STATUS");
    read_register(RegErrStatus, "ERR_STATUS");
    read_register(RegIrqEnable, "IRQ_ENABLE");
    read_register(RegCntCtrl, "CNT_CTRL");
    read_register(RegConfig0, "CONFIG0");
    read_register(RegConfig1, "CONFIG1");

    // A fence, then a store and a load of the same shared words
    request = shared_request(OpFence, '0, '0);
    send(request, taken);
    expect_writeback(taken);

    request = shared_request(OpStore, '0, '0);
    send(request, taken);

    request = shared_request(OpLoad, '0, lsu_reg_t'(1));
    send(request, taken);
    expect_writeback(taken);

    repeat (TailCycles) @(negedge clk);
    if (wb_valid !== 1'b0) fail("writeback valid after the last expected writeback");

    if (errors == 0) begin
      $display("PASS lsu gate reset: %0d control outputs unknown at start, %0d checks all known",
               unknown_at_start, checks);
    end else begin
      $error("FAIL lsu gate reset: %0d errors, %0d control checks", errors, checks);
    end
    $finish;
  end

endmodule
