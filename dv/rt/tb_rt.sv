// ============================================================================
// tb_rt.sv
// Top-level testbench of the traversal unit
// ============================================================================

module tb_rt;

  import ttc_rt_pkg::*;
  import ttc_rt_case_pkg::*;
  import ttc_rt_mem_pkg::*;
  import ttc_tb_random_pkg::tb_random;

  // verilog_format: off
  localparam int unsigned Slots       = RtCfg.NumSlots;
  localparam int unsigned Watchdog    = 20000;
  localparam int unsigned WaitLimit   = 400000;
  localparam int unsigned MaxErrors   = 30;
  localparam int unsigned SyncCycles  = 2;
  localparam bit          FullSize    = RtCfg == RtCfgFull;

  // Registers
  localparam logic [ApbAddrWidth-1:0] AddrId        = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrConfig    = 12'h004;
  localparam logic [ApbAddrWidth-1:0] AddrStatus    = 12'h008;
  localparam logic [ApbAddrWidth-1:0] AddrErrStatus = 12'h00c;
  localparam logic [ApbAddrWidth-1:0] AddrIrqEnable = 12'h010;
  localparam logic [ApbAddrWidth-1:0] AddrCntCtrl   = 12'h014;
  localparam logic [ApbAddrWidth-1:0] AddrStepLimit = 12'h018;
  localparam logic [ApbAddrWidth-1:0] AddrCounters  = 12'h100;

  localparam logic [ApbDataWidth-1:0] UnitId        = 32'h5454_5201;
  localparam logic [ApbDataWidth-1:0] UnitConfig    = {8'(RtCfg.TagWidth), 8'(RtCfg.MaxLeafTriangles),
                                                       8'(RtCfg.StackRecords), 8'(RtCfg.NumSlots)};
  localparam int unsigned             StepReset     = (1 << StepBits) - 1;
  localparam int unsigned             ProtocolSlack = 4;

  // Register map of the datasheet, counted apart from the package
  localparam int unsigned             MapCounters   = 18;
  localparam int unsigned             MapRegisters  = 7 + 2 * MapCounters;
  localparam int unsigned             ApbOffsets    = 1 << ApbAddrWidth;
  localparam int unsigned             ApbStrobes    = ApbDataWidth / 8;
  localparam int unsigned             ReportLimit   = 8;
  localparam logic [ApbDataWidth-1:0] HeldIrqEnable = 32'h0000_002d;
  localparam logic [ApbDataWidth-1:0] HeldStepLimit = 32'h0000_3a5c;

  // Targets of the rate and latency tests
  localparam int unsigned FirstArLimit   = 16;
  localparam int unsigned NodeEndLimit   = 20;
  localparam int unsigned TriEndLimit    = 32;
  localparam int unsigned SetupGapLimit  = 4;
  localparam int unsigned StreamWindow   = 10000;
  localparam int unsigned StreamWarmUp   = 1000;
  localparam int unsigned StreamPercent  = 90;
  localparam int unsigned StreamLatency  = 64;
  localparam int unsigned StreamTriangles = 10000;
  // verilog_format: on

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  class rt_random extends tb_random;
    function new(longint unsigned seed, longint unsigned offset);
      super.new(seed, offset);
    endfunction
  endclass

  typedef struct {
    rt_req_t     req;
    rt_expect    outcome;
    int unsigned delay;
  } req_item_t;

  // ==========================================================================
  // Clock, reset and unit
  // ==========================================================================

  logic          clk;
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

  initial clk = 1'b0;
  always #5 clk = ~clk;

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

  logic in_reset;

  ttc_rt_port_checker u_checker (
    .clk_i        (clk),
    .in_reset_i   (in_reset),
    .req_valid_i  (req_valid),
    .req_ready_i  (req_ready),
    .req_i        (req_bus),
    .resp_valid_i (resp_valid),
    .resp_ready_i (resp_ready),
    .resp_i       (resp_bus),
    .arvalid_i    (arvalid),
    .arready_i    (arready),
    .arid_i       (arid),
    .araddr_i     (araddr),
    .arlen_i      (arlen),
    .arsize_i     (arsize),
    .arburst_i    (arburst),
    .rvalid_i     (rvalid),
    .rready_i     (rready),
    .rid_i        (rid),
    .rdata_i      (rdata),
    .rresp_i      (rresp),
    .rlast_i      (rlast),
    .psel_i       (apb.psel),
    .penable_i    (apb.penable),
    .pwrite_i     (apb.pwrite),
    .paddr_i      (apb.paddr),
    .prdata_i     (apb.prdata),
    .pready_i     (apb.pready),
    .pslverr_i    (apb.pslverr),
    .irq_i        (irq)
  );

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  rt_random        rng;
  rt_random        mem_rng;
  rt_memory        mem;
  rt_case          scene;
  string           test_name;
  string           case_dirs[$];
  string           mem_mode;
  string           resp_mode;
  int unsigned     seed;
  int unsigned     errors;
  longint unsigned cycle;
  longint unsigned max_cycles;
  longint unsigned last_progress;
  int unsigned     sync_count;
  longint unsigned first_cycle_after_reset;
  bit              engine_on;

  // Requests
  req_item_t       req_q[$];
  req_item_t       req_current;
  bit              req_taken;
  bit              hold_requests;
  longint unsigned head_since;
  int unsigned     gap_max;
  longint unsigned taken_count;
  longint unsigned take_log[$];
  bit              log_takes;

  // Responses
  rt_expect        pending[$];
  longint unsigned responses;
  longint unsigned matched;
  int unsigned     resp_ready_percent;
  bit              resp_hold;
  bit              resp_stall_mode;
  longint unsigned resp_phase_end;
  bit              resp_offer_open;
  longint unsigned resp_offer_start;

  // Counts at the ports since the last reset
  longint unsigned req_stall_cycles;
  longint unsigned resp_stall_cycles;
  longint unsigned ar_wait_cycles;
  longint unsigned ar_count;
  longint unsigned r_count;

  // Expected counter values, from the expected lines of the rays taken
  longint unsigned want_occluded;
  longint unsigned want_errors[ErrStepLimit+1];
  longint unsigned want_column[NumColumns];

  // Error status since the last full clear
  logic [NumErrorBits-1:0] error_bits;
  bit              first_error_seen;
  longint unsigned first_error_cycle;
  rt_tag_t         first_error_tag;
  logic [NumErrorBits-1:0] irq_enable;
  int unsigned     step_limit;

  // Single-ray timing of the latency tests
  longint unsigned ray_take_cycle;
  longint unsigned ray_first_ar_cycle;
  logic [31:0]     ray_last_ar_address;
  logic [7:0]      ray_last_ar_len;
  longint unsigned ray_last_beat_cycle;
  longint unsigned ray_beat_cycle[logic [31:0]];
  longint unsigned ray_resp_cycle;
  rt_resp_t        ray_resp;

  // R channel figures
  longint unsigned prev_beat_cycle;
  int unsigned     prev_beat_id;
  bit              prev_beat_second;
  bit              window_on;
  longint unsigned window_start;
  longint unsigned window_busy;
  longint unsigned window_gaps;

  // Named case counters
  int unsigned     case_count[string];
  string           required_cases[$];

  // ==========================================================================
  // Failures and cases
  // ==========================================================================

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  function automatic void hit(string name);
    if (case_count.exists(name)) case_count[name]++;
    else case_count[name] = 1;
  endfunction

  function automatic int unsigned case_value(string name);
    return case_count.exists(name) ? case_count[name] : 0;
  endfunction

  function automatic void declare_case(string name);
    foreach (required_cases[i]) if (required_cases[i] == name) return;
    required_cases.push_back(name);
  endfunction

  function automatic void report_cases();
    foreach (required_cases[i]) begin
      $display("  case %s: %0d", required_cases[i], case_value(required_cases[i]));
      if (case_value(required_cases[i]) == 0) fail($sformatf("case not reached: %s", required_cases[i]));
    end
  endfunction

  function automatic string resp_text(logic occluded, rt_err_e error, rt_addr_t triangle);
    return $sformatf("occluded %0d error %0d triangle %h", occluded, error, triangle);
  endfunction

  // ==========================================================================
  // Memory and port modes
  // ==========================================================================

  function automatic void set_mem_mode(string mode);
    mem.defaults();
    case (mode)
      "random": begin
        mem.latency_min      = rng.between(1, 8);
        mem.latency_max      = rng.between(mem.latency_min, 80);
        mem.gap_max          = rng.between(0, 3);
        mem.ar_ready_percent = rng.chance(30) ? 100 : rng.between(30, 95);
      end
      "fixed64": mem.fixed(StreamLatency);
      "quick":   mem.fixed(4);
      "rr01": begin
        mem.latency_min = 8;
        mem.latency_max = 40;
        mem.grouped(Slots, 48);
      end
      "b2b": begin
        mem.latency_min = 4;
        mem.latency_max = 30;
        mem.gap_max     = 0;
        mem.interleave  = 0;
      end
      "far": begin
        mem.latency_min = 4;
        mem.latency_max = 30;
        mem.gap_min     = 30;
        mem.gap_max     = 40;
      end
      default: fail($sformatf("unknown memory mode %s", mode));
    endcase
  endfunction

  function automatic void set_ar_ready(int unsigned percent);
    mem.ar_ready_percent = percent;
  endfunction

  function automatic void set_resp_mode(string mode);
    resp_stall_mode    = 0;
    resp_ready_percent = 100;
    case (mode)
      "none":   resp_ready_percent = 100;
      "random": resp_ready_percent = rng.between(30, 95);
      "stall": begin
        resp_stall_mode = 1;
        resp_phase_end  = cycle;
      end
      default: fail($sformatf("unknown response mode %s", mode));
    endcase
  endfunction

  // ==========================================================================
  // Drive, just after the rising edge
  // ==========================================================================

  function automatic void drive_requests();
    if (req_taken) begin
      req_valid  = 1'b0;
      req_taken  = 0;
      head_since = cycle;
    end
    if (!req_valid && !hold_requests && req_q.size() != 0 &&
        cycle >= head_since + req_q[0].delay) begin
      req_current = req_q.pop_front();
      req_valid   = 1'b1;
      req_bus     = req_current.req;
    end
    if (!req_valid) req_bus = rt_req_t'({$bits(rt_req_t) / 32 + 1{rng.next()}});
  endfunction

  // Long stalls alternate with ready periods
  function automatic void drive_responses();
    if (resp_hold) begin
      resp_ready = 1'b0;
    end else if (resp_stall_mode) begin
      if (cycle >= resp_phase_end) begin
        resp_ready     = !resp_ready;
        resp_phase_end = cycle + (resp_ready ? rng.between(50, 400) : rng.between(200, 2000));
      end
    end else begin
      resp_ready = rng.chance(resp_ready_percent);
    end
  endfunction

  function automatic void drive_memory();
    if (in_reset) begin
      arready = 1'b0;
      rvalid  = 1'b0;
      rid     = '0;
      rdata   = '0;
      rresp   = '0;
      rlast   = 1'b0;
      return;
    end
    arready = mem.ar_ready();
    mem.drive(cycle, arvalid === 1'b1, int'(arid));
    rvalid = mem.offer.valid;
    rid    = slot_t'(mem.offer.id);
    rdata  = mem.offer.valid ? mem.offer.data : {8{rng.next()}};
    rresp  = mem.offer.resp;
    rlast  = mem.offer.last;
  endfunction

  function automatic void drive();
    drive_requests();
    drive_responses();
    drive_memory();
  endfunction

  // ==========================================================================
  // Sample, at the falling edge
  // ==========================================================================

  function automatic void take_request();
    rt_expect e;
    e = req_current.outcome;
    taken_count++;
    if (log_takes) take_log.push_back(cycle);
    e.take_cycle       = cycle;
    ray_take_cycle     = cycle;
    ray_first_ar_cycle = 0;
    ray_resp_cycle     = 0;
    ray_beat_cycle.delete();
    pending.push_back(e);
    want_occluded += e.occluded;
    want_errors[e.error]++;
    for (int k = 0; k < NumColumns; k++) want_column[k] += e.count[k];
    req_taken = 1;
  endfunction

  function automatic void take_response();
    int same[$];
    int exact;
    same  = pending.find_index() with (item.tag == resp_bus.tag);
    exact = -1;
    foreach (same[k]) begin
      rt_expect e;
      e = pending[same[k]];
      if (exact < 0 && e.occluded == resp_bus.occluded && e.error == resp_bus.error &&
          e.triangle == resp_bus.triangle) begin
        exact = same[k];
      end
    end
    responses++;
    if (same.size() == 0) begin
      fail($sformatf("response with tag %h (%s), but no ray in flight has that tag", resp_bus.tag,
                     resp_text(resp_bus.occluded, resp_bus.error, resp_bus.triangle)));
    end else if (exact < 0) begin
      rt_expect e;
      e = pending[same[0]];
      fail($sformatf("tag %h: %s, expected %s (%s line %0d, taken in cycle %0d)", resp_bus.tag,
                     resp_text(resp_bus.occluded, resp_bus.error, resp_bus.triangle),
                     resp_text(e.occluded, e.error, e.triangle), scene.name, e.line,
                     e.take_cycle));
      pending.delete(same[0]);
    end else begin
      matched++;
      hit("rays matched");
      if (resp_bus.occluded) hit("occluded rays");
      if (resp_bus.error != ErrNone) hit("error responses");
      pending.delete(exact);
    end
    if (resp_bus.error != ErrNone) begin
      error_bits[int'(resp_bus.error)-1] = 1'b1;
      if (!first_error_seen) begin
        first_error_seen  = 1;
        first_error_cycle = cycle;
        first_error_tag   = resp_bus.tag;
      end
    end
    ray_resp = resp_bus;
  endfunction

  function automatic void take_ar();
    int unsigned previous;
    previous = mem.problems.size();
    mem.take_ar(cycle, int'(arid), 32'(araddr), arlen);
    while (mem.problems.size() > previous) fail(mem.problems.pop_back());
    if (scene != null && !scene.fetch_shape.exists({32'(araddr), arlen})) begin
      fail($sformatf("AR of ID %0d at %h with ARLEN %0d names no node or leaf of the scene",
                     arid, araddr, arlen));
    end
    ar_count++;
    ray_last_ar_address = 32'(araddr);
    ray_last_ar_len     = arlen;
  endfunction

  // Second beats of leaves of two IDs in consecutive cycles
  function automatic void take_beat();
    bit          second;
    logic [31:0] start;
    r_count++;
    if (mem.offer.stray) begin
      hit("beats with an unknown ID");
    end else begin
      start  = mem.offer.address - 32'(BeatBytes * mem.offer.index);
      second = mem.offer.index % 2 == 1 && scene != null && scene.leaf_address.exists(start) &&
               !scene.node_address.exists(start);
      if (second && prev_beat_second && prev_beat_cycle + 1 == cycle &&
          prev_beat_id != mem.offer.id) begin
        hit("second beats of two IDs in consecutive cycles");
      end
      if (mem.offer.resp[1]) hit("error beats");
      if (mem.offer.protocol) hit("RLAST faults");
      prev_beat_second = second;
      prev_beat_id     = mem.offer.id;
      prev_beat_cycle  = cycle;
      ray_beat_cycle[mem.offer.address] = cycle;
      if (mem.offer_burst != null && mem.offer.index + 1 == mem.offer_burst.length) begin
        ray_last_beat_cycle = cycle;
      end
    end
    mem.accept(cycle);
  endfunction

  function automatic void sample_window();
    if (!window_on || cycle < window_start || cycle >= window_start + StreamWindow) return;
    if (rvalid && rready) window_busy++;
    if (!req_valid) window_gaps++;
  endfunction

  function automatic void sample();
    bit progress;
    progress = 0;
    if (in_reset) begin
      last_progress = cycle;
      return;
    end

    if (req_valid && !req_ready) req_stall_cycles++;
    if (req_valid && req_ready) begin
      take_request();
      progress = 1;
    end

    if (resp_valid && !resp_offer_open) begin
      resp_offer_open  = 1;
      resp_offer_start = cycle;
      if (ray_resp_cycle == 0) ray_resp_cycle = cycle;
    end
    if (resp_valid && !resp_ready) resp_stall_cycles++;
    if (resp_valid && resp_ready) begin
      take_response();
      resp_offer_open = 0;
      progress        = 1;
    end

    if (arvalid && ray_first_ar_cycle == 0) ray_first_ar_cycle = cycle;
    if (arvalid && !arready) ar_wait_cycles++;
    if (arvalid && arready) begin
      take_ar();
      progress = 1;
    end

    sample_window();
    if (rvalid && rready) begin
      take_beat();
      progress = 1;
    end

    if (progress || !busy()) last_progress = cycle;
    check_watchdog();
  endfunction

  function automatic bit busy();
    return req_q.size() != 0 || req_valid || pending.size() != 0 || !mem.quiet();
  endfunction

  function automatic void dump_pending();
    $display("pending at cycle %0d: %0d queued, request valid %b, %0d rays in flight, memory %s",
             cycle, req_q.size(), req_valid, pending.size(), mem.quiet() ? "quiet" : "busy");
    foreach (pending[n]) begin
      if (n >= 8) break;
      $display("  tag %h taken in cycle %0d, expected %s (line %0d)", pending[n].tag,
               pending[n].take_cycle, resp_text(pending[n].occluded, pending[n].error,
                                                pending[n].triangle), pending[n].line);
    end
    foreach (mem.queue[n]) begin
      if (n >= 8) break;
      $display("  burst ID %0d at %h, %0d of %0d beats sent", mem.queue[n].id,
               mem.queue[n].address, mem.queue[n].sent, mem.queue[n].length);
    end
  endfunction

  function automatic void check_watchdog();
    if (cycle > last_progress + Watchdog) begin
      fail($sformatf("watchdog: no handshake for %0d cycles with work outstanding", Watchdog));
      dump_pending();
      $fatal(1, "watchdog");
    end
    if (cycle > max_cycles) begin
      dump_pending();
      $fatal(1, "cycle limit %0d reached", max_cycles);
    end
  endfunction

  // ==========================================================================
  // Cycle engine
  // ==========================================================================

  // The reset state of the checker changes just after the clock edge,
  // because a disable condition is not sampled

  initial begin
    cycle      = 0;
    sync_count = 0;
    in_reset   = 1'b1;
    forever begin
      @(posedge clk);
      cycle++;
      if (!rst_n) begin
        sync_count = 0;
      end else if (sync_count < SyncCycles) begin
        sync_count++;
        if (sync_count == SyncCycles) first_cycle_after_reset = cycle;
      end
      #1;
      in_reset = !rst_n || sync_count < SyncCycles;
      if (engine_on) drive();
      @(negedge clk);
      if (engine_on) sample();
    end
  end

  task automatic step(int unsigned count = 1);
    repeat (count) begin
      @(negedge clk);
      #1;
    end
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  function automatic void clear_error_tracking();
    error_bits        = '0;
    first_error_seen  = 0;
    first_error_cycle = 0;
    first_error_tag   = '0;
    mem.protocol_seen = 0;
  endfunction

  function automatic void clear_counts();
    req_stall_cycles  = 0;
    resp_stall_cycles = 0;
    ar_wait_cycles    = 0;
    ar_count          = 0;
    r_count           = 0;
    taken_count       = 0;
    want_occluded     = 0;
    foreach (want_errors[k]) want_errors[k] = 0;
    foreach (want_column[k]) want_column[k] = 0;
    mem.clear_counts();
  endfunction

  // Rays in flight, queued requests and bursts are dropped. A request on
  // the port stays there through the reset.
  function automatic void forget_in_flight();
    pending.delete();
    req_q.delete();
    mem.reset();
    clear_counts();
    clear_error_tracking();
    resp_offer_open = 0;
    irq_enable      = '0;
    step_limit      = StepReset;
  endfunction

  // The reset falls between the rising and falling edges, so that the
  // handshakes of the cycle before are complete
  task automatic reset_assert();
    @(posedge clk);
    #2;
    rst_n    = 1'b0;
    in_reset = 1'b1;
    forget_in_flight();
  endtask

  task automatic reset_release();
    @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic reg_read(input logic [ApbAddrWidth-1:0] address,
                          output logic [ApbDataWidth-1:0] data, output logic error);
    apb.access(1'b0, address, '0, '0, data, error);
    if (error !== 1'b0) fail($sformatf("read of %h answered with pslverr %b", address, error));
  endtask

  task automatic reg_write(input logic [ApbAddrWidth-1:0] address,
                           input logic [ApbDataWidth-1:0] data, input bit want_error);
    logic [ApbDataWidth-1:0] unused;
    logic                    error;
    apb.access(1'b1, address, data, '1, unused, error);
    if (error !== want_error) begin
      fail($sformatf("write of %h to %h: pslverr %b, expected %b", data, address, error,
                     want_error));
    end
  endtask

  task automatic expect_reg(input logic [ApbAddrWidth-1:0] address,
                            input logic [ApbDataWidth-1:0] want, input string what);
    logic [ApbDataWidth-1:0] data;
    logic                    error;
    reg_read(address, data, error);
    if (data !== want) fail($sformatf("%s: read of %h gave %h, expected %h", what, address, data, want));
  endtask

  function automatic string counter_name(int unsigned n);
    string names[NumCounters] = '{"RAYS", "OCCLUDED", "ERR_INVALID", "ERR_REFERENCE",
                                  "ERR_MEMORY", "ERR_STACK", "ERR_STEP_LIMIT", "NODE_FETCHES",
                                  "LEAF_FETCHES", "BOXES_TESTED", "BOXES_HIT", "TRIS_TESTED",
                                  "TRIS_HIT", "BEATS", "BEATS_DROPPED", "NO_SLOT_CYCLES",
                                  "RESP_STALL_CYCLES", "AR_WAIT_CYCLES"};
    return names[n];
  endfunction

  // Low half then high half, which the low read latched
  task automatic read_counter(input int unsigned n, output longint unsigned value);
    logic [ApbDataWidth-1:0] low;
    logic [ApbDataWidth-1:0] high;
    logic                    error;
    reg_read(AddrCounters + 12'(8 * n), low, error);
    reg_read(AddrCounters + 12'(8 * n + 4), high, error);
    value = {high, low};
  endtask

  function automatic longint unsigned counter_want(int unsigned n);
    case (n)
      CntRays:         return taken_count;
      CntOccluded:     return want_occluded;
      CntErrInvalid:   return want_errors[ErrInvalid];
      CntErrReference: return want_errors[ErrReference];
      CntErrMemory:    return want_errors[ErrMemory];
      CntErrStack:     return want_errors[ErrStack];
      CntErrStep:      return want_errors[ErrStepLimit];
      CntNodeFetches:  return want_column[ColNodeFetches];
      CntLeafFetches:  return want_column[ColLeafFetches];
      CntBoxesTested:  return want_column[ColBoxesTested];
      CntBoxesHit:     return want_column[ColBoxesHit];
      CntTrisTested:   return want_column[ColTrisTested];
      CntTrisHit:      return want_column[ColTrisHit];
      CntBeats:        return want_column[ColBeats] + mem.strays;
      CntBeatsDropped: return want_column[ColDropped];
      CntRespStall:    return resp_stall_cycles;
      CntArWait:       return ar_wait_cycles;
      default:         return 0;
    endcase
  endfunction

  longint unsigned counter_seen[NumCounters];

  // Counters against the expected lines of the rays taken since the reset,
  // the stall counters against the ports
  task automatic check_counters(input string where, input bit print);
    for (int n = 0; n < NumCounters; n++) begin
      longint unsigned value;
      read_counter(n, value);
      counter_seen[n] = value;
      if (print) $display("  counter %s %0d", counter_name(n).tolower(), value);
      if (n == CntNoSlot) begin
        if (value > req_stall_cycles) begin
          fail($sformatf("%s: counter %s is %0d, but a request waited in only %0d cycles", where,
                         counter_name(n), value, req_stall_cycles));
        end
      end else if (value !== counter_want(n)) begin
        fail($sformatf("%s: counter %s is %0d, expected %0d", where, counter_name(n), value,
                       counter_want(n)));
      end
    end
    if (ar_count != want_column[ColNodeFetches] + want_column[ColLeafFetches]) begin
      fail($sformatf("%s: %0d ARs at the port, the expected lines give %0d fetches", where,
                     ar_count, want_column[ColNodeFetches] + want_column[ColLeafFetches]));
    end
    if (r_count != want_column[ColBeats] + mem.strays) begin
      fail($sformatf("%s: %0d R beats at the port, the expected lines give %0d and %0d were stray",
                     where, r_count, want_column[ColBeats], mem.strays));
    end
  endtask

  // Sticky bits of the rays' errors and of a protocol error at the R port
  function automatic logic [NumErrorBits-1:0] want_error_bits();
    logic [NumErrorBits-1:0] bits;
    bits = error_bits;
    if (mem.protocol_seen) bits[ErrBitProtocol] = 1'b1;
    return bits;
  endfunction

  // Sticky bits, the tag of the first error and the interrupt, then a full
  // clear. A protocol error and a ray's error a few cycles apart can set
  // their bits in either order, so either tag is taken then.
  task automatic check_errors(input string where);
    logic [ApbDataWidth-1:0] data;
    logic [NumErrorBits-1:0] want_bits;
    logic                    error;
    bit                      tag_ok;
    want_bits = want_error_bits();
    reg_read(AddrErrStatus, data, error);
    if (!first_error_seen && !mem.protocol_seen) begin
      tag_ok = data[31:16] == '0;
    end else if (!first_error_seen) begin
      tag_ok = data[31:16] == '0;
    end else if (!mem.protocol_seen || first_error_cycle + ProtocolSlack < mem.first_protocol_cycle) begin
      tag_ok = data[31:16] == 16'(first_error_tag);
    end else if (mem.first_protocol_cycle + ProtocolSlack < first_error_cycle) begin
      tag_ok = data[31:16] == '0;
    end else begin
      tag_ok = data[31:16] == '0 || data[31:16] == 16'(first_error_tag);
    end
    if (data[NumErrorBits-1:0] !== want_bits || data[15:NumErrorBits] !== '0 || !tag_ok) begin
      fail($sformatf("%s: ERR_STATUS %h, expected bits %b and tag %h", where, data, want_bits,
                     mem.protocol_seen && !first_error_seen ? 16'h0 : 16'(first_error_tag)));
    end
    if (want_bits != '0) hit("error status bits set");
    if (irq !== |(want_bits & irq_enable)) begin
      fail($sformatf("%s: irq %b with status %b and enable %b", where, irq, want_bits, irq_enable));
    end
    if (|(want_bits & irq_enable)) hit("interrupt raised");

    reg_write(AddrErrStatus, '1, 0);
    clear_error_tracking();
    expect_reg(AddrErrStatus, '0, {where, " after the clear"});
    step(2);
    if (irq !== 1'b0) fail($sformatf("%s: irq high after the error status was cleared", where));
  endtask

  task automatic check_idle_registers(input string where, input bit print);
    expect_reg(AddrId, UnitId, where);
    expect_reg(AddrConfig, UnitConfig, where);
    expect_reg(AddrStatus, 32'h1, where);
    expect_reg(AddrStepLimit, 32'(step_limit), where);
    expect_reg(AddrIrqEnable, 32'(irq_enable), where);
    check_counters(where, print);
    check_errors(where);
  endtask

  // A write of the step limit while a slot is allocated is refused. The
  // response port is held, so that the ray found in flight keeps its slot.
  task automatic check_busy_write(input string where);
    logic [ApbDataWidth-1:0] data;
    logic                    error;
    bit                      hold_before;
    hold_before = resp_hold;
    resp_hold   = 1;
    step(2);
    if (pending.size() != 0) begin
      reg_write(AddrStepLimit, 32'(step_limit ^ 1), 1);
      expect_reg(AddrStepLimit, 32'(step_limit), {where, ": step limit after a refused write"});
      reg_read(AddrStatus, data, error);
      if (data[0] !== 1'b0 || data[13:8] == '0 || 32'(data[13:8]) > Slots) begin
        fail($sformatf("%s: STATUS %h with %0d rays in flight", where, data, pending.size()));
      end
      hit("step limit write refused while busy");
    end
    resp_hold = hold_before;
  endtask

  // ==========================================================================
  // Refused accesses
  // ==========================================================================

  logic [ApbDataWidth-1:0] map_value[int unsigned];

  function automatic bit mapped(input int unsigned offset);
    if (offset % 4 != 0) return 0;
    if (offset <= AddrStepLimit) return 1;
    return offset >= AddrCounters && offset < AddrCounters + 8 * MapCounters;
  endfunction

  function automatic bit read_only(input int unsigned offset);
    return offset <= AddrStatus || offset >= AddrCounters;
  endfunction

  // Value of a mapped register in an idle unit, and the bits of it that the
  // testbench can tell. The tag of ERR_STATUS is left to check_errors.
  function automatic logic [ApbDataWidth-1:0] predict(input int unsigned offset,
                                                      output logic [ApbDataWidth-1:0] mask);
    longint unsigned count;
    int unsigned     n;
    mask = '1;
    if (offset >= AddrCounters) begin
      n     = (offset - AddrCounters) / 8;
      count = counter_want(n);
      if (n == CntNoSlot) mask = '0;
      return offset % 8 == 0 ? count[31:0] : count[63:32];
    end
    case (offset)
      AddrId:        return UnitId;
      AddrConfig:    return UnitConfig;
      AddrStatus:    return 32'h1;
      AddrIrqEnable: return 32'(irq_enable);
      AddrCntCtrl:   return 32'h1;
      AddrStepLimit: return 32'(step_limit);
      AddrErrStatus: begin
        mask = 32'h0000_ffff;
        return 32'(want_error_bits());
      end
      default: begin
        mask = '0;
        return '0;
      end
    endcase
  endfunction

  // Write data that would show if the write took effect: a clear of every
  // error bit, a clear and stop of the counters, or the inverse of a value
  function automatic logic [ApbDataWidth-1:0] refused_data(input int unsigned offset);
    case (offset & ~32'h3)
      AddrIrqEnable: return ~32'(irq_enable);
      AddrCntCtrl:   return 32'h2;
      AddrStepLimit: return ~32'(step_limit);
      default:       return '1;
    endcase
  endfunction

  task automatic refused_write(input logic [ApbAddrWidth-1:0] address,
                               input logic [ApbDataWidth-1:0] data,
                               input logic [ApbStrobes-1:0] strobe, input string what);
    logic [ApbDataWidth-1:0] unused;
    logic                    error;
    apb.access(1'b1, address, data, strobe, unused, error);
    if (error !== 1'b1) begin
      fail($sformatf("%s: write of %h to %h with strobes %b answered pslverr %b, expected 1",
                     what, data, address, strobe, error));
    end else begin
      hit("refused write answered with pslverr");
    end
  endtask

  // Every byte offset, in ascending order so that each CNT_LO is read ahead
  // of its CNT_HI. The first sweep keeps the mapped values, the second must
  // find them again, and changed counts the mapped reads that did not.
  task automatic sweep_reads(input string where, input bit first, output int unsigned changed);
    int unsigned mapped_count;
    int unsigned refused_count;
    int unsigned wrong;
    mapped_count  = 0;
    refused_count = 0;
    wrong         = 0;
    changed       = 0;
    for (int unsigned offset = 0; offset < ApbOffsets; offset++) begin
      logic [ApbDataWidth-1:0] data;
      logic [ApbDataWidth-1:0] want;
      logic [ApbDataWidth-1:0] mask;
      logic                    error;
      apb.access(1'b0, ApbAddrWidth'(offset), '0, '0, data, error);

      // Refused
      if (!mapped(offset)) begin
        refused_count++;
        if (error !== 1'b1 || data !== '0) begin
          wrong++;
          if (wrong <= ReportLimit) begin
            fail($sformatf("%s: refused read of %h answered pslverr %b prdata %h, expected pslverr 1 prdata 0",
                           where, offset, error, data));
          end
        end else begin
          hit("refused read returns zero");
        end
        continue;
      end

      // Mapped
      mapped_count++;
      want = predict(offset, mask);
      if (error !== 1'b0) begin
        changed++;
        fail($sformatf("%s: read of mapped offset %h answered pslverr %b", where, offset, error));
      end else if ((data & mask) !== (want & mask)) begin
        changed++;
        fail($sformatf("%s: read of %h gave %h, expected %h in the bits %h", where, offset, data,
                       want, mask));
      end else if (!first && data !== map_value[offset]) begin
        changed++;
        fail($sformatf("%s: read of %h gave %h, %h before the refused writes", where, offset,
                       data, map_value[offset]));
      end else begin
        hit("mapped read accepted");
      end
      if (first) map_value[offset] = data;
    end

    if (wrong > ReportLimit) begin
      fail($sformatf("%s: %0d of %0d refused reads answered wrong", where, wrong, refused_count));
    end
    if (mapped_count != MapRegisters || refused_count != ApbOffsets - MapRegisters) begin
      fail($sformatf("%s: %0d mapped and %0d refused offsets, the map has %0d and %0d", where,
                     mapped_count, refused_count, MapRegisters, ApbOffsets - MapRegisters));
    end
    $display("%s: %0d mapped offsets with %0d wrong answers, %0d refused offsets with %0d wrong answers",
             where, mapped_count, changed, refused_count, wrong);
  endtask

  // ==========================================================================
  // Waiting
  // ==========================================================================

  task automatic wait_quiet(input string where);
    longint unsigned start = cycle;
    while (busy()) begin
      if (cycle > start + WaitLimit) begin
        fail($sformatf("%s: traffic did not drain in %0d cycles", where, WaitLimit));
        dump_pending();
        return;
      end
      step(1);
    end
  endtask

  // Drained traffic and STATUS.IDLE, so that the counters are complete
  task automatic wait_idle(input string where);
    logic [ApbDataWidth-1:0] data;
    logic                    error;
    wait_quiet(where);
    step(4);
    for (int k = 0; k < 64; k++) begin
      reg_read(AddrStatus, data, error);
      if (data[0] === 1'b1) return;
    end
    fail($sformatf("%s: STATUS.IDLE stays low after the traffic drained", where));
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  function automatic rt_case load_case(string dir);
    rt_case c;
    c = new(dir);
    if (!c.load(FullSize)) begin
      foreach (c.problems[n]) fail($sformatf("case %s", c.problems[n]));
      $fatal(1, "case %s could not be read", dir);
    end
    $display("case %s: %0d rays, %0d beats of memory, %0d faults, %0d triangles named%s", c.name,
             c.rays.size(), c.beat.size(),
             c.rresp.size() + c.rlast_early.size() + c.rlast_missing.size(), c.triangles(),
             c.has_step_limit ? $sformatf(", step limit %0d", c.step_limit) : "");
    return c;
  endfunction

  // Memory contents change only while no burst is outstanding
  task automatic use_case(input rt_case c);
    wait_quiet("before the case");
    scene     = c;
    mem.scene = c;
  endtask

  // Step limit and interrupt enable, written while the unit is idle
  task automatic program_case(input rt_case c);
    step_limit = c.has_step_limit ? c.step_limit : StepReset;
    reg_write(AddrStepLimit, 32'(step_limit), 0);
    expect_reg(AddrStepLimit, 32'(step_limit), "step limit");
    irq_enable = NumErrorBits'(rng.next());
    reg_write(AddrIrqEnable, 32'(irq_enable), 0);
  endtask

  function automatic void queue_ray(rt_case c, int unsigned n, int unsigned delay);
    req_item_t item;
    item.req    = c.rays[n];
    item.outcome = c.expected[n];
    item.delay  = delay;
    req_q.push_back(item);
  endfunction

  function automatic void queue_rays(rt_case c, int unsigned first, int unsigned count);
    for (int unsigned n = first; n < first + count && n < c.rays.size(); n++) begin
      queue_ray(c, n, gap_max == 0 ? 0 : rng.between(0, gap_max));
    end
  endfunction

  // Every ray of the case, then the registers at idle
  task automatic run_case(input rt_case c, input bit busy_write);
    use_case(c);
    program_case(c);
    queue_rays(c, 0, c.rays.size());
    if (busy_write) begin
      repeat (rng.between(20, 400)) step(1);
      check_busy_write(c.name);
    end
    wait_idle(c.name);
    check_idle_registers(c.name, 0);
    hit("cases run");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Each case in the memory and response modes of the arguments
  task automatic test_cases();
    int unsigned strays;
    strays = 0;
    void'($value$plusargs("inject=%d", strays));
    if (mem_mode == "rr01") declare_case("second beats of two IDs in consecutive cycles");
    if (strays != 0) declare_case("beats with an unknown ID");
    foreach (case_dirs[i]) begin
      rt_case c;
      c = load_case(case_dirs[i]);
      if (c.rresp.size() != 0) declare_case("error beats");
      if (c.rlast_early.size() + c.rlast_missing.size() != 0) declare_case("RLAST faults");
      set_mem_mode(mem_mode);
      mem.stray_budget  = strays;
      mem.stray_percent = strays == 0 ? 0 : 3;
      set_resp_mode(resp_mode);
      run_case(c, 1);
    end
  endtask

  // Every case several times, each with modes drawn from the seed
  task automatic test_random();
    string       mem_modes[5] = '{"random", "rr01", "b2b", "far", "random"};
    string       resp_modes[3] = '{"none", "random", "stall"};
    rt_case      cases[$];
    int unsigned gaps[3] = '{0, 4, 40};
    foreach (case_dirs[i]) cases.push_back(load_case(case_dirs[i]));
    for (int round = 0; round < 2; round++) begin
      for (int i = cases.size() - 1; i > 0; i--) begin
        int unsigned j;
        rt_case      swap;
        j        = rng.below(i + 1);
        swap     = cases[i];
        cases[i] = cases[j];
        cases[j] = swap;
      end
      foreach (cases[i]) begin
        string m;
        string r;
        m = mem_modes[rng.below(5)];
        r = resp_modes[rng.below(3)];
        set_mem_mode(m);
        set_ar_ready(rng.chance(40) ? 100 : rng.between(20, 95));
        if (rng.chance(30)) begin
          mem.stray_budget  = rng.between(1, 3);
          mem.stray_percent = 2;
        end
        set_resp_mode(r);
        gap_max = gaps[rng.below(3)];
        $display("round %0d case %s: memory %s latency %0d..%0d, AR ready %0d%%, response %s, gaps up to %0d, %0d stray beats",
                 round, cases[i].name, m, mem.latency_min, mem.latency_max,
                 mem.ar_ready_percent, r, gap_max, mem.stray_budget);
        run_case(cases[i], rng.chance(50));
        mem.stray_budget = 0;
      end
    end
  endtask

  // A ray that reaches no step limit has the same outcome at the reset value
  // of the limit, so only such rays wait on the port through a reset
  function automatic int unsigned reset_safe_ray(rt_case c);
    int unsigned choice[$];
    foreach (c.expected[n]) if (c.expected[n].error != ErrStepLimit) choice.push_back(n);
    if (choice.size() == 0) begin
      fail($sformatf("case %s has no ray without a step limit error", c.name));
      return 0;
    end
    return choice[rng.below(choice.size())];
  endfunction

  task automatic expect_first_cycle_take(input longint unsigned previous);
    longint unsigned start = cycle;
    while (taken_count == previous && cycle < start + Watchdog) step(1);
    if (taken_count == previous) fail("the ray on the port was not taken after the reset");
    else if (ray_take_cycle == first_cycle_after_reset) hit("request in first cycle");
    else fail($sformatf("ray taken in cycle %0d, the first cycle after reset is %0d",
                        ray_take_cycle, first_cycle_after_reset));
  endtask

  // Resets with rays in every stage, a ray on the port through each, then
  // the whole case to its expected results
  task automatic test_reset_traffic();
    rt_case c;
    declare_case("reset with rays in flight");
    declare_case("reset with bursts outstanding");
    declare_case("request in first cycle");
    c = load_case(case_dirs[0]);
    for (int round = 0; round < 4; round++) begin
      int unsigned first;
      set_mem_mode(round % 2 == 0 ? "random" : "rr01");
      set_ar_ready(rng.between(40, 100));
      set_resp_mode(round == 3 ? "stall" : "random");
      gap_max = rng.between(0, 4);
      use_case(c);
      program_case(c);
      queue_rays(c, 0, c.rays.size());
      repeat (rng.between(30, 600)) step(1);
      if (pending.size() != 0) hit("reset with rays in flight");
      if (!mem.quiet()) hit("reset with bursts outstanding");
      $display("reset %0d in cycle %0d: %0d rays in flight, %0d bursts outstanding, %0d responses",
               round, cycle, pending.size(), mem.queue.size(), responses);

      reset_assert();
      req_valid = 1'b0;
      req_taken = 0;
      repeat (rng.between(1, 4)) @(posedge clk);
      queue_ray(c, reset_safe_ray(c), 0);
      reset_release();
      step(1);
      expect_first_cycle_take(0);
      wait_idle("ray after the reset");

      // The case once more, every ray to its expected result
      program_case(c);
      queue_rays(c, 0, c.rays.size());
      wait_idle("case after the reset");
      check_idle_registers("case after the reset", round == 3);
      hit("cases run");
    end
  endtask

  // A ray and an APB read in the first cycle after each reset
  task automatic test_first_cycle();
    rt_case c;
    declare_case("request in first cycle");
    declare_case("APB read in first cycle");
    c = load_case(case_dirs[0]);
    scene     = c;
    mem.scene = c;
    set_mem_mode("random");
    set_resp_mode("none");
    for (int round = 0; round < 4; round++) begin
      logic [ApbDataWidth-1:0] data;
      logic                    ready;
      logic                    error;
      if (round != 0) reset_assert();
      req_valid = 1'b0;
      req_taken = 0;
      repeat (3) @(posedge clk);
      queue_ray(c, reset_safe_ray(c), 0);
      reset_release();
      @(posedge clk);
      #1;
      apb.setup_only(AddrId);
      @(posedge clk);
      apb.finish_read(data, ready, error);
      if (ready !== 1'b1 || error !== 1'b0 || data !== UnitId) begin
        fail($sformatf("APB read in the first cycle: pready %b pslverr %b data %h", ready, error,
                       data));
      end else begin
        hit("APB read in first cycle");
      end
      expect_first_cycle_take(0);
      wait_idle("first cycle");
      check_idle_registers("first cycle", 0);
    end
    run_case(c, 0);
  endtask

  // The response port held until every slot is allocated, then released
  task automatic test_resp_full();
    rt_case c;
    declare_case("every slot full");
    declare_case("step limit write refused while busy");
    declare_case("no-slot cycles counted");
    c = load_case(case_dirs[0]);
    set_mem_mode("random");
    set_ar_ready(100);
    set_resp_mode("random");
    gap_max = 0;
    use_case(c);
    program_case(c);
    queue_rays(c, 0, c.rays.size());
    while (req_q.size() != 0 || req_valid) begin
      longint unsigned start;
      longint unsigned taken_before;
      logic [ApbDataWidth-1:0] data;
      logic                    error;
      resp_hold = 1;
      start     = cycle;
      while (pending.size() < Slots && (req_q.size() != 0 || req_valid) &&
             cycle < start + Watchdog / 2) begin
        step(1);
      end
      if (pending.size() == Slots) begin
        taken_before = taken_count;
        step(300);
        if (taken_count != taken_before) fail("a ray was taken while every slot was allocated");
        reg_read(AddrStatus, data, error);
        if (data !== {18'h0, 6'(Slots), 8'h0}) begin
          fail($sformatf("STATUS %h with every slot allocated", data));
        end
        check_busy_write("every slot full");
        hit("every slot full");
      end
      resp_hold = 0;
      step(rng.between(20, 300));
    end
    wait_idle(c.name);
    check_idle_registers(c.name, 1);
    if (counter_seen[CntNoSlot] != 0) hit("no-slot cycles counted");
    hit("cases run");
  endtask

  // One ray at a time in an idle unit with AR and the response port ready.
  // The figure of the test's own target is asserted, the others are shown.
  task automatic test_latency(input string target);
    rt_case          c;
    longint unsigned ar_worst;
    longint unsigned node_worst;
    longint unsigned tri_worst;
    int unsigned     ar_rays;
    int unsigned     node_rays;
    int unsigned     tri_rays;
    int unsigned     other_rays;
    ar_worst   = 0;
    node_worst = 0;
    tri_worst  = 0;
    ar_rays    = 0;
    node_rays  = 0;
    tri_rays   = 0;
    other_rays = 0;
    case (target)
      "latency_ar":   declare_case("first AR measured");
      "latency_node": declare_case("end on a node measured");
      "latency_tri":  declare_case("hit measured");
      default:        fail($sformatf("unknown latency target %s", target));
    endcase
    set_mem_mode("b2b");
    set_ar_ready(100);
    set_resp_mode("none");
    foreach (case_dirs[d]) begin
      c = load_case(case_dirs[d]);
      use_case(c);
      program_case(c);
      foreach (c.rays[n]) begin
        bit node_end;
        wait_quiet("before the ray");
        step(8);
        queue_ray(c, n, 0);
        wait_quiet("single ray");
        node_end = ray_last_ar_len == 8'd3 && c.node_address.exists(ray_last_ar_address) &&
                   !c.leaf_address.exists(ray_last_ar_address);
        if (ray_first_ar_cycle == 0) begin
          other_rays++;
          continue;
        end
        ar_rays++;
        if (ray_first_ar_cycle - ray_take_cycle > ar_worst) begin
          ar_worst = ray_first_ar_cycle - ray_take_cycle;
        end
        if (!ray_resp.occluded && node_end) begin
          node_rays++;
          if (ray_resp_cycle > ray_last_beat_cycle &&
              ray_resp_cycle - ray_last_beat_cycle > node_worst) begin
            node_worst = ray_resp_cycle - ray_last_beat_cycle;
          end
        end else if (ray_resp.occluded &&
                     ray_beat_cycle.exists(32'(ray_resp.triangle) + BeatBytes)) begin
          longint unsigned completed;
          completed = ray_beat_cycle[32'(ray_resp.triangle) + BeatBytes];
          tri_rays++;
          if (ray_resp_cycle > completed && ray_resp_cycle - completed > tri_worst) begin
            tri_worst = ray_resp_cycle - completed;
          end
        end else begin
          other_rays++;
        end
      end
      wait_idle(c.name);
      check_idle_registers(c.name, 0);
      hit("cases run");
    end

    $display("latency: first AR at most %0d cycles after the take over %0d rays (limit %0d)",
             ar_worst, ar_rays, FirstArLimit);
    $display("latency: response at most %0d cycles after the last beat of the ending node over %0d rays (limit %0d)",
             node_worst, node_rays, NodeEndLimit);
    $display("latency: response at most %0d cycles after the completing beat of the hit over %0d rays (limit %0d)",
             tri_worst, tri_rays, TriEndLimit);
    $display("latency: %0d rays ended with no fetch or after a leaf without a hit", other_rays);
    if (target == "latency_ar") begin
      repeat (ar_rays) hit("first AR measured");
      if (ar_worst > FirstArLimit) fail($sformatf("first AR %0d cycles after the take", ar_worst));
    end else if (target == "latency_node") begin
      repeat (node_rays) hit("end on a node measured");
      if (node_worst > NodeEndLimit) begin
        fail($sformatf("response %0d cycles after the last beat of the ending node", node_worst));
      end
    end else begin
      repeat (tri_rays) hit("hit measured");
      if (tri_worst > TriEndLimit) begin
        fail($sformatf("response %0d cycles after the completing beat of the hit", tri_worst));
      end
    end
  endtask

  // Rays offered back to back to an idle unit, as many as there are slots,
  // with the response port ready
  task automatic test_setup_rate();
    rt_case          c;
    longint unsigned worst;
    longint unsigned total;
    int unsigned     gaps;
    declare_case("take gaps measured");
    c = load_case(case_dirs[0]);
    set_mem_mode("random");
    set_ar_ready(100);
    set_resp_mode("none");
    gap_max = 0;
    use_case(c);
    program_case(c);
    worst = 0;
    total = 0;
    gaps  = 0;
    for (int unsigned first = 0; first < c.rays.size(); first += Slots) begin
      wait_idle("before the rays");
      take_log.delete();
      log_takes = 1;
      queue_rays(c, first, Slots);
      while (req_q.size() != 0 || req_valid) step(1);
      log_takes = 0;
      for (int k = 1; k < take_log.size(); k++) begin
        longint unsigned gap;
        gap = take_log[k] - take_log[k-1];
        if (gap > worst) worst = gap;
        total += gap;
        gaps++;
        hit("take gaps measured");
      end
    end
    wait_idle(c.name);
    check_idle_registers(c.name, 0);
    hit("cases run");
    $display("setup rate: %0d gaps between takes with slots free, largest %0d cycles, mean %0.2f (limit %0d)",
             gaps, worst, gaps == 0 ? 0.0 : real'(total) / real'(gaps), SetupGapLimit);
    if (worst > SetupGapLimit) fail($sformatf("a free slot waited %0d cycles for the next take", worst));
  endtask

  // A backlog of rays against a memory whose first beat comes 64 cycles
  // after its AR and which is always ready
  task automatic test_stream();
    rt_case c;
    real    percent;
    declare_case("stream window complete");
    c = load_case(case_dirs[0]);
    if (c.triangles() < StreamTriangles) begin
      fail($sformatf("stream case %s names %0d triangles, fewer than %0d", c.name, c.triangles(),
                     StreamTriangles));
    end
    set_mem_mode("fixed64");
    set_ar_ready(100);
    set_resp_mode("none");
    gap_max = 0;
    use_case(c);
    program_case(c);
    window_busy = 0;
    window_gaps = 0;
    queue_rays(c, 0, c.rays.size());
    while (taken_count == 0) step(1);
    window_start = cycle + StreamWarmUp;
    window_on    = 1;
    wait_idle(c.name);
    window_on = 0;
    check_idle_registers(c.name, 1);
    hit("cases run");
    percent = 100.0 * real'(window_busy) / real'(StreamWindow);
    $display("stream: R beats in %0d of %0d cycles from cycle %0d (%0.1f%%, target %0d%%), %0d cycles without a ray waiting",
             window_busy, StreamWindow, window_start, percent, StreamPercent, window_gaps);
    if (cycle < window_start + StreamWindow) begin
      fail($sformatf("the rays of the case ended before the %0d-cycle window", StreamWindow));
    end else if (window_gaps != 0) begin
      fail($sformatf("the backlog ran out in %0d cycles of the window", window_gaps));
    end else begin
      hit("stream window complete");
    end
    if (window_busy * 100 < StreamPercent * StreamWindow) begin
      fail($sformatf("R channel busy in %0.1f%% of the window", percent));
    end
  endtask

  // Refused reads and writes of every kind against registers that hold
  // values other than zero and their reset values, then the case once more
  // to show that the counters still count
  task automatic test_apb_refused();
    rt_case                  c;
    logic [ApbAddrWidth-1:0] rw_offsets[4] = '{AddrErrStatus, AddrIrqEnable, AddrCntCtrl,
                                               AddrStepLimit};
    int unsigned             changed;
    declare_case("registers set before the sweep");
    declare_case("mapped read accepted");
    declare_case("refused read returns zero");
    declare_case("refused write answered with pslverr");
    declare_case("refused write changes nothing");
    c = load_case(case_dirs[0]);
    set_mem_mode("random");
    set_resp_mode("random");

    // Counters and error bits from the case, kept through the refused accesses
    use_case(c);
    program_case(c);
    queue_rays(c, 0, c.rays.size());
    wait_idle(c.name);
    irq_enable = NumErrorBits'(HeldIrqEnable);
    step_limit = int'(HeldStepLimit) & StepReset;
    reg_write(AddrIrqEnable, 32'(irq_enable), 0);
    reg_write(AddrStepLimit, 32'(step_limit), 0);
    wait_idle("registers set");

    sweep_reads("first sweep", 1, changed);
    if (map_value[AddrErrStatus][NumErrorBits-1:0] == '0 || map_value[AddrCounters] == '0) begin
      fail($sformatf("case %s left ERR_STATUS %h and RAYS %0d, so a refused write could go unseen",
                     c.name, map_value[AddrErrStatus], map_value[AddrCounters]));
    end else begin
      hit("registers set before the sweep");
    end
    $display("held: ERR_STATUS %h, IRQ_ENABLE %h, STEP_LIMIT %h, RAYS %0d, irq %b",
             map_value[AddrErrStatus], map_value[AddrIrqEnable], map_value[AddrStepLimit],
             map_value[AddrCounters], irq);

    // Unmapped and misaligned offsets
    for (int unsigned offset = 0; offset < ApbOffsets; offset++) begin
      if (!mapped(offset)) begin
        refused_write(ApbAddrWidth'(offset), refused_data(offset), '1, "unmapped offset");
      end
    end

    // Read-only registers
    for (int unsigned offset = 0; offset < ApbOffsets; offset += 4) begin
      if (mapped(offset) && read_only(offset)) begin
        refused_write(ApbAddrWidth'(offset), ~map_value[offset], '1, "read-only register");
      end
    end

    // Partial strobes, none of them all set
    foreach (rw_offsets[r]) begin
      for (int strobe = 0; strobe < (1 << ApbStrobes) - 1; strobe++) begin
        refused_write(rw_offsets[r], refused_data(rw_offsets[r]),
                      ApbStrobes'(strobe), "partial strobes");
      end
    end

    step(4);
    sweep_reads("second sweep", 0, changed);
    if (changed == 0) hit("refused write changes nothing");
    check_idle_registers("after the refused accesses", 1);
    hit("cases run");

    run_case(c, 0);
  endtask

  task automatic run_test(string name);
    case (name)
      "case":          test_cases();
      "random":        test_random();
      "reset_traffic": test_reset_traffic();
      "resp_full":     test_resp_full();
      "latency_ar":    test_latency(name);
      "latency_node":  test_latency(name);
      "latency_tri":   test_latency(name);
      "setup_rate":    test_setup_rate();
      "stream":        test_stream();
      "apb_refused":   test_apb_refused();
      default:         fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  function automatic void split_cases(string list);
    string item;
    item = "";
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list.getc(i) == ",") begin
        if (item.len() != 0) case_dirs.push_back(item);
        item = "";
      end else begin
        item = {item, string'(list.getc(i))};
      end
    end
  endfunction

  // The reset falls at time 1, so that it also acts on a unit that starts
  // from unknown state
  initial begin
    string list;
    int unsigned seed_arg;
    rst_n = 1'b1;
    apb.idle();
    apb.wait_states = 0;
    req_valid       = 1'b0;
    req_bus         = '0;
    resp_ready      = 1'b0;
    arready         = 1'b0;
    rvalid          = 1'b0;
    rid             = '0;
    rdata           = '0;
    rresp           = '0;
    rlast           = 1'b0;
    errors          = 0;
    responses       = 0;
    matched         = 0;
    req_taken       = 0;
    hold_requests   = 0;
    head_since      = 0;
    gap_max         = 4;
    log_takes       = 0;
    resp_hold       = 0;
    resp_offer_open = 0;
    window_on       = 0;
    prev_beat_cycle = 0;
    prev_beat_second = 0;
    prev_beat_id    = 0;
    ray_resp        = '0;
    ray_last_ar_len = '0;
    ray_last_ar_address = '0;
    ray_last_beat_cycle = 0;
    last_progress   = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "case";
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    if (!$value$plusargs("mem=%s", mem_mode)) mem_mode = "random";
    if (!$value$plusargs("resp=%s", resp_mode)) resp_mode = "random";
    if ($value$plusargs("cases=%s", list)) split_cases(list);
    seed    = seed_arg;
    rng     = new(seed, 64'h3c6e_f372_fe94_f82b);
    mem_rng = new(seed, 64'ha54f_f53a_5f1d_36f1);
    mem     = new(mem_rng);
    forget_in_flight();
    set_resp_mode("none");
    $display("test %s seed %0d, %0d slots, %0d stack records, %0d triangles a leaf", test_name,
             seed, Slots, RtCfg.StackRecords, RtCfg.MaxLeafTriangles);
    if (case_dirs.size() == 0) $fatal(1, "no case given (+cases=DIR,...)");
    declare_case("rays matched");
    declare_case("cases run");

    #1;
    rst_n     = 1'b0;
    engine_on = 1;
    if (test_name == "first_cycle") begin
      test_first_cycle();
    end else begin
      repeat (3) @(posedge clk);
      reset_release();
      step(SyncCycles + 1);
      run_test(test_name);
    end

    wait_idle("end of test");
    report_cases();
    errors += u_checker.failures;
    $display("rays %0d taken since the last reset, %0d responses matched of %0d", taken_count,
             matched, responses);
    if (matched == 0) fail("no response matched");
    if (errors == 0) begin
      $display("PASS test=%s seed=%0d cycles=%0d rays=%0d", test_name, seed, cycle, matched);
    end else begin
      $error("FAIL test=%s seed=%0d cycles=%0d errors=%0d", test_name, seed, cycle, errors);
    end
    $finish;
  end

endmodule
