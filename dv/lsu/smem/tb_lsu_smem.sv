// ============================================================================
// tb_lsu_smem.sv
// Shared memory path test against a byte-array reference
// ============================================================================

module tb_lsu_smem;
  import ttc_lsu_pkg::*;

  // verilog_format: off
  localparam ttc_lsu_cfg_t Cfg            = LsuCfg;
  localparam int unsigned  NumLanes       = LaneCount;
  localparam int unsigned  NumBanks       = Cfg.NumBanks;
  localparam int unsigned  BankWords      = Cfg.BankWords;
  localparam int unsigned  NumWords       = NumBanks * BankWords;
  localparam int unsigned  NumBytes       = NumWords * WordBytes;

  // Schedule of the specification, in cycles after the request handshake
  localparam int unsigned  LoadLatency    = 5;
  localparam int unsigned  StoreLatency   = 3;

  localparam int unsigned  RandomOps      = 6000;
  localparam int unsigned  StreamOps      = 48;
  localparam int unsigned  WatchdogCycles = 400000;
  localparam int unsigned  MaxErrorPrints = 30;
  // verilog_format: on

  typedef enum int unsigned {
    PatRandom,
    PatDegree,
    PatBroadcast,
    PatSameByte,
    PatHot,
    PatStride
  } pattern_e;

  typedef enum int unsigned {
    MaskFull,
    MaskSome,
    MaskEmpty,
    MaskFailed
  } mask_e;

  // ==========================================================================
  // Clock, reset and device under test
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic           op_valid;
  logic           op_ready;
  lsu_shared_op_t op;
  logic           result_valid;
  logic           result_ready;
  lsu_result_t    result;
  lsu_count_ev_t  done;
  logic           idle;
  lsu_stat_t      stat;

  ttc_lsu_smem #(
    .Cfg (Cfg)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .op_valid_i     (op_valid),
    .op_ready_o     (op_ready),
    .op_i           (op),
    .result_valid_o (result_valid),
    .result_ready_i (result_ready),
    .result_o       (result),
    .done_o         (done),
    .idle_o         (idle),
    .stat_o         (stat)
  );

  // ==========================================================================
  // Error reporting
  // ==========================================================================

  int unsigned errors;
  int unsigned checks;
  longint unsigned cycle;

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxErrorPrints) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    cycle = 0;
    errors = 0;
    checks = 0;
  end

  // ==========================================================================
  // Reference memory
  // ==========================================================================

  logic [7:0] ref_mem   [NumBytes];
  bit         ref_known [NumBytes];

  initial begin
    for (int unsigned a = 0; a < NumBytes; a++) begin
      ref_known[a] = 1'b0;
    end
  end

  function automatic int unsigned bytes_of_size(lsu_size_e size);
    case (size)
      Size8:   return 1;
      Size16:  return 2;
      default: return 4;
    endcase
  endfunction

  // Passes of an instruction: the most distinct words of one bank, at least one
  function automatic int unsigned ref_passes(lsu_shared_op_t instr);
    int unsigned per_bank [NumBanks];
    bit          seen     [int unsigned];
    int unsigned most;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      per_bank[b] = 0;
    end
    for (int unsigned i = 0; i < NumLanes; i++) begin
      int unsigned word;
      if (!instr.live[i]) continue;
      word = int'(instr.addr[i]) / WordBytes;
      if (!seen.exists(word)) begin
        seen[word] = 1'b1;
        per_bank[word % NumBanks]++;
      end
    end
    most = 1;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (per_bank[b] > most) most = per_bank[b];
    end
    return most;
  endfunction

  // Lanes in order, so the highest lane's byte is the one left
  function automatic void ref_store(lsu_shared_op_t instr);
    for (int unsigned i = 0; i < NumLanes; i++) begin
      if (!instr.live[i]) continue;
      for (int unsigned k = 0; k < bytes_of_size(instr.size); k++) begin
        int unsigned address;
        address = int'(instr.addr[i]) + k;
        ref_mem[address]   = instr.data[i][8*k+:8];
        ref_known[address] = 1'b1;
      end
    end
  endfunction

  function automatic void ref_load(lsu_shared_op_t instr, output lsu_result_t wanted,
                                   output lane_mask_t unknown);
    wanted          = '0;
    unknown         = '0;
    wanted.wb.warp  = instr.warp;
    wanted.wb.dst   = instr.dst;
    wanted.wb.kind  = WbLoad;
    wanted.wb.mask  = instr.mask;
    wanted.wb.error = instr.fail != '0;
    wanted.epoch    = instr.epoch;
    for (int unsigned i = 0; i < NumLanes; i++) begin
      logic [31:0] value;
      int unsigned size;
      if (!instr.live[i]) continue;
      size  = bytes_of_size(instr.size);
      value = '0;
      for (int unsigned k = 0; k < size; k++) begin
        int unsigned address;
        address = int'(instr.addr[i]) + k;
        value[8*k+:8] = ref_mem[address];
        if (!ref_known[address]) unknown[i] = 1'b1;
      end
      if (instr.sign && value[8*size-1]) begin
        for (int unsigned k = 8 * size; k < 32; k++) value[k] = 1'b1;
      end
      wanted.wb.data[i] = value;
    end
  endfunction

  function automatic string describe(lsu_result_t seen, lsu_result_t wanted);
    string text;
    text = $sformatf("result mismatch: warp %0d/%0d dst %0d/%0d kind %0d/%0d mask %h/%h",
                     seen.wb.warp, wanted.wb.warp, seen.wb.dst, wanted.wb.dst, seen.wb.kind,
                     wanted.wb.kind, seen.wb.mask, wanted.wb.mask);
    text = {text, $sformatf(" error %0b/%0b epoch %0b/%0b", seen.wb.error, wanted.wb.error,
                            seen.epoch, wanted.epoch)};
    for (int unsigned i = 0; i < NumLanes; i++) begin
      if (seen.wb.data[i] !== wanted.wb.data[i]) begin
        text = {text, $sformatf(" lane %0d %h/%h", i, seen.wb.data[i], wanted.wb.data[i])};
      end
    end
    return text;
  endfunction

  // ==========================================================================
  // Expected events
  // ==========================================================================

  typedef struct {
    lsu_result_t     result;
    lane_mask_t      unknown;
    longint unsigned accepted;
    bit              timed;
  } exp_result_t;

  typedef struct {
    int unsigned passes;
    bit          store;
    bit          rmw;
    bit          streamed;
  } exp_pass_t;

  typedef struct {
    lsu_shared_op_t  instr;
    longint unsigned accepted;
    bit              timed;
  } exp_done_t;

  exp_result_t     result_q [$];
  exp_pass_t       pass_q   [$];
  exp_done_t       done_q   [$];
  longint unsigned due_q    [$];

  // Test controls
  bit          timed_mode;
  bit          stream_mode;
  int unsigned ready_percent;
  int unsigned outstanding;
  int unsigned loads_checked;
  int unsigned stores_done;
  int unsigned passes_seen;
  int unsigned max_passes;
  bit          degree_seen [NumLanes+1];

  initial begin
    foreach (degree_seen[d]) degree_seen[d] = 1'b0;
    timed_mode    = 1'b0;
    stream_mode   = 1'b0;
    ready_percent = 100;
    outstanding   = 0;
    loads_checked = 0;
    stores_done   = 0;
    passes_seen   = 0;
    max_passes    = 0;
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  int unsigned     remaining;
  exp_pass_t       current;
  longint unsigned last_pass_cycle;
  bit              last_pass_rmw;
  bit              have_pass;
  logic            held_valid;
  lsu_result_t     held_result;

  initial begin
    remaining  = 0;
    have_pass  = 1'b0;
    held_valid = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Idle exactly when nothing accepted earlier is left
      checks++;
      if (idle != (outstanding == 0)) begin
        fail($sformatf("idle_o %0b with %0d instructions outstanding", idle, outstanding));
      end

      // Handshake of the request
      if (op_valid && op_ready) begin
        exp_pass_t pass;
        pass.passes   = ref_passes(op);
        pass.store    = op.store;
        pass.rmw      = op.store && op.size != Size32 && op.live != '0;
        pass.streamed = stream_mode;
        pass_q.push_back(pass);
        if (pass.passes > max_passes) max_passes = pass.passes;
        if (op.live != '0) degree_seen[pass.passes] = 1'b1;
        if (op.store) begin
          exp_done_t entry;
          entry.instr    = op;
          entry.accepted = cycle;
          entry.timed    = timed_mode;
          done_q.push_back(entry);
          ref_store(op);
        end else begin
          exp_result_t entry;
          ref_load(op, entry.result, entry.unknown);
          entry.accepted = cycle;
          entry.timed    = timed_mode;
          result_q.push_back(entry);
        end
        outstanding++;
      end

      // Passes
      begin
        lsu_stat_t only_smem;
        only_smem               = '0;
        only_smem.shared_pass   = stat.shared_pass;
        only_smem.conflict_pass = stat.conflict_pass;
        only_smem.rmw_pass      = stat.rmw_pass;
        checks++;
        if (stat != only_smem) fail("statistics outside the shared memory fields");
      end

      if (stat.shared_pass) begin
        passes_seen++;
        if (!stat.conflict_pass) begin
          if (remaining != 0) begin
            fail($sformatf("instruction ended %0d passes early", remaining));
          end
          if (pass_q.size() == 0) begin
            fail("pass of an instruction that was never accepted");
            current = '{passes: 1, store: 1'b0, rmw: 1'b0, streamed: 1'b0};
          end else begin
            current = pass_q.pop_front();
          end
          remaining = current.passes - 1;
          if (current.streamed && have_pass) begin
            checks++;
            if (cycle - last_pass_cycle != (last_pass_rmw ? 2 : 1)) begin
              fail($sformatf("first pass %0d cycles after the previous one in a stream",
                             cycle - last_pass_cycle));
            end
          end
        end else begin
          checks++;
          if (remaining == 0) begin
            fail("pass beyond the conflict degree");
          end else begin
            remaining--;
          end
          // Later passes of an instruction never wait for the result port
          if (cycle - last_pass_cycle != (last_pass_rmw ? 2 : 1)) begin
            fail($sformatf("conflict pass %0d cycles after the previous one",
                           cycle - last_pass_cycle));
          end
        end
        checks++;
        if (stat.rmw_pass != current.rmw) begin
          fail($sformatf("rmw_pass %0b on a pass that expects %0b", stat.rmw_pass, current.rmw));
        end
        if (remaining == 0 && current.store) begin
          due_q.push_back(cycle + (current.rmw ? 1 : 0));
        end
        last_pass_cycle = cycle;
        last_pass_rmw   = current.rmw;
        have_pass       = 1'b1;
      end else if (stat.conflict_pass || stat.rmw_pass) begin
        fail("conflict_pass or rmw_pass without shared_pass");
      end

      // Store completion
      if (done.valid) begin
        checks++;
        if (done_q.size() == 0) begin
          fail("done_o without a store in flight");
        end else begin
          exp_done_t entry;
          entry = done_q.pop_front();
          if (done.warp != entry.instr.warp || done.epoch != entry.instr.epoch) begin
            fail($sformatf("done_o warp %0d epoch %0b, expected warp %0d epoch %0b", done.warp,
                           done.epoch, entry.instr.warp, entry.instr.epoch));
          end
          if (entry.timed) begin
            int unsigned wanted;
            wanted = StoreLatency
                   + ((entry.instr.size != Size32 && entry.instr.live != '0) ? 1 : 0);
            if (cycle - entry.accepted != wanted) begin
              fail($sformatf("store done %0d cycles after its handshake, expected %0d",
                             cycle - entry.accepted, wanted));
            end
          end
          stores_done++;
          outstanding--;
        end
        if (due_q.size() == 0) begin
          fail("done_o before the last pass of its store");
        end else if (due_q.pop_front() != cycle) begin
          fail("done_o in another cycle than the last write of its store");
        end
      end else if (due_q.size() != 0 && due_q[0] <= cycle) begin
        fail("done_o missing in the cycle of the store's last write");
        void'(due_q.pop_front());
      end

      // Results
      checks++;
      if (held_valid && (!result_valid || result !== held_result)) begin
        fail("result dropped or changed while it waited");
      end
      held_valid  = result_valid && !result_ready;
      held_result = result;

      if (result_valid && result_ready) begin
        checks++;
        if (result_q.size() == 0) begin
          fail("result without a load in flight");
        end else begin
          exp_result_t entry;
          lsu_result_t seen;
          entry = result_q.pop_front();
          seen  = result;
          for (int unsigned i = 0; i < NumLanes; i++) begin
            if (entry.unknown[i]) seen.wb.data[i] = entry.result.wb.data[i];
          end
          if (seen !== entry.result) begin
            fail(describe(seen, entry.result));
          end
          if (entry.timed && cycle - entry.accepted != LoadLatency) begin
            fail($sformatf("load result %0d cycles after its handshake, expected %0d",
                           cycle - entry.accepted, LoadLatency));
          end
          loads_checked++;
          outstanding--;
        end
      end
    end
  end

  // Result back-pressure
  always @(negedge clk) begin
    result_ready <= $urandom_range(99) < ready_percent;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $display("FAIL");
      $finish;
    end
  end

  // ==========================================================================
  // Instruction generation
  // ==========================================================================

  function automatic shared_addr_t word_address(int unsigned bank, int unsigned row);
    return shared_addr_t'((row * NumBanks + bank) * WordBytes);
  endfunction

  function automatic shared_addr_t place(shared_addr_t word, lsu_size_e size);
    case (size)
      Size8:   return word + shared_addr_t'($urandom_range(3));
      Size16:  return word + shared_addr_t'(2 * $urandom_range(1));
      default: return word;
    endcase
  endfunction

  function automatic lsu_size_e random_size();
    return lsu_size_e'($urandom_range(2));
  endfunction

  function automatic void shuffle_lanes(ref int unsigned order[NumLanes]);
    for (int unsigned i = 0; i < NumLanes; i++) order[i] = i;
    for (int unsigned i = NumLanes - 1; i > 0; i--) begin
      int unsigned j;
      int unsigned swap;
      j        = $urandom_range(i);
      swap     = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
  endfunction

  function automatic lsu_shared_op_t make_op(bit store, lsu_size_e size, pattern_e pattern,
                                             mask_e mask_kind);
    lsu_shared_op_t instr;
    shared_addr_t   words [NumLanes];
    instr       = '0;
    instr.warp  = lsu_warp_t'($urandom);
    instr.store = store;
    instr.size  = size;
    instr.sign  = $urandom_range(1);
    instr.dst   = lsu_reg_t'($urandom);
    instr.epoch = $urandom_range(1);

    case (mask_kind)
      MaskFull:  instr.mask = '1;
      MaskSome:  instr.mask = lane_mask_t'({$urandom, $urandom});
      MaskEmpty: instr.mask = '0;
      default:   instr.mask = '1;
    endcase
    if (mask_kind == MaskFailed) begin
      instr.fail = instr.mask;
    end else if ($urandom_range(4) == 0) begin
      instr.fail = instr.mask & lane_mask_t'({$urandom, $urandom});
    end
    instr.live = instr.mask & ~instr.fail;

    case (pattern)
      PatDegree: begin
        int unsigned degree;
        int unsigned home;
        int unsigned rows  [NumLanes];
        int unsigned order [NumLanes];
        int unsigned all   [BankWords];
        degree = ($urandom_range(3) == 0) ? NumLanes : $urandom_range(NumLanes, 1);
        home   = $urandom_range(NumBanks - 1);
        for (int unsigned r = 0; r < BankWords; r++) all[r] = r;
        for (int unsigned r = BankWords - 1; r > 0; r--) begin
          int unsigned j;
          int unsigned swap;
          j      = $urandom_range(r);
          swap   = all[r];
          all[r] = all[j];
          all[j] = swap;
        end
        for (int unsigned k = 0; k < NumLanes; k++) rows[k] = all[k%BankWords];
        shuffle_lanes(order);
        for (int unsigned k = 0; k < NumLanes; k++) begin
          if (k < degree) begin
            words[order[k]] = word_address(home, rows[k]);
          end else if ($urandom_range(1) == 0) begin
            words[order[k]] = word_address(home, rows[$urandom_range(degree - 1)]);
          end else begin
            words[order[k]] = word_address($urandom_range(NumBanks - 1),
                                           rows[$urandom_range(degree - 1)]);
          end
        end
      end
      PatBroadcast: begin
        shared_addr_t choice [3];
        int unsigned  count;
        count = $urandom_range(3, 1);
        for (int unsigned c = 0; c < 3; c++) begin
          choice[c] = shared_addr_t'($urandom_range(NumWords - 1) * WordBytes);
        end
        for (int unsigned i = 0; i < NumLanes; i++) words[i] = choice[$urandom_range(count - 1)];
      end
      PatSameByte, PatHot: begin
        int unsigned base;
        int unsigned span;
        base = $urandom_range(NumWords - 1);
        span = (pattern == PatSameByte) ? 1 : 4;
        for (int unsigned i = 0; i < NumLanes; i++) begin
          int unsigned word;
          word = ($urandom_range(1) == 0) ? base + $urandom_range(span - 1)
                                          : base + NumBanks * $urandom_range(span - 1);
          words[i] = shared_addr_t'((word % NumWords) * WordBytes);
        end
      end
      PatStride: begin
        int unsigned base;
        int unsigned stride;
        base = $urandom_range(NumWords - 1);
        case ($urandom_range(5))
          0:       stride = 1;
          1:       stride = 2;
          2:       stride = 3;
          3:       stride = NumBanks;
          4:       stride = NumBanks / 2;
          default: stride = NumBanks + 1;
        endcase
        for (int unsigned i = 0; i < NumLanes; i++) begin
          words[i] = shared_addr_t'(((base + i * stride) % NumWords) * WordBytes);
        end
      end
      default: begin
        for (int unsigned i = 0; i < NumLanes; i++) begin
          words[i] = shared_addr_t'($urandom_range(NumWords - 1) * WordBytes);
        end
      end
    endcase

    // One byte address per lane group on a same-byte pattern
    for (int unsigned i = 0; i < NumLanes; i++) begin
      if (pattern == PatSameByte) begin
        instr.addr[i] = words[i] + shared_addr_t'((size == Size8) ? 1 : 0);
      end else begin
        instr.addr[i] = place(words[i], size);
      end
      instr.data[i] = $urandom;
      // Lanes that are not performed carry any address, misaligned included
      if (!instr.live[i] && $urandom_range(1) == 0) begin
        instr.addr[i] = shared_addr_t'($urandom);
      end
    end
    return instr;
  endfunction

  function automatic lsu_shared_op_t random_op();
    bit       store;
    pattern_e pattern;
    mask_e    mask_kind;
    int unsigned pick;
    store   = $urandom_range(1);
    pattern = pattern_e'($urandom_range(PatStride));
    pick    = $urandom_range(19);
    mask_kind = (pick < 14) ? MaskFull : (pick < 17) ? MaskSome : (pick < 19) ? MaskEmpty
                                                                              : MaskFailed;
    return make_op(store, random_size(), pattern, mask_kind);
  endfunction

  // The same lanes read back, aligned for the size of the load
  function automatic lsu_shared_op_t read_back(lsu_shared_op_t instr, lsu_size_e size);
    lsu_shared_op_t load;
    load       = instr;
    load.store = 1'b0;
    load.size  = size;
    load.sign  = $urandom_range(1);
    for (int unsigned i = 0; i < NumLanes; i++) begin
      case (size)
        Size16:  load.addr[i][0] = 1'b0;
        Size32:  load.addr[i][1:0] = 2'b00;
        default: ;
      endcase
    end
    return load;
  endfunction

  // ==========================================================================
  // Driving
  // ==========================================================================

  // Present one instruction from the falling edge until it is taken. The
  // monitors sample at the rising edge, so every control changes here.
  task automatic send(lsu_shared_op_t instr, bit streamed = 1'b0);
    @(negedge clk);
    op_valid    = 1'b1;
    op          = instr;
    stream_mode = streamed;
    do begin
      @(posedge clk);
    end while (!op_ready);
  endtask

  task automatic pause(int unsigned cycles);
    @(negedge clk);
    op_valid    = 1'b0;
    op          = lsu_shared_op_t'({$urandom, $urandom});
    stream_mode = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain();
    pause(0);
    ready_percent = 100;
    while (outstanding != 0) @(negedge clk);
    @(negedge clk);
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  // Every word written once, with no conflict
  task automatic fill_memory();
    for (int unsigned k = 0; k < NumWords / NumLanes; k++) begin
      lsu_shared_op_t instr;
      instr = make_op(1'b1, Size32, PatRandom, MaskFull);
      instr.fail = '0;
      instr.live = '1;
      for (int unsigned i = 0; i < NumLanes; i++) begin
        instr.addr[i] = shared_addr_t'((k * NumLanes + i) * WordBytes);
      end
      send(instr);
    end
    drain();
  endtask

  // Single instructions in an idle unit, timed against the schedule
  task automatic latency_checks();
    lsu_shared_op_t instr;
    timed_mode = 1'b1;
    for (int unsigned n = 0; n < 24; n++) begin
      bit store;
      store = n[0];
      do begin
        case (n % 6)
          0, 1:    instr = make_op(store, random_size(), PatStride, MaskFull);
          2, 3:    instr = make_op(store, random_size(), PatBroadcast, MaskSome);
          4:       instr = make_op(store, random_size(), PatRandom, MaskEmpty);
          default: instr = make_op(store, random_size(), PatRandom, MaskFailed);
        endcase
        // One row across the banks gives one pass
        for (int unsigned i = 0; i < NumLanes; i++) begin
          if (n % 6 < 2) instr.addr[i] = place(word_address(i % NumBanks, n % BankWords),
                                               instr.size);
        end
      end while (ref_passes(instr) != 1);
      send(instr);
      drain();
    end
    timed_mode = 1'b0;
  endtask

  // Instructions back to back with the result port always ready
  task automatic stream(int unsigned kind);
    ready_percent = 100;
    for (int unsigned n = 0; n < StreamOps; n++) begin
      lsu_shared_op_t instr;
      case (kind)
        0:       instr = make_op(1'b0, random_size(), PatStride, MaskFull);
        1:       instr = make_op(1'b1, Size32, PatStride, MaskFull);
        2:       instr = make_op(1'b1, lsu_size_e'($urandom_range(1)), PatHot, MaskFull);
        3:       instr = make_op(1'b0, random_size(), PatDegree, MaskFull);
        default: instr = random_op();
      endcase
      // The first instruction starts from idle, and its followers are timed
      send(instr, n != 0);
    end
    drain();
  endtask

  task automatic random_traffic(int unsigned count, int unsigned gap_percent,
                                bit with_reset);
    int unsigned reset_at;
    reset_at = $urandom_range(count - 1, count / 2);
    for (int unsigned n = 0; n < count; n++) begin
      lsu_shared_op_t instr;
      if (n % 200 == 0) begin
        case ($urandom_range(3))
          0:       ready_percent = 100;
          1:       ready_percent = 70;
          2:       ready_percent = 30;
          default: ready_percent = 5;
        endcase
      end
      instr = random_op();
      send(instr);
      // A sub-word store read back at once
      if (instr.store && instr.size != Size32 && $urandom_range(1) == 0) begin
        send(read_back(instr, random_size()));
      end
      if ($urandom_range(99) < gap_percent) pause($urandom_range(3));
      if (with_reset && n == reset_at) reset_in_traffic();
    end
    drain();
  endtask

  // Stores in flight leave their bytes undefined, everything else is dropped
  task automatic reset_in_traffic();
    lsu_shared_op_t instr;
    @(negedge clk);
    rst_n    = 1'b0;
    op_valid = 1'b0;
    foreach (done_q[e]) begin
      for (int unsigned i = 0; i < NumLanes; i++) begin
        if (!done_q[e].instr.live[i]) continue;
        for (int unsigned k = 0; k < bytes_of_size(done_q[e].instr.size); k++) begin
          ref_known[int'(done_q[e].instr.addr[i])+k] = 1'b0;
        end
      end
    end
    done_q.delete();
    result_q.delete();
    pass_q.delete();
    due_q.delete();
    outstanding = 0;
    remaining   = 0;
    have_pass   = 1'b0;
    held_valid  = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Taken in the first cycle after the reset
    instr    = random_op();
    op_valid = 1'b1;
    op       = instr;
    @(posedge clk);
    checks++;
    if (!op_ready) fail("request refused in the first cycle after reset");
    while (!op_ready) @(posedge clk);
  endtask

  // Every word read back once
  task automatic read_all();
    for (int unsigned k = 0; k < NumWords / NumLanes; k++) begin
      lsu_shared_op_t instr;
      instr = make_op(1'b0, Size32, PatRandom, MaskFull);
      instr.fail = '0;
      instr.live = '1;
      for (int unsigned i = 0; i < NumLanes; i++) begin
        instr.addr[i] = shared_addr_t'((k * NumLanes + i) * WordBytes);
      end
      send(instr);
    end
    drain();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n        = 1'b0;
    op_valid     = 1'b0;
    op           = '0;
    result_ready = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    fill_memory();
    latency_checks();
    for (int unsigned kind = 0; kind < 5; kind++) begin
      stream(kind);
    end
    random_traffic(RandomOps / 2, 30, 1'b0);
    random_traffic(RandomOps / 2, 10, 1'b1);
    read_all();
    repeat (4) @(negedge clk);

    // End state
    checks++;
    if (result_q.size() != 0 || done_q.size() != 0 || pass_q.size() != 0 || due_q.size() != 0
        || remaining != 0) begin
      fail("expected events left at the end");
    end
    if (!idle) fail("not idle at the end");
    if (max_passes != NumLanes) fail($sformatf("largest degree run was %0d", max_passes));
    for (int unsigned d = 1; d <= NumLanes; d++) begin
      if (!degree_seen[d]) fail($sformatf("no instruction of conflict degree %0d was run", d));
    end

    $display("tb_lsu_smem: %0d lanes, %0d banks x %0d words", NumLanes, NumBanks, BankWords);
    $display("tb_lsu_smem: %0d loads checked, %0d stores done, %0d passes, %0d checks",
             loads_checked, stores_done, passes_seen, checks);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
