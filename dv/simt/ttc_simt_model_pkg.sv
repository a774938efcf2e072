// ============================================================================
// ttc_simt_model_pkg.sv
// Transaction-level model of the SIMT reconvergence unit
// ============================================================================

package ttc_simt_model_pkg;

  import ttc_simt_pkg::*;

  // ==========================================================================
  // Timing and limits
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned SimtLatency     = 6;
  localparam int unsigned SimtRetireDelay = 6;
  localparam int unsigned SimtLimitMax    = (1 << LimitBits) - 1;
  localparam int unsigned SimtQueueDepth  = SimtCfg.RespDepth;
  // verilog_format: on

  // A fault is decided somewhere inside the pass, so its error bit can land in
  // any cycle from the one after the take to the one its response is queued.
  localparam int unsigned FaultErrorFirst = 1;
  localparam int unsigned FaultErrorLast  = SimtRetireDelay - 1;

  // ==========================================================================
  // Record of one request
  // ==========================================================================

  typedef struct {
    bit              launch;
    int unsigned     warp;
    simt_op_e        op;
    bit              accepted;
    int unsigned     rule;
    bit              early;
    int unsigned     releases;
    bit              sync_release;
    bit              divergent;
    bit              bssy_waiting;
    bit              bssy_release;
    int unsigned     distinct_pcs;
    simt_resp_e      kind;
    thread_mask_t    progress;
    thread_mask_t    conv_waiting;
    thread_mask_t    ready;
  } simt_pass_info_t;

  typedef struct {
    int unsigned     index;
    int unsigned     warp;
    longint unsigned first;
    longint unsigned last;
  } simt_error_t;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  class simt_model;

    localparam int unsigned Warps    = SimtCfg.NumWarps;
    localparam int unsigned Threads  = SimtCfg.NumThreads;
    localparam int unsigned Barriers = SimtCfg.NumBarriers;
    localparam int unsigned CounterW = SimtCfg.CounterWidth;

    // Thread and barrier state
    pc_word_t        pc           [Warps][Threads];
    thread_kind_e    kind         [Warps][Threads];
    int unsigned     wait_at      [Warps][Threads];
    thread_mask_t    member       [Warps][Barriers];
    thread_mask_t    sync_mask    [Warps][Threads];
    int unsigned     fairness     [Warps];
    int unsigned     pointer      [Warps];

    // Warp state seen by the checks
    bit              running      [Warps];
    bit              in_flight    [Warps];
    longint unsigned retire_cycle [Warps];
    bit              retire_run   [Warps];
    longint unsigned cycle;
    bit              timed;

    // Registers
    bit              policy;
    int unsigned     limit;
    logic [2:0]      irq_enable;
    bit              count_enable;
    longint unsigned counter      [NumCounters];
    longint unsigned high_latch   [NumCounters];

    // Errors
    logic [2:0]      err_bits;
    logic [2:0]      err_unsure;
    bit              warp_loaded;
    int unsigned     warp_candidates[$];
    simt_error_t     pending_errors[$];
    longint unsigned irq_quiet_from;

    simt_pass_info_t last;

    function new();
      reset();
    endfunction

    // ========================================================================
    // Reset
    // ========================================================================

    function void reset();
      for (int w = 0; w < Warps; w++) begin
        for (int t = 0; t < Threads; t++) begin
          pc[w][t]        = '0;
          kind[w][t]      = ThreadExited;
          wait_at[w][t]   = 0;
          sync_mask[w][t] = '0;
        end
        for (int b = 0; b < Barriers; b++) member[w][b] = '0;
        fairness[w]     = 0;
        pointer[w]      = Threads - 1;
        running[w]      = 0;
        in_flight[w]    = 0;
        retire_cycle[w] = 0;
        retire_run[w]   = 0;
      end
      cycle        = 0;
      timed        = 0;
      policy       = 0;
      limit        = SimtLimitMax;
      irq_enable   = '0;
      count_enable = 1;
      for (int n = 0; n < NumCounters; n++) begin
        counter[n]    = 0;
        high_latch[n] = 0;
      end
      err_bits       = '0;
      err_unsure     = '0;
      warp_loaded    = 0;
      irq_quiet_from = 0;
      warp_candidates.delete();
      pending_errors.delete();
      clear_last();
    endfunction

    local function void clear_last();
      last.launch       = 0;
      last.warp         = 0;
      last.op           = OpBra;
      last.accepted     = 0;
      last.rule         = 0;
      last.early        = 0;
      last.releases     = 0;
      last.sync_release = 0;
      last.divergent    = 0;
      last.bssy_waiting = 0;
      last.bssy_release = 0;
      last.distinct_pcs = 0;
      last.kind         = RespGroup;
      last.progress     = '0;
      last.conv_waiting = '0;
      last.ready        = '0;
    endfunction

    // Copy of every field, so that a request can be tried on a scratch model
    function void copy_from(simt_model other);
      pc              = other.pc;
      kind            = other.kind;
      wait_at         = other.wait_at;
      member          = other.member;
      sync_mask       = other.sync_mask;
      fairness        = other.fairness;
      pointer         = other.pointer;
      running         = other.running;
      in_flight       = other.in_flight;
      retire_cycle    = other.retire_cycle;
      retire_run      = other.retire_run;
      cycle           = other.cycle;
      timed           = other.timed;
      policy          = other.policy;
      limit           = other.limit;
      irq_enable      = other.irq_enable;
      count_enable    = other.count_enable;
      counter         = other.counter;
      high_latch      = other.high_latch;
      err_bits        = other.err_bits;
      err_unsure      = other.err_unsure;
      warp_loaded     = other.warp_loaded;
      warp_candidates = other.warp_candidates;
      pending_errors  = other.pending_errors;
      irq_quiet_from  = other.irq_quiet_from;
      last            = other.last;
    endfunction

    // ========================================================================
    // Time
    // ========================================================================

    // Without set_cycle the model is untimed, and every request sees the
    // retire of the one before it.
    function void set_cycle(longint unsigned now);
      timed = 1;
      cycle = now;
      apply_time();
    endfunction

    // Untimed use: let every pass in flight retire and every error land
    function void settle();
      if (!timed) cycle += SimtRetireDelay;
      apply_time();
    endfunction

    local function void apply_time();
      for (int w = 0; w < Warps; w++) begin
        if (in_flight[w] && retire_cycle[w] <= cycle) begin
          in_flight[w] = 0;
          running[w]   = retire_run[w];
        end
      end
      commit_errors();
    endfunction

    local function void step_request();
      if (!timed) cycle += SimtRetireDelay;
      apply_time();
    endfunction

    local function void start_pass(int unsigned w, simt_resp_t resp);
      in_flight[w]    = 1;
      retire_cycle[w] = cycle + SimtRetireDelay;
      retire_run[w]   = resp.kind == RespGroup;
      last.accepted   = 1;
      last.kind       = resp.kind;
      last.progress   = progress_mask(w);
      last.conv_waiting = conv_mask(w);
      last.ready      = kind_mask(w, ThreadReady);
    endfunction

    // ========================================================================
    // Masks of one warp
    // ========================================================================

    function thread_mask_t kind_mask(int unsigned w, thread_kind_e k);
      thread_mask_t m = '0;
      for (int t = 0; t < Threads; t++) m[t] = kind[w][t] == k;
      return m;
    endfunction

    function thread_mask_t waiting_at(int unsigned w, int unsigned b);
      thread_mask_t m = '0;
      for (int t = 0; t < Threads; t++) m[t] = kind[w][t] == ThreadWaiting && wait_at[w][t] == b;
      return m;
    endfunction

    function thread_mask_t conv_mask(int unsigned w);
      thread_mask_t m = '0;
      for (int t = 0; t < Threads; t++) begin
        m[t] = kind[w][t] == ThreadWaiting && wait_at[w][t] < Barriers;
      end
      return m;
    endfunction

    // Threads that the forward-progress bound covers after a pass
    function thread_mask_t progress_mask(int unsigned w);
      return kind_mask(w, ThreadReady) | conv_mask(w);
    endfunction

    // First thread of the mask in the order p + 1, p + 2, ..., p
    local function int first_after(int unsigned from, thread_mask_t m);
      for (int i = 1; i <= Threads; i++) begin
        int unsigned t = (from + i) % Threads;
        if (m[t]) return t;
      end
      return -1;
    endfunction

    local function pc_word_t word_of(pc_t value);
      return pc_word_t'(value >> InstrShift);
    endfunction

    local function pc_t byte_of(pc_word_t value);
      return pc_t'(value) << InstrShift;
    endfunction

    // ========================================================================
    // Counters and errors
    // ========================================================================

    local function void count(int unsigned n, int unsigned amount = 1);
      if (!count_enable) return;
      counter[n] += amount;
      if (CounterW < 64) counter[n] &= (64'd1 << CounterW) - 1;
    endfunction

    local function void raise_error(int unsigned index, int unsigned w, longint unsigned first,
                                    longint unsigned last_cycle);
      simt_error_t e;
      e.index = index;
      e.warp  = w;
      e.first = first;
      e.last  = last_cycle;
      pending_errors.push_back(e);
      commit_errors();
    endfunction

    // An error is final once the last cycle it can land in has passed. The
    // warp field takes the first error after the bits were all clear, so
    // every error that could have landed first is a candidate.
    local function void commit_errors();
      simt_error_t keep[$];
      foreach (pending_errors[i]) begin
        simt_error_t e = pending_errors[i];
        if (e.last < cycle || (e.first == e.last && e.last <= cycle)) begin
          if (err_bits == '0 && !warp_loaded) begin
            warp_candidates.delete();
            warp_candidates.push_back(e.warp);
            foreach (pending_errors[j]) begin
              if (j != i && pending_errors[j].first <= e.last) begin
                warp_candidates.push_back(pending_errors[j].warp);
              end
            end
            warp_loaded = 1;
          end
          err_bits[e.index] = 1'b1;
        end else begin
          keep.push_back(e);
        end
      end
      pending_errors = keep;
    endfunction

    local function void drop(int unsigned index, int unsigned w);
      count(CntDrops);
      raise_error(index, w, cycle, cycle);
      last.accepted = 0;
    endfunction

    // ========================================================================
    // Launch
    // ========================================================================

    function bit launch(simt_launch_t req, bit policy_in, int unsigned limit_in,
                        output simt_resp_t resp);
      int unsigned w = int'(req.warp);
      step_request();
      resp        = '0;
      resp.warp   = req.warp;
      clear_last();
      last.launch = 1;
      last.warp   = w;
      if (running[w] || in_flight[w]) begin
        drop(ErrLaunchDrop, w);
        return 0;
      end

      count(CntLaunches);
      for (int t = 0; t < Threads; t++) begin
        pc[w][t]        = word_of(req.pc);
        kind[w][t]      = req.mask[t] ? ThreadRunning : ThreadExited;
        wait_at[w][t]   = 0;
        sync_mask[w][t] = '0;
      end
      for (int b = 0; b < Barriers; b++) member[w][b] = '0;
      fairness[w] = 0;
      pointer[w]  = Threads - 1;

      if (req.mask == '0) begin
        resp.kind = RespDone;
      end else begin
        resp.kind = RespGroup;
        resp.pc   = byte_of(word_of(req.pc));
        resp.mask = req.mask;
        count(CntGroups);
        count(CntActive, $countones(req.mask));
      end
      start_pass(w, resp);
      return 1;
    endfunction

    // ========================================================================
    // Event
    // ========================================================================

    function bit event_req(simt_event_t req, bit policy_in, int unsigned limit_in,
                           output simt_resp_t resp);
      int unsigned  w = int'(req.warp);
      int unsigned  b = int'(req.barrier);
      thread_mask_t group;
      thread_mask_t taken;
      thread_mask_t exited;
      thread_mask_t old_ready;
      pc_word_t     fall;

      step_request();
      resp      = '0;
      resp.warp = req.warp;
      clear_last();
      last.warp = w;
      last.op   = req.op;
      if (!running[w] || in_flight[w]) begin
        drop(ErrEventDrop, w);
        return 0;
      end
      count(CntEventBase + int'(req.op));

      // Event on the running group
      group = kind_mask(w, ThreadRunning);
      taken = req.pred & group;
      fall  = word_of(req.pc) + 1'b1;
      if (req.op == OpBssy) last.bssy_waiting = waiting_at(w, b) != '0;

      for (int t = 0; t < Threads; t++) begin
        if (!group[t]) continue;
        pc[w][t] = fall;
        case (req.op)
          OpBra:   if (taken[t]) pc[w][t] = word_of(req.target);
          OpBrx:   if (taken[t]) pc[w][t] = word_of(req.targets[t]);
          OpBsync: begin
            if (taken[t] && member[w][b][t]) begin
              kind[w][t]    = ThreadWaiting;
              wait_at[w][t] = b;
            end
          end
          OpWarpsync: begin
            if (taken[t] && req.sync[t]) begin
              kind[w][t]      = ThreadWaiting;
              wait_at[w][t]   = SyncBarrier;
              sync_mask[w][t] = req.sync;
            end
          end
          OpExit:  if (taken[t]) kind[w][t] = ThreadExited;
          default: ;
        endcase
      end
      if (req.op == OpBssy) member[w][b] = taken;
      if (req.op == OpBreak) member[w][b] &= ~taken;
      for (int t = 0; t < Threads; t++) begin
        if (group[t] && kind[w][t] == ThreadRunning) kind[w][t] = ThreadReady;
      end

      // Releases by rule
      exited = kind_mask(w, ThreadExited);
      release_convergence(w, exited, req.op == OpBssy ? int'(b) : -1);
      release_sync(w, exited);

      old_ready = group & kind_mask(w, ThreadReady);
      last.distinct_pcs = distinct_pcs(w, old_ready);
      if ((req.op == OpBra || req.op == OpBrx) && last.distinct_pcs > 1) begin
        last.divergent = 1;
        count(CntDivergent);
      end

      select_group(w, req.op == OpYield, old_ready, policy_in, limit_in, resp);
      start_pass(w, resp);
      return 1;
    endfunction

    local function void release_convergence(int unsigned w, thread_mask_t exited, int bssy_barrier);
      for (int b = 0; b < Barriers; b++) begin
        thread_mask_t waiting = waiting_at(w, b);
        if (waiting != '0 && (member[w][b] & ~(waiting | exited)) == '0) begin
          for (int t = 0; t < Threads; t++) if (waiting[t]) kind[w][t] = ThreadReady;
          last.releases++;
          count(CntReleases);
          if (b == bssy_barrier) last.bssy_release = 1;
        end
      end
    endfunction

    // Every sync waiter is judged on the waiters before this pass releases any
    local function void release_sync(int unsigned w, thread_mask_t exited);
      thread_mask_t waiting = waiting_at(w, SyncBarrier);
      thread_mask_t freed   = '0;
      for (int t = 0; t < Threads; t++) begin
        if (waiting[t] && (sync_mask[w][t] & ~(waiting | exited)) == '0) freed[t] = 1'b1;
      end
      if (freed != '0) begin
        for (int t = 0; t < Threads; t++) if (freed[t]) kind[w][t] = ThreadReady;
        last.sync_release = 1;
        last.releases++;
        count(CntReleases);
      end
    endfunction

    local function int unsigned distinct_pcs(int unsigned w, thread_mask_t m);
      pc_word_t seen[$];
      for (int t = 0; t < Threads; t++) begin
        bit found = 0;
        if (!m[t]) continue;
        foreach (seen[i]) if (seen[i] == pc[w][t]) found = 1;
        if (!found) seen.push_back(pc[w][t]);
      end
      return seen.size();
    endfunction

    // ========================================================================
    // Group selection
    // ========================================================================

    local function void select_group(int unsigned w, bit yield, thread_mask_t old_ready,
                                     bit policy_in, int unsigned limit_in, output simt_resp_t resp);
      thread_mask_t ready     = kind_mask(w, ThreadReady);
      thread_mask_t candidate = ready | conv_mask(w);
      bit           due       = yield || (fairness[w] + 1 >= limit_in);
      bit           found     = 0;
      pc_word_t     leader_pc = '0;
      thread_mask_t chosen    = '0;

      resp      = '0;
      resp.warp = simt_warp_t'(w);

      // Rule 1, rotation
      if (due && candidate != '0) begin
        int leader = first_after(pointer[w], candidate);
        pointer[w]  = leader;
        fairness[w] = 0;
        last.rule   = 1;
        count(CntRotations);
        if (kind[w][leader] == ThreadWaiting) begin
          int unsigned  b       = wait_at[w][leader];
          thread_mask_t waiting = waiting_at(w, b);
          for (int t = 0; t < Threads; t++) if (waiting[t]) kind[w][t] = ThreadReady;
          member[w][b] &= ~waiting;
          last.early = 1;
          count(CntEarly);
        end
        leader_pc = pc[w][leader];
        found     = 1;
      end else begin
        fairness[w]++;

        // Rule 2, continuation
        if (old_ready != '0 && distinct_pcs(w, old_ready) == 1) begin
          for (int t = 0; t < Threads; t++) if (old_ready[t]) leader_pc = pc[w][t];
          last.rule = 2;
          found     = 1;

        // Rule 3, by policy
        end else if (ready != '0) begin
          if (policy_in == PolicyRoundRobin) begin
            leader_pc = pc[w][first_after(pointer[w], ready)];
          end else begin
            bit first = 1;
            for (int t = 0; t < Threads; t++) begin
              if (ready[t] && (first || pc[w][t] < leader_pc)) begin
                leader_pc = pc[w][t];
                first     = 0;
              end
            end
          end
          last.rule = 3;
          found     = 1;
        end
      end

      if (found) begin
        for (int t = 0; t < Threads; t++) begin
          if (kind[w][t] == ThreadReady && pc[w][t] == leader_pc) begin
            kind[w][t] = ThreadRunning;
            chosen[t]  = 1'b1;
          end
        end
        resp.kind = RespGroup;
        resp.pc   = byte_of(leader_pc);
        resp.mask = chosen;
        count(CntGroups);
        count(CntActive, $countones(chosen));
      end else if (kind_mask(w, ThreadExited) == '1) begin
        resp.kind = RespDone;
      end else begin
        resp.kind = RespFault;
        count(CntFaults);
        raise_error(ErrFault, w, cycle + FaultErrorFirst, cycle + FaultErrorLast);
      end
    endfunction

    // ========================================================================
    // Registers
    // ========================================================================

    // Expected PSLVERR of a write, whose effect is applied at the current cycle
    function bit apb_write(logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data,
                           logic [ApbDataWidth/8-1:0] strobe);
      int unsigned new_limit;
      if (strobe != '1 || addr[1:0] != 2'b00) return 1;
      case (addr)
        RegCtrl: begin
          new_limit = int'(data[15:8]) & SimtLimitMax;
          if (new_limit == 0) return 1;
          policy = data[0];
          limit  = new_limit;
          return 0;
        end
        RegErrStatus: begin
          clear_errors(data[2:0]);
          return 0;
        end
        RegIrqEnable: begin
          irq_enable     = data[2:0];
          irq_quiet_from = cycle + 3;
          return 0;
        end
        RegCntCtrl: begin
          count_enable = data[0];
          if (data[1]) begin
            for (int n = 0; n < NumCounters; n++) begin
              counter[n]    = 0;
              high_latch[n] = 0;
            end
          end
          return 0;
        end
        default: return 1;
      endcase
    endfunction

    // A bit that may still be landing when it is cleared is left unsure
    local function void clear_errors(logic [2:0] clear);
      commit_errors();
      err_unsure &= ~clear;
      foreach (pending_errors[i]) begin
        if (clear[pending_errors[i].index] && pending_errors[i].first < cycle) begin
          err_unsure[pending_errors[i].index] = 1'b1;
        end
      end
      err_bits       &= ~clear;
      irq_quiet_from = cycle + 3;
      if (err_bits == '0) begin
        warp_loaded = 0;
        warp_candidates.delete();
      end
    endfunction

    // Expected read data and PSLVERR. STATUS.IDLE is the caller's, and a read
    // of a counter's low half latches its high half.
    function bit apb_read(logic [ApbAddrWidth-1:0] addr, bit idle,
                          output logic [ApbDataWidth-1:0] data);
      data = '0;
      if (addr[1:0] != 2'b00) return 1;
      if (addr >= RegCntBase && addr < RegCntBase + 8 * NumCounters) begin
        int unsigned n = int'(addr - RegCntBase) >> 3;
        if (addr[2]) begin
          data = high_latch[n][31:0];
        end else begin
          data          = counter[n][31:0];
          high_latch[n] = counter[n] >> 32;
        end
        return 0;
      end
      case (addr)
        RegId:        data = SimtId;
        RegCtrl:      data = (limit << 8) | policy;
        RegStatus:    data = idle;
        RegErrStatus: data = err_status_value();
        RegIrqEnable: data = irq_enable;
        RegCntCtrl:   data = count_enable;
        RegConfig:    data = config_value();
        default:      return 1;
      endcase
      return 0;
    endfunction

    function logic [ApbDataWidth-1:0] config_value();
      return (SimtCfg.PcWidth << 24) | (SimtCfg.NumBarriers << 16) | (SimtCfg.NumThreads << 8) |
             SimtCfg.NumWarps;
    endfunction

    function logic [ApbDataWidth-1:0] err_status_value();
      logic [ApbDataWidth-1:0] value = ApbDataWidth'(err_bits);
      if (err_bits != '0 && warp_candidates.size() != 0) value[20:16] = 5'(warp_candidates[0]);
      return value;
    endfunction

    // ========================================================================
    // Accessors
    // ========================================================================

    function longint unsigned counter_value(int unsigned n);
      return counter[n];
    endfunction

    function logic [2:0] err_status();
      return err_bits;
    endfunction

    // ERR_STATUS can be compared only when no error is still landing
    function bit err_settled();
      return pending_errors.size() == 0 && err_unsure == '0;
    endfunction

    function bit err_warp_allowed(int unsigned w);
      if (err_bits == '0) return w == 0;
      foreach (warp_candidates[i]) if (warp_candidates[i] == w) return 1;
      return 0;
    endfunction

    function int unsigned err_warp();
      return (err_bits == '0 || warp_candidates.size() == 0) ? 0 : warp_candidates[0];
    endfunction

    // irq_o in a cycle: 1 or 0, or -1 while an error or a write may still be
    // on its way to the output
    function int irq_expected(longint unsigned now);
      logic [2:0] landing = '0;
      if (now < irq_quiet_from) return -1;
      foreach (pending_errors[i]) begin
        if (pending_errors[i].first < now) landing[pending_errors[i].index] = 1'b1;
      end
      if ((landing & irq_enable & ~err_bits) != '0) return -1;
      if ((err_unsure & irq_enable) != '0) return -1;
      return (err_bits & irq_enable) != '0;
    endfunction

    // Warp state for the checks in the current cycle
    function bit warp_free(int unsigned w);
      return !running[w] && !in_flight[w];
    endfunction

    function bit warp_busy(int unsigned w);
      return in_flight[w];
    endfunction

    function bit warp_running(int unsigned w);
      return running[w] && !in_flight[w];
    endfunction

    function bit all_free();
      for (int w = 0; w < Warps; w++) if (!warp_free(w)) return 0;
      return 1;
    endfunction

  endclass

  // ==========================================================================
  // Forward-progress bound
  // ==========================================================================

  // A thread that is ready, or waits at a convergence barrier, after pass k of
  // its warp must be in the group of one of passes k + 1 to k + N x L.
  class simt_progress;

    localparam int unsigned Warps   = SimtCfg.NumWarps;
    localparam int unsigned Threads = SimtCfg.NumThreads;

    string           name;
    longint unsigned passes  [Warps];
    longint          since   [Warps][Threads];
    int unsigned     limit_of[Warps];
    longint unsigned longest;
    int unsigned     failures;

    function new(string label);
      name = label;
      longest = 0;
      failures = 0;
      for (int w = 0; w < Warps; w++) restart(w);
    endfunction

    function void restart(int unsigned w);
      passes[w]   = 0;
      limit_of[w] = 0;
      for (int t = 0; t < Threads; t++) since[w][t] = -1;
    endfunction

    // One pass: the group it chose, the threads the bound covers after it,
    // and the limit in force. The bound holds for a constant limit, so a
    // new limit starts the count again.
    function void pass(int unsigned w, simt_resp_e kind, thread_mask_t group,
                       thread_mask_t covered, int unsigned limit);
      longint unsigned bound = longint'(Threads) * limit;
      if (limit != limit_of[w]) begin
        restart(w);
        limit_of[w] = limit;
      end
      passes[w]++;
      if (kind != RespGroup) begin
        restart(w);
        return;
      end
      for (int t = 0; t < Threads; t++) begin
        if (since[w][t] < 0) continue;
        if (group[t]) begin
          if (passes[w] - since[w][t] > longest) longest = passes[w] - since[w][t];
          since[w][t] = -1;
        end else if (passes[w] - since[w][t] >= bound) begin
          failures++;
          $error("%s: warp %0d thread %0d covered since pass %0d, no group by pass %0d (bound %0d)",
                 name, w, t, since[w][t], passes[w], bound);
          since[w][t] = -1;
        end
      end
      for (int t = 0; t < Threads; t++) begin
        if (covered[t] && since[w][t] < 0) since[w][t] = passes[w];
      end
    endfunction

  endclass

endpackage
