// ============================================================================
// tb_top.sv
// Top-level testbench of the operand collector
// ============================================================================

module tb_top;

  import ttc_pkg::*;
  import ttc_ref_pkg::*;
  import ttc_tb_pkg::*;

  localparam int unsigned WatchdogCycles = 5000;
  localparam int unsigned IdlePolls      = 40;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  logic clk;
  logic rst_n;
  bit   in_reset;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Block
  // ==========================================================================

  tb_in_t  in_bus;
  tb_out_t out_bus;

  logic [1:0]            dec_ready;
  logic [NumWarps-1:0]   dec_space;
  logic [NumWarps-1:0]   dec_credit;
  logic [NumWarps-1:0]   bar_arrive;
  logic [NumWarps-1:0]   warp_done;
  logic                  simd0_valid;
  ttc_dispatch_t         simd0;
  logic                  simd1_valid;
  ttc_dispatch_t         simd1;
  logic                  sfu_valid;
  ttc_dispatch_t         sfu;
  logic                  lsu_valid;
  ttc_dispatch_t         lsu;
  logic [NumWbPorts-1:0] wb_ready;
  logic                  irq;

  ttc_apb_if #(
    .AddrWidth (ApbAddrWidth),
    .DataWidth (ApbDataWidth)
  ) apb (
    .clk_i (clk)
  );

  ttc_top dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .dec_valid_i    (in_bus.dec_valid),
    .dec_slot_i     (in_bus.dec_slot),
    .dec_ready_o    (dec_ready),
    .dec_space_o    (dec_space),
    .dec_credit_o   (dec_credit),
    .launch_valid_i (in_bus.launch_valid),
    .launch_warp_i  (in_bus.launch_warp),
    .launch_gen_i   (in_bus.launch_gen),
    .bar_release_i  (in_bus.bar_release),
    .bar_arrive_o   (bar_arrive),
    .warp_done_o    (warp_done),
    .simd0_valid_o  (simd0_valid),
    .simd0_o        (simd0),
    .simd0_ready_i  (in_bus.simd0_ready),
    .simd1_valid_o  (simd1_valid),
    .simd1_o        (simd1),
    .simd1_ready_i  (in_bus.simd1_ready),
    .sfu_valid_o    (sfu_valid),
    .sfu_o          (sfu),
    .sfu_ready_i    (in_bus.sfu_ready),
    .lsu_valid_o    (lsu_valid),
    .lsu_o          (lsu),
    .lsu_ready_i    (in_bus.lsu_ready),
    .wb_valid_i     (in_bus.wb_valid),
    .wb_i           (in_bus.wb),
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

  always_comb begin
    out_bus             = '0;
    out_bus.dec_ready   = dec_ready;
    out_bus.dec_space   = dec_space;
    out_bus.dec_credit  = dec_credit;
    out_bus.bar_arrive  = bar_arrive;
    out_bus.warp_done   = warp_done;
    out_bus.simd0_valid = simd0_valid;
    out_bus.simd0       = simd0;
    out_bus.simd1_valid = simd1_valid;
    out_bus.simd1       = simd1;
    out_bus.sfu_valid   = sfu_valid;
    out_bus.sfu         = sfu;
    out_bus.lsu_valid   = lsu_valid;
    out_bus.lsu         = lsu;
    out_bus.wb_ready    = wb_ready;
    out_bus.pready      = apb.pready;
    out_bus.pslverr     = apb.pslverr;
    out_bus.irq         = irq;
  end

  ttc_port_checker port_checker (
    .clk_i         (clk),
    .in_reset_i    (in_reset),
    .simd0_valid_i (simd0_valid),
    .simd0_ready_i (in_bus.simd0_ready),
    .simd0_i       (simd0),
    .simd1_valid_i (simd1_valid),
    .simd1_ready_i (in_bus.simd1_ready),
    .simd1_i       (simd1),
    .sfu_valid_i   (sfu_valid),
    .sfu_ready_i   (in_bus.sfu_ready),
    .sfu_i         (sfu),
    .lsu_valid_i   (lsu_valid),
    .lsu_ready_i   (in_bus.lsu_ready),
    .lsu_i         (lsu),
    .warp_done_i   (warp_done),
    .dec_credit_i  (dec_credit)
  );

  // ==========================================================================
  // Environment and cycle engine
  // ==========================================================================

  ttc_env          env;
  ttc_rand         rng;
  string           test_name;
  string           mode_arg;
  longint unsigned seed;
  longint          max_cycles;
  longint          round_start;
  int unsigned     rounds_run;
  bit              verbose;

  // Inputs change just after the rising edge, outputs are read at the
  // falling edge, when the ready outputs have settled on this cycle's inputs.
  initial begin
    in_bus = '0;
    wait (env != null);
    forever begin
      @(posedge clk);
      #1;
      in_bus = env.drive(out_bus, in_reset);
      @(negedge clk);
      env.sample(out_bus, in_reset);
      monitor(in_reset);
      if (!in_reset && env.cycle - env.last_progress > WatchdogCycles) begin
        $error("watchdog: no issue, dispatch, writeback or register access for %0d cycles (cycle %0d)",
               WatchdogCycles, env.cycle);
        report_hang();
        $finish;
      end
      if (env.cycle > max_cycles) begin
        $error("cycle limit %0d reached", max_cycles);
        $finish;
      end
    end
  end

  function automatic void report_hang();
    for (int w = 0; w < NumWarps; w++) begin
      if (env.fetch.fw[w].running || env.model.warp[w].state != WARP_NEVER) begin
        $display("  warp %0d: state %0d issued %0d of %0d presented, credits %0d, owed %s, arrive %0d",
                 w, env.model.warp[w].state, env.model.warp[w].next_issue, env.fetch.fw[w].presented,
                 env.fetch.fw[w].credits, env.model.owed_text(w), bar_arrive[w]);
      end
    end
    for (int w = 0; w < NumWarps; w++) begin
      foreach (env.model.warp[w].issued[i]) begin
        ttc_instr ins;
        ins = env.model.warp[w].issued[i];
        if (!ins.dispatched && ins.path != PATH_SCALAR) $display("  not dispatched: %s", ins.text());
      end
    end
    $display("  fetch paused %0d, queue of warp 0: %0d", env.fetch.pause, env.fetch.fw[0].queue.size());
    for (int p = 0; p < 4; p++) $display("  port %0d: %0d results waiting", p, env.unit[p].out.size());
    $display("  writeback pool %0d, barrier busy %0d, wb_ready %b", env.wb.pool.size(), env.barrier.busy(), wb_ready);
    for (int p = 0; p < NumWbPorts; p++) begin
      if (env.wb.hold[p] != null) $display("  writeback port %0d holds warp %0d r%0d", p, env.wb.hold[p].result.warp, env.wb.hold[p].result.dst);
    end
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data, output logic error);
    logic [31:0] high;
    high = rng.chance(30) ? {rng.word()} << 12 : '0;
    apb.access(1'b0, high | 32'(address), '0, '0, data, error);
    env.last_progress = env.cycle;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data, input logic [3:0] strobe,
                           output logic error);
    logic [31:0] unused;
    apb.access(1'b1, 32'(address), data, strobe, unused, error);
    env.last_progress = env.cycle;
  endtask

  task automatic read_expect(input logic [11:0] address, input logic [31:0] expected,
                             input logic [31:0] mask, input string what);
    logic [31:0] data;
    logic        error;
    apb_read(address, data, error);
    if (error) env.model.fail($sformatf("read of %s (0x%03x) failed", what, address));
    else if ((data & mask) != (expected & mask)) begin
      env.model.fail($sformatf("%s reads 0x%08x, expected 0x%08x", what, data & mask, expected & mask));
    end
  endtask

  // A successful write also updates the model's copy of the register.
  task automatic write_reg(input logic [11:0] address, input logic [31:0] data, input bit expect_error);
    logic error;
    apb_write(address, data, 4'hf, error);
    if (error != expect_error) begin
      env.model.fail($sformatf("write of 0x%08x to 0x%03x: pslverr %0d, expected %0d", data, address,
                               error, expect_error));
    end
    if (error) return;
    case (address)
      RegMode:      env.model.mode = word_mode(data);
      RegErrStatus: begin
        env.model.err_expected     = env.model.err_expected & ~data[NumErrors-1:0];
        env.model.irq_off_deadline = env.cycle + 2;
      end
      RegErrEnable: begin
        env.model.err_enable       = data[NumErrors-1:0];
        env.model.irq_off_deadline = env.cycle + 2;
      end
      RegCntCtrl: begin
        if (data[1]) env.model.clear_counts();
        env.model.counting = data[0];
      end
      default: ;
    endcase
  endtask

  task automatic wait_idle(input string where);
    logic [31:0] data;
    logic        error;
    for (int i = 0; i < IdlePolls; i++) begin
      apb_read(RegStatus, data, error);
      if (!error && data[0]) return;
    end
    env.model.fail($sformatf("STATUS.IDLE still low %0d reads after %s", IdlePolls, where));
  endtask

  task automatic cycles(input int unsigned count);
    repeat (count) @(negedge clk);
    #1;
  endtask

  // ==========================================================================
  // Checks at the end of a run
  // ==========================================================================

  function automatic string counter_name(int n);
    ttc_cnt_e counter;
    counter = ttc_cnt_e'(n);
    return counter.name();
  endfunction

  task automatic check_counters(input longint round_cycles);
    ttc_counts_t expected;
    logic [31:0] low;
    logic [31:0] high;
    logic        error_low;
    logic        error_high;
    longint unsigned value;
    string line;
    expected = env.model.counts();
    line = "";
    for (int n = 0; n < NumCounters; n++) begin
      apb_read(RegCntBase + 12'(8 * n), low, error_low);
      apb_read(RegCntBase + 12'(8 * n + 4), high, error_high);
      value = {high, low};
      line = {line, $sformatf(" %0d", value)};
      if (error_low || error_high) begin
        env.model.fail($sformatf("read of counter %0d failed", n));
        continue;
      end
      if (!env.model.counting) begin
        if (value != 0) env.model.fail($sformatf("counter %s is %0d with counting disabled", counter_name(n), value));
        continue;
      end
      case (n)
        CNT_STALL_VCU: begin
          if (value > round_cycles) env.model.fail($sformatf("STALL_VCU %0d exceeds the %0d cycles of the run", value, round_cycles));
        end
        CNT_STALL_SCU: begin
          if (value > round_cycles) env.model.fail($sformatf("STALL_SCU %0d exceeds the %0d cycles of the run", value, round_cycles));
          if (!expected.any_eligible && value != 0) env.model.fail($sformatf("STALL_SCU is %0d with no scalar-eligible instruction", value));
        end
        default: begin
          if (value != expected.value[n]) begin
            env.model.fail($sformatf("counter %s is %0d, model %0d", counter_name(n), value, expected.value[n]));
          end
        end
      endcase
    end
    if (verbose) $display("  counters%s (counting %0d)", line, env.model.counting);
  endtask

  task automatic check_errors();
    read_expect(RegErrStatus, 32'(env.model.err_expected), 32'h1f, "ERR_STATUS");
    if (irq !== |(env.model.err_expected & env.model.err_enable)) begin
      env.model.fail($sformatf("irq_o is %0b with ERR_STATUS %05b and ERR_ENABLE %05b", irq,
                               env.model.err_expected, env.model.err_enable));
    end
    write_reg(RegErrStatus, 32'h1f, 0);
    cycles(3);
    read_expect(RegErrStatus, '0, 32'h1f, "ERR_STATUS after clear");
    if (irq !== 1'b0) env.model.fail("irq_o still high after ERR_STATUS was cleared");
  endtask

  // A release of a warp that is not waiting, in the access phase of a write
  // that clears ERR_STATUS: the new error bit stays set.
  task automatic clear_race();
    fork
      write_reg(RegErrStatus, 32'h1f, 0);
      begin
        @(posedge clk);
        #2;
        env.barrier.inject = 1;
      end
    join
    if (env.barrier.inject) begin
      env.barrier.inject = 0;
      return;
    end
    env.model.expect_error(ERR_RELEASE);
    cycles(3);
    read_expect(RegErrStatus, 32'h1 << ERR_RELEASE, 32'h1f, "ERR_STATUS after an error in the cycle of its clear");
    write_reg(RegErrStatus, 32'h1f, 0);
    cycles(3);
  endtask

  task automatic check_memory();
    word_t address;
    int unsigned bad;
    bad = 0;
    if (env.model.memory.first(address)) begin
      do begin
        if (env.unit[PORT_LSU].load(address) != env.model.memory[address]) begin
          bad++;
          if (bad <= 4) env.model.fail($sformatf("memory 0x%08x is 0x%08x, model 0x%08x", address,
                                                 env.unit[PORT_LSU].load(address), env.model.memory[address]));
        end
      end while (env.model.memory.next(address));
    end
    if (env.unit[PORT_LSU].memory.first(address)) begin
      do begin
        if (!env.model.memory.exists(address)) begin
          bad++;
          if (bad <= 4) env.model.fail($sformatf("memory 0x%08x written, which the model never stored", address));
        end
      end while (env.unit[PORT_LSU].memory.next(address));
    end
  endtask

  task automatic end_of_run(input string what);
    cycles(4);
    wait_idle(what);
    check_counters(env.cycle - round_start);
    check_errors();
    check_memory();
    check_slots();
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  task automatic reset_block(input int unsigned length, input bit poke);
    logic [31:0] data;
    logic        ready;
    logic        error;
    @(posedge clk);
    #2;
    rst_n    = 1'b0;
    in_reset = 1;
    env.reset();
    apb.idle();
    if (poke) begin
      env.fetch.fw[0].todo.push_back(env.gen.make_program(0, 0));
      env.arm_poke();
    end
    repeat (length) @(posedge clk);
    #3;
    rst_n = 1'b1;
    @(posedge clk);
    if (poke) begin
      #1;
      apb.setup_only(RegId);
    end
    @(posedge clk);
    in_reset             = 0;
    env.reset_poke       = 0;
    env.first_cycle_poke = poke;
    env.last_progress    = env.cycle;
    if (poke) begin
      apb.finish_read(data, ready, error);
      if (!ready || error || data != IdValue) begin
        env.model.fail($sformatf("APB read of ID in the first cycle after reset: ready %0d error %0d data 0x%08x",
                                 ready, error, data));
      end
    end
  endtask

  // Asserted between clock edges, while the neighbours hold traffic
  task automatic reset_in_traffic(input int unsigned length);
    #($urandom_range(1, 3));
    reset_block(length, 1);
    cycles(4);
  endtask

  // ==========================================================================
  // Modes and knobs
  // ==========================================================================

  function automatic ttc_mode_t parse_mode(string text);
    ttc_mode_t mode;
    mode = '0;
    for (int i = 0; i + 1 < text.len(); i++) begin
      if (text.substr(i, i + 4) == "hintu") mode.scal_mode = SCAL_HINT_U;
    end
    if (mode.scal_mode != SCAL_HINT_U) begin
      for (int i = 0; i + 3 < text.len(); i++) if (text.substr(i, i + 3) == "hint") mode.scal_mode = SCAL_HINT;
    end
    for (int i = 0; i + 2 < text.len(); i++) begin
      if (text.substr(i, i + 2) == "ovf") mode.overflow_en = 1;
      if (text.substr(i, i + 2) == "ftz") mode.ftz = 1;
    end
    for (int i = 0; i + 3 < text.len(); i++) if (text.substr(i, i + 3) == "comp") mode.compress_en = 1;
    return mode;
  endfunction

  function automatic ttc_mode_t pick_mode();
    ttc_mode_t mode;
    if (mode_arg != "") return parse_mode(mode_arg);
    mode.scal_mode   = ttc_scal_mode_e'(rng.below(3));
    mode.overflow_en = rng.chance(50);
    mode.compress_en = rng.chance(60);
    mode.ftz         = rng.chance(40);
    return mode;
  endfunction

  // Backpressure and latencies differ from one run to the next
  function automatic void shake_knobs();
    ttc_knobs k;
    int unsigned profile;
    k = env.knobs;
    profile = rng.below(5);
    for (int p = 0; p < 4; p++) begin
      case (profile)
        0:       k.ready_pct[p] = 100;
        1:       k.ready_pct[p] = rng.between(20, 60);
        default: k.ready_pct[p] = rng.between(50, 100);
      endcase
      k.latency_min[p] = rng.between(1, 4);
      k.latency_max[p] = k.latency_min[p] + rng.between(0, 24);
    end
    k.burst_pct     = (profile == 0) ? 0 : rng.below(4);
    k.pct_borrow    = rng.chance(50) ? rng.below(30) : 0;
    k.burst_max     = rng.between(5, 120);
    k.pct_wb_send   = rng.between(30, 100);
    k.pct_present   = rng.between(40, 100);
    k.pct_same_warp = rng.between(0, 80);
    k.fast_credit   = rng.chance(50);
    k.release_max   = rng.below(6);
  endfunction

  // ==========================================================================
  // Random rounds
  // ==========================================================================

  task automatic queue_programs(input int unsigned warps, input int unsigned first);
    int unsigned count;
    int unsigned w;
    for (int i = 0; i < warps; i++) begin
      w = (first + i) % NumWarps;
      count = rng.between(env.knobs.programs_min, env.knobs.programs_max);
      for (int p = 0; p < count; p++) env.fetch.fw[w].todo.push_back(env.gen.make_program(w, p));
    end
  endtask

  // Waits until the block holds nothing of the paused stream, then changes
  // the mode, which the specification allows only while STATUS.IDLE is high.
  task automatic pause_and_switch();
    ttc_mode_t mode;
    env.fetch.pause = 1;
    while (!(env.fetch.all_issued() && env.neighbours_empty())) cycles(1);
    wait_idle("a pause of the fetch side");
    mode = pick_mode();
    if (rng.chance(50)) begin
      write_reg(RegMode, mode_word(mode), 0);
      env.fetch.pause = 0;
    end else begin
      // slots resume in the access phase of the mode write
      fork
        write_reg(RegMode, mode_word(mode), 0);
        begin
          @(posedge clk);
          #2;
          env.fetch.pause = 0;
        end
      join
    end
  endtask

  // While a result is outside the block its write is pending, so the block
  // cannot be idle and a mode write must fail.
  task automatic busy_mode_write();
    ttc_mode_t old_mode;
    bit        busy;
    busy = 0;
    for (int p = 0; p < 4; p++) begin
      foreach (env.unit[p].out[i]) busy |= env.unit[p].out[i].ins != null;
    end
    if (!busy) return;
    old_mode = env.model.mode;
    read_expect(RegStatus, 32'h0, 32'h1, "STATUS while a result is pending");
    write_reg(RegMode, mode_word(old_mode) ^ 32'h4, 1);
    read_expect(RegMode, mode_word(old_mode), 32'h1f, "MODE after a refused write");
  endtask

  task automatic start_round(input int unsigned warps, input int unsigned first);
    ttc_mode_t mode;
    mode = pick_mode();
    write_reg(RegMode, mode_word(mode), 0);
    write_reg(RegErrEnable, rng.word() & 32'h1f, 0);
    write_reg(RegCntCtrl, rng.chance(90) ? 32'h3 : 32'h2, 0);
    round_start = env.cycle;
    queue_programs(warps, first);
  endtask

  task automatic run_round(input int unsigned warps, input int unsigned first, input bit allow_pause,
                           input int unsigned inject_rate);
    longint pause_at;
    bit     paused;
    bit     tried_busy;
    start_round(warps, first);
    pause_at   = env.cycle + rng.between(50, 600);
    paused     = !allow_pause || env.knobs.barrier_group;
    tried_busy = 0;
    while (!(env.fetch.round_done() && env.neighbours_empty())) begin
      cycles(1);
      if (inject_rate != 0 && rng.below(1000) < inject_rate) env.inject_random();
      if (!paused && env.cycle >= pause_at) begin
        paused = 1;
        pause_and_switch();
      end
      if (!tried_busy && env.cycle >= pause_at + 100 && rng.chance(5)) begin
        tried_busy = 1;
        busy_mode_write();
      end
    end
    if (verbose) begin
      $display("round %0d: mode %s, cycles %0d, barrier %s, injections %0d (%0d settled), errors expected %05b, slots without credit: %0d waited, %0d beside slot 0, stale slots owing a credit %0d, issues of open cycle %0d",
               rounds_run, mode_name(env.model.mode), env.cycle - round_start,
               env.knobs.barrier_group ? "group" : "solo", env.injections, env.injected_settled,
               env.model.err_expected, env.fetch.borrowed_waits, env.fetch.borrowed_pairs,
               env.model.stale_drops, env.model.open_issues);
    end
    end_of_run($sformatf("round %0d", rounds_run));
    if (inject_rate != 0) clear_race();
    rounds_run++;
  endtask

  task automatic test_random(input int unsigned rounds, input int unsigned inject_rate);
    int unsigned warps;
    for (int r = 0; r < rounds; r++) begin
      shake_knobs();
      env.knobs.barrier_group = rng.chance(50);
      warps = (r == 0 && NumWarps > 1) ? rng.between(1, NumWarps - 1) : rng.between(1, NumWarps);
      if (inject_rate != 0 && r == 0) env.fetch.inject_decode = 1;
      run_round(warps, rng.below(NumWarps), 1, inject_rate);
    end
  endtask

  // Every neighbour always ready, fast credits and launches, and releases
  // in the first cycle allowed
  task automatic test_random_fixed(input int unsigned rounds, input bit zero_release, input bit no_stall);
    for (int r = 0; r < rounds; r++) begin
      shake_knobs();
      if (no_stall) begin
        for (int p = 0; p < 4; p++) env.knobs.ready_pct[p] = 100;
        env.knobs.burst_pct   = 0;
        env.knobs.pct_present = 100;
        env.knobs.pct_wb_send = 100;
      end
      env.knobs.fast_credit = 1;
      if (zero_release) env.knobs.release_max = 0;
      env.knobs.barrier_group = rng.chance(50);
      run_round(rng.between(1, NumWarps), rng.below(NumWarps), 1, 0);
    end
  endtask

  // Both SIMD ports ready, then each one stalled for most cycles
  task automatic test_simd_ports();
    for (int r = 0; r < 3; r++) begin
      shake_knobs();
      env.knobs.ready_pct[PORT_SIMD0] = (r == 1) ? 3 : 100;
      env.knobs.ready_pct[PORT_SIMD1] = (r == 2) ? 3 : 100;
      env.knobs.burst_pct = 0;
      env.knobs.w_scalar_int = 30;
      env.knobs.w_vector = 30;
      run_round(NumWarps, 0, 1, 0);
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_apb();
    logic [31:0] data;
    logic        error;
    logic [11:0] unmapped[8];
    // reset values
    read_expect(RegId,        IdValue,      '1, "ID");
    read_expect(RegMode,      32'h0,        '1, "MODE");
    read_expect(RegStatus,    32'h1,        '1, "STATUS");
    read_expect(RegErrStatus, 32'h0,        '1, "ERR_STATUS");
    read_expect(RegErrEnable, 32'h0,        '1, "ERR_ENABLE");
    read_expect(RegCntCtrl,   32'h1,        '1, "CNT_CTRL");
    for (int n = 0; n < NumCounters; n++) begin
      read_expect(RegCntBase + 12'(8 * n),     32'h0, '1, "counter low half");
      read_expect(RegCntBase + 12'(8 * n + 4), 32'h0, '1, "counter high half");
    end

    // unmapped and misaligned addresses
    unmapped = '{12'h018, 12'h0fc, 12'h001, 12'h006, 12'h102, 12'h100 + 12'(8 * NumCounters), 12'h200, 12'hffc};
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], data, error);
      if (!error) env.model.fail($sformatf("read of unmapped address 0x%03x did not fail", unmapped[i]));
      apb_write(unmapped[i], rng.word(), 4'hf, error);
      if (!error) env.model.fail($sformatf("write to unmapped address 0x%03x did not fail", unmapped[i]));
    end

    // read-only registers
    write_reg(RegId, 32'h0, 1);
    write_reg(RegStatus, 32'h0, 1);
    write_reg(RegCntBase, 32'h1234, 1);
    write_reg(RegCntBase + 12'h4, 32'h1234, 1);
    read_expect(RegId, IdValue, '1, "ID after a refused write");

    // strobes, reserved mode and field behaviour
    apb_write(RegMode, 32'h1a, 4'h1 << rng.below(4), error);
    if (!error) env.model.fail("MODE write with partial strobes did not fail");
    apb_write(RegErrEnable, 32'h1f, 4'h7, error);
    if (!error) env.model.fail("ERR_ENABLE write with partial strobes did not fail");
    write_reg(RegMode, 32'h3, 1);
    write_reg(RegMode, 32'h1b, 1);
    read_expect(RegMode, 32'h0, '1, "MODE after refused writes");
    for (int m = 0; m < 32; m++) begin
      if (m[1:0] == 2'd3) continue;
      write_reg(RegMode, m, 0);
      read_expect(RegMode, m, '1, "MODE");
    end
    write_reg(RegMode, 32'h0, 0);
    write_reg(RegErrEnable, 32'h15, 0);
    read_expect(RegErrEnable, 32'h15, '1, "ERR_ENABLE");
    write_reg(RegErrStatus, 32'h1f, 0);
    read_expect(RegErrStatus, 32'h0, '1, "ERR_STATUS");
    write_reg(RegCntCtrl, 32'h2, 0);
    read_expect(RegCntCtrl, 32'h0, '1, "CNT_CTRL with counting off");
    write_reg(RegCntCtrl, 32'h3, 0);
    read_expect(RegCntCtrl, 32'h1, '1, "CNT_CTRL, whose CLEAR reads 0");

    // address bits above 11 are ignored
    apb.access(1'b1, 32'hfeed_0004, 32'h12, 4'hf, data, error);
    if (error) env.model.fail("MODE write through a high address alias failed");
    else       env.model.mode = word_mode(32'h12);
    read_expect(RegMode, 32'h12, '1, "MODE written through a high address alias");
    write_reg(RegMode, 32'h0, 0);
    write_reg(RegErrEnable, 32'h0, 0);
    if (apb.wait_states != 0) env.model.fail($sformatf("%0d APB accesses had wait states", apb.wait_states));
  endtask

  task automatic test_trace();
    ttc_trace  trace;
    string     path;
    ttc_mode_t mode;
    int unsigned bad;
    trace = new();
    if (!$value$plusargs("trace=%s", path)) begin
      env.model.fail("test trace needs +trace=FILE");
      return;
    end
    if (!trace.load(path)) begin
      env.model.fail($sformatf("trace %s could not be read", path));
      return;
    end
    if (mode_arg == "") mode_arg = "hintu,comp";
    mode = parse_mode(mode_arg);
    write_reg(RegMode, mode_word(mode), 0);
    write_reg(RegErrEnable, 32'h1f, 0);
    write_reg(RegCntCtrl, 32'h3, 0);
    foreach (trace.init_addr[i]) env.preset_memory(trace.init_addr[i], trace.init_data[i]);
    env.knobs.barrier_group = 1;
    foreach (trace.warps[i]) env.fetch.fw[trace.warps[i]].todo.push_back(trace.prog[trace.warps[i]]);
    round_start = env.cycle;
    while (!(env.fetch.round_done() && env.neighbours_empty())) cycles(1);
    end_of_run("the trace");
    bad = 0;
    foreach (trace.expect_addr[i]) begin
      word_t address;
      address = trace.expect_addr[i];
      if (env.unit[PORT_LSU].load(address) != trace.expect_data[i]) begin
        bad++;
        if (bad <= 8) env.model.fail($sformatf("trace expects 0x%08x at 0x%08x, memory holds 0x%08x",
                                               trace.expect_data[i], address, env.unit[PORT_LSU].load(address)));
      end
      if (env.model.load_memory(address) != trace.expect_data[i]) begin
        bad++;
        if (bad <= 8) env.model.fail($sformatf("trace expects 0x%08x at 0x%08x, reference model holds 0x%08x",
                                               trace.expect_data[i], address, env.model.load_memory(address)));
      end
    end
    $display("trace %s: %0d instructions, %0d expected words, mode %s", path, trace.count,
             trace.expect_addr.size(), mode_name(mode));
  endtask

  task automatic test_reset();
    int unsigned warps;
    for (int r = 0; r < 3; r++) begin
      shake_knobs();
      env.knobs.barrier_group = rng.chance(50);
      start_round(rng.between(1, NumWarps), rng.below(NumWarps));
      cycles(rng.between(20, 1500));
      reset_in_traffic(rng.between(1, 5));
      round_start = env.cycle;
      // ERR_DECODE, ERR_RELEASE and ERR_WB from the first cycle
      while (!(env.fetch.round_done() && env.neighbours_empty())) cycles(1);
      end_of_run($sformatf("reset %0d", r));
      warps = rng.between(1, NumWarps);
      run_round(warps, rng.below(NumWarps), 0, 0);
    end
  endtask

  // ==========================================================================
  // Directed programs
  // ==========================================================================

  localparam word_t CheckBase = 32'h0020_0000;

  word_t expect_addr[$];
  word_t expect_data[$];
  word_t check_next;

  // Stores every lane of a register at the next free place of the check
  // area and records the values that the program must have left there
  function automatic void store_check(ttc_program prog, int unsigned register, int unsigned lane_reg,
                                      int unsigned address_reg, int unsigned zero_reg, vec_t values);
    void'(env.gen.emit(prog, OP_IADD, address_reg, lane_reg, 0, 0, 1, check_next, FullMask, 0));
    void'(env.gen.emit(prog, OP_ST, 0, address_reg, zero_reg, register, 0, '0, FullMask, 0));
    for (int l = 0; l < NumLanes; l++) begin
      expect_addr.push_back(check_next + l);
      expect_data.push_back(values[l]);
    end
    check_next += NumLanes;
  endfunction

  function automatic vec_t splat(word_t value);
    vec_t result;
    for (int l = 0; l < NumLanes; l++) result[l] = value;
    return result;
  endfunction

  task automatic setup_run(input ttc_mode_t mode);
    write_reg(RegMode, mode_word(mode), 0);
    write_reg(RegErrEnable, 32'h1f, 0);
    write_reg(RegCntCtrl, 32'h3, 0);
    round_start = env.cycle;
    expect_addr = {};
    expect_data = {};
    check_next  = CheckBase + 32'h1_0000 * rounds_run;
  endtask

  task automatic check_expects();
    int unsigned bad;
    bad = 0;
    foreach (expect_addr[i]) begin
      if (env.unit[PORT_LSU].load(expect_addr[i]) != expect_data[i]) begin
        bad++;
        if (bad <= 8) env.model.fail($sformatf("expected 0x%08x at 0x%08x, memory holds 0x%08x", expect_data[i],
                                               expect_addr[i], env.unit[PORT_LSU].load(expect_addr[i])));
      end
    end
  endtask

  task automatic run_programs(input string what);
    while (!(env.fetch.round_done() && env.neighbours_empty())) cycles(1);
    end_of_run(what);
    check_expects();
    rounds_run++;
  endtask

  // Zero-mask writer, then a reader of its destination and a writer of its
  // sources; the block must be idle and take a mode write afterwards.
  task automatic test_zero_mask();
    ttc_program prog;
    ttc_gen     g;
    g = env.gen;
    for (int r = 0; r < 3; r++) begin
      shake_knobs();
      setup_run(pick_mode());
      for (int w = 0; w < NumWarps && w < 4; w++) begin
        prog = new();
        g.start(w);
        void'(g.emit(prog, OP_LANE, 0, 0, 0, 0, 0, '0, FullMask, 0));
        void'(g.emit(prog, OP_MOV,  1, 0, 0, 0, 1, 7, FullMask, 1));
        void'(g.emit(prog, OP_MOV,  2, 0, 0, 0, 1, 9, FullMask, 0));
        void'(g.emit(prog, OP_MOV,  5, 0, 0, 0, 1, 100, FullMask, 0));
        void'(g.emit(prog, OP_MOV,  6, 0, 0, 0, 1, 0, FullMask, 0));
        void'(g.emit(prog, OP_MOV,  3, 0, 0, 0, 1, CheckBase, FullMask, 0));
        void'(g.emit(prog, OP_IADD, 5, 1, 2, 0, 0, '0, '0, 1));
        void'(g.emit(prog, OP_IADD, 7, 5, 0, 0, 1, 1, FullMask, 1));
        void'(g.emit(prog, OP_MOV,  1, 0, 0, 0, 1, 3, FullMask, 0));
        void'(g.emit(prog, OP_IADD, 2, 2, 1, 0, 0, '0, '0, 1));
        void'(g.emit(prog, OP_IMUL, 4, 2, 1, 0, 0, '0, FullMask, 1));
        void'(g.emit(prog, OP_FADD, 5, 5, 5, 0, 0, '0, '0, 1));
        void'(g.emit(prog, OP_ST,   0, 3, 6, 1, 0, '0, '0, 0));
        void'(g.emit(prog, OP_LD,   5, 6, 0, 0, 1, 4, '0, 0));
        void'(g.emit(prog, OP_RCP,  5, 5, 0, 0, 0, '0, '0, 0));
        store_check(prog, 7, 0, 3, 6, splat(101));
        store_check(prog, 4, 0, 3, 6, splat(27));
        store_check(prog, 5, 0, 3, 6, splat(100));
        void'(g.emit(prog, OP_EXIT, 0, 0, 0, 0, 0, '0, '0, 0));
        env.fetch.fw[w].todo.push_back(prog);
      end
      run_programs("zero-mask programs");
      write_reg(RegMode, mode_word(pick_mode()), 0);
    end
    env.knobs.m_zero = 40;
    test_random(2, 0);
  endtask

  // A store whose three sources share one bank, then a load of the same
  // words from other banks. Warp 1 loads the words that warp 0 stored before
  // a barrier.
  task automatic test_mem_order();
    ttc_program  prog;
    ttc_gen      g;
    int unsigned data_reg;
    word_t       area;
    vec_t        values;
    g = env.gen;
    data_reg = (NumRegs > 8) ? 8 : 6;
    for (int r = 0; r < 4; r++) begin
      shake_knobs();
      env.knobs.barrier_group = 1;
      setup_run(pick_mode());
      for (int w = 0; w < NumWarps && w < 2; w++) begin
        area = 32'h0000_3000 + w * 32'h100;
        prog = new();
        g.start(w);
        void'(g.emit(prog, OP_LANE, 0, 0, 0, 0, 0, '0, FullMask, 0));
        void'(g.emit(prog, OP_LANE, 7, 0, 0, 0, 0, '0, FullMask, 0));
        void'(g.emit(prog, OP_MOV,  4, 0, 0, 0, 1, area, FullMask, 0));
        void'(g.emit(prog, OP_MOV,  5, 0, 0, 0, 1, area, FullMask, 0));
        void'(g.emit(prog, OP_MOV,  2, 0, 0, 0, 1, 0, FullMask, 0));
        void'(g.emit(prog, OP_IADD, data_reg, 0, 0, 0, 1, 32'h1000 * (w + 1) + r, FullMask, 0));
        void'(g.emit(prog, OP_ST,   0, 4, 0, data_reg, 0, '0, FullMask, 0));
        void'(g.emit(prog, OP_LD,   1, 5, 7, 0, 0, '0, FullMask, 0));
        for (int l = 0; l < NumLanes; l++) values[l] = 32'h1000 * (w + 1) + r + l;
        store_check(prog, 1, 0, 3, 2, values);
        void'(g.emit(prog, OP_BAR, 0, 0, 0, 0, 0, '0, FullMask, 0));
        if (w == 1) begin
          void'(g.emit(prog, OP_MOV, 5, 0, 0, 0, 1, 32'h0000_3000, FullMask, 0));
          void'(g.emit(prog, OP_LD,  1, 5, 7, 0, 0, '0, FullMask, 0));
          for (int l = 0; l < NumLanes; l++) values[l] = 32'h1000 + r + l;
          store_check(prog, 1, 0, 3, 2, values);
        end
        void'(g.emit(prog, OP_EXIT, 0, 0, 0, 0, 0, '0, '0, 0));
        env.fetch.fw[w].todo.push_back(prog);
      end
      run_programs("memory-order programs");
    end
  endtask

  // A uniform value compressed over a non-uniform register, read back as a
  // vector and a scalar, expanded by a one-lane write, and read again after
  // a change of mode in the middle of the program.
  task automatic test_compress();
    ttc_program  prog;
    ttc_gen      g;
    ttc_mode_t   mode;
    lane_mask_t  last_quad;
    int unsigned lane;
    int          stop;
    vec_t        values;
    g = env.gen;
    last_quad = '0;
    for (int l = 0; l < LanesPerQuad; l++) last_quad[NumLanes - 1 - l] = 1;
    for (int r = 0; r < 4; r++) begin
      shake_knobs();
      env.knobs.barrier_group = 0;
      mode = parse_mode("hintu,comp");
      mode.overflow_en = rng.chance(50);
      setup_run(mode);
      for (int w = 0; w < NumWarps && w < 4; w++) begin
        lane = rng.below(NumLanes);
        prog = new();
        g.start(w);
        void'(g.emit(prog, OP_LANE, 0, 0, 0, 0, 0, '0, FullMask, 0));
        void'(g.emit(prog, OP_MOV,  4, 0, 0, 0, 1, 0, FullMask, 0));
        void'(g.emit(prog, OP_MOV,  2, 0, 0, 0, 1, 0, FullMask, 0));
        void'(g.emit(prog, OP_LANE, 1, 0, 0, 0, 0, '0, FullMask, 0));
        void'(g.emit(prog, OP_MOV,  1, 0, 0, 0, 1, 500 + w, FullMask, 1));
        void'(g.emit(prog, OP_IADD, 2, 1, 0, 0, 1, 1, last_quad, 0));
        void'(g.emit(prog, OP_IADD, 3, 1, 0, 0, 1, 2, FullMask, 1));
        void'(g.emit(prog, OP_MOV,  1, 0, 0, 0, 1, 900, lane_mask_t'(1) << lane, 0));
        void'(g.emit(prog, OP_IADD, 5, 1, 0, 0, 1, 0, FullMask, 0));
        stop = prog.code.size();
        void'(g.emit(prog, OP_IADD, 6, 1, 0, 0, 1, 0, FullMask, 0));
        void'(g.emit(prog, OP_IADD, 2, 1, 4, 0, 0, '0, last_quad, !last_quad[lane]));
        for (int l = 0; l < NumLanes; l++) values[l] = last_quad[l] ? ((l == lane) ? 900 : 500 + w) : 0;
        store_check(prog, 2, 0, 7, 4, values);
        store_check(prog, 3, 0, 7, 4, splat(502 + w));
        for (int l = 0; l < NumLanes; l++) values[l] = (l == lane) ? 900 : 500 + w;
        store_check(prog, 5, 0, 7, 4, values);
        store_check(prog, 6, 0, 7, 4, values);
        void'(g.emit(prog, OP_EXIT, 0, 0, 0, 0, 0, '0, '0, 0));
        env.fetch.fw[w].todo.push_back(prog);
        env.fetch.stop_seq = stop;
      end
      while (!env.fetch.all_stopped() || !env.neighbours_empty()) cycles(1);
      wait_idle("the first half of the compression programs");
      mode = pick_mode();
      write_reg(RegMode, mode_word(mode), 0);
      env.fetch.stop_seq = -1;
      run_programs($sformatf("compression programs, second half in mode %s", mode_name(mode)));
    end
  endtask

  // Many readers of one register in flight while the SIMD ports stall, then
  // a writer of that register, which must wait for every one of them.
  task automatic test_readers();
    ttc_program  prog;
    ttc_gen      g;
    ttc_mode_t   mode;
    int unsigned readers;
    int unsigned dst;
    g = env.gen;
    for (int r = 0; r < 4; r++) begin
      shake_knobs();
      env.knobs.ready_pct[PORT_SIMD0] = 10;
      env.knobs.ready_pct[PORT_SIMD1] = 10;
      mode = pick_mode();
      if (mode_arg == "") mode.scal_mode = SCAL_HINT;
      setup_run(mode);
      for (int w = 0; w < NumWarps && w < 2; w++) begin
        prog = new();
        g.start(w);
        void'(g.emit(prog, OP_LANE, 0, 0, 0, 0, 0, '0, FullMask, 0));
        void'(g.emit(prog, OP_MOV,  2, 0, 0, 0, 1, 0, FullMask, 0));
        void'(g.emit(prog, OP_MOV,  1, 0, 0, 0, 1, 40 + w, FullMask, 0));
        readers = (NumRegs > 16) ? 12 : NumRegs - 4;
        for (int i = 0; i < 12; i++) begin
          if (i < readers) begin
            dst = 4 + i;
            void'(g.emit(prog, OP_IADD, dst, 1, 0, 0, 1, i, FullMask, rng.chance(50)));
          end else begin
            void'(g.emit(prog, OP_MOV, 3, 0, 0, 0, 1, CheckBase - 32'h1000 + 64 * i, FullMask, 0));
            void'(g.emit(prog, OP_ST, 0, 3, 0, 1, 0, '0, FullMask, 0));
          end
        end
        void'(g.emit(prog, OP_MOV, 1, 0, 0, 0, 1, 70, FullMask, 0));
        void'(g.emit(prog, OP_IADD, 1, 1, 0, 0, 1, 1, FullMask, 1));
        for (int i = 0; i < 12 && i < readers; i++) store_check(prog, 4 + i, 0, 3, 2, splat(40 + w + i));
        store_check(prog, 1, 0, 3, 2, splat(71));
        void'(g.emit(prog, OP_EXIT, 0, 0, 0, 0, 0, '0, '0, 0));
        env.fetch.fw[w].todo.push_back(prog);
      end
      run_programs("reader programs");
    end
  endtask

  // Scalar-set work with truthful hints and full masks. The random rounds
  // print the scalar issue rate. The scalar part of the peak stream, run by
  // every warp, must then issue on the scalar slot in every cycle of the
  // window, with overflow forbidden and allowed.
  task automatic test_scalar_rate();
    ttc_knobs k;
    ttc_mode_t mode;
    logic [31:0] issued;
    logic        error;
    longint      span;
    k = env.knobs;
    k.w_vector = 0;
    k.w_sfu = 0;
    k.w_mem = 0;
    k.w_nop = 0;
    k.w_bar = 0;
    k.m_full = 100;
    k.m_partial = 0;
    k.m_single = 0;
    k.m_quad = 0;
    k.m_zero = 0;
    k.pct_hint = 100;
    k.pct_uniform_reg = 100;
    k.pct_lane_source = 0;
    k.pct_dump = 0;
    k.length_min = 100;
    k.length_max = 200;
    for (int r = 0; r < 2; r++) begin
      for (int p = 0; p < 4; p++) k.ready_pct[p] = 100;
      k.burst_pct = 0;
      k.pct_present = 100;
      k.fast_credit = 1;
      k.pct_wb_send = 100;
      mode = parse_mode(mode_arg == "" ? "hint" : mode_arg);
      mode.overflow_en = r;
      setup_run(mode);
      queue_programs(NumWarps, 0);
      while (!(env.fetch.round_done() && env.neighbours_empty())) cycles(1);
      span = env.cycle - round_start;
      apb_read(RegCntBase + 12'(8 * CNT_ISSUE_SCA), issued, error);
      $display("scalar issue rate, mode %s: %0d scalar issues in %0d cycles (%0.3f per cycle)",
               mode_name(mode), issued, span, real'(issued) / real'(span));
      end_of_run("scalar-only programs");
      rounds_run++;
    end

    // peak of the scalar slot
    mode = parse_mode("hintu,comp");
    peak_round(mode, 0, 120, 0, "scalar-only stream");
    mode.overflow_en = 1;
    peak_round(mode, 0, 120, 0, "scalar-only stream");
  endtask

  // ==========================================================================
  // Port monitor
  // ==========================================================================

  // Vector collectors in use at the end of the previous cycle, counted from
  // the ports. An issued instruction that cannot be on a scalar pipeline holds
  // one until its dispatch. Scalar-eligible instructions are left out, so
  // with overflow allowed the count is a lower bound.
  ttc_instr    vector_held[$];
  int unsigned vector_peak;
  longint      vector_full_cycle;
  longint      release_cycles[NumWarps][$];
  longint      credit_cycles[NumWarps][$];
  longint      done_cycles[NumWarps][$];
  longint      queue_full_cycle;
  ttc_wb_t     port_history[NumWbPorts][$];

  // Subarrays written by the head of a full writeback queue, per cycle
  logic [NumBanks*NumQuads-1:0] queued_writes[longint];

  function automatic logic [NumBanks*NumQuads-1:0] result_subarrays(ttc_wb_t result);
    logic [NumBanks*NumQuads-1:0] subarrays;
    quad_mask_t quads;
    int unsigned bank;
    quads = lane_quads(result.mask);
    if (result.mask == FullMask && env.model.mode.compress_en && is_uniform_vec(result.data, FullMask)) quads = 1;
    bank = reg_bank(result.warp, result.dst);
    subarrays = '0;
    for (int q = 0; q < NumQuads; q++) subarrays[bank * NumQuads + q] = quads[q];
    return subarrays;
  endfunction

  function automatic void monitor_reset();
    vector_held = {};
    env.model.fresh = {};
    for (int w = 0; w < NumWarps; w++) begin
      release_cycles[w] = {};
      credit_cycles[w]  = {};
      done_cycles[w]    = {};
    end
    for (int p = 0; p < NumWbPorts; p++) port_history[p] = {};
    vector_full_cycle = -1;
    queue_full_cycle  = -1;
  endfunction

  // Called at the falling edge, after the environment has sampled the cycle
  function automatic void monitor(bit resetting);
    ttc_instr    ins;
    int unsigned sfu_held;
    int unsigned mem_held;
    if (resetting) begin
      monitor_reset();
      return;
    end

    // collectors
    while (env.model.fresh.size() != 0) begin
      ins = env.model.fresh.pop_front();
      if (!ins.retires_at_issue() && !ins.eligible) vector_held.push_back(ins);
    end
    for (int i = vector_held.size() - 1; i >= 0; i--) begin
      if (vector_held[i].dispatched && vector_held[i].dispatch_cycle < env.cycle) vector_held.delete(i);
    end
    sfu_held = 0;
    mem_held = 0;
    foreach (vector_held[i]) begin
      if (vector_held[i].cls() == CLS_SFU) sfu_held++;
      if (vector_held[i].cls() == CLS_MEM) mem_held++;
    end
    if (vector_held.size() > TtcCfg.NumVcu) begin
      env.model.fail($sformatf("%0d vector-path instructions issued and not dispatched, more than the %0d vector collectors",
                               vector_held.size(), TtcCfg.NumVcu));
    end
    if (sfu_held > TtcCfg.SfuCap) env.model.fail($sformatf("%0d SFU instructions in vector collectors", sfu_held));
    if (mem_held > TtcCfg.LsuCap) env.model.fail($sformatf("%0d memory instructions in vector collectors", mem_held));
    if (vector_held.size() > vector_peak) vector_peak = vector_held.size();
    if (vector_held.size() == TtcCfg.NumVcu) vector_full_cycle = env.cycle - 1;

    // releases, credits and warp ends
    for (int w = 0; w < NumWarps; w++) begin
      if (env.driven.bar_release[w]) release_cycles[w].push_back(env.cycle);
      if (out_bus.dec_credit[w]) credit_cycles[w].push_back(env.cycle);
      if (out_bus.warp_done[w]) done_cycles[w].push_back(env.cycle);
    end

    // writeback queues: a port that refuses a result holds the last two it took
    for (int p = 0; p < NumWbPorts; p++) begin
      if (!env.driven.wb_valid[p]) continue;
      if (out_bus.wb_ready[p]) begin
        port_history[p].push_back(env.driven.wb[p]);
        if (port_history[p].size() > TtcCfg.WbQueueDepth) void'(port_history[p].pop_front());
      end else begin
        queue_full_cycle = env.cycle;
        if (port_history[p].size() == TtcCfg.WbQueueDepth) begin
          if (!queued_writes.exists(env.cycle)) queued_writes[env.cycle] = '0;
          queued_writes[env.cycle] |= result_subarrays(port_history[p][0]);
        end
      end
    end
  endfunction

  // ==========================================================================
  // Issue slots
  // ==========================================================================

  // Issues per slot and cycle, from the instructions issued since the
  // counters were last cleared. An issue is seen through the credit of the
  // next cycle. Retire-at-issue and overflow issues use the vector slot. An
  // issue beside an owed credit of its warp can leave its cycle open, and is
  // then left out.
  int unsigned slot_vector[longint];
  int unsigned slot_scalar[longint];

  function automatic bit on_scalar_slot(ttc_instr ins);
    return ins.eligible && !ins.dispatched;
  endfunction

  function automatic void tally_slots();
    ttc_instr ins;
    slot_vector.delete();
    slot_scalar.delete();
    foreach (env.model.window[i]) begin
      ins = env.model.window[i];
      if (!ins.issue_exact) continue;
      if (on_scalar_slot(ins)) begin
        if (!slot_scalar.exists(ins.issue_cycle)) slot_scalar[ins.issue_cycle] = 0;
        slot_scalar[ins.issue_cycle]++;
      end else begin
        if (!slot_vector.exists(ins.issue_cycle)) slot_vector[ins.issue_cycle] = 0;
        slot_vector[ins.issue_cycle]++;
      end
    end
  endfunction

  // At most one issue per slot and cycle (interface specification, Section 6.1)
  function automatic void check_slots();
    tally_slots();
    foreach (slot_vector[c]) begin
      if (slot_vector[c] > 1) env.model.fail($sformatf("%0d issues on the vector slot in cycle %0d", slot_vector[c], c));
    end
    foreach (slot_scalar[c]) begin
      if (slot_scalar[c] > 1) env.model.fail($sformatf("%0d issues on the scalar slot in cycle %0d", slot_scalar[c], c));
    end
  endfunction

  // The directed programs name registers and warps of the full configuration
  function automatic bit full_size(string what);
    if (NumWarps == TtcCfgFull.NumWarps && NumRegs == TtcCfgFull.NumRegs) return 1;
    env.model.fail($sformatf("%s is written for the full configuration", what));
    return 0;
  endfunction

  // A case counter that stayed at zero fails the test, because the run did
  // not reach the case it is named after.
  function automatic void require_case(string what, int unsigned count);
    $display("  case %s: %0d", what, count);
    if (count == 0) env.model.fail($sformatf("case not reached: %s", what));
  endfunction

  function automatic bit is_subnormal(word_t value);
    return value[30:23] == 8'h00 && value[22:0] != '0;
  endfunction

  function automatic bit touches_subnormal(ttc_instr ins);
    logic [NumSrc-1:0] regs;
    int unsigned count;
    if (!op_is_fp(ins.op)) return 0;
    count = op_num_src(ins.op);
    for (int l = 0; l < NumLanes; l++) begin
      if (!ins.mask[l]) continue;
      for (int k = 0; k < NumSrc; k++) if (k < count && is_subnormal(ins.operand[k][l])) return 1;
      if (ins.op < OP_FCMP_EQ && ins.op != OP_F2I && ins.op != OP_F2U && is_subnormal(ins.result[l])) return 1;
    end
    return 0;
  endfunction

  // Registers of a warp that fall in one bank
  function automatic void bank_regs(int unsigned w, int unsigned bank, ref int unsigned regs[$]);
    regs = {};
    for (int r = 0; r < NumRegs; r++) if (reg_bank(warp_t'(w), reg_t'(r)) == bank_t'(bank)) regs.push_back(r);
  endfunction

  // Program shape, mix, masks and operands back to their defaults
  function automatic void default_mix();
    ttc_knobs k;
    ttc_knobs d;
    k = env.knobs;
    d = new();
    k.bank0_only      = d.bank0_only;
    k.w_scalar_int    = d.w_scalar_int;
    k.w_scalar_fp     = d.w_scalar_fp;
    k.w_vector        = d.w_vector;
    k.w_sfu           = d.w_sfu;
    k.w_mem           = d.w_mem;
    k.w_nop           = d.w_nop;
    k.w_bar           = d.w_bar;
    k.m_full          = d.m_full;
    k.m_partial       = d.m_partial;
    k.m_single        = d.m_single;
    k.m_quad          = d.m_quad;
    k.m_zero          = d.m_zero;
    k.pct_hint        = d.pct_hint;
    k.pct_uniform_reg = d.pct_uniform_reg;
    k.pct_lane_source = d.pct_lane_source;
    k.pct_dump        = d.pct_dump;
  endfunction

  // Neighbours always ready, fetch always presenting, results returned at once
  function automatic void steady_knobs();
    ttc_knobs k;
    k = env.knobs;
    for (int p = 0; p < 4; p++) begin
      k.ready_pct[p]   = 100;
      k.latency_min[p] = 1;
      k.latency_max[p] = 3;
    end
    k.burst_pct     = 0;
    k.pct_borrow    = 0;
    k.pct_wb_send   = 100;
    k.pct_present   = 100;
    k.pct_same_warp = 40;
    k.fast_credit   = 1;
    k.pct_launch    = 100;
    k.release_max   = 0;
    k.pct_early     = 0;
    k.barrier_group = 0;
  endfunction

  // ==========================================================================
  // Peak issue rate
  // ==========================================================================

  localparam int unsigned PeakWindow  = 1024;
  localparam int unsigned PeakSettle  = 32;
  localparam int unsigned PeakSources = 4;
  localparam int unsigned PeakDests   = 24;

  // Set-up and body of one warp of the peak stream. A vector warp reads
  // registers 1 to 4, which are not uniform, with its active lanes in quads
  // 1 to 3. A scalar warp reads the U-tagged registers 1 to 4 with an
  // immediate. Every body instruction writes the next of 24 destinations
  // and reads only set-up registers, so no instruction of the body depends
  // on another. A barrier ends the set-up.
  function automatic ttc_program peak_program(int unsigned w, bit scalar, int unsigned length,
                                              bit full_vector);
    ttc_program prog;
    ttc_gen     g;
    lane_mask_t mask;
    logic [OpWidth-1:0] vector_ops[10];
    logic [OpWidth-1:0] scalar_ops[18];
    logic [OpWidth-1:0] op;
    int unsigned src;
    int unsigned dst;
    word_t       imm;
    vector_ops = '{OP_AND, OP_OR, OP_XOR, OP_SHL, OP_SHR, OP_SRA, OP_IADD, OP_IMUL, OP_UMAX, OP_FADD};
    scalar_ops = '{OP_IADD, OP_ISUB, OP_IMUL, OP_IMIN, OP_IMAX, OP_UMIN, OP_UMAX, OP_ICMP_LT, OP_ICMP_ULE,
                   OP_FADD, OP_FSUB, OP_FMUL, OP_FMIN, OP_FMAX, OP_FCMP_LT, OP_FCMP_NE, OP_F2I, OP_I2F};
    g = env.gen;
    prog = new();
    g.start(w);
    mask = FullMask;
    if (!full_vector) for (int l = 0; l < LanesPerQuad; l++) mask[l] = 0;

    // set-up: registers 1 to 4 fall in every bank once
    if (scalar) begin
      for (int s = 1; s <= PeakSources; s++) begin
        imm = rng.chance(50) ? 32'h3f80_0000 + (rng.word() & 32'h007f_ffff) : rng.word();
        void'(g.emit(prog, OP_MOV, s, 0, 0, 0, 1, imm, FullMask, 0));
      end
    end else begin
      void'(g.emit(prog, OP_LANE, 0, 0, 0, 0, 0, '0, FullMask, 0));
      for (int s = 1; s <= PeakSources; s++) begin
        void'(g.emit(prog, OP_IMUL, s, 0, 0, 0, 1, rng.word() | 1, FullMask, 0));
      end
    end
    void'(g.emit(prog, OP_BAR, 0, 0, 0, 0, 0, '0, FullMask, 0));

    // body
    for (int i = 0; i < length; i++) begin
      dst = 8 + (i % PeakDests);
      src = 1 + (i % PeakSources);
      if (scalar) begin
        op  = scalar_ops[rng.below(18)];
        imm = op_is_fp(op) ? 32'h4000_0000 + (rng.word() & 32'h007f_ffff) : rng.word();
        void'(g.emit(prog, op, dst, src, 0, 0, op_num_src(op) > 1, imm, FullMask, rng.chance(50)));
      end else begin
        op = vector_ops[rng.below(10)];
        if (i % 2 == 0) begin
          void'(g.emit(prog, op, dst, src, 1 + ((i + 1) % PeakSources), 0, 0, '0, mask, 0));
        end else begin
          void'(g.emit(prog, op, dst, src, 0, 0, 1, rng.word(), mask, 0));
        end
      end
    end
    void'(g.emit(prog, OP_EXIT, 0, 0, 0, 0, 0, '0, '0, 0));
    return prog;
  endfunction

  // Runs the peak stream and checks that every cycle of the window holds an
  // issue on each slot that the stream feeds
  task automatic peak_round(input ttc_mode_t mode, input bit with_vector, input int unsigned length,
                            input bit full_vector, input string what);
    ttc_program  progs[NumWarps];
    int unsigned setup[NumWarps];
    longint      start;
    longint      first_issue;
    int unsigned vector_hits;
    int unsigned scalar_hits;
    int unsigned both;
    int unsigned shown;
    bit          need_vector;
    if (!full_size("the peak stream")) return;
    steady_knobs();
    env.knobs.barrier_group = 1;
    setup_run(mode);
    for (int w = 0; w < NumWarps; w++) begin
      progs[w] = peak_program(w, !with_vector || w >= NumWarps / 2, length, full_vector);
      foreach (progs[w].code[i]) if (progs[w].code[i].op == OP_BAR) setup[w] = i + 1;
      env.fetch.fw[w].todo.push_back(progs[w]);
    end

    // every warp is launched before any slot goes out, so that one barrier
    // holds them all
    env.fetch.stop_seq = 0;
    while (!env.fetch.all_stopped()) cycles(1);
    env.fetch.stop_seq = -1;
    while (!(env.fetch.round_done() && env.neighbours_empty())) cycles(1);

    // fill: until the barrier releases the last warp, and the settling cycles
    start = 0;
    first_issue = -1;
    for (int w = 0; w < NumWarps; w++) begin
      ttc_instr bar;
      longint   released;
      bar = progs[w].code[setup[w] - 1];
      released = -1;
      for (int k = 0; k < release_cycles[w].size(); k++) begin
        if (bar.issued && release_cycles[w][k] > bar.issue_cycle) begin
          released = release_cycles[w][k];
          break;
        end
      end
      if (released < 0) env.model.fail($sformatf("warp %0d was never released from the barrier of the set-up", w));
      if (released > start) start = released;
      if (first_issue < 0 || progs[w].code[0].issue_cycle < first_issue) first_issue = progs[w].code[0].issue_cycle;
    end
    start += PeakSettle;
    need_vector = with_vector;
    tally_slots();
    vector_hits = 0;
    scalar_hits = 0;
    both        = 0;
    shown       = 0;
    for (longint c = start; c < start + PeakWindow; c++) begin
      bit v;
      bit s;
      v = slot_vector.exists(c);
      s = slot_scalar.exists(c);
      vector_hits += v;
      scalar_hits += s;
      if ((v || !need_vector) && s) both++;
      else if (shown < 16) begin
        shown++;
        $display("  cycle %0d: %s slot empty", c, !s ? (need_vector && !v ? "vector and scalar" : "scalar") : "vector");
      end
    end
    if (verbose) begin
      for (longint b = first_issue; b < env.cycle; b += 64) begin
        int unsigned v;
        int unsigned sc;
        v = 0;
        sc = 0;
        for (longint c = b; c < b + 64; c++) begin
          v += slot_vector.exists(c);
          sc += slot_scalar.exists(c);
        end
        $display("  cycles %0d to %0d: vector issues %0d, scalar issues %0d", b, b + 63, v, sc);
      end
    end
    $display("peak rate, %s, mode %s: window %0d to %0d (fill %0d cycles), vector issues %0d, scalar issues %0d, cycles with every slot issuing %0d of %0d",
             what, mode_name(mode), start, start + PeakWindow - 1, start - first_issue, vector_hits, scalar_hits,
             both, PeakWindow);
    if (both != PeakWindow) begin
      env.model.fail($sformatf("peak rate not reached: %0d of %0d cycles of the window issued on every slot",
                               both, PeakWindow));
    end
    end_of_run(what);
    rounds_run++;
  endtask

  task automatic test_peak_rate();
    ttc_mode_t mode;
    bit        full_vector;
    full_vector = $test$plusargs("full_vector");
    mode = parse_mode(mode_arg == "" ? "hintu,comp" : mode_arg);
    peak_round(mode, 1, 120, full_vector, "vector and scalar stream");
  endtask

  // ==========================================================================
  // Corner case: partial-mask write to a U register and its reader
  // ==========================================================================

  class expand_pair;
    ttc_instr writer;
    ttc_instr reader;
    bit       scalar;
    bit       older;
  endclass

  expand_pair expand_pairs[$];

  // A random partial mask, and a nonempty part of the lanes it leaves out
  // or of the lanes it holds
  function automatic lane_mask_t partial_mask();
    lane_mask_t mask;
    do mask = lane_mask_t'(rng.next()); while (mask == '0 || mask == FullMask);
    return mask;
  endfunction

  function automatic lane_mask_t part_of(lane_mask_t lanes);
    lane_mask_t part;
    do part = lanes & lane_mask_t'(rng.next()); while (part == '0);
    return part;
  endfunction

  // Each warp writes a uniform value to a register of bank 0, then a partial
  // value that expands it, with a reader older or younger than that write.
  // The reader is a vector instruction or a hinted scalar one, whose mask is
  // uniform over the register. Every value is stored and compared with the
  // value worked out here from the masks.
  function automatic ttc_program expand_program(int unsigned w, bit scalar, bit older, int unsigned repeats);
    ttc_program  prog;
    ttc_gen      g;
    int unsigned pool[$];
    int unsigned others[$];
    int unsigned target;
    int unsigned result;
    int unsigned after;
    word_t       old_value;
    word_t       new_value;
    lane_mask_t  mask;
    lane_mask_t  read_mask;
    vec_t        merged;
    vec_t        seen;
    ttc_instr    writer;
    ttc_instr    reader;
    expand_pair  pair;
    g = env.gen;
    prog = new();
    g.start(w);
    bank_regs(w, 0, pool);
    others = {};
    for (int r = 3; r < NumRegs; r++) begin
      bit in_pool;
      in_pool = 0;
      foreach (pool[i]) in_pool |= pool[i] == r;
      if (!in_pool) others.push_back(r);
    end
    // registers 0 to 2: lane index, zero and the store address
    void'(g.emit(prog, OP_LANE, 0, 0, 0, 0, 0, '0, FullMask, 0));
    void'(g.emit(prog, OP_MOV,  1, 0, 0, 0, 1, 0, FullMask, 0));
    for (int i = 0; i < repeats; i++) begin
      target    = pool[i % pool.size()];
      if (target < 3) target = pool[(i + 1) % pool.size()];
      result    = others[(2 * i) % others.size()];
      after     = others[(2 * i + 1) % others.size()];
      old_value = 32'h0100_0000 * (w + 1) + 32'h10 * i;
      new_value = old_value + 5;
      mask      = partial_mask();
      read_mask = scalar ? (rng.chance(50) ? part_of(mask) : part_of(~mask)) : FullMask;
      for (int l = 0; l < NumLanes; l++) merged[l] = mask[l] ? new_value : old_value;

      // the result register holds lane indices where the reader leaves it
      void'(g.emit(prog, OP_LANE, result, 0, 0, 0, 0, '0, FullMask, 0));
      void'(g.emit(prog, OP_MOV, target, 0, 0, 0, 1, old_value, FullMask, 0));
      if (older) begin
        reader = scalar ? g.emit(prog, OP_IADD, result, target, 0, 0, 1, 0, read_mask, 1)
                        : g.emit(prog, OP_OR, result, target, 0, 0, 1, 0, read_mask, 0);
        writer = g.emit(prog, OP_MOV, target, 0, 0, 0, 1, new_value, mask, 0);
        for (int l = 0; l < NumLanes; l++) seen[l] = read_mask[l] ? old_value : l;
      end else begin
        writer = g.emit(prog, OP_MOV, target, 0, 0, 0, 1, new_value, mask, 0);
        reader = scalar ? g.emit(prog, OP_IADD, result, target, 0, 0, 1, 0, read_mask, 1)
                        : g.emit(prog, OP_OR, result, target, 0, 0, 1, 0, read_mask, 0);
        for (int l = 0; l < NumLanes; l++) seen[l] = read_mask[l] ? merged[l] : l;
      end
      void'(g.emit(prog, OP_OR, after, target, 0, 0, 1, 0, FullMask, 0));
      pair        = new();
      pair.writer = writer;
      pair.reader = reader;
      pair.scalar = scalar;
      pair.older  = older;
      expand_pairs.push_back(pair);
      store_check(prog, result, 0, 2, 1, seen);
      store_check(prog, after, 0, 2, 1, merged);
    end
    void'(g.emit(prog, OP_EXIT, 0, 0, 0, 0, 0, '0, '0, 0));
    return prog;
  endfunction

  // The reader and the write cannot overlap on one register, because the
  // hazard rules hold the younger of the two. The case counts when they
  // came as close as the rules allow: a younger reader that was in its
  // warp's buffer before the writer's result reached the block and issued
  // after it, so it waited through the expansion; or a writer that was in the
  // buffer when the older reader issued, so it waited while the reader's
  // source was not yet captured, which takes two cycles after issue.
  task automatic test_expand_reader();
    string       modes[3];
    int unsigned hits[2][2];
    int unsigned delayed;
    ttc_mode_t   mode;
    if (!full_size("test expand_reader")) return;
    modes = '{"hintu,comp", "hint,comp", "hintu"};
    for (int s = 0; s < 2; s++) for (int o = 0; o < 2; o++) hits[s][o] = 0;
    delayed = 0;
    for (int r = 0; r < 3; r++) begin
      shake_knobs();
      env.knobs.barrier_group   = 0;
      env.knobs.bank0_only      = 1;
      env.knobs.pct_uniform_reg = 80;
      env.knobs.m_full          = 70;
      env.knobs.m_partial       = 30;
      mode = parse_mode(mode_arg == "" ? modes[r] : mode_arg);
      mode.overflow_en = 0;
      setup_run(mode);
      expand_pairs = {};
      for (int w = 0; w < NumWarps; w++) begin
        if (w < 8) env.fetch.fw[w].todo.push_back(expand_program(w, w % 2, (w / 2) % 2, 6));
        else       env.fetch.fw[w].todo.push_back(env.gen.make_program(w, 0));
      end
      run_programs($sformatf("expansion programs in mode %s", mode_name(mode)));
      foreach (expand_pairs[i]) begin
        expand_pair pair;
        pair = expand_pairs[i];
        if (!pair.writer.issued || !pair.reader.issued) continue;
        if (pair.older) begin
          if (pair.writer.accept_cycle >= 0 && pair.writer.accept_cycle <= pair.reader.issue_cycle &&
              pair.writer.issue_cycle > pair.reader.issue_cycle + 1) hits[pair.scalar][1]++;
          if (!pair.scalar && pair.reader.dispatch_cycle > pair.reader.issue_cycle + 3) delayed++;
        end else begin
          if (pair.writer.act_exp == 0) continue;
          if (pair.reader.accept_cycle >= 0 && pair.reader.accept_cycle <= pair.writer.wb_cycle &&
              pair.reader.issue_cycle > pair.writer.wb_cycle) hits[pair.scalar][0]++;
        end
      end
    end
    require_case("vector reader younger than the expanding write", hits[0][0]);
    require_case("scalar reader younger than the expanding write", hits[1][0]);
    require_case("vector reader older than the expanding write", hits[0][1]);
    require_case("scalar reader older than the expanding write", hits[1][1]);
    $display("  older vector readers dispatched late by bank contention: %0d", delayed);
  endtask

  // ==========================================================================
  // Corner case: every scalar collector busy
  // ==========================================================================

  // Warps of scalar-set work with U-tagged sources in bank 0, where the
  // compressed results of every warp are written too, so that scalar reads
  // wait and the scalar collectors fill. The directed part feeds binary32
  // subnormals to hinted instructions and reads every result with a vector
  // instruction, so that each one is compared at a SIMD port whichever path
  // made it. With overflow allowed the case is an
  // overflow issue, which the specification permits only with no scalar
  // collector free. With overflow forbidden it is STALL_SCU, the counter of
  // cycles in which eligible work lacked only a scalar collector.
  function automatic ttc_program subnormal_program(int unsigned w, int unsigned length);
    ttc_program  prog;
    ttc_gen      g;
    int unsigned pool[$];
    int unsigned others[$];
    word_t       values[6];
    logic [OpWidth-1:0] ops[8];
    logic [OpWidth-1:0] op;
    int unsigned dst;
    int unsigned a;
    int unsigned b;
    values = '{32'h0000_0001, 32'h807f_ffff, 32'h0040_0000, 32'h0080_0000, 32'h8080_0001, 32'h3f00_0000};
    ops    = '{OP_FADD, OP_FSUB, OP_FMUL, OP_FFMA, OP_FMIN, OP_FMAX, OP_FCMP_LT, OP_F2I};
    g = env.gen;
    prog = new();
    g.start(w);
    bank_regs(w, 0, pool);
    while (pool[0] < 4) void'(pool.pop_front());
    others = {};
    for (int r = 4; r < NumRegs; r++) if (reg_bank(warp_t'(w), reg_t'(r)) != '0) others.push_back(r);
    void'(g.emit(prog, OP_LANE, 0, 0, 0, 0, 0, '0, FullMask, 0));
    void'(g.emit(prog, OP_MOV,  1, 0, 0, 0, 1, 0, FullMask, 0));
    for (int i = 0; i < 6; i++) void'(g.emit(prog, OP_MOV, pool[i], 0, 0, 0, 1, values[i], FullMask, 1));
    for (int i = 0; i < length; i++) begin
      op  = ops[rng.below(8)];
      a   = pool[rng.below(6)];
      b   = pool[rng.below(6)];
      dst = pool[6 + rng.below(pool.size() - 6)];
      void'(g.emit(prog, op, dst, a, b, pool[rng.below(6)], 0, '0, FullMask, 1));
      // a vector read shows every result at a port, whichever path made it
      void'(g.emit(prog, OP_OR, others[i % others.size()], dst, 0, 0, 1, 0, FullMask, 0));
      if (i % 8 == 7) begin
        void'(g.emit(prog, OP_IADD, 3, 0, 0, 0, 1, DumpBase + w * NumRegs * NumLanes + i * NumLanes, FullMask, 0));
        void'(g.emit(prog, OP_ST, 0, 3, 1, dst, 0, '0, FullMask, 0));
      end
    end
    void'(g.emit(prog, OP_EXIT, 0, 0, 0, 0, 0, '0, '0, 0));
    return prog;
  endfunction

  task automatic test_scalar_busy();
    ttc_mode_t   mode;
    logic [31:0] stalls;
    logic        error;
    int unsigned overflow_fp[2];
    int unsigned scalar_fp[2];
    int unsigned stalled[2];
    int unsigned overflowed;
    if (!full_size("test scalar_busy")) return;
    overflow_fp = '{0, 0};
    scalar_fp   = '{0, 0};
    stalled     = '{0, 0};
    overflowed  = 0;
    for (int r = 0; r < 4; r++) begin
      shake_knobs();
      for (int p = 0; p < 4; p++) env.knobs.ready_pct[p] = 100;
      env.knobs.burst_pct       = 0;
      env.knobs.barrier_group   = 0;
      env.knobs.bank0_only      = 1;
      env.knobs.pct_uniform_reg = 90;
      env.knobs.pct_hint        = 100;
      env.knobs.pct_lane_source = 10;
      env.knobs.m_full          = 90;
      env.knobs.m_zero          = 0;
      env.knobs.w_scalar_fp     = 40;
      env.knobs.w_scalar_int    = 30;
      env.knobs.w_vector        = 4;
      env.knobs.w_sfu           = 2;
      env.knobs.w_mem           = 2;
      env.knobs.w_bar           = 0;
      env.knobs.pct_dump        = 100;
      env.knobs.pct_present     = 100;
      env.knobs.fast_credit     = 1;
      mode = parse_mode("hintu,comp");
      mode.overflow_en = r < 2;
      mode.ftz         = r % 2;
      setup_run(mode);
      for (int w = 0; w < NumWarps; w++) begin
        if (w % 4 == 0) env.fetch.fw[w].todo.push_back(subnormal_program(w, 60));
        else            env.fetch.fw[w].todo.push_back(env.gen.make_program(w, 0));
      end
      while (!(env.fetch.round_done() && env.neighbours_empty())) cycles(1);
      apb_read(RegCntBase + 12'(8 * CNT_STALL_SCU), stalls, error);
      foreach (env.model.window[i]) begin
        ttc_instr ins;
        ins = env.model.window[i];
        if (!ins.eligible) continue;
        if (ins.dispatched) begin
          overflowed++;
          if (touches_subnormal(ins)) overflow_fp[mode.ftz]++;
        end else if (touches_subnormal(ins)) begin
          scalar_fp[mode.ftz]++;
        end
      end
      if (!mode.overflow_en && !error) stalled[mode.ftz] += stalls;
      $display("  round %0d, mode %s: STALL_SCU %0d", r, mode_name(mode), stalls);
      end_of_run($sformatf("scalar-busy programs in mode %s", mode_name(mode)));
      rounds_run++;
    end
    require_case("overflow issues with overflow allowed", overflowed);
    require_case("overflow issues of binary32 work on subnormals, IEEE subnormals", overflow_fp[0]);
    require_case("overflow issues of binary32 work on subnormals, flushed subnormals", overflow_fp[1]);
    require_case("scalar-pipeline binary32 work on subnormals, IEEE subnormals", scalar_fp[0]);
    require_case("scalar-pipeline binary32 work on subnormals, flushed subnormals", scalar_fp[1]);
    require_case("STALL_SCU cycles with overflow forbidden, IEEE subnormals", stalled[0]);
    require_case("STALL_SCU cycles with overflow forbidden, flushed subnormals", stalled[1]);
  endtask

  // ==========================================================================
  // Corner case: barrier release with scalar work in flight
  // ==========================================================================

  // Each warp issues hinted scalar work, then BAR, then reads the scalar
  // results on both paths. The barrier unit releases in the first cycle the
  // arrive bit allows, two cycles after BAR issues. A scalar instruction
  // makes its pipeline request from its collector no earlier than 3 cycles
  // after issue and has a result no earlier than 7 (interface
  // specification, Section 11). A release within 3 cycles of its issue
  // therefore finds it in a collector, and within 6 cycles in a collector
  // or a pipeline.
  function automatic ttc_program barrier_program(int unsigned w, int unsigned phases);
    ttc_program  prog;
    ttc_gen      g;
    int unsigned first;
    word_t       base;
    vec_t        values;
    logic [OpWidth-1:0] ops[4];
    ops = '{OP_IADD, OP_IMUL, OP_ISUB, OP_UMAX};
    g = env.gen;
    prog = new();
    g.start(w);
    void'(g.emit(prog, OP_LANE, 0, 0, 0, 0, 0, '0, FullMask, 0));
    void'(g.emit(prog, OP_MOV,  1, 0, 0, 0, 1, 0, FullMask, 0));
    void'(g.emit(prog, OP_MOV,  3, 0, 0, 0, 1, 100 + w, FullMask, 1));
    void'(g.emit(prog, OP_MOV,  4, 0, 0, 0, 1, 7, FullMask, 1));
    base = 100 + w;
    for (int p = 0; p < phases; p++) begin
      first = 8 + 4 * (p % 4);
      for (int i = 0; i < 3; i++) begin
        void'(g.emit(prog, ops[(p + i) % 4], first + i, 3, 4, 0, 0, '0, FullMask, 1));
      end
      void'(g.emit(prog, OP_BAR, 0, 0, 0, 0, 0, '0, FullMask, 0));
      // both paths read the results
      void'(g.emit(prog, OP_IADD, first + 3, first, first + 1, 0, 0, '0, FullMask, 1));
      void'(g.emit(prog, OP_XOR, 5, first + 2, 0, 0, 1, 32'h55, FullMask, 0));
      void'(g.emit(prog, OP_IADD, 3, 3, 0, 0, 1, 1, FullMask, 1));
      for (int l = 0; l < NumLanes; l++) values[l] = alu_lane(ops[(p + 2) % 4], 0, 0, base, 7, 0, l) ^ 32'h55;
      store_check(prog, 5, 0, 2, 1, values);
      for (int l = 0; l < NumLanes; l++) begin
        values[l] = alu_lane(ops[p % 4], 0, 0, base, 7, 0, l) + alu_lane(ops[(p + 1) % 4], 0, 0, base, 7, 0, l);
      end
      store_check(prog, first + 3, 0, 2, 1, values);
      base++;
    end
    void'(g.emit(prog, OP_EXIT, 0, 0, 0, 0, 0, '0, '0, 0));
    return prog;
  endfunction

  task automatic test_barrier_scalar();
    ttc_mode_t   mode;
    int unsigned in_collector;
    int unsigned in_flight;
    int unsigned releases;
    if (!full_size("test barrier_scalar")) return;
    in_collector = 0;
    in_flight    = 0;
    releases     = 0;
    for (int r = 0; r < 4; r++) begin
      shake_knobs();
      steady_knobs();
      env.knobs.barrier_group = r % 2;
      mode = parse_mode(r < 2 ? "hintu,comp" : "hint");
      mode.overflow_en = 0;
      setup_run(mode);
      for (int w = 0; w < NumWarps; w++) env.fetch.fw[w].todo.push_back(barrier_program(w, 6));
      run_programs($sformatf("barrier programs, %s barrier, mode %s", (r % 2) ? "group" : "solo", mode_name(mode)));
      for (int w = 0; w < NumWarps; w++) begin
        ttc_instr code[$];
        code = env.model.warp[w].code;
        foreach (code[i]) begin
          longint released;
          if (code[i].op != OP_BAR || !code[i].issued) continue;
          released = -1;
          for (int k = 0; k < release_cycles[w].size(); k++) begin
            if (release_cycles[w][k] > code[i].issue_cycle) begin
              released = release_cycles[w][k];
              break;
            end
          end
          if (released < 0) continue;
          releases++;
          for (int j = i - 1; j >= 0 && j >= i - 3; j--) begin
            if (!on_scalar_slot(code[j])) continue;
            if (released <= code[j].issue_cycle + 3) in_collector++;
            else if (released <= code[j].issue_cycle + 6) in_flight++;
          end
        end
      end
    end
    $display("  releases after BAR: %0d", releases);
    require_case("release with scalar work of the warp in a collector", in_collector);
    require_case("release with scalar work of the warp in a collector or pipeline, 4 to 6 cycles after issue", in_flight);
  endtask

  // ==========================================================================
  // Corner case: one active lane in a quad being written
  // ==========================================================================

  // Hinted scalar reads of one lane of registers that are not uniform, so
  // that only the quad of that lane holds the value, among full-mask vector
  // writes to the same bank from every warp. A read of any other quad would
  // return another lane's value, which the stored results show.
  function automatic ttc_program lane_program(int unsigned w, int unsigned repeats);
    ttc_program  prog;
    ttc_gen      g;
    int unsigned pool[$];
    int unsigned others[$];
    int unsigned source;
    int unsigned result;
    int unsigned lane;
    word_t       factor;
    word_t       offset;
    vec_t        values;
    g = env.gen;
    prog = new();
    g.start(w);
    bank_regs(w, 0, pool);
    while (pool[0] < 3) void'(pool.pop_front());
    others = {};
    for (int r = 3; r < NumRegs; r++) if (reg_bank(warp_t'(w), reg_t'(r)) != '0) others.push_back(r);
    void'(g.emit(prog, OP_LANE, 0, 0, 0, 0, 0, '0, FullMask, 0));
    void'(g.emit(prog, OP_MOV,  1, 0, 0, 0, 1, 0, FullMask, 0));
    for (int i = 0; i < repeats; i++) begin
      source = pool[i % 4];
      result = others[i % others.size()];
      lane   = rng.below(NumLanes);
      factor = rng.word() | 1;
      offset = rng.word();
      void'(g.emit(prog, OP_IMUL, source, 0, 0, 0, 1, factor, FullMask, 0));
      void'(g.emit(prog, OP_LANE, result, 0, 0, 0, 0, '0, FullMask, 0));
      // full-mask writes to the same bank around the read
      for (int k = 0; k < 3; k++) begin
        void'(g.emit(prog, OP_XOR, pool[4 + (i + k) % (pool.size() - 4)], 0, 0, 0, 1, rng.word(), FullMask, 0));
      end
      void'(g.emit(prog, OP_IADD, result, source, 0, 0, 1, offset, lane_mask_t'(1) << lane, 1));
      for (int l = 0; l < NumLanes; l++) values[l] = (l == lane) ? word_t'(lane) * factor + offset : l;
      store_check(prog, result, 0, 2, 1, values);
    end
    void'(g.emit(prog, OP_EXIT, 0, 0, 0, 0, 0, '0, '0, 0));
    return prog;
  endfunction

  // The meeting of the read and the write inside the register file is not
  // seen at the ports. The case counts a one-lane scalar read whose request
  // cycle, the cycle after issue, found a write to its subarray at the head
  // of a writeback queue that was full, because the port refused a result.
  task automatic test_lane_write();
    ttc_mode_t   mode;
    int unsigned met;
    int unsigned reads;
    if (!full_size("test lane_write")) return;
    met   = 0;
    reads = 0;
    for (int r = 0; r < 4; r++) begin
      shake_knobs();
      steady_knobs();
      for (int p = 0; p < 4; p++) begin
        env.knobs.latency_min[p] = 1;
        env.knobs.latency_max[p] = 2;
      end
      env.knobs.bank0_only      = 1;
      env.knobs.pct_uniform_reg = 10;
      env.knobs.m_full          = 90;
      env.knobs.m_zero          = 0;
      env.knobs.w_vector        = 40;
      env.knobs.w_scalar_int    = 10;
      env.knobs.w_scalar_fp     = 10;
      env.knobs.w_bar           = 0;
      env.knobs.pct_hint        = 0;
      mode = parse_mode(r % 2 ? "hintu" : "hint");
      setup_run(mode);
      queued_writes.delete();
      for (int w = 0; w < NumWarps; w++) begin
        if (w % 2 == 0) env.fetch.fw[w].todo.push_back(lane_program(w, 12));
        else            env.fetch.fw[w].todo.push_back(env.gen.make_program(w, 0));
      end
      run_programs($sformatf("one-lane read programs in mode %s", mode_name(mode)));
      foreach (env.model.window[i]) begin
        ttc_instr    ins;
        int unsigned bank;
        int unsigned quad;
        ins = env.model.window[i];
        if (!on_scalar_slot(ins) || $countones(ins.mask) != 1 || ins.src_u[0]) continue;
        reads++;
        bank = reg_bank(warp_t'(ins.warp), reg_t'(ins.src[0]));
        quad = 0;
        for (int l = 0; l < NumLanes; l++) if (ins.mask[l]) quad = l / LanesPerQuad;
        if (queued_writes.exists(ins.issue_cycle + 1) && queued_writes[ins.issue_cycle + 1][bank * NumQuads + quad]) met++;
      end
    end
    $display("  one-lane scalar reads: %0d", reads);
    require_case("one-lane scalar read requested while a write to its subarray waited in a full queue", met);
  endtask

  // ==========================================================================
  // Corner case: reset under full traffic
  // ==========================================================================

  // The reset falls in the cycle after its trigger is seen at the ports:
  // a result whose write expands a U register was taken (its quad-0 read,
  // merge and write take three cycles, so the reset finds it unfinished),
  // the vector collectors were all found in use while no port was ready,
  // or a writeback port refused a result because its queue was full. The
  // first cycle after reset then carries an access on every port.
  task automatic test_reset_traffic();
    string       names[3];
    int unsigned hits[3];
    int unsigned kind;
    longint      deadline;
    bit          fired;
    ttc_mode_t   mode;
    if (!full_size("test reset_traffic")) return;
    names = '{"reset while an expansion is in flight", "reset with every vector collector in use",
              "reset with a full writeback queue"};
    hits  = '{0, 0, 0};
    for (int r = 0; r < 9; r++) begin
      kind = r % 3;
      shake_knobs();
      default_mix();
      env.knobs.barrier_group = 0;
      mode = pick_mode();
      case (kind)
        0: begin
          env.knobs.pct_uniform_reg = 90;
          env.knobs.m_full          = 40;
          env.knobs.m_partial       = 30;
          env.knobs.m_single        = 15;
          env.knobs.m_quad          = 15;
          if (mode_arg == "") mode.compress_en = 1;
        end
        1: begin
          for (int p = 0; p < 4; p++) env.knobs.ready_pct[p] = 0;
          env.knobs.burst_pct = 0;
          env.knobs.w_vector  = 30;
          env.knobs.w_sfu     = 2;
          env.knobs.w_mem     = 2;
        end
        default: begin
          steady_knobs();
          env.knobs.bank0_only = 1;
          env.knobs.w_vector   = 40;
          env.knobs.m_full     = 90;
        end
      endcase
      setup_run(mode);
      queue_programs(NumWarps, 0);
      deadline = env.cycle + 4000;
      fired    = 0;
      while (!fired && env.cycle < deadline) begin
        cycles(1);
        case (kind)
          0:       foreach (env.wb.taken[i]) fired |= env.wb.taken[i].act_exp != 0;
          1:       fired = vector_full_cycle == env.cycle - 1;
          default: fired = queue_full_cycle == env.cycle;
        endcase
      end
      if (fired) hits[kind]++;
      if (verbose) $display("  reset %0d (%s): %s at cycle %0d", r, names[kind], fired ? "triggered" : "not triggered", env.cycle);
      if (kind == 0 && rng.chance(50)) cycles(1);
      reset_in_traffic(rng.between(1, 5));
      shake_knobs();
      default_mix();
      env.knobs.barrier_group = 0;
      round_start = env.cycle;
      while (!(env.fetch.round_done() && env.neighbours_empty())) cycles(1);
      end_of_run($sformatf("reset %0d", r));
    end
    run_round(NumWarps, rng.below(NumWarps), 0, 0);
    foreach (names[k]) require_case(names[k], hits[k]);
  endtask

  // ==========================================================================
  // Corner case: stale slots after a relaunch
  // ==========================================================================

  localparam int unsigned RelaunchWarp  = (NumWarps > 4) ? 4 : NumWarps - 1;
  localparam int unsigned RelaunchLimit = 3000;

  bit relaunch_hung;

  // 27 instructions: the lane index, a zero, 16 integer steps over four
  // registers, a store of each of the four and EXIT
  function automatic ttc_program relaunch_program(int unsigned w, word_t start);
    ttc_program  prog;
    ttc_gen      g;
    vec_t        values[6];
    logic [OpWidth-1:0] ops[6];
    logic [OpWidth-1:0] op;
    int unsigned dst;
    int unsigned src;
    word_t       imm;
    ops = '{OP_IADD, OP_ISUB, OP_IMUL, OP_XOR, OP_OR, OP_SHL};
    g = env.gen;
    prog = new();
    g.start(w);
    void'(g.emit(prog, OP_LANE, 0, 0, 0, 0, 0, '0, FullMask, 0));
    void'(g.emit(prog, OP_MOV,  1, 0, 0, 0, 1, 0, FullMask, 0));
    for (int l = 0; l < NumLanes; l++) begin
      values[0][l] = l;
      values[1][l] = 0;
    end
    for (int i = 0; i < 16; i++) begin
      dst = 2 + i % 4;
      src = (i < 4) ? 0 : 2 + (i + 1) % 4;
      op  = ops[rng.below(6)];
      imm = (op == OP_SHL) ? rng.below(8) : start + 32'h111 * i;
      void'(g.emit(prog, op, dst, src, 0, 0, 1, imm, FullMask, 0));
      for (int l = 0; l < NumLanes; l++) values[dst][l] = alu_lane(op, 0, 0, values[src][l], imm, 0, l);
    end
    for (int r = 2; r < 6; r++) store_check(prog, r, 0, 6, 1, values[r]);
    void'(g.emit(prog, OP_EXIT, 0, 0, 0, 0, 0, '0, '0, 0));
    return prog;
  endfunction

  // Pulses of one warp for cycles first to last by the credit rule
  // (interface specification, Section 4.2), from its issues, its stale
  // drops and its EXIT. A pulse answers for the cycle before.
  function automatic void rule_pulses(longint issues[$], longint drops[$], longint exit_at, longint first,
                                      longint last, ref longint pulses[$]);
    int unsigned owed;
    pulses = {};
    owed   = 0;
    for (longint c = first; c <= last; c++) begin
      bit issue;
      if (exit_at >= 0 && c > exit_at) break;
      if (c == exit_at) begin
        pulses.push_back(c + 1);
        break;
      end
      issue = 0;
      foreach (issues[i]) issue |= issues[i] == c;
      foreach (drops[i]) owed += drops[i] == c;
      if (issue) begin
        pulses.push_back(c + 1);
      end else if (owed > 0) begin
        pulses.push_back(c + 1);
        owed--;
      end
    end
  endfunction

  function automatic string cycle_list(longint list[$]);
    string text;
    text = "";
    foreach (list[i]) text = {text, $sformatf("%s%0d", (i == 0) ? "" : " ", list[i])};
    return (text == "") ? "none" : text;
  endfunction

  // Every pulse of the warp from cycle first + 1 to last + 1 must be one
  // that the rule gives
  function automatic void check_pulses(int unsigned w, longint issues[$], longint drops[$], longint exit_at,
                                       longint first, longint last, string what);
    longint expected[$];
    longint pulses[$];
    longint seen[$];
    rule_pulses(issues, drops, exit_at, first, last, expected);
    pulses = credit_cycles[w];
    foreach (pulses[i]) if (pulses[i] > first && pulses[i] <= last + 1) seen.push_back(pulses[i]);
    if (verbose || seen != expected) begin
      $display("  %s: issues %s, stale drops %s, EXIT %0d, pulses %s, expected %s", what, cycle_list(issues),
               cycle_list(drops), exit_at, cycle_list(seen), cycle_list(expected));
    end
    if (seen != expected) begin
      env.model.fail($sformatf("%s: dec_credit_o[%0d] pulses in cycles %s, the credit rule gives %s", what, w,
                               cycle_list(seen), cycle_list(expected)));
    end
  endfunction

  // Each wait below is bounded in cycles, so that a warp that never ends
  // fails the test at once. Reports the failure once the limit has passed.
  function automatic bit overdue(longint limit, string message);
    if (env.cycle < limit) return 0;
    env.model.fail(message);
    report_hang();
    relaunch_hung = 1;
    return 1;
  endfunction

  task automatic wait_free(input int unsigned w, input string what);
    longint limit;
    limit = env.cycle + RelaunchLimit;
    while (env.fetch.fw[w].running || !env.model.is_free(w)) begin
      if (overdue(limit, $sformatf("warp %0d did not end within %0d cycles (%s)", w, RelaunchLimit, what))) return;
      cycles(1);
    end
  endtask

  task automatic wait_launch(input int unsigned w, input ttc_program prog, output longint grant);
    longint limit;
    limit = env.cycle + RelaunchLimit;
    while (!(env.fetch.fw[w].running && env.fetch.fw[w].current == prog)) begin
      if (overdue(limit, $sformatf("warp %0d was not launched again within %0d cycles", w, RelaunchLimit))) return;
      cycles(1);
    end
    grant = env.fetch.fw[w].grant_cycle;
  endtask

  // Slots planned after this go out in cycle at
  task automatic before_cycle(input longint at);
    if (env.cycle >= at) env.model.test_error($sformatf("cycle %0d of a planned slot has passed", at));
    while (env.cycle < at - 1) cycles(1);
  endtask

  task automatic send_plan();
    cycles(1);
    if (env.fetch.plan_valid[0] || env.fetch.plan_valid[1]) env.model.test_error("planned slots were not driven");
    if (env.fetch.fw[RelaunchWarp].credits < 0) env.model.test_error("planned slot without a credit");
  endtask

  // The warp runs a first program to its end and is launched again. Slots
  // of the first program then reach the block, each with a credit of the
  // fetch side, in the cycles that the variant names:
  //   serial  slot 0 in the first two cycles after the relaunch
  //   pair    slot 0 and slot 1 in the first cycle
  //   issue   the first new slot, then a stale one offset cycles later
  //   exit    the EXIT alone in an idle block, then a stale one offset
  //           cycles later
  // The fetch side holds back its other slots of the warp until the pulses
  // of these cycles are checked. Returns whether a stale drop met an issue
  // or the EXIT of its warp.
  task automatic relaunch_round(input string variant, input int unsigned offset, input bit traffic, output bit hit);
    int unsigned w;
    ttc_program  first;
    ttc_program  second;
    ttc_instr    head;
    gen_t        old_gen;
    longint      grant;
    longint      start;
    longint      last;
    longint      done_at;
    longint      exit_at;
    longint      limit;
    longint      issues[$];
    longint      drops[$];
    ttc_mode_t   mode;
    string       what;
    w   = RelaunchWarp;
    hit = 0;
    shake_knobs();
    if (!traffic) steady_knobs();
    env.knobs.pct_borrow    = 0;
    env.knobs.pct_launch    = 100;
    env.knobs.barrier_group = 0;
    mode = pick_mode();
    setup_run(mode);
    what = $sformatf("%s, offset %0d%s, mode %s", variant, offset, traffic ? ", other warps running" : "",
                     mode_name(mode));

    // first program, to its end
    first = relaunch_program(w, 32'h0100_0000 * (rounds_run + 1));
    env.fetch.fw[w].todo.push_back(first);
    if (traffic) begin
      for (int o = 0; o < NumWarps; o++) if (o != w) env.fetch.fw[o].todo.push_back(env.gen.make_program(o, 0));
    end
    wait_launch(w, first, grant);
    if (relaunch_hung) return;
    old_gen = env.fetch.fw[w].gen;
    wait_free(w, {"first program, ", what});
    if (relaunch_hung) return;

    // relaunch
    second = relaunch_program(w, 32'h0100_0000 * (rounds_run + 1) + 32'h8000);
    head   = second.code[0];
    env.fetch.fw[w].gate = variant != "exit";
    if (variant == "exit") env.fetch.fw[w].stop_seq = second.code.size() - 1;
    env.fetch.fw[w].todo.push_back(second);
    wait_launch(w, second, grant);
    if (relaunch_hung) return;
    issues  = {};
    drops   = {};
    exit_at = -1;
    start   = grant;

    case (variant)
      "serial": begin
        before_cycle(grant);
        env.fetch.plan(0, w, 1, first.code[5].to_slot(old_gen));
        send_plan();
        env.fetch.plan(0, w, 1, first.code[6].to_slot(old_gen));
        send_plan();
        drops = {grant, grant + 1};
        last  = grant + 2;
      end
      "pair": begin
        before_cycle(grant);
        env.fetch.plan(0, w, 1, first.code[5].to_slot(old_gen));
        env.fetch.plan(1, w, 1, first.code[6].to_slot(old_gen));
        send_plan();
        drops = {grant, grant};
        last  = grant + 2;
      end
      "issue": begin
        // The first slot is a lane index with no register source. In an
        // otherwise idle block it is dispatched exactly two cycles after its
        // issue (interface specification, Section 11), which fixes the issue.
        before_cycle(grant);
        env.fetch.plan(0, w, 0);
        if (offset == 0) env.fetch.plan(1, w, 1, first.code[5].to_slot(old_gen));
        send_plan();
        if (offset != 0) begin
          before_cycle(grant + offset);
          env.fetch.plan(0, w, 1, first.code[5].to_slot(old_gen));
          send_plan();
        end
        drops = {grant + offset};
        limit = env.cycle + RelaunchLimit;
        while (!head.dispatched && env.cycle < limit) cycles(1);
        if (!head.dispatched) begin
          env.model.fail($sformatf("%s: the first slot of the relaunched warp was never dispatched", what));
          relaunch_hung = 1;
          return;
        end
        issues = {head.dispatch_cycle - 2};
        if (head.issue_exact && head.issue_cycle != issues[0]) begin
          env.model.fail($sformatf("%s: the credit pulses place the first issue in cycle %0d, its dispatch in cycle %0d",
                                   what, head.issue_cycle, issues[0]));
        end
        last = ((issues[0] > drops[0]) ? issues[0] : drops[0]) + 2;
        hit  = issues[0] == drops[0];
      end
      default: begin
        // Nothing of the warp is in flight when its EXIT issues, so the
        // warp ends exactly two cycles later (interface specification,
        // Section 4.4), which fixes the EXIT.
        limit = env.cycle + RelaunchLimit;
        while (!(env.model.warp[w].next_issue == second.code.size() - 1 && env.neighbours_empty())) begin
          if (overdue(limit, $sformatf("%s: the relaunched program did not reach its EXIT within %0d cycles",
                                       what, RelaunchLimit))) return;
          cycles(1);
        end
        wait_idle({"the relaunched program before its EXIT, ", what});
        cycles(4);
        start = env.cycle + 1;
        before_cycle(start);
        env.fetch.plan(0, w, 0);
        if (offset == 0) env.fetch.plan(1, w, 1, first.code[5].to_slot(old_gen));
        send_plan();
        env.fetch.fw[w].stop_seq = -1;
        if (offset != 0) begin
          before_cycle(start + offset);
          env.fetch.plan(0, w, 1, first.code[5].to_slot(old_gen));
          send_plan();
        end
        drops = {start + offset};
        wait_free(w, {"EXIT, ", what});
        if (relaunch_hung) return;
        done_at = (done_cycles[w].size() != 0) ? done_cycles[w][$] : -1;
        if (done_at <= start) begin
          env.model.fail($sformatf("%s: no warp_done_o[%0d] after the EXIT", what, w));
          return;
        end
        exit_at = done_at - 2;
        if (second.code[$].issue_exact && second.code[$].issue_cycle != exit_at) begin
          env.model.fail($sformatf("%s: the credit pulses place the EXIT in cycle %0d, the warp end in cycle %0d",
                                   what, second.code[$].issue_cycle, done_at));
        end
        last = done_at - 1;
        hit  = drops[0] == exit_at;
      end
    endcase

    // the pulses of the planned cycles, then the rest of the program
    while (env.cycle <= last + 1) cycles(1);
    check_pulses(w, issues, drops, exit_at, start, last, what);
    env.fetch.fw[w].gate = 0;
    wait_free(w, {"relaunched program, ", what});
    if (relaunch_hung) return;
    run_programs(what);
  endtask

  task automatic test_relaunch_stale();
    string       variants[4];
    int unsigned reached[4];
    int unsigned hits[2];
    bit          hit;
    variants = '{"serial", "pair", "issue", "exit"};
    reached  = '{0, 0, 0, 0};
    hits     = '{0, 0};
    relaunch_hung = 0;
    for (int v = 0; v < 4; v++) begin
      for (int offset = 0; offset < ((v < 2) ? 1 : 4); offset++) begin
        relaunch_round(variants[v], offset, 0, hit);
        if (relaunch_hung) return;
        reached[v]++;
        if (v >= 2) hits[v - 2] += hit;
      end
    end
    for (int v = 0; v < 2; v++) begin
      relaunch_round(variants[v], 0, 1, hit);
      if (relaunch_hung) return;
      reached[v]++;
    end
    $display("  stale slots owing a credit: %0d, issues of open cycle: %0d", env.model.stale_drops,
             env.model.open_issues);
    require_case("relaunch with stale slot 0 in its first two cycles", reached[0]);
    require_case("relaunch with stale slots 0 and 1 in its first cycle", reached[1]);
    require_case("stale slot in the cycle of an issue of its warp", hits[0]);
    require_case("stale slot in the cycle of the EXIT of its warp", hits[1]);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  // The reset falls at time 1, so that an asynchronous reset also acts on a
  // block that starts from random state.
  initial begin
    int unsigned rounds;
    int unsigned seed_arg;
    rst_n    = 1'b1;
    in_reset = 1;
    #1;
    rst_n    = 1'b0;
    apb.idle();
    apb.wait_states = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed_arg)) seed = seed_arg;
    else seed = $urandom();
    if (!$value$plusargs("mode=%s", mode_arg)) mode_arg = "";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    verbose = $test$plusargs("verbose");
    rng = new(seed ^ 64'h5eed);
    env = new(seed);
    monitor_reset();
    env.knobs.regs_max = (NumRegs > 24) ? 20 : NumRegs - 3;
    env.knobs.regs_min = (NumRegs > 24) ? 6 : 3;
    $display("test %s seed %0d, %0d warps, %0d registers, %0d lanes", test_name, seed, NumWarps, NumRegs, NumLanes);

    reset_block(3, 0);
    cycles(2);

    case (test_name)
      "apb":    test_apb();
      "random": test_random(rounds, 0);
      "errors": begin
        env.knobs.w_reserved = 2;
        test_random(rounds, 20);
      end
      "reset":  test_reset();
      "trace":  test_trace();
      "zero_mask":   test_zero_mask();
      "mem_order":   test_mem_order();
      "compress":    test_compress();
      "readers":     test_readers();
      "scalar_rate": test_scalar_rate();
      "exit_slots": begin
        env.knobs.exit_pair      = 1;
        env.knobs.junk_max       = 2;
        env.knobs.length_min     = 1;
        env.knobs.length_max     = 12;
        env.knobs.programs_min   = 3;
        env.knobs.programs_max   = 6;
        env.knobs.pct_launch     = 100;
        test_random(rounds, 0);
      end
      "launch_release": begin
        env.knobs.pct_launch     = 100;
        env.knobs.w_bar          = 12;
        env.knobs.programs_min   = 2;
        env.knobs.programs_max   = 4;
        test_random_fixed(rounds, 1, 0);
      end
      "quad0": begin
        env.knobs.bank0_only      = 1;
        env.knobs.pct_uniform_reg = 90;
        env.knobs.m_full          = 90;
        if (mode_arg == "") mode_arg = "hintu,comp";
        test_random(rounds, 0);
      end
      "hazards": begin
        env.knobs.regs_min = 4;
        env.knobs.regs_max = 5;
        env.knobs.w_mem    = 4;
        test_random_fixed(rounds, 0, 1);
      end
      "simd_ports": test_simd_ports();
      "peak_rate":      test_peak_rate();
      "expand_reader":  test_expand_reader();
      "scalar_busy":    test_scalar_busy();
      "barrier_scalar": test_barrier_scalar();
      "lane_write":     test_lane_write();
      "reset_traffic":  test_reset_traffic();
      "relaunch_stale": test_relaunch_stale();
      default:  env.model.fail($sformatf("unknown test %s", test_name));
    endcase

    cycles(5);
    if (env.model.errors == 0 && port_checker.failures == 0) begin
      $display("PASS test=%s cycles=%0d instrs=%0d", test_name, env.cycle, env.model.total_issued);
    end else begin
      $error("FAIL test=%s cycles=%0d instrs=%0d errors=%0d", test_name, env.cycle,
             env.model.total_issued, env.model.errors + port_checker.failures);
    end
    $finish;
  end

endmodule
