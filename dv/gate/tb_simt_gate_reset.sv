// ============================================================================
// tb_simt_gate_reset.sv
// Reset of the SIMT unit from an unknown state
// ============================================================================

module tb_simt_gate_reset;

  import ttc_simt_pkg::*;
  import ttc_simt_model_pkg::*;

  // verilog_format: off
  localparam int unsigned UnknownCycles = 4;
  localparam int unsigned ResetCycles   = 8;
  localparam int unsigned SyncEdges     = 2;
  localparam int unsigned IdleCycles    = 64;
  localparam int unsigned TailCycles    = 32;
  localparam int unsigned RespWait      = 32;
  localparam int unsigned TakeWait      = 32;
  localparam int unsigned Watchdog      = 2000;
  localparam int unsigned Latency       = 6;
  localparam int unsigned MaxErrors     = 20;
  // verilog_format: on

  // ==========================================================================
  // Clock and unit
  // ==========================================================================

  logic clk;
  bit   clock_on;

  initial clk = 1'b0;
  always #5 clk = ~clk & clock_on;

  logic         rst_n;
  logic         launch_valid;
  logic         launch_ready;
  simt_launch_t launch_bus;
  logic         event_valid;
  logic         event_ready;
  simt_event_t  event_bus;
  logic         resp_valid;
  logic         resp_ready;
  simt_resp_t   resp_bus;
  logic         irq;

  ttc_apb_if #(
    .AddrWidth (ApbAddrWidth),
    .DataWidth (ApbDataWidth)
  ) apb (
    .clk_i (clk)
  );

  ttc_simt_top dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .launch_valid_i (launch_valid),
    .launch_ready_o (launch_ready),
    .launch_i       (launch_bus),
    .event_valid_i  (event_valid),
    .event_ready_o  (event_ready),
    .event_i        (event_bus),
    .resp_valid_o   (resp_valid),
    .resp_ready_i   (resp_ready),
    .resp_o         (resp_bus),
    .psel_i         (apb.psel),
    .penable_i      (apb.penable),
    .pwrite_i       (apb.pwrite),
    .paddr_i        (apb.paddr),
    .pwdata_i       (apb.pwdata),
    .pstrb_i        (apb.pstrb),
    .pprot_i        (apb.pprot),
    .prdata_o       (apb.prdata),
    .pready_o       (apb.pready),
    .pslverr_o      (apb.pslverr),
    .irq_o          (irq)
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
    check_known("launch_ready_o", launch_ready, in_reset, phase);
    check_known("event_ready_o", event_ready, in_reset, phase);
    check_known("resp_valid_o", resp_valid, in_reset, phase);
    check_known("pready_o", apb.pready, in_reset, phase);
    if (!$isunknown({apb.psel, apb.penable, apb.pwrite, apb.paddr, apb.pstrb})) begin
      check_known("pslverr_o", apb.pslverr, 1'b0, phase);
    end
    check_known("irq_o", irq, in_reset, phase);
  endtask

  function automatic int unsigned count_unknown();
    logic [5:0]  controls;
    int unsigned count;
    controls = {launch_ready, event_ready, resp_valid, apb.pready, apb.pslverr, irq};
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
      $error("FAIL simt gate reset: watchdog, %0d cycles", Watchdog);
      $finish;
    end
  end

  // ==========================================================================
  // Inputs
  // ==========================================================================

  task automatic drive_unknown();
    launch_valid = 'x;
    launch_bus   = 'x;
    event_valid  = 'x;
    event_bus    = 'x;
    resp_ready   = 'x;
    apb.psel     = 'x;
    apb.penable  = 'x;
    apb.pwrite   = 'x;
    apb.paddr    = 'x;
    apb.pwdata   = 'x;
    apb.pstrb    = 'x;
    apb.pprot    = 'x;
  endtask

  // Request words carry drawn values while their valid is low
  task automatic drive_idle();
    launch_valid = 1'b0;
    launch_bus   = simt_launch_t'({$urandom(), $urandom(), $urandom()});
    event_valid  = 1'b0;
    for (int i = 0; i < $bits(simt_event_t); i += 32) begin
      event_bus = simt_event_t'({event_bus, 32'($urandom())});
    end
    resp_ready = 1'b1;
    apb.idle();
  endtask

  // ==========================================================================
  // Transactions
  // ==========================================================================

  simt_model model;

  task automatic read_register(input logic [ApbAddrWidth-1:0] address, input string name);
    logic [ApbDataWidth-1:0] rdata;
    logic [ApbDataWidth-1:0] expected;
    logic                    rerror;
    bit                      expected_error;
    expected_error = model.apb_read(address, 1'b1, expected);
    apb.access(1'b0, address, '0, '0, rdata, rerror);
    if (rdata !== expected || rerror !== expected_error) begin
      fail($sformatf("register %s read %h error %b, expected %h error %b", name, rdata, rerror,
                     expected, expected_error));
    end
  endtask

  // Response of one request, compared with the model and its latency
  task automatic expect_response(input simt_resp_t expected, input longint take_cycle);
    int unsigned waited = 0;
    while (waited < RespWait) begin
      @(negedge clk);
      if (resp_valid === 1'b1) break;
      waited++;
    end
    if (waited == RespWait) begin
      fail($sformatf("no response within %0d cycles of the request", RespWait));
      return;
    end
    if (resp_bus !== expected) begin
      fail($sformatf("response warp %0d kind %0d pc %h mask %h, expected %0d %0d %h %h",
                     resp_bus.warp, resp_bus.kind, resp_bus.pc, resp_bus.mask, expected.warp,
                     expected.kind, expected.pc, expected.mask));
    end
    if (cycle != take_cycle + longint'(Latency)) begin
      fail($sformatf("response in cycle %0d for a request taken in cycle %0d", cycle,
                     take_cycle));
    end
    @(posedge clk);
    #1;
  endtask

  task automatic wait_ready(input bit launch_port);
    logic        ready;
    int unsigned waited = 0;
    do begin
      @(negedge clk);
      ready = launch_port ? launch_ready : event_ready;
      waited++;
    end while (ready !== 1'b1 && waited < TakeWait);
    if (ready !== 1'b1) fail($sformatf("request not taken within %0d cycles", TakeWait));
  endtask

  task automatic send_launch(input simt_launch_t request, output simt_resp_t expected,
                             output longint take_cycle);
    @(posedge clk);
    #1;
    launch_bus   = request;
    launch_valid = 1'b1;
    wait_ready(1'b1);
    take_cycle = cycle;
    model.set_cycle(take_cycle);
    if (!model.launch(request, model.policy, model.limit, expected)) begin
      fail("the model discarded the launch");
    end
    @(posedge clk);
    #1 launch_valid = 1'b0;
  endtask

  task automatic send_event(input simt_event_t request, output simt_resp_t expected,
                            output longint take_cycle);
    @(posedge clk);
    #1;
    event_bus   = request;
    event_valid = 1'b1;
    wait_ready(1'b0);
    take_cycle = cycle;
    model.set_cycle(take_cycle);
    if (!model.event_req(request, model.policy, model.limit, expected)) begin
      fail("the model discarded the event");
    end
    @(posedge clk);
    #1 event_valid = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int unsigned  unknown_at_start;
  simt_launch_t launch_request;
  simt_event_t  event_request;
  simt_resp_t   expected;
  longint       take_cycle;

  initial begin
    errors       = 0;
    checks       = 0;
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
      if (resp_valid !== 1'b0 || irq !== 1'b0) begin
        fail($sformatf("idle unit shows resp_valid_o %b irq_o %b", resp_valid, irq));
      end
    end

    // Registers
    read_register(RegId, "ID");
    read_register(RegConfig, "CONFIG");
    read_register(RegCtrl, "CTRL");
    read_register(RegStatus, "STATUS");
    read_register(RegErrStatus, "ERR_STATUS");

    // A launch of warp 0 and an EXIT of its group
    launch_request      = '0;
    launch_request.warp = '0;
    launch_request.pc   = pc_t'($urandom()) & ~pc_t'((1 << InstrShift) - 1);
    launch_request.mask = thread_mask_t'({$urandom(), $urandom()}) | thread_mask_t'(1);
    send_launch(launch_request, expected, take_cycle);
    expect_response(expected, take_cycle);

    event_request      = event_bus;
    event_request.warp = '0;
    event_request.op   = OpExit;
    event_request.pc   = expected.pc;
    event_request.pred = '1;
    send_event(event_request, expected, take_cycle);
    if (expected.kind != RespDone) fail("the model gives no done for an EXIT of every thread");
    expect_response(expected, take_cycle);

    repeat (TailCycles) @(negedge clk);

    if (errors == 0) begin
      $display("PASS simt gate reset: %0d control outputs unknown at start, %0d checks all known",
               unknown_at_start, checks);
    end else begin
      $error("FAIL simt gate reset: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
