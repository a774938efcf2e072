// ============================================================================
// tb_simt.sv
// Top-level testbench of the SIMT reconvergence unit
// ============================================================================

module tb_simt;

  import ttc_simt_pkg::*;
  import ttc_simt_model_pkg::*;
  import ttc_tb_random_pkg::tb_random;
`ifdef TTC_SIMT_EXEC
  import ttc_simt_exec_pkg::*;
`endif

  // verilog_format: off
  localparam int unsigned Warps     = SimtCfg.NumWarps;
  localparam int unsigned Threads   = SimtCfg.NumThreads;
  localparam int unsigned Barriers  = SimtCfg.NumBarriers;
  localparam int unsigned LimitMax  = SimtLimitMax;
  localparam int unsigned Watchdog  = 4000;
  localparam int unsigned WaitLimit = 400000;
  localparam int unsigned MaxErrors = 30;
  localparam bit          FullSize  = Warps == SimtCfgFull.NumWarps &&
                                      Threads == SimtCfgFull.NumThreads;
  localparam pc_t         CodeBase  = pc_t'(32'h0000_1000);
  localparam pc_t         SpinPc    = pc_t'(32'h0000_0100);
  // verilog_format: on

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // The shared generator with this testbench's start offset and thread masks
  class simt_random extends tb_random;
    function new(longint unsigned seed);
      super.new(seed, 64'h2545_f491_4f6c_dd1d);
    endfunction

    function thread_mask_t mask();
      return thread_mask_t'(next64());
    endfunction
  endclass

  // ==========================================================================
  // Clock, reset and block
  // ==========================================================================

  logic         clk;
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

  initial clk = 1'b0;
  always #5 clk = ~clk;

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
  // Testbench state
  // ==========================================================================

  typedef struct {
    simt_launch_t    req;
    longint unsigned not_before;
    int unsigned     id;
  } launch_item_t;

  typedef struct {
    simt_event_t     req;
    longint unsigned not_before;
    int unsigned     id;
  } event_item_t;

  typedef struct {
    simt_resp_t      resp;
    longint unsigned take;
    thread_mask_t    covered;
    int unsigned     limit;
  } expect_t;

  typedef struct {
    longint unsigned cycle;
    bit              launch;
    int unsigned     warp;
    simt_op_e        op;
    int unsigned     id;
    bit              policy;
    int unsigned     limit;
    bit              accepted;
  } take_t;

  typedef enum int {
    AgentOff,
    AgentRandom,
    AgentStream,
    AgentSpin,
    AgentProg
  } agent_e;

  simt_random      rng;
  simt_model       model;
  simt_model       scratch;
  simt_progress    progress_model;
  simt_progress    progress_rtl;

  string           test_name;
  int unsigned     seed;
  bit              use_model;
  longint unsigned max_cycles;
  int unsigned     errors;

  longint unsigned cycle;
  int unsigned     sync_count;
  bit              in_reset;
  bit              engine_on;
  longint unsigned out_of_reset;
  longint unsigned last_activity;
  longint unsigned last_change;

  // Request ports
  launch_item_t    launch_q[$];
  event_item_t     event_q[$];
  int unsigned     launch_id;
  int unsigned     event_id;
  bit              launch_taken;
  bit              event_taken;
  int unsigned     next_id;
  int unsigned     queued_events   [Warps];
  int unsigned     queued_launches [Warps];
  longint unsigned take_cycle      [int unsigned];
  bit              take_accepted   [int unsigned];
  take_t           takes[$];
  bit              event_last;
  int unsigned     ready_percent;
  bit              stall;

  // Scoreboard
  expect_t         expected[$];
  simt_resp_t      resp_log        [Warps][$];
  int unsigned     outstanding     [Warps];
  int unsigned     responses;
  bit              head_reported;
  int unsigned     latency_exact;
  int unsigned     latency_late;
  int unsigned     take_run;
  int unsigned     take_run_best;

  // Agents
  agent_e          agent           [Warps];
  int unsigned     budget;
  int unsigned     max_delay;
  int unsigned     op_weight       [NumOps];
  int unsigned     empty_percent;
  int unsigned     spurious_permille;
  int unsigned     traffic_warps;
  int              guarded;
  bit              targeted;
  int unsigned     spin_thread     [Warps];
  bit              spin_wait       [Warps];
  int unsigned     spin_stage      [Warps];

  // Register side
  logic [31:0]     apb_expect;
  bit              apb_status_sure;
  int unsigned     apb_accesses;
  longint unsigned ctrl_write_cycle;
  longint unsigned apb_write_cycle;
  bit              ctrl_prev_policy;
  int unsigned     ctrl_prev_limit;
  bit              ctrl_sensing;

  // Case counters
  int unsigned     seen_rule       [4];
  int unsigned     seen_op         [NumOps];
  int unsigned     seen_early;
  int unsigned     seen_done;
  int unsigned     seen_fault;
  int unsigned     seen_divergent;
  int unsigned     seen_sync_release;
  int unsigned     seen_conv_release;
  int unsigned     seen_bssy_stay;
  int unsigned     seen_bssy_release;
  int unsigned     seen_empty_launch;
  int unsigned     seen_yield_rotation;
  int unsigned     seen_yield_early;
  int unsigned     seen_event_free;
  int unsigned     seen_event_busy;
  int unsigned     seen_launch_running;
  int unsigned     seen_launch_busy;
  int unsigned     seen_ctrl_same;
  int unsigned     seen_ctrl_next;
  int unsigned     seen_queue_full;
  int unsigned     seen_both_valid;

`ifdef TTC_SIMT_EXEC
  simt_exec        execs           [Warps];
`endif

  // ==========================================================================
  // Failures
  // ==========================================================================

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  function automatic void require_case(string what, int unsigned count);
    $display("  case %s: %0d", what, count);
    if (count == 0) fail($sformatf("case not reached: %s", what));
  endfunction

  function automatic string resp_text(simt_resp_t r);
    return $sformatf("warp %0d kind %0d pc %h mask %h", r.warp, r.kind, r.pc, r.mask);
  endfunction

  // ==========================================================================
  // Request drivers
  // ==========================================================================

  function automatic simt_launch_t junk_launch();
    simt_launch_t req;
    req.warp = simt_warp_t'(rng.next());
    req.pc   = pc_t'(rng.next());
    req.mask = rng.mask();
    return req;
  endfunction

  function automatic simt_event_t junk_event(int unsigned warp);
    simt_event_t ev;
    ev.warp    = simt_warp_t'(warp);
    ev.op      = simt_op_e'(rng.below(NumOps));
    ev.barrier = barrier_t'(rng.next());
    ev.pc      = pc_t'(rng.next());
    ev.target  = pc_t'(rng.next());
    ev.pred    = rng.mask();
    ev.sync    = rng.mask();
    for (int t = 0; t < Threads; t++) ev.targets[t] = pc_t'(rng.next());
    return ev;
  endfunction

  // An urgent request goes ahead of the queue
  function automatic int unsigned queue_launch(simt_launch_t req, int unsigned delay,
                                               bit urgent = 0);
    launch_item_t item;
    item.req        = req;
    item.not_before = cycle + 1 + delay;
    item.id         = next_id++;
    if (urgent) launch_q.push_front(item);
    else launch_q.push_back(item);
    queued_launches[req.warp]++;
    return item.id;
  endfunction

  function automatic int unsigned queue_event(simt_event_t req, int unsigned delay,
                                              bit urgent = 0);
    event_item_t item;
    item.req        = req;
    item.not_before = cycle + 1 + delay;
    item.id         = next_id++;
    if (urgent) event_q.push_front(item);
    else event_q.push_back(item);
    queued_events[req.warp]++;
    return item.id;
  endfunction

  // Inputs change just after the rising edge. A request stays on its port,
  // unchanged, until it is taken, and the port carries junk while invalid.
  function automatic void drive();
    if (launch_taken) launch_valid = 1'b0;
    if (event_taken) event_valid = 1'b0;
    launch_taken = 0;
    event_taken  = 0;

    if (!launch_valid) begin
      for (int i = 0; i < launch_q.size(); i++) begin
        if (launch_q[i].not_before <= cycle) begin
          launch_bus   = launch_q[i].req;
          launch_id    = launch_q[i].id;
          launch_valid = 1'b1;
          launch_q.delete(i);
          break;
        end
      end
      if (!launch_valid) launch_bus = junk_launch();
    end

    if (!event_valid) begin
      for (int i = 0; i < event_q.size(); i++) begin
        if (event_q[i].not_before <= cycle) begin
          event_bus   = event_q[i].req;
          event_id    = event_q[i].id;
          event_valid = 1'b1;
          event_q.delete(i);
          break;
        end
      end
      if (!event_valid) event_bus = junk_event(rng.below(Warps));
    end

    resp_ready = !stall && (ready_percent >= 100 || rng.chance(ready_percent));
  endfunction

  // ==========================================================================
  // Monitor and scoreboard
  // ==========================================================================

  // Outputs are read at the falling edge, when the ready outputs have settled
  // on this cycle's inputs
  function automatic void sample();
    bit          policy_now;
    int unsigned limit_now;
    in_reset = !rst_n || sync_count < 2;
    if (in_reset) begin
      check_reset_outputs();
      return;
    end

    model.set_cycle(cycle);
    policy_now = model.policy;
    limit_now  = model.limit;
    if (use_model) check_ready();
    check_response();
    if (use_model) check_irq();
    monitor_apb();
    check_takes(policy_now, limit_now);
    inject();
    check_watchdog();
  endfunction

  function automatic void check_reset_outputs();
    if (launch_ready !== 1'b0 || event_ready !== 1'b0 || resp_valid !== 1'b0 ||
        apb.pready !== 1'b0 || irq !== 1'b0) begin
      fail($sformatf("in reset: launch_ready %b event_ready %b resp_valid %b pready %b irq %b",
                     launch_ready, event_ready, resp_valid, apb.pready, irq));
    end
  endfunction

  // Both readies are low while the passes and queued responses fill the
  // queue. Otherwise the valid port is taken, and of two valid ports the one
  // not taken most recently.
  function automatic void check_ready();
    bit room = expected.size() < SimtQueueDepth;
    bit want_launch;
    bit want_event;
    if (launch_ready === 1'bx || event_ready === 1'bx) begin
      fail("a ready output is unknown");
      return;
    end
    if (!room && (launch_valid || event_valid)) seen_queue_full++;
    if (room && launch_valid && event_valid) seen_both_valid++;
    if (!room) begin
      if (launch_ready || event_ready) begin
        fail($sformatf("ready high with %0d passes and responses outstanding (launch %b event %b)",
                       expected.size(), launch_ready, event_ready));
      end
      return;
    end
    want_launch = launch_valid && (!event_valid || event_last);
    want_event  = event_valid && (!launch_valid || !event_last);
    if (launch_valid && launch_ready !== want_launch) begin
      fail($sformatf("launch_ready %b, expected %b (event valid %b, last %b, %0d outstanding)",
                     launch_ready, want_launch, event_valid, event_last, expected.size()));
    end
    if (event_valid && event_ready !== want_event) begin
      fail($sformatf("event_ready %b, expected %b (launch valid %b, last %b, %0d outstanding)",
                     event_ready, want_event, launch_valid, event_last, expected.size()));
    end
  endfunction

  // The head response is valid exactly from its take plus the latency
  function automatic void check_response();
    bit due = expected.size() != 0 && expected[0].take + SimtLatency <= cycle;
    if (use_model) begin
      if (resp_valid !== due) begin
        if (resp_valid === 1'bx) begin
          fail("resp_valid unknown");
        end else if (due) begin
          fail($sformatf("response of the request taken in cycle %0d not valid (%s)",
                         expected[0].take, resp_text(expected[0].resp)));
        end else if (expected.size() == 0) begin
          fail($sformatf("response valid with no request outstanding (%s)", resp_text(resp_bus)));
        end else begin
          fail($sformatf("response valid %0d cycles after its request (%s)",
                         cycle - expected[0].take, resp_text(resp_bus)));
        end
      end
      if (resp_valid === 1'b1 && expected.size() != 0 && resp_bus !== expected[0].resp &&
          !head_reported) begin
        fail($sformatf("response %s, expected %s (taken in cycle %0d)", resp_text(resp_bus),
                       resp_text(expected[0].resp), expected[0].take));
        head_reported = 1;
      end
    end

    if (resp_valid === 1'b1 && resp_ready) begin
      last_activity = cycle;
      last_change   = cycle;
      responses++;
      if (use_model) begin
        if (expected.size() != 0) begin
          expect_t head = expected.pop_front();
          head_reported = 0;
          if (cycle - head.take == SimtLatency) latency_exact++;
          else latency_late++;
          progress_rtl.pass(head.resp.warp, resp_bus.kind, resp_bus.mask, head.covered, head.limit);
        end
      end else if (outstanding[resp_bus.warp] == 0) begin
        fail($sformatf("response for warp %0d, which has no request outstanding", resp_bus.warp));
      end else begin
        outstanding[resp_bus.warp]--;
      end
      react(resp_bus);
    end
  endfunction

  function automatic void check_takes(bit policy_now, int unsigned limit_now);
    bit launch_take = launch_valid && launch_ready === 1'b1;
    bit event_take  = event_valid && event_ready === 1'b1;
    if (launch_take && event_take) fail("both request ports taken in one cycle");
    if (launch_take || event_take) begin
      take_run++;
      if (take_run > take_run_best) take_run_best = take_run;
    end else begin
      take_run = 0;
    end
    if (launch_take) take_launch(policy_now, limit_now);
    if (event_take) take_event(policy_now, limit_now);
  endfunction

  function automatic void record_take(bit launch, int unsigned warp, simt_op_e op, int unsigned id,
                                      bit policy_now, int unsigned limit_now, bit accepted);
    take_t entry;
    entry.cycle    = cycle;
    entry.launch   = launch;
    entry.warp     = warp;
    entry.op       = op;
    entry.id       = id;
    entry.policy   = policy_now;
    entry.limit    = limit_now;
    entry.accepted = accepted;
    takes.push_back(entry);
    take_cycle[id]    = cycle;
    take_accepted[id] = accepted;
    last_activity     = cycle;
  endfunction

  function automatic void take_launch(bit policy_now, int unsigned limit_now);
    int unsigned w = launch_bus.warp;
    bit          accepted = 1;
    simt_resp_t  r;
    launch_taken = 1;
    event_last   = 0;
    if (queued_launches[w] != 0) queued_launches[w]--;
    if (use_model) begin
      bit was_busy = model.warp_busy(w);
      accepted = model.launch(launch_bus, policy_now, limit_now, r);
      if (accepted) begin
        push_expected(r, limit_now);
        if (launch_bus.mask == '0) seen_empty_launch++;
      end else if (was_busy) begin
        seen_launch_busy++;
      end else begin
        seen_launch_running++;
      end
    end else begin
      outstanding[w]++;
    end
    record_take(1, w, OpBra, launch_id, policy_now, limit_now, accepted);
  endfunction

  function automatic void take_event(bit policy_now, int unsigned limit_now);
    int unsigned w = event_bus.warp;
    bit          accepted = 1;
    simt_resp_t  r;
    event_taken = 1;
    event_last  = 1;
    if (queued_events[w] != 0) queued_events[w]--;
    if (use_model) begin
      bit was_busy = model.warp_busy(w);
      bit near_write = ctrl_sensing && (cycle == ctrl_write_cycle || cycle == ctrl_write_cycle + 1);
      if (near_write) scratch.copy_from(model);
      accepted = model.event_req(event_bus, policy_now, limit_now, r);
      if (accepted) begin
        push_expected(r, limit_now);
        note_pass();
        if (near_write) sense_ctrl(r);
      end else if (was_busy) begin
        seen_event_busy++;
      end else begin
        seen_event_free++;
      end
    end else begin
      outstanding[w]++;
    end
    record_take(0, w, event_bus.op, event_id, policy_now, limit_now, accepted);
  endfunction

  function automatic void push_expected(simt_resp_t r, int unsigned limit_now);
    expect_t entry;
    entry.resp    = r;
    entry.take    = cycle;
    entry.covered = model.last.progress;
    entry.limit   = limit_now;
    expected.push_back(entry);
    last_change = cycle;
    progress_model.pass(r.warp, r.kind, r.mask, model.last.progress, limit_now);
  endfunction

  function automatic void note_pass();
    simt_pass_info_t info = model.last;
    seen_rule[info.rule]++;
    seen_op[info.op]++;
    if (info.early) seen_early++;
    if (info.divergent) seen_divergent++;
    if (info.sync_release) seen_sync_release++;
    if (info.releases > int'(info.sync_release)) seen_conv_release++;
    if (info.bssy_waiting && !info.bssy_release) seen_bssy_stay++;
    if (info.bssy_waiting && info.bssy_release) seen_bssy_release++;
    if (info.kind == RespDone) seen_done++;
    if (info.kind == RespFault) seen_fault++;
    if (info.op == OpYield && info.rule == 1) seen_yield_rotation++;
    if (info.op == OpYield && info.early) seen_yield_early++;
  endfunction

  // A request taken in the cycle of a CTRL write uses the old values, and one
  // taken in the next cycle the new ones. Each such request is also tried
  // with the other values on a copy of the model, to count the cases in which
  // the choice shows.
  function automatic void sense_ctrl(simt_resp_t r);
    simt_resp_t  other;
    bit          other_policy;
    int unsigned other_limit;
    if (cycle == ctrl_write_cycle) begin
      other_policy = model.policy;
      other_limit  = model.limit;
    end else if (cycle == ctrl_write_cycle + 1) begin
      other_policy = ctrl_prev_policy;
      other_limit  = ctrl_prev_limit;
    end else begin
      return;
    end
    void'(scratch.event_req(event_bus, other_policy, other_limit, other));
    if (other != r) begin
      if (cycle == ctrl_write_cycle) seen_ctrl_same++;
      else seen_ctrl_next++;
    end
  endfunction

  function automatic void check_irq();
    int want = model.irq_expected(cycle);
    if (irq === 1'bx) fail("irq_o unknown");
    else if (want >= 0 && irq !== want[0]) fail($sformatf("irq_o %b, expected %0d", irq, want));
  endfunction

  function automatic void monitor_apb();
    bit expect_error;
    if (!(apb.psel && apb.penable)) return;
    if (apb.pready !== 1'b1) begin
      fail($sformatf("pready %b in an access phase", apb.pready));
      return;
    end
    apb_accesses++;
    last_activity = cycle;
    if (apb.pwrite) begin
      bit          old_policy = model.policy;
      int unsigned old_limit  = model.limit;
      apb_write_cycle = cycle;
      expect_error = model.apb_write(apb.paddr, apb.pwdata, apb.pstrb);
      if (!expect_error && apb.paddr == RegCtrl) begin
        ctrl_write_cycle = cycle;
        ctrl_prev_policy = old_policy;
        ctrl_prev_limit  = old_limit;
      end
    end else begin
      expect_error    = model.apb_read(apb.paddr, expected.size() == 0, apb_expect);
      apb_status_sure = cycle >= last_change + 3;
    end
    if (apb.pslverr !== expect_error) begin
      fail($sformatf("pslverr %b for a %s of %h (data %h strobes %b), expected %b", apb.pslverr,
                     apb.pwrite ? "write" : "read", apb.paddr, apb.pwdata, apb.pstrb,
                     expect_error));
    end
  endfunction

  function automatic void check_watchdog();
    bit pending = expected.size() != 0 || launch_valid || event_valid || launch_q.size() != 0 ||
                  event_q.size() != 0;
    if (pending && cycle > last_activity + Watchdog) begin
      fail($sformatf("watchdog: nothing taken or returned for %0d cycles, %0d outstanding",
                     Watchdog, expected.size()));
      $fatal(1, "watchdog");
    end
    if (cycle > max_cycles) $fatal(1, "cycle limit %0d reached", max_cycles);
  endfunction

  // ==========================================================================
  // Assertions on the ports
  // ==========================================================================

  a_resp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
                   resp_valid && !resp_ready |=> resp_valid && $stable(resp_bus))
  else fail("a stalled response changed or was withdrawn");

  a_launch_hold :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
                   launch_valid && !launch_ready |=> launch_valid && $stable(launch_bus))
  else fail("the launch driver changed a request before it was taken");

  a_event_hold :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
                   event_valid && !event_ready |=> event_valid && $stable(event_bus))
  else fail("the event driver changed a request before it was taken");

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
                   !(launch_valid && launch_ready && event_valid && event_ready))
  else fail("both request ports taken in one cycle");

  // ==========================================================================
  // Cycle engine
  // ==========================================================================

  initial begin
    cycle      = 0;
    sync_count = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (!rst_n) sync_count = 0;
      else if (sync_count < 2) sync_count++;
      #1;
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

  // The fetch side is reset with the unit, so every queued request, agent
  // and outstanding response is dropped
  function automatic void clear_fetch_side();
    launch_q.delete();
    event_q.delete();
    expected.delete();
    head_reported = 0;
    launch_valid = 1'b0;
    event_valid  = 1'b0;
    launch_taken = 0;
    event_taken  = 0;
    event_last   = 1;
    stall        = 0;
    for (int w = 0; w < Warps; w++) begin
      queued_events[w]   = 0;
      queued_launches[w] = 0;
      outstanding[w]     = 0;
      resp_log[w].delete();
      progress_model.restart(w);
      progress_rtl.restart(w);
    end
    model.reset();
  endfunction

  // The reset falls between the rising and falling edges, so no request is
  // taken in that cycle, and rises just after a rising edge
  task automatic reset_assert();
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    clear_fetch_side();
  endtask

  task automatic reset_release();
    @(posedge clk);
    #1;
    rst_n        = 1'b1;
    out_of_reset = cycle + 2;
  endtask

  task automatic reset_unit(int unsigned length);
    reset_assert();
    repeat (length) @(posedge clk);
    reset_release();
    step(2);
  endtask

  // Release with a read whose access phase is the first cycle after reset
  task automatic reset_release_read(input logic [ApbAddrWidth-1:0] address,
                                    output logic [ApbDataWidth-1:0] data, output logic error,
                                    output logic ready_first);
    reset_release();
    @(posedge clk);
    #1;
    apb.setup(1'b0, address, '0, '0);
    @(posedge clk);
    #1;
    apb.finish(data, error, ready_first);
  endtask

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic reg_read(input logic [ApbAddrWidth-1:0] address,
                          output logic [ApbDataWidth-1:0] data,
                          output logic [ApbDataWidth-1:0] want, output logic error);
    apb.access(1'b0, address, '0, '0, data, error);
    want = apb_expect;
  endtask

  task automatic reg_write(input logic [ApbAddrWidth-1:0] address,
                           input logic [ApbDataWidth-1:0] data,
                           input logic [ApbDataWidth/8-1:0] strobe, input bit want_error);
    logic [ApbDataWidth-1:0] unused;
    logic                    error;
    apb.access(1'b1, address, data, strobe, unused, error);
    if (error !== want_error) begin
      fail($sformatf("write of %h to %h with strobes %b: pslverr %b, expected %b", data, address,
                     strobe, error, want_error));
    end
  endtask

  function automatic void compare_err_status(logic [ApbDataWidth-1:0] seen, string what);
    if (!model.err_settled()) begin
      fail($sformatf("%s: ERR_STATUS read while an error may still land", what));
      return;
    end
    if (seen[2:0] !== model.err_status() || seen[15:3] !== '0 || seen[31:21] !== '0 ||
        !model.err_warp_allowed(seen[20:16])) begin
      fail($sformatf("%s: ERR_STATUS %h, expected bits %b with warp %0d", what, seen,
                     model.err_status(), model.err_warp()));
    end
  endfunction

  // Read one register and compare it with the model. STATUS and ERR_STATUS
  // are compared only where their value is settled.
  task automatic check_reg(input logic [ApbAddrWidth-1:0] address, input string what);
    logic [ApbDataWidth-1:0] data;
    logic [ApbDataWidth-1:0] want;
    logic                    error;
    reg_read(address, data, want, error);
    if (address == RegErrStatus) begin
      compare_err_status(data, what);
    end else if (address == RegStatus && !apb_status_sure) begin
      fail($sformatf("%s: STATUS read while the unit was changing", what));
    end else if (data !== want) begin
      fail($sformatf("%s: read of %h gave %h, expected %h", what, address, data, want));
    end
  endtask

  task automatic set_ctrl(bit policy, int unsigned limit);
    reg_write(RegCtrl, (limit << 8) | policy, '1, 0);
  endtask

  function automatic string counter_name(int unsigned n);
    string op_names[NumOps] = '{"BRA", "BRX", "BSSY", "BSYNC", "BREAK", "WARPSYNC", "YIELD",
                                "EXIT"};
    case (n)
      CntLaunches:  return "LAUNCHES";
      CntDivergent: return "DIVERGENT";
      CntReleases:  return "RELEASES";
      CntRotations: return "ROTATIONS";
      CntEarly:     return "EARLY";
      CntGroups:    return "GROUPS";
      CntActive:    return "ACTIVE";
      CntFaults:    return "FAULTS";
      CntDrops:     return "DROPS";
      default:      return {"EVENTS_", op_names[n-CntEventBase]};
    endcase
  endfunction

  // Every counter, low half then high half, against the model
  task automatic check_counters(input string what, input bit print);
    for (int n = 0; n < NumCounters; n++) begin
      logic [ApbDataWidth-1:0] low;
      logic [ApbDataWidth-1:0] high;
      logic [ApbDataWidth-1:0] want_low;
      logic [ApbDataWidth-1:0] want_high;
      logic                    error;
      reg_read(RegCntBase + 12'(8 * n), low, want_low, error);
      reg_read(RegCntBase + 12'(8 * n + 4), high, want_high, error);
      if (print) $display("counter %s %0d", counter_name(n), {high, low});
      if (use_model && {high, low} !== {want_high, want_low}) begin
        fail($sformatf("%s: counter %s is %0d, expected %0d", what, counter_name(n), {high, low},
                       {want_high, want_low}));
      end
    end
  endtask

  // ==========================================================================
  // Waiting
  // ==========================================================================

  function automatic bit quiet();
    if (expected.size() != 0 || launch_q.size() != 0 || event_q.size() != 0) return 0;
    if (launch_valid || event_valid) return 0;
    if (use_model && !model.all_free()) return 0;
    return 1;
  endfunction

  task automatic wait_quiet(input string where);
    longint unsigned start = cycle;
    while (!quiet()) begin
      if (cycle > start + WaitLimit) begin
        fail($sformatf("%s: traffic did not drain in %0d cycles", where, WaitLimit));
        return;
      end
      step(1);
    end
    step(8);
  endtask

  task automatic wait_take(input int unsigned id, output longint unsigned at, output bit accepted);
    longint unsigned start = cycle;
    while (!take_cycle.exists(id)) begin
      if (cycle > start + Watchdog) begin
        fail($sformatf("request %0d was never taken", id));
        at       = 0;
        accepted = 0;
        return;
      end
      step(1);
    end
    at       = take_cycle[id];
    accepted = take_accepted[id];
  endtask

  task automatic next_resp(input int unsigned w, output simt_resp_t r);
    longint unsigned start = cycle;
    while (resp_log[w].size() == 0) begin
      if (cycle > start + Watchdog) begin
        fail($sformatf("no response for warp %0d", w));
        r = '0;
        return;
      end
      step(1);
    end
    r = resp_log[w].pop_front();
  endtask

  task automatic run_launch(input simt_launch_t req, output simt_resp_t r);
    void'(queue_launch(req, 0));
    next_resp(req.warp, r);
  endtask

  task automatic run_event(input simt_event_t req, output simt_resp_t r);
    void'(queue_event(req, 0));
    next_resp(req.warp, r);
  endtask

  function automatic void expect_resp(string what, simt_resp_t r, simt_resp_e kind, pc_t pc,
                                      thread_mask_t mask);
    if (r.kind !== kind || r.pc !== pc || r.mask !== mask) begin
      fail($sformatf("%s: %s, expected kind %0d pc %h mask %h",
                     what, resp_text(r), kind, pc, mask));
    end
  endfunction

  // Exits every thread of the warps of a directed test and drops their
  // responses
  function automatic bit warp_pending(int unsigned w);
    if (queued_events[w] != 0 || queued_launches[w] != 0) return 1;
    foreach (expected[i]) if (expected[i].resp.warp == w) return 1;
    return 0;
  endfunction

  task automatic finish_warps(input int unsigned first, input int unsigned last);
    longint unsigned start = cycle;
    bit              busy = 1;
    while (busy) begin
      busy = 0;
      for (int unsigned w = first; w <= last; w++) begin
        if (!model.warp_free(w) || warp_pending(w)) busy = 1;
        if (model.warp_running(w) && !warp_pending(w)) begin
          void'(queue_event(make_event(w, OpExit, CodeBase, '1), 0));
        end
      end
      if (cycle > start + Watchdog) begin
        fail($sformatf("warps %0d to %0d did not finish", first, last));
        break;
      end
      step(1);
    end
    for (int unsigned w = first; w <= last; w++) resp_log[w].delete();
  endtask

  task automatic finish_warp(input int unsigned w);
    finish_warps(w, w);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // PCs come from a small pool, so that threads meet at one PC, and a few lie
  // at the top of the range, so that the fall-through wraps
  function automatic pc_t pick_pc();
    pc_t value;
    if (rng.chance(2)) value = pc_t'('1) - pc_t'(8 * rng.below(3));
    else value = CodeBase + pc_t'(8 * rng.below(24));
    return value | pc_t'(rng.below(8));
  endfunction

  function automatic simt_launch_t make_launch(int unsigned w, pc_t pc, thread_mask_t mask);
    simt_launch_t req;
    req.warp = simt_warp_t'(w);
    req.pc   = pc;
    req.mask = mask;
    return req;
  endfunction

  function automatic thread_mask_t random_launch_mask();
    int unsigned roll = rng.below(100);
    if (roll < empty_percent) return '0;
    roll = rng.below(100);
    if (roll < 15) return thread_mask_t'(1) << rng.below(Threads);
    if (roll < 35) return '1;
    return rng.mask();
  endfunction

  function automatic simt_launch_t random_launch(int unsigned w);
    return make_launch(w, pick_pc(), random_launch_mask());
  endfunction

  // Fields that the operation does not name carry junk
  function automatic simt_event_t make_event(int unsigned w, simt_op_e op, pc_t pc,
                                             thread_mask_t pred);
    simt_event_t ev = junk_event(w);
    ev.op   = op;
    ev.pc   = pc;
    ev.pred = pred;
    return ev;
  endfunction

  function automatic simt_op_e random_op();
    int unsigned total = 0;
    int unsigned roll;
    foreach (op_weight[i]) total += op_weight[i];
    roll = rng.below(total);
    foreach (op_weight[i]) begin
      if (roll < op_weight[i]) return simt_op_e'(i);
      roll -= op_weight[i];
    end
    return OpBra;
  endfunction

  function automatic thread_mask_t random_pred(thread_mask_t group);
    int unsigned roll = rng.below(100);
    thread_mask_t one;
    if (roll < 30) return '1;
    if (roll < 65) return rng.mask();
    if (roll < 72) return '0;
    if (roll < 82) return ~group;
    one = '0;
    for (int i = 0; i < Threads; i++) begin
      int unsigned t = rng.below(Threads);
      if (group[t]) begin
        one[t] = 1'b1;
        break;
      end
    end
    return one | (rng.mask() & ~group);
  endfunction

  function automatic simt_event_t random_event(int unsigned w, simt_resp_t group);
    simt_event_t ev = junk_event(w);
    int unsigned roll;
    ev.op      = random_op();
    ev.pc      = group.pc + pc_t'(8 * rng.below(3)) + pc_t'(rng.below(8));
    ev.target  = pick_pc();
    ev.barrier = barrier_t'(rng.below(Barriers));
    ev.pred    = random_pred(group.mask);
    roll       = rng.below(100);
    if (roll < 35) ev.sync = group.mask;
    else if (roll < 60) ev.sync = group.mask | rng.mask();
    else if (roll < 80) ev.sync = '1;
    else ev.sync = rng.mask();
    for (int t = 0; t < Threads; t++) ev.targets[t] = pick_pc();
    return ev;
  endfunction

  // Events that never end a warp nor make a thread wait
  function automatic simt_event_t stream_event(int unsigned w, simt_resp_t group);
    simt_event_t ev = random_event(w, group);
    simt_op_e    ops[5] = '{OpBra, OpBrx, OpBssy, OpBreak, OpYield};
    ev.op = ops[rng.below(5)];
    return ev;
  endfunction

  function automatic void default_weights();
    op_weight = '{20, 10, 14, 14, 8, 10, 8, 10};
  endfunction

  // ==========================================================================
  // Agents
  // ==========================================================================

  function automatic void react(simt_resp_t r);
    int unsigned w = r.warp;
    case (agent[w])
      AgentRandom: random_react(w, r);
      AgentStream: stream_react(w, r);
      AgentSpin:   spin_react(w, r);
`ifdef TTC_SIMT_EXEC
      AgentProg:   prog_react(w, r);
`endif
      default:     resp_log[w].push_back(r);
    endcase
  endfunction

  // While the budget lasts every group gets a random event and every ended
  // warp a new launch. After that the groups exit.
  function automatic void random_react(int unsigned w, simt_resp_t r);
    if (r.kind == RespGroup) begin
      if (queued_events[w] != 0) return;
      if (budget != 0) begin
        budget--;
        void'(queue_event(random_event(w, r), rng.below(max_delay + 1)));
      end else begin
        void'(queue_event(make_event(w, OpExit, r.pc, '1), rng.below(max_delay + 1)));
      end
    end else if (budget != 0 && queued_launches[w] == 0) begin
      void'(queue_launch(random_launch(w), rng.below(8)));
    end
  endfunction

  function automatic void stream_react(int unsigned w, simt_resp_t r);
    if (r.kind != RespGroup) return;
    if (budget != 0) begin
      budget--;
      void'(queue_event(stream_event(w, r), 0));
    end else begin
      void'(queue_event(make_event(w, OpExit, r.pc, '1), 0));
    end
  endfunction

  // One thread stays ready, or waits at barrier 0, while the others spin on
  // one PC. It exits once it runs, and then the spinners exit.
  function automatic void spin_react(int unsigned w, simt_resp_t r);
    thread_mask_t solo = thread_mask_t'(1) << spin_thread[w];
    simt_event_t  ev;
    if (r.kind != RespGroup) begin
      spin_stage[w] = 5;
      return;
    end
    case (spin_stage[w])
      0: begin
        if (spin_wait[w]) begin
          ev = make_event(w, OpBssy, r.pc, '1);
          ev.barrier = '0;
          spin_stage[w] = 1;
        end else begin
          ev = make_event(w, OpBra, r.pc, ~solo);
          ev.target = SpinPc;
          spin_stage[w] = 2;
        end
      end
      1: begin
        ev = make_event(w, OpBra, r.pc, ~solo);
        ev.target = SpinPc;
        spin_stage[w] = 2;
      end
      default: begin
        if (r.pc == SpinPc) begin
          if (spin_stage[w] == 4) begin
            ev = make_event(w, OpExit, r.pc, '1);
          end else begin
            ev = make_event(w, OpBra, r.pc, '1);
            ev.target = SpinPc;
          end
        end else begin
          if (r.mask != solo) begin
            fail($sformatf("spin warp %0d: lone thread group %s", w, resp_text(r)));
          end
          if (spin_wait[w] && spin_stage[w] == 2) begin
            ev = make_event(w, OpBsync, r.pc, solo);
            ev.barrier = '0;
            spin_stage[w] = 3;
          end else begin
            ev = make_event(w, OpExit, r.pc, solo);
            spin_stage[w] = 4;
          end
        end
      end
    endcase
    void'(queue_event(ev, rng.below(max_delay + 1)));
  endfunction

  // Requests that may break the rules, from the random and error tests. The
  // targeted kind picks a warp in the state that makes the request bad.
  function automatic void inject();
    int unsigned  w;
    int unsigned  kind;
    int unsigned  pool[$];
    simt_resp_t   fake;
    if (spurious_permille == 0 || rng.below(1000) >= spurious_permille) return;
    if (launch_q.size() + event_q.size() > 2 * Warps) return;
    kind = rng.below(4);
    w    = rng.below(Warps);
    if (targeted && use_model) begin
      for (int i = 0; i < Warps; i++) begin
        if (i == guarded) continue;
        case (kind)
          0:       if (model.warp_free(i)) pool.push_back(i);
          1, 3:    if (model.warp_busy(i)) pool.push_back(i);
          default: if (model.warp_running(i)) pool.push_back(i);
        endcase
      end
      if (pool.size() == 0) return;
      w = pool[rng.below(pool.size())];
    end
    fake      = '0;
    fake.warp = simt_warp_t'(w);
    fake.pc   = pick_pc();
    fake.mask = rng.mask();
    if (kind < 2) void'(queue_event(random_event(w, fake), 0, targeted));
    else void'(queue_launch(random_launch(w), 0, targeted));
  endfunction

  // ==========================================================================
  // End of a test
  // ==========================================================================

  task automatic final_checks(input string where);
    wait_quiet(where);
    check_counters(where, 1);
    if (use_model) begin
      check_reg(RegErrStatus, where);
      check_reg(RegStatus, where);
    end
  endtask

  task automatic clear_errors();
    reg_write(RegErrStatus, 32'h7, '1, 0);
  endtask

  // ==========================================================================
  // Test: registers
  // ==========================================================================

  task automatic test_apb();
    logic [ApbDataWidth-1:0] data;
    logic [ApbDataWidth-1:0] want;
    logic                    error;
    logic [ApbAddrWidth-1:0] unmapped[$];
    logic [ApbAddrWidth-1:0] read_only[$];
    simt_resp_t              r;
    int unsigned             id;
    longint unsigned         at;
    bit                      accepted;
    int unsigned             cases = 0;
    int unsigned             same_cycle_clear = 0;
    logic [ApbDataWidth-1:0] config_word;
    logic [3:0]              partial[4] = '{4'h7, 4'he, 4'h1, 4'h0};

    // Reset values, by the register table
    config_word = (SimtCfg.PcWidth << 24) | (SimtCfg.NumBarriers << 16) |
                  (SimtCfg.NumThreads << 8) | SimtCfg.NumWarps;
    begin
      logic [ApbAddrWidth-1:0] address[7] = '{RegId, RegCtrl, RegStatus, RegErrStatus,
                                               RegIrqEnable, RegCntCtrl, RegConfig};
      logic [ApbDataWidth-1:0] value[7] = '{32'h5454_5301, LimitMax << 8, 32'h1, 32'h0, 32'h0,
                                             32'h1, config_word};
      foreach (address[i]) begin
        reg_read(address[i], data, want, error);
        if (data !== value[i] || error !== 1'b0) begin
          fail($sformatf("reset value of %h is %h (pslverr %b), expected %h", address[i], data,
                         error, value[i]));
        end
        if (want !== value[i]) fail($sformatf("model reset value of %h is %h", address[i], want));
        cases++;
      end
    end
    check_counters("reset values", 0);

    // Read-write fields, with junk in the other bits
    reg_write(RegCtrl, 32'hffff_ff01, '1, 0);
    check_reg(RegCtrl, "CTRL all ones");
    reg_write(RegCtrl, 32'h0000_0100, '1, 0);
    check_reg(RegCtrl, "CTRL limit 1");
    reg_write(RegCtrl, 32'h1234_8001, '1, 0);
    check_reg(RegCtrl, "CTRL limit 0x80");
    reg_write(RegIrqEnable, 32'hffff_ffff, '1, 0);
    check_reg(RegIrqEnable, "IRQ_ENABLE all ones");
    reg_write(RegIrqEnable, 32'h0000_0005, '1, 0);
    check_reg(RegIrqEnable, "IRQ_ENABLE 5");
    reg_write(RegIrqEnable, 32'h0, '1, 0);
    reg_write(RegCntCtrl, 32'hffff_fffc, '1, 0);
    check_reg(RegCntCtrl, "CNT_CTRL enable off");
    reg_write(RegCntCtrl, 32'h1, '1, 0);
    check_reg(RegCntCtrl, "CNT_CTRL enable on");

    // Writes that fail change nothing
    reg_write(RegCtrl, 32'h0000_0001, '1, 1);
    check_reg(RegCtrl, "CTRL limit zero");
    foreach (partial[i]) begin
      reg_write(RegCtrl, 32'h0000_0200, partial[i], 1);
      reg_write(RegIrqEnable, 32'h7, partial[i], 1);
      reg_write(RegErrStatus, 32'h7, partial[i], 1);
      reg_write(RegCntCtrl, 32'h2, partial[i], 1);
    end
    check_reg(RegCtrl, "CTRL after partial strobes");
    check_reg(RegIrqEnable, "IRQ_ENABLE after partial strobes");
    check_reg(RegCntCtrl, "CNT_CTRL after partial strobes");

    read_only = '{RegId, RegStatus, RegConfig, RegCntBase, RegCntBase + 12'h4, RegCntBase + 12'h68,
                  RegCntBase + 12'h84};
    foreach (read_only[i]) begin
      reg_write(read_only[i], 32'hdead_beef, '1, 1);
      check_reg(read_only[i], "read-only after a write");
      cases++;
    end

    unmapped = '{12'h01c, 12'h020, 12'h0fc, 12'h188, 12'h18c, 12'h200, 12'hffc, 12'h001, 12'h006,
                 12'h007, 12'h102, 12'h105, 12'h00e};
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], data, want, error);
      if (error !== 1'b1) fail($sformatf("read of unmapped %h: pslverr %b", unmapped[i], error));
      reg_write(unmapped[i], 32'h0000_0101, '1, 1);
      cases++;
    end
    check_reg(RegCtrl, "CTRL after unmapped writes");
    check_reg(RegIrqEnable, "IRQ_ENABLE after unmapped writes");

    // Sticky error bits and the warp field
    set_ctrl(0, LimitMax);
    ready_percent = 100;
    for (int w = 0; w < Warps; w++) agent[w] = AgentOff;
    id = queue_event(make_event(1, OpBra, CodeBase, '1), 0);
    wait_take(id, at, accepted);
    if (accepted) fail("event for a free warp was accepted");
    step(2);
    check_reg(RegErrStatus, "after an event drop");
    run_launch(make_launch(0, CodeBase, '1), r);
    id = queue_launch(make_launch(0, CodeBase, '1), 0);
    wait_take(id, at, accepted);
    step(2);
    check_reg(RegErrStatus, "after a launch drop");
    reg_write(RegErrStatus, 32'h0000_0001, '1, 0);
    check_reg(RegErrStatus, "after clearing bit 0");
    reg_read(RegErrStatus, data, want, error);
    if (data[2:0] !== 3'b010 || data[20:16] !== 5'd1) begin
      fail($sformatf("ERR_STATUS %h after clearing bit 0, expected bit 1 with warp 1", data));
    end
    reg_write(RegErrStatus, 32'h001f_0000, '1, 0);
    check_reg(RegErrStatus, "after a write to the warp field");
    reg_write(RegErrStatus, 32'h0000_0002, '1, 0);
    reg_read(RegErrStatus, data, want, error);
    if (data !== '0) fail($sformatf("ERR_STATUS %h after clearing every bit", data));
    cases++;

    // A bit set in the cycle of its clear stays set. The access phase is two
    // rising edges after this point, and so is the event.
    fork
      apb.access(1'b1, RegErrStatus, 32'h1, '1, data, error);
      id = queue_event(make_event(2 % Warps, OpBra, CodeBase, '1), 1);
    join
    wait_take(id, at, accepted);
    if (at == apb_write_cycle && !accepted) begin
      step(2);
      check_reg(RegErrStatus, "error in the cycle of its clear");
      reg_read(RegErrStatus, data, want, error);
      if (data[0] !== 1'b1) fail("EVENT_DROP set in the cycle of its clear did not stay set");
      else same_cycle_clear++;
    end
    require_case("error set in the cycle of its clear", same_cycle_clear);
    clear_errors();

    // Counters: a read two cycles after the response is queued sees the pass
    run_event(make_event(0, OpExit, CodeBase, '1), r);
    wait_quiet("counters");
    id = queue_launch(make_launch(3 % Warps, CodeBase, '1), 0);
    wait_take(id, at, accepted);
    while (cycle < at + 5) step(1);
    // Setup in cycle at + 6, access phase in cycle at + 7
    reg_read(RegCntBase + 8 * CntLaunches, data, want, error);
    if (data !== want) begin
      fail($sformatf("LAUNCHES read 7 cycles after the take: %0d, expected %0d", data, want));
    end else begin
      cases++;
    end
    reg_read(RegCntBase + 8 * CntGroups, data, want, error);
    if (data !== want) fail($sformatf("GROUPS read after the take: %0d, expected %0d", data, want));
    next_resp(3 % Warps, r);
    run_event(make_event(3 % Warps, OpExit, CodeBase, '1), r);
    wait_quiet("counters");
    check_counters("after traffic", 0);

    // Counting off, then on, then clear
    reg_write(RegCntCtrl, 32'h0, '1, 0);
    run_launch(make_launch(1, CodeBase, '1), r);
    run_event(make_event(1, OpBra, CodeBase, '1), r);
    run_event(make_event(1, OpExit, r.pc, '1), r);
    wait_quiet("counting off");
    check_counters("counting off", 0);
    reg_write(RegCntCtrl, 32'h1, '1, 0);
    run_launch(make_launch(1, CodeBase, '1), r);
    run_event(make_event(1, OpExit, r.pc, '1), r);
    wait_quiet("counting on");
    check_counters("counting on", 0);

    // High halves: a read of a high half returns the value latched by the
    // last read of its low half
    reg_read(RegCntBase + 8 * CntGroups + 4, data, want, error);
    if (data !== want || data !== '0) begin
      fail($sformatf("GROUPS high half %h, expected %h", data, want));
    end

    // Latch on reads only
    // A high half cannot be made non-zero by 2^32 simulated events, so it is
    // set through the hierarchy. The model does not see it, so the expected
    // value is the high half at the last low-half read, and the clear below
    // brings the model back in step. A netlist has no such hierarchy.
`ifdef TTC_GATE_NETLIST
    fail("the counter latch check needs the RTL hierarchy");
`else
    step(1);
    dut.u_csr.u_counters.g_counter[CntGroups].g_high.high_q = 32'h0000_0003;
    reg_read(RegCntBase + 8 * CntGroups, data, want, error);
    step(1);
    dut.u_csr.u_counters.g_counter[CntGroups].g_high.high_q = 32'h0000_0007;
    reg_write(RegCntBase + 8 * CntGroups, 32'h0, '1, 1);
    apb.pwrite = 1'b0;
    apb.paddr  = RegCntBase + 8 * CntGroups;
    step(4);
    apb.idle();
    reg_read(RegCntBase + 8 * CntGroups + 4, data, want, error);
    if (data !== 32'h0000_0003) begin
      fail($sformatf("GROUPS high half %h after a refused write of its low half, expected 3",
                     data));
    end else begin
      cases++;
    end
`endif

    reg_write(RegCntCtrl, 32'h3, '1, 0);
    check_reg(RegCntCtrl, "CNT_CTRL after clear");
    check_counters("after clear", 0);
    cases++;

    // STATUS is low while a response waits in the queue
    stall = 1;
    void'(queue_launch(make_launch(2 % Warps, CodeBase, '1), 0));
    step(12);
    check_reg(RegStatus, "STATUS with a queued response");
    reg_read(RegStatus, data, want, error);
    if (data !== 32'h0) fail($sformatf("STATUS %h with a response queued", data));
    else cases++;
    stall = 0;
    next_resp(2 % Warps, r);
    run_event(make_event(2 % Warps, OpExit, r.pc, '1), r);
    wait_quiet("STATUS");
    check_reg(RegStatus, "STATUS when idle");

    if (apb.wait_states != 0) fail($sformatf("%0d accesses had wait states", apb.wait_states));
    require_case("register checks", cases);
    require_case("APB accesses", apb_accesses);
  endtask

  // ==========================================================================
  // Test: random traffic
  // ==========================================================================

  task automatic random_phase(input bit policy, input int unsigned limit, input int unsigned ready,
                              input int unsigned events, input int unsigned spurious);
    longint unsigned start = cycle;
    set_ctrl(policy, limit);
    ready_percent     = ready;
    budget            = events;
    spurious_permille = spurious;
    for (int w = 0; w < traffic_warps; w++) begin
      agent[w] = AgentRandom;
      void'(queue_launch(random_launch(w), rng.below(16)));
    end
    while (budget != 0 && cycle < start + WaitLimit) step(1);
    spurious_permille = 0;
    wait_quiet($sformatf("phase policy %0d limit %0d", policy, limit));
    $display("phase policy %0d limit %0d ready %0d%%: %0d cycles, %0d responses so far", policy,
             limit, ready, cycle - start, responses);
  endtask

  // With the response port stalled, every running warp gets a branch as soon
  // as it may take one, until passes and responses fill the queue
  task automatic fill_queue();
    longint unsigned start;
    for (int w = 0; w < Warps; w++) agent[w] = AgentOff;
    ready_percent = 100;
    stall         = 1;
    for (int w = 0; w < Warps; w++) void'(queue_launch(make_launch(w, CodeBase, '1), 0));
    start = cycle;
    while (cycle < start + 80) begin
      for (int w = 0; w < Warps; w++) begin
        if (model.warp_running(w) && queued_events[w] == 0) begin
          simt_event_t ev = make_event(w, OpBra, CodeBase, '1);
          ev.target = CodeBase;
          void'(queue_event(ev, 0));
        end
      end
      step(1);
    end
    stall = 0;
    finish_warps(0, Warps - 1);
    wait_quiet("queue fill");
  endtask

  task automatic test_random();
    int unsigned events = FullSize ? 1500 : 800;
    bit          policies[8] = '{0, 1, 0, 1, 0, 1, 0, 1};
    int unsigned limits[8] = '{LimitMax, LimitMax, 1, 1, 3, 7, 16, 2};
    int unsigned ready[8] = '{100, 70, 50, 100, 30, 80, 60, 90};
    default_weights();
    foreach (limits[i]) begin
      random_phase(policies[i], limits[i], ready[i], events, 20);
      check_counters($sformatf("phase %0d", i), 0);
      check_reg(RegErrStatus, $sformatf("phase %0d", i));
      clear_errors();
    end
    fill_queue();
    foreach (seen_op[i]) require_case($sformatf("events of op %0d", i), seen_op[i]);
    require_case("rule 1 (rotation)", seen_rule[1]);
    require_case("rule 2 (continuation)", seen_rule[2]);
    require_case("rule 3 (policy)", seen_rule[3]);
    require_case("early releases", seen_early);
    require_case("convergence releases", seen_conv_release);
    require_case("sync releases", seen_sync_release);
    require_case("divergent branches", seen_divergent);
    require_case("done", seen_done);
    require_case("faults", seen_fault);
    require_case("empty launches", seen_empty_launch);
    require_case("dropped events", seen_event_free + seen_event_busy);
    require_case("dropped launches", seen_launch_running + seen_launch_busy);
    require_case("cycles with a request held by a full queue", seen_queue_full);
    require_case("cycles with both ports valid and room", seen_both_valid);
  endtask

  // ==========================================================================
  // Test: forward progress
  // ==========================================================================

  task automatic test_fairness();
    int unsigned limits[2] = '{1, LimitMax};
    int unsigned warps = Warps < 4 ? Warps : 4;
    int unsigned near_bound = 0;
    for (int l = 0; l < 2; l++) begin
      for (int policy = 0; policy < 2; policy++) begin
        set_ctrl(policy, limits[l]);
        ready_percent = 80;
        max_delay     = 1;
        progress_rtl.longest = 0;
        for (int w = 0; w < warps; w++) begin
          agent[w]       = AgentSpin;
          spin_stage[w]  = 0;
          spin_wait[w]   = w >= 2;
          spin_thread[w] = (w % 2 == 0) ? Threads - 1 : rng.below(Threads);
          void'(queue_launch(make_launch(w, CodeBase, '1), w));
        end
        wait_quiet($sformatf("fairness limit %0d policy %0d", limits[l], policy));
        for (int w = 0; w < warps; w++) begin
          if (spin_stage[w] != 5) fail($sformatf("spin warp %0d did not finish", w));
        end
        $display("limit %0d policy %0d: longest wait %0d passes, bound %0d", limits[l], policy,
                 progress_rtl.longest, Threads * limits[l]);
        if (progress_rtl.longest >= (Threads - 1) * limits[l]) near_bound++;
      end
    end
    if (progress_model.failures != 0 || progress_rtl.failures != 0) begin
      fail($sformatf("progress bound missed %0d times by the model and %0d times by the block",
                     progress_model.failures, progress_rtl.failures));
    end
    require_case("runs that came within N of the bound", near_bound);
    require_case("rotations", seen_rule[1]);
    require_case("early releases", seen_early);
  endtask

  // ==========================================================================
  // Test: CTRL writes under traffic
  // ==========================================================================

  task automatic test_policy_change();
    int unsigned limit_pool[6] = '{1, 2, 3, 5, LimitMax, 4};
    int unsigned writes = 0;
    op_weight = '{30, 15, 12, 12, 4, 4, 4, 6};
    ready_percent     = 90;
    max_delay         = 0;
    budget            = FullSize ? 6000 : 3000;
    spurious_permille = 0;
    ctrl_sensing      = 1;
    for (int w = 0; w < Warps; w++) begin
      agent[w] = AgentRandom;
      void'(queue_launch(random_launch(w), rng.below(8)));
    end
    while (budget != 0) begin
      step(rng.between(3, 30));
      set_ctrl(rng.below(2), limit_pool[rng.below(6)]);
      writes++;
    end
    wait_quiet("policy change");
    ctrl_sensing = 0;
    require_case("CTRL writes under traffic", writes);
    require_case("requests in the cycle of a write whose outcome the old values decide",
                 seen_ctrl_same);
    require_case("requests in the cycle after a write whose outcome the new values decide",
                 seen_ctrl_next);
    foreach (takes[i]) begin
      if (takes[i].cycle == ctrl_write_cycle + 1 && takes[i].limit != model.limit) begin
        fail("the monitor recorded the old limit for the cycle after the last write");
      end
    end
  endtask

  // ==========================================================================
  // Test: BSSY on a barrier with waiting threads
  // ==========================================================================

  // Threads 0 and 1 wait at barrier b, then threads 2 and 3 replace its
  // member mask. Outcome 0 keeps them waiting until thread 2 arrives, outcome
  // 1 releases them in the BSSY pass, outcome 2 releases them when the only
  // new member exits, and outcome 3 releases them in the BSSY pass and runs
  // them after 2 and 3 have made b theirs and wait at the sync barrier.
  task automatic bssy_scenario(input int unsigned w, input int unsigned outcome);
    simt_resp_t   r;
    simt_event_t  ev;
    pc_t          base   = CodeBase + pc_t'(32'h400 * w);
    pc_t          target = base + pc_t'(32'h100);
    barrier_t     b      = barrier_t'(w % Barriers);

    run_launch(make_launch(w, base, thread_mask_t'(4'hf)), r);
    expect_resp("launch", r, RespGroup, base, 4'hf);
    ev = make_event(w, OpBssy, base, '1);
    ev.barrier = b;
    run_event(ev, r);
    expect_resp("BSSY of all", r, RespGroup, base + 8, 4'hf);
    ev = make_event(w, OpBra, base + 8, thread_mask_t'(4'hc));
    ev.target = target;
    run_event(ev, r);
    expect_resp("branch", r, RespGroup, base + 16, 4'h3);
    ev = make_event(w, OpBsync, base + 16, '1);
    ev.barrier = b;
    run_event(ev, r);
    expect_resp("BSYNC of threads 0 and 1", r, RespGroup, target, 4'hc);

    case (outcome)
      0: begin
        ev = make_event(w, OpBssy, target, thread_mask_t'(4'h4));
        ev.barrier = b;
        run_event(ev, r);
        expect_resp("BSSY that keeps them waiting", r, RespGroup, target + 8, 4'hc);
        ev = make_event(w, OpBsync, target + 8, '1);
        ev.barrier = b;
        run_event(ev, r);
        expect_resp("BSYNC of the new member", r, RespGroup, target + 16, 4'hc);
        run_event(make_event(w, OpExit, target + 16, '1), r);
        expect_resp("exit of 2 and 3", r, RespGroup, base + 24, 4'h3);
      end
      1: begin
        ev = make_event(w, OpBssy, target, ~thread_mask_t'(4'hc));
        ev.barrier = b;
        run_event(ev, r);
        expect_resp("BSSY with no member", r, RespGroup, target + 8, 4'hc);
        run_event(make_event(w, OpExit, target + 8, '1), r);
        expect_resp("exit of 2 and 3", r, RespGroup, base + 24, 4'h3);
      end
      2: begin
        ev = make_event(w, OpBssy, target, thread_mask_t'(4'h4));
        ev.barrier = b;
        run_event(ev, r);
        expect_resp("BSSY of thread 2", r, RespGroup, target + 8, 4'hc);
        run_event(make_event(w, OpExit, target + 8, thread_mask_t'(4'h4)), r);
        expect_resp("exit of the new member", r, RespGroup, target + 16, 4'h8);
        run_event(make_event(w, OpExit, target + 16, '1), r);
        expect_resp("exit of 3", r, RespGroup, base + 24, 4'h3);
      end
      default: begin
        ev = make_event(w, OpBssy, target, ~thread_mask_t'(4'hc));
        ev.barrier = b;
        run_event(ev, r);
        expect_resp("BSSY with no member", r, RespGroup, target + 8, 4'hc);
        ev = make_event(w, OpBssy, target + 8, '1);
        ev.barrier = b;
        run_event(ev, r);
        expect_resp("BSSY of 2 and 3", r, RespGroup, target + 16, 4'hc);
        ev = make_event(w, OpWarpsync, target + 16, '1);
        ev.sync = thread_mask_t'(4'hf);
        run_event(ev, r);
        expect_resp("released threads run", r, RespGroup, base + 24, 4'h3);
        ev = make_event(w, OpWarpsync, base + 24, '1);
        ev.sync = thread_mask_t'(4'hf);
        run_event(ev, r);
        expect_resp("sync set complete", r, RespGroup, base + 32, 4'h3);
        run_event(make_event(w, OpExit, base + 32, '1), r);
        expect_resp("exit of 0 and 1", r, RespGroup, target + 24, 4'hc);
        run_event(make_event(w, OpExit, target + 24, '1), r);
        expect_resp("exit of 2 and 3", r, RespDone, '0, '0);
        return;
      end
    endcase
    run_event(make_event(w, OpExit, base + 24, '1), r);
    expect_resp("exit of 0 and 1", r, RespDone, '0, '0);
  endtask

  task automatic test_bssy_waiting();
    int unsigned warps = Warps < 8 ? Warps : 8;
    ready_percent = 70;
    for (int w = 0; w < Warps; w++) agent[w] = AgentOff;
    for (int round = 0; round < 2; round++) begin
      set_ctrl(round, LimitMax);
      for (int w = 0; w < warps; w++) begin
        fork
          automatic int unsigned warp = w;
          bssy_scenario(warp, (warp + round) % 4);
        join_none
      end
      wait fork;
    end

    // Then random traffic rich in BSSY and BSYNC
    op_weight = '{12, 4, 25, 25, 6, 4, 4, 8};
    random_phase(0, 6, 80, FullSize ? 3000 : 1500, 0);
    random_phase(1, LimitMax, 80, FullSize ? 3000 : 1500, 0);
    require_case("BSSY with waiting threads that stay", seen_bssy_stay);
    require_case("BSSY with waiting threads released in its pass", seen_bssy_release);
  endtask

  // ==========================================================================
  // Test: YIELD
  // ==========================================================================

  task automatic test_yield();
    simt_resp_t  r;
    simt_event_t ev;
    pc_t         far = CodeBase + pc_t'(32'h200);
    set_ctrl(0, LimitMax);
    ready_percent = 100;
    for (int w = 0; w < Warps; w++) agent[w] = AgentOff;

    // Rotations forced by YIELD, worked by hand
    run_launch(make_launch(0, CodeBase, thread_mask_t'(4'hf)), r);
    run_event(make_event(0, OpYield, CodeBase, '0), r);
    expect_resp("YIELD of the whole group", r, RespGroup, CodeBase + 8, 4'hf);
    ev = make_event(0, OpBra, CodeBase + 8, thread_mask_t'(4'ha));
    ev.target = far;
    run_event(ev, r);
    expect_resp("branch", r, RespGroup, CodeBase + 16, 4'h5);
    run_event(make_event(0, OpYield, CodeBase + 16, '1), r);
    expect_resp("YIELD to thread 1", r, RespGroup, far, 4'ha);
    run_event(make_event(0, OpYield, far, '0), r);
    expect_resp("YIELD to thread 2", r, RespGroup, CodeBase + 24, 4'h5);
    run_event(make_event(0, OpYield, CodeBase + 24, '0), r);
    expect_resp("YIELD to thread 3", r, RespGroup, far + 8, 4'ha);
    run_event(make_event(0, OpYield, far + 8, '0), r);
    expect_resp("YIELD back to thread 0", r, RespGroup, CodeBase + 32, 4'h5);
    run_event(make_event(0, OpExit, CodeBase + 32, '1), r);
    expect_resp("exit of 0 and 2", r, RespGroup, far + 16, 4'ha);
    run_event(make_event(0, OpExit, far + 16, '1), r);
    expect_resp("exit of 1 and 3", r, RespDone, '0, '0);

    // Then random traffic rich in YIELD
    op_weight = '{14, 6, 12, 12, 4, 4, 40, 8};
    random_phase(0, LimitMax, 90, FullSize ? 3000 : 1500, 0);
    random_phase(1, LimitMax, 60, FullSize ? 3000 : 1500, 0);
    random_phase(0, 5, 90, FullSize ? 2000 : 1000, 0);
    require_case("rotations by YIELD", seen_yield_rotation);
    require_case("early releases by YIELD", seen_yield_early);
  endtask

  // ==========================================================================
  // Test: empty launches
  // ==========================================================================

  task automatic test_empty_launch();
    simt_resp_t      r;
    int unsigned     id;
    longint unsigned at;
    longint unsigned relaunch_at;
    bit              accepted;
    int unsigned     boundary = 0;
    set_ctrl(0, LimitMax);
    ready_percent = 100;
    for (int w = 0; w < Warps; w++) agent[w] = AgentOff;

    for (int w = 0; w < Warps; w++) begin
      run_launch(make_launch(w, pick_pc(), '0), r);
      expect_resp("empty launch", r, RespDone, '0, '0);
    end
    wait_quiet("empty launches");
    check_counters("empty launches", 0);

    // The warp is busy up to the cycle its done is queued, and free after it
    for (int w = 0; w < Warps; w++) begin
      id = queue_launch(make_launch(w, CodeBase, '0), 0);
      wait_take(id, at, accepted);
      id = queue_launch(make_launch(w, CodeBase, '1), 4);
      wait_take(id, relaunch_at, accepted);
      if (relaunch_at == at + 5) begin
        if (accepted) fail("launch in the cycle the done response is queued was accepted");
        else boundary++;
        id = queue_launch(make_launch(w, CodeBase, '1), 0);
        wait_take(id, relaunch_at, accepted);
        if (relaunch_at == at + 6 && !accepted) begin
          fail("launch in the cycle after the done was dropped");
        end
      end
      finish_warp(w);
    end
    require_case("launch dropped at the last busy cycle", boundary);

    // Empty launches mixed into random traffic
    default_weights();
    empty_percent = 30;
    random_phase(0, 4, 80, FullSize ? 3000 : 1500, 0);
    random_phase(1, LimitMax, 50, FullSize ? 3000 : 1500, 0);
    empty_percent = 8;
    require_case("empty launches", seen_empty_launch);
  endtask

  // ==========================================================================
  // Test: errors
  // ==========================================================================

  // A fault by a mis-nested barrier pair: thread 0 waits at b0, thread 1 at
  // b1, and each barrier misses the other thread
  task automatic fault_warp(input int unsigned w, output simt_resp_t r);
    fault_setup(w, r);
    run_event(fault_event(w), r);
    expect_resp("mis-nested barriers", r, RespFault, '0, '0);
  endtask

  function automatic simt_event_t fault_event(int unsigned w);
    simt_event_t ev = make_event(w, OpBsync, CodeBase + 32'h80, '1);
    ev.barrier = 1;
    return ev;
  endfunction

  task automatic fault_setup(input int unsigned w, output simt_resp_t r);
    simt_event_t ev;
    run_launch(make_launch(w, CodeBase, thread_mask_t'(2'h3)), r);
    ev = make_event(w, OpBssy, CodeBase, '1);
    ev.barrier = 0;
    run_event(ev, r);
    ev = make_event(w, OpBssy, CodeBase + 8, '1);
    ev.barrier = 1;
    run_event(ev, r);
    ev = make_event(w, OpBra, CodeBase + 16, thread_mask_t'(2'h2));
    ev.target = CodeBase + 32'h80;
    run_event(ev, r);
    ev = make_event(w, OpBsync, CodeBase + 24, '1);
    ev.barrier = 0;
    run_event(ev, r);
    expect_resp("thread 1 left to run", r, RespGroup, CodeBase + 32'h80, 2'h2);
  endtask

  // The cycle in which a fault sets its bit is found from irq_o. Then an event
  // drop of another warp is placed one cycle before, in, and one cycle after
  // that cycle, and the warp field must name the drop's warp, the drop's warp
  // (the lower error number), and the fault's warp.
  task automatic two_errors();
    simt_resp_t              r;
    int unsigned             fault_item;
    int unsigned             drop_item;
    longint unsigned         fault_at;
    longint unsigned         drop_at;
    longint unsigned         rise;
    bit                      accepted;
    int unsigned             delay;
    logic [ApbDataWidth-1:0] data;
    logic [ApbDataWidth-1:0] want;
    logic                    error;
    int unsigned             fault_warp_id = 0;
    int unsigned             drop_warp_id  = Warps - 1;
    int unsigned             hits = 0;

    clear_errors();
    reg_write(RegIrqEnable, 32'h4, '1, 0);
    fault_setup(fault_warp_id, r);
    fault_item = queue_event(fault_event(fault_warp_id), 0);
    wait_take(fault_item, fault_at, accepted);
    while (irq !== 1'b1 && cycle < fault_at + 10) step(1);
    rise = cycle;
    next_resp(fault_warp_id, r);
    delay = rise - 1 - fault_at;
    $display("fault bit set %0d cycles after its take", delay);
    reg_write(RegIrqEnable, 32'h0, '1, 0);

    for (int offset = -1; offset <= 1; offset++) begin
      int unsigned k = delay + offset;
      int unsigned want_warp = offset <= 0 ? drop_warp_id : fault_warp_id;
      if (k == 0) continue;
      clear_errors();
      fault_setup(fault_warp_id, r);
      fault_item = queue_event(fault_event(fault_warp_id), 0);
      drop_item  = queue_event(make_event(drop_warp_id, OpBra, CodeBase, '1), k);
      wait_take(fault_item, fault_at, accepted);
      wait_take(drop_item, drop_at, accepted);
      next_resp(fault_warp_id, r);
      wait_quiet("two errors");
      if (drop_at != fault_at + k || accepted) begin
        fail($sformatf("two errors: drop taken %0d cycles after the fault pass, wanted %0d",
                       drop_at - fault_at, k));
        continue;
      end
      reg_read(RegErrStatus, data, want, error);
      compare_err_status(data, "two errors");
      if (data !== (32'h5 | (want_warp << 16))) begin
        fail($sformatf("drop %0d cycles after the fault (bit at %0d): ERR_STATUS %h, want warp %0d",
                       k, delay, data, want_warp));
      end else begin
        hits++;
      end
    end
    clear_errors();
    require_case("two errors around one cycle", hits);
  endtask

  task automatic test_errors();
    simt_resp_t              r;
    int unsigned             id;
    longint unsigned         at;
    longint unsigned         first;
    bit                      accepted;
    logic [ApbDataWidth-1:0] data;
    logic [ApbDataWidth-1:0] want;
    logic                    error;
    int unsigned             half = Warps / 2;
    int unsigned             boundary = 0;
    int unsigned             isolated = 0;

    // Every kind of bad request under random traffic on half of the warps,
    // with the interrupt on
    reg_write(RegIrqEnable, 32'h7, '1, 0);
    default_weights();
    traffic_warps = half;
    targeted      = 1;
    fork
      random_phase(0, 8, 70, FullSize ? 4000 : 2000, 60);
      begin
        step(300);
        guarded = Warps - 1;
        fault_warp(guarded, r);
        guarded = -1;
      end
    join
    random_phase(1, LimitMax, 40, FullSize ? 4000 : 2000, 60);
    targeted      = 0;
    traffic_warps = Warps;
    check_reg(RegErrStatus, "after traffic");
    require_case("event for a free warp", seen_event_free);
    require_case("event for a busy warp", seen_event_busy);
    require_case("launch of a running warp", seen_launch_running);
    require_case("launch of a busy warp", seen_launch_busy);
    require_case("faults", seen_fault);

    // One error at a time, with the warp field and the interrupt
    for (int w = 0; w < Warps; w++) agent[w] = AgentOff;
    ready_percent = 100;
    clear_errors();
    reg_write(RegIrqEnable, 32'h0, '1, 0);
    id = queue_event(make_event(half, OpBra, CodeBase, '1), 0);
    wait_take(id, at, accepted);
    step(3);
    reg_read(RegErrStatus, data, want, error);
    compare_err_status(data, "event drop alone");
    if (data !== (32'h1 | (half << 16))) begin
      fail($sformatf("ERR_STATUS %h after an event drop of warp %0d", data, half));
    end else begin
      isolated++;
    end
    if (irq !== 1'b0) fail("irq_o high with every enable clear");
    reg_write(RegIrqEnable, 32'h2, '1, 0);
    step(3);
    if (irq !== 1'b0) fail("irq_o high for a bit whose enable is clear");
    reg_write(RegIrqEnable, 32'h1, '1, 0);
    step(3);
    if (irq !== 1'b1) fail("irq_o low with EVENT_DROP and its enable set");

    // A second error keeps the warp field
    run_launch(make_launch(0, CodeBase, '1), r);
    id = queue_launch(make_launch(0, CodeBase, '1), 0);
    wait_take(id, at, accepted);
    step(3);
    reg_read(RegErrStatus, data, want, error);
    compare_err_status(data, "two errors");
    if (data !== (32'h3 | (half << 16))) begin
      fail($sformatf("ERR_STATUS %h after a second error", data));
    end else begin
      isolated++;
    end
    reg_write(RegErrStatus, 32'h1, '1, 0);
    step(3);
    if (irq !== 1'b0) fail("irq_o high after its bit was cleared");
    reg_read(RegErrStatus, data, want, error);
    if (data !== (32'h2 | (half << 16))) begin
      fail($sformatf("ERR_STATUS %h after clearing bit 0", data));
    end
    reg_write(RegErrStatus, 32'h2, '1, 0);
    reg_read(RegErrStatus, data, want, error);
    if (data !== '0) fail($sformatf("ERR_STATUS %h after clearing every bit", data));
    run_event(make_event(0, OpExit, CodeBase, '1), r);

    // A fault raises the interrupt by the cycle its response is valid
    reg_write(RegIrqEnable, 32'h4, '1, 0);
    fault_warp(Warps - 1, r);
    step(2);
    if (irq !== 1'b1) fail("irq_o low after a fault with its enable set");
    reg_read(RegErrStatus, data, want, error);
    compare_err_status(data, "fault");
    if (data !== (32'h4 | ((Warps - 1) << 16))) begin
      fail($sformatf("ERR_STATUS %h after a fault", data));
    end else begin
      isolated++;
    end
    clear_errors();
    step(3);
    if (irq !== 1'b0) fail("irq_o high after every bit was cleared");

    // Busy boundary: an event in the cycle the response is queued is
    // dropped, and one in the next cycle is taken
    reg_write(RegIrqEnable, 32'h7, '1, 0);
    for (int w = 0; w < Warps; w++) begin
      id = queue_launch(make_launch(w, CodeBase, '1), 0);
      wait_take(id, first, accepted);
      id = queue_event(make_event(w, OpBra, CodeBase, '1), 4);
      wait_take(id, at, accepted);
      if (at == first + 5) begin
        if (accepted) fail("event in the cycle the response is queued was accepted");
        else boundary++;
        id = queue_event(make_event(w, OpBra, CodeBase, '1), 0);
        wait_take(id, at, accepted);
        if (at == first + 6 && !accepted) begin
          fail("event in the cycle after the response was queued was dropped");
        end
      end
      finish_warp(w);
    end
    require_case("errors checked one at a time", isolated);
    require_case("event dropped at the last busy cycle", boundary);
    two_errors();
    require_case("DROPS counted", model.counter_value(CntDrops));
  endtask

  // ==========================================================================
  // Test: reset under traffic
  // ==========================================================================

  task automatic test_reset_traffic();
    logic [ApbDataWidth-1:0] data;
    logic                    error;
    logic                    ready_first;
    int unsigned             with_queue = 0;
    int unsigned             with_flight = 0;
    int unsigned             first_takes = 0;
    int unsigned             freed = 0;
    default_weights();
    for (int round = 0; round < 6; round++) begin
      int unsigned     launch_warp;
      int unsigned     event_warp;
      int unsigned     running[$];
      int unsigned     launch_item;
      int unsigned     event_item;
      int unsigned     queued = 0;
      int unsigned     flying = 0;
      longint unsigned at;
      bit              accepted;

      set_ctrl(1, 3);
      reg_write(RegIrqEnable, 32'h7, '1, 0);
      ready_percent     = 100;
      budget            = 100000;
      spurious_permille = 20;
      for (int w = 0; w < Warps; w++) begin
        agent[w] = AgentRandom;
        void'(queue_launch(random_launch(w), rng.below(4)));
      end
      step(rng.between(30, 200));

      // Fill the response queue, or reset right after a take
      if (round % 3 == 0) begin
        stall = 1;
        step(12);
      end else if (round % 3 == 1) begin
        while (expected.size() == 0 || expected[$].take + 1 < cycle) step(1);
      end
      foreach (expected[i]) begin
        if (expected[i].take + SimtLatency <= cycle) queued++;
        else flying++;
      end
      if (queued != 0) with_queue++;
      if (flying != 0) with_flight++;
      for (int w = 0; w < Warps; w++) if (!model.warp_free(w)) running.push_back(w);
      event_warp  = running.size() != 0 ? running[rng.below(running.size())] : 0;
      if (running.size() != 0) freed++;
      launch_warp = rng.below(Warps);
      $display("reset %0d at cycle %0d: %0d responses queued, %0d passes in flight", round, cycle,
               queued, flying);

      // A request on every port in the first cycle after reset
      reset_assert();
      budget = 0;
      spurious_permille = 0;
      for (int w = 0; w < Warps; w++) agent[w] = AgentOff;
      launch_item = queue_launch(make_launch(launch_warp, CodeBase, '1), 0);
      event_item  = queue_event(make_event(event_warp, OpBra, CodeBase, '1), 0);
      repeat (rng.between(1, 4)) @(posedge clk);
      reset_release_read(RegCtrl, data, error, ready_first);
      if (ready_first !== 1'b1 || error !== 1'b0 || data !== (LimitMax << 8)) begin
        fail($sformatf("first-cycle read of CTRL: ready %b pslverr %b data %h", ready_first, error,
                       data));
      end
      wait_take(launch_item, at, accepted);
      if (at != out_of_reset || !accepted) begin
        fail($sformatf("launch after reset taken in cycle %0d (first %0d), accepted %b",
                       at, out_of_reset, accepted));
      end else begin
        first_takes++;
      end
      wait_take(event_item, at, accepted);
      if (at != out_of_reset + 1 || accepted) begin
        fail($sformatf("event for warp %0d freed by the reset: cycle %0d, accepted %b",
                       event_warp, at, accepted));
      end
      end_launched_warp(launch_warp);
      check_counters($sformatf("after reset %0d", round), 0);
      check_reg(RegErrStatus, $sformatf("after reset %0d", round));
    end
    require_case("resets with responses queued", with_queue);
    require_case("resets with passes in flight", with_flight);
    require_case("requests taken in the first cycle after reset", first_takes);
    require_case("events for a warp freed by the reset", freed);
  endtask

  // Ends the warp launched after a reset
  task automatic end_launched_warp(input int unsigned w);
    simt_resp_t r;
    next_resp(w, r);
    if (r.kind == RespGroup) run_event(make_event(w, OpExit, r.pc, '1), r);
    wait_quiet("after reset");
  endtask

  // ==========================================================================
  // Test: one request per cycle
  // ==========================================================================

  task automatic test_stream();
    longint unsigned start;
    int unsigned     late_before;
    if (!FullSize) begin
      fail("the stream test needs the full size, whose warps can fill the pipeline");
      return;
    end
    set_ctrl(0, LimitMax);
    ready_percent = 100;
    budget        = 0;
    for (int w = 0; w < Warps; w++) begin
      agent[w] = AgentStream;
      void'(queue_launch(make_launch(w, CodeBase + pc_t'(32'h100 * w), rng.mask() | 1), 0));
    end
    budget = 2000;
    step(40);
    take_run_best = 0;
    take_run      = 0;
    late_before   = latency_late;
    start         = cycle;
    while (budget != 0 && cycle < start + 20000) step(1);
    wait_quiet("stream");
    $display("stream: longest run of takes %0d cycles, %0d responses at latency 6, %0d later",
             take_run_best, latency_exact, latency_late - late_before);
    if (take_run_best < 1000) begin
      fail($sformatf("longest run of one take per cycle is %0d cycles", take_run_best));
    end
    if (latency_late != late_before) begin
      fail("a response came later than 6 cycles with the port always ready");
    end
    require_case("cycles in the longest run of takes", take_run_best >= 1000 ? take_run_best : 0);
  endtask

  // ==========================================================================
  // Test: first cycle after reset
  // ==========================================================================

  task automatic test_first_cycle();
    logic [ApbDataWidth-1:0] data;
    logic                    error;
    logic                    ready_first;
    simt_resp_t              r;
    int unsigned             launch_item;
    int unsigned             event_item;
    longint unsigned         at;
    bit                      accepted;
    int unsigned             hits = 0;

    // First reset: a launch, an event and a read wait on their ports
    ready_percent = 100;
    for (int w = 0; w < Warps; w++) agent[w] = AgentOff;
    launch_item = queue_launch(make_launch(0, CodeBase, '1), 0);
    event_item  = queue_event(make_event(1 % Warps, OpBra, CodeBase, '1), 0);
    repeat (3) @(posedge clk);
    reset_release_read(RegId, data, error, ready_first);
    if (ready_first !== 1'b1 || error !== 1'b0 || data !== 32'h5454_5301) begin
      fail($sformatf("first-cycle read of ID: ready %b pslverr %b data %h",
                     ready_first, error, data));
    end else begin
      hits++;
    end
    wait_take(launch_item, at, accepted);
    if (at != out_of_reset || !accepted) begin
      fail($sformatf("first launch taken in cycle %0d, first cycle %0d", at, out_of_reset));
    end else begin
      hits++;
    end
    wait_take(event_item, at, accepted);
    if (at != out_of_reset + 1 || accepted) begin
      fail($sformatf("event for a free warp taken in cycle %0d, accepted %b", at, accepted));
    end
    next_resp(0, r);
    expect_resp("first launch", r, RespGroup, CodeBase, '1);

    // A launch taken last before the reset does not carry over: the launch
    // port is again taken first
    run_event(make_event(0, OpBra, CodeBase, '1), r);
    void'(queue_launch(make_launch(1 % Warps, CodeBase, '1), 0));
    step(2);
    reset_assert();
    launch_item = queue_launch(make_launch(2 % Warps, CodeBase, '1), 0);
    event_item  = queue_event(make_event(0, OpExit, CodeBase, '1), 0);
    repeat (2) @(posedge clk);
    reset_release_read(RegCtrl, data, error, ready_first);
    if (ready_first !== 1'b1 || data !== (LimitMax << 8)) begin
      fail($sformatf("first-cycle CTRL read %h", data));
    end
    wait_take(launch_item, at, accepted);
    if (at != out_of_reset) begin
      fail($sformatf("launch after the second reset taken in cycle %0d, first cycle %0d",
                     at, out_of_reset));
    end else begin
      hits++;
    end
    wait_take(event_item, at, accepted);
    if (accepted) fail("event for a warp freed by the reset was accepted");
    next_resp(2 % Warps, r);
    run_event(make_event(2 % Warps, OpExit, CodeBase, '1), r);
    wait_quiet("second reset");

    // An event alone, and a CTRL write, in the first cycle
    reset_assert();
    event_item = queue_event(make_event(0, OpBra, CodeBase, '1), 0);
    repeat (2) @(posedge clk);
    reset_release();
    @(posedge clk);
    #1;
    apb.setup(1'b1, RegCtrl, 32'h0000_0201, '1);
    @(posedge clk);
    #1;
    apb.finish(data, error, ready_first);
    if (ready_first !== 1'b1 || error !== 1'b0) fail("first-cycle CTRL write failed");
    wait_take(event_item, at, accepted);
    if (at != out_of_reset || accepted) begin
      fail($sformatf("lone event after reset: cycle %0d, accepted %b", at, accepted));
    end else begin
      hits++;
    end
    check_reg(RegCtrl, "CTRL written in the first cycle");
    wait_quiet("third reset");
    require_case("first-cycle transfers", hits);
  endtask

  // ==========================================================================
  // Test: programs of the executor
  // ==========================================================================

`ifdef TTC_SIMT_EXEC
  function automatic void prog_react(int unsigned w, simt_resp_t r);
    simt_event_t ev;
    if (execs[w].on_response(r, ev)) void'(queue_event(ev, rng.below(max_delay + 1)));
  endfunction

  task automatic test_prog();
    string       list;
    string       names[$];
    int          policy;
    int          limit;
    int unsigned copies;
    int unsigned start = 0;
    int unsigned failures = 0;
    if (!$value$plusargs("program=%s", list)) list = "nested_if";
    if (!$value$plusargs("policy=%d", policy)) policy = 0;
    if (!$value$plusargs("limit=%d", limit)) limit = LimitMax;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (i > start) names.push_back(list.substr(start, i - 1));
        start = i + 1;
      end
    end
    set_ctrl(policy, limit);
    ready_percent = 70;
    max_delay     = 3;
    copies        = Warps / names.size();
    if (copies == 0) copies = 1;
    if (copies > 4) copies = 4;
    for (int i = 0; i < names.size(); i++) begin
      for (int c = 0; c < copies; c++) begin
        int unsigned w = (i + c * names.size()) % Warps;
        execs[w] = new(names[i], w, '1, seed * 1000 + w);
        agent[w] = AgentProg;
        void'(queue_launch(execs[w].launch_request(), rng.below(8)));
      end
    end
    begin
      longint unsigned begin_cycle = cycle;
      bit              running = 1;
      while (running && cycle < begin_cycle + WaitLimit) begin
        running = 0;
        for (int w = 0; w < Warps; w++) begin
          if (agent[w] == AgentProg && !execs[w].finished()) running = 1;
        end
        step(1);
      end
      if (running) fail("a program did not finish");
    end
    wait_quiet("programs");
    for (int w = 0; w < Warps; w++) begin
      if (agent[w] != AgentProg) continue;
      failures += execs[w].check();
      require_case($sformatf("program on warp %0d", w), execs[w].case_count());
    end
    if (failures != 0) fail($sformatf("%0d path check failures", failures));
  endtask
`endif

  // ==========================================================================
  // Main
  // ==========================================================================

  // The reset falls at time 1, so that it also acts on a block that starts
  // from unknown state
  initial begin
    int unsigned seed_arg;
    rst_n = 1'b1;
    apb.idle();
    apb.wait_states = 0;
    launch_valid    = 1'b0;
    event_valid     = 1'b0;
    resp_ready      = 1'b0;
    launch_bus      = '0;
    event_bus       = '0;
    errors          = 0;
    next_id         = 1;
    ready_percent   = 100;
    max_delay       = 3;
    empty_percent   = 8;
    budget          = 0;
    targeted        = 0;
    ctrl_sensing    = 0;
    spurious_permille = 0;
    traffic_warps     = Warps;
    guarded           = -1;
    ctrl_write_cycle  = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    seed      = seed_arg;
    use_model = !$test$plusargs("no_model");
    rng       = new(seed);
    model     = new();
    scratch   = new();
    progress_model = new("model");
    progress_rtl   = new("block");
    default_weights();
    for (int w = 0; w < Warps; w++) agent[w] = AgentOff;
    $display("test %s seed %0d, %0d warps of %0d threads, %0d barriers, model %s", test_name, seed,
             Warps, Threads, Barriers, use_model ? "on" : "off");

    #1;
    rst_n = 1'b0;
    clear_fetch_side();
    engine_on = 1;
    if (test_name == "first_cycle") begin
      test_first_cycle();
    end else begin
      repeat (3) @(posedge clk);
      reset_release();
      step(2);
      case (test_name)
        "apb":           test_apb();
        "random":        test_random();
        "fairness":      test_fairness();
        "policy_change": test_policy_change();
        "bssy_waiting":  test_bssy_waiting();
        "yield":         test_yield();
        "empty_launch":  test_empty_launch();
        "errors":        test_errors();
        "reset_traffic": test_reset_traffic();
        "stream":        test_stream();
`ifdef TTC_SIMT_EXEC
        "prog":          test_prog();
`endif
        default:         fail($sformatf("unknown test %s", test_name));
      endcase
    end

    final_checks("end of test");
    if (progress_model.failures != 0 || progress_rtl.failures != 0) begin
      fail("forward-progress bound missed");
    end
    require_case("responses", responses);
    $display("responses %0d, %0d at latency 6, %0d later; longest wait %0d passes", responses,
             latency_exact, latency_late, progress_rtl.longest);
    if (errors == 0) begin
      $display("PASS test=%s seed=%0d cycles=%0d responses=%0d", test_name, seed, cycle, responses);
    end else begin
      $error("FAIL test=%s seed=%0d cycles=%0d errors=%0d", test_name, seed, cycle, errors);
    end
    $finish;
  end

endmodule
