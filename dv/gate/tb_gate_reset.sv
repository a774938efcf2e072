// ============================================================================
// tb_gate_reset.sv
// Reset of the block from an unknown state
// ============================================================================

module tb_gate_reset;

  import ttc_pkg::*;

  localparam int unsigned NumWarps      = TtcCfg.NumWarps;
  localparam int unsigned UnknownCycles = 4;
  localparam int unsigned ResetCycles   = 8;
  localparam int unsigned SyncEdges     = 2;
  localparam int unsigned IdleCycles    = 64;
  localparam int unsigned LaunchCycles  = 32;

  // ==========================================================================
  // Clock and block
  // ==========================================================================

  logic clk;
  bit   clock_on;

  initial clk = 1'b0;
  always #5 clk = ~clk & clock_on;

  logic                      rst_n;
  logic [1:0]                dec_valid;
  ttc_decode_t [1:0]         dec_slot;
  logic [1:0]                dec_ready;
  logic [NumWarps-1:0]       dec_space;
  logic [NumWarps-1:0]       dec_credit;
  logic                      launch_valid;
  warp_t                     launch_warp;
  gen_t                      launch_gen;
  logic [NumWarps-1:0]       bar_release;
  logic [NumWarps-1:0]       bar_arrive;
  logic [NumWarps-1:0]       warp_done;
  logic                      simd0_valid;
  ttc_dispatch_t             simd0;
  logic                      simd0_ready;
  logic                      simd1_valid;
  ttc_dispatch_t             simd1;
  logic                      simd1_ready;
  logic                      sfu_valid;
  ttc_dispatch_t             sfu;
  logic                      sfu_ready;
  logic                      lsu_valid;
  ttc_dispatch_t             lsu;
  logic                      lsu_ready;
  logic [NumWbPorts-1:0]     wb_valid;
  ttc_wb_t [NumWbPorts-1:0]  wb;
  logic [NumWbPorts-1:0]     wb_ready;
  logic                      irq;

  ttc_apb_if #(
    .AddrWidth (ApbAddrWidth),
    .DataWidth (ApbDataWidth)
  ) apb (
    .clk_i (clk)
  );

  ttc_top dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .dec_valid_i    (dec_valid),
    .dec_slot_i     (dec_slot),
    .dec_ready_o    (dec_ready),
    .dec_space_o    (dec_space),
    .dec_credit_o   (dec_credit),
    .launch_valid_i (launch_valid),
    .launch_warp_i  (launch_warp),
    .launch_gen_i   (launch_gen),
    .bar_release_i  (bar_release),
    .bar_arrive_o   (bar_arrive),
    .warp_done_o    (warp_done),
    .simd0_valid_o  (simd0_valid),
    .simd0_o        (simd0),
    .simd0_ready_i  (simd0_ready),
    .simd1_valid_o  (simd1_valid),
    .simd1_o        (simd1),
    .simd1_ready_i  (simd1_ready),
    .sfu_valid_o    (sfu_valid),
    .sfu_o          (sfu),
    .sfu_ready_i    (sfu_ready),
    .lsu_valid_o    (lsu_valid),
    .lsu_o          (lsu),
    .lsu_ready_i    (lsu_ready),
    .wb_valid_i     (wb_valid),
    .wb_i           (wb),
    .wb_ready_o     (wb_ready),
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
  // Control outputs
  // ==========================================================================

  int unsigned errors;
  int unsigned checks;

  task automatic check_known(input string name, input logic [63:0] value, input int width,
                             input bit want_low, input string phase);
    logic [63:0] mask;
    mask = (width >= 64) ? '1 : ((64'd1 << width) - 1);
    checks++;
    if ($isunknown(value & mask)) begin
      errors++;
      if (errors <= 20) $error("%s: %s is unknown (%b) at %0t", phase, name, value[31:0], $time);
    end else if (want_low && (value & mask) != '0) begin
      errors++;
      if (errors <= 20) $error("%s: %s is %h in reset at %0t", phase, name, value & mask, $time);
    end
  endtask

  // Every valid, ready, credit, space, arrive, done, APB and interrupt output.
  // The APB error output decodes the bus, so it is checked only while the
  // bus inputs are known.
  task automatic check_controls(input bit in_reset, input string phase);
    check_known("dec_ready_o", 64'(dec_ready), 2, in_reset, phase);
    check_known("dec_space_o", 64'(dec_space), NumWarps, in_reset, phase);
    check_known("dec_credit_o", 64'(dec_credit), NumWarps, in_reset, phase);
    check_known("bar_arrive_o", 64'(bar_arrive), NumWarps, in_reset, phase);
    check_known("warp_done_o", 64'(warp_done), NumWarps, in_reset, phase);
    check_known("simd0_valid_o", 64'(simd0_valid), 1, in_reset, phase);
    check_known("simd1_valid_o", 64'(simd1_valid), 1, in_reset, phase);
    check_known("sfu_valid_o", 64'(sfu_valid), 1, in_reset, phase);
    check_known("lsu_valid_o", 64'(lsu_valid), 1, in_reset, phase);
    check_known("wb_ready_o", 64'(wb_ready), NumWbPorts, in_reset, phase);
    check_known("pready_o", 64'(apb.pready), 1, in_reset, phase);
    if (!$isunknown({apb.psel, apb.penable, apb.pwrite, apb.paddr, apb.pprot})) begin
      check_known("pslverr_o", 64'(apb.pslverr), 1, 1'b0, phase);
    end
    check_known("irq_o", 64'(irq), 1, in_reset, phase);
  endtask

  // ==========================================================================
  // Inputs
  // ==========================================================================

  task automatic drive_unknown();
    dec_valid    = 'x;
    dec_slot     = 'x;
    launch_valid = 'x;
    launch_warp  = 'x;
    launch_gen   = 'x;
    bar_release  = 'x;
    simd0_ready  = 'x;
    simd1_ready  = 'x;
    sfu_ready    = 'x;
    lsu_ready    = 'x;
    wb_valid     = 'x;
    wb           = 'x;
    apb.psel     = 'x;
    apb.penable  = 'x;
    apb.pwrite   = 'x;
    apb.paddr    = 'x;
    apb.pwdata   = 'x;
    apb.pstrb    = 'x;
    apb.pprot    = 'x;
  endtask

  // Ready outputs may look at the slot and writeback words while valid is
  // low, so these carry drawn values rather than unknowns out of reset.
  task automatic drive_idle();
    dec_valid    = '0;
    if (!std::randomize(dec_slot, wb)) $error("randomize failed");
    launch_valid = 1'b0;
    bar_release  = '0;
    simd0_ready  = 1'b1;
    simd1_ready  = 1'b1;
    sfu_ready    = 1'b1;
    lsu_ready    = 1'b1;
    wb_valid     = '0;
    apb.idle();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic [ApbDataWidth-1:0] rdata;
  logic                    rerror;
  int unsigned             unknown_at_start;

  function automatic int unsigned count_unknown();
    logic [255:0] controls;
    int unsigned  count;
    controls = {dec_ready, dec_space, dec_credit, bar_arrive, warp_done, simd0_valid, simd1_valid,
                sfu_valid, lsu_valid, wb_ready, apb.pready, irq};
    count = 0;
    foreach (controls[i]) count += $isunknown(controls[i]);
    return count;
  endfunction

  initial begin
    errors = 0;
    checks = 0;
    rst_n  = 1'b1;
    drive_unknown();

    // At least one control output must be unknown before the reset, or the
    // start state was not unknown. The clock starts once the reset is low.
    #2 unknown_at_start = count_unknown();
    if (unknown_at_start == 0) begin
      errors++;
      $error("no control output is unknown before reset, so the start state was known");
    end

    // Reset first with the inputs unknown, then with the ports idle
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

    // Release, then the two synchronizer edges
    @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (SyncEdges) begin
      @(negedge clk);
      check_controls(1'b1, "synchronizer");
    end

    repeat (IdleCycles) begin
      @(negedge clk);
      check_controls(1'b0, "idle");
    end

    // Register reads and a launch of warp 0
    apb.access(1'b0, ApbAddrWidth'(RegId), '0, '0, rdata, rerror);
    if (rdata !== IdValue || rerror !== 1'b0) begin
      errors++;
      $error("register ID read %h, error %b, expected %h", rdata, rerror, IdValue);
    end
    apb.access(1'b0, ApbAddrWidth'(RegStatus), '0, '0, rdata, rerror);
    if ($isunknown(rdata) || rerror !== 1'b0) begin
      errors++;
      $error("register STATUS read %h, error %b", rdata, rerror);
    end

    @(posedge clk);
    #1;
    launch_valid = 1'b1;
    launch_warp  = '0;
    launch_gen   = '0;
    @(posedge clk);
    #1 launch_valid = 1'b0;
    repeat (LaunchCycles) begin
      @(negedge clk);
      check_controls(1'b0, "after launch");
    end

    if (errors == 0) begin
      $display("PASS gate reset: %0d control output bits unknown at start, %0d checks all known",
               unknown_at_start, checks);
    end else begin
      $error("FAIL gate reset: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
