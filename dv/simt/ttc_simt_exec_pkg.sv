// ============================================================================
// ttc_simt_exec_pkg.sv
// Control-flow programs and their executor for SIMT tests
// ============================================================================

package ttc_simt_exec_pkg;

  import ttc_simt_pkg::*;

  // ==========================================================================
  // Sizes and memory map
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned NumThreads  = SimtCfg.NumThreads;
  localparam int unsigned NumBarriers = SimtCfg.NumBarriers;
  localparam int unsigned NumRegs     = 16;
  localparam int unsigned MemWords    = 256;
  localparam int unsigned StepLimit   = 4096;
  localparam int unsigned AloneLimit  = 100000;
  localparam int unsigned LimitMax    = (1 << LimitBits) - 1;
  localparam int          NoPred      = -1;
  localparam int          NoWriter    = -1;

  localparam int unsigned RegTid      = 0;
  localparam int unsigned RegData     = 1;
  localparam int unsigned RegAux      = 2;
  localparam int unsigned RegLink     = 14;
  localparam int unsigned RegZero     = 15;

  localparam int unsigned MemOut      = 0;
  localparam int unsigned MemData     = 64;
  localparam int unsigned MemTable    = 128;
  localparam int unsigned MemFlag     = 160;
  localparam int unsigned MemLock     = 200;
  localparam int unsigned MemCount    = 201;
  localparam int unsigned MemSum      = 202;
  localparam int unsigned MemOrder    = 224;

  // Every warp has its own code space in the upper half of the PC range
  localparam int unsigned BaseShift   = SimtCfg.PcWidth - 2;
  localparam int unsigned WarpShift   = BaseShift - $clog2(SimtCfg.NumWarps);
  // verilog_format: on

  // ==========================================================================
  // Program representation
  // ==========================================================================

  typedef enum int unsigned {
    InstrSet,
    InstrAdd,
    InstrSub,
    InstrMul,
    InstrAnd,
    InstrXor,
    InstrShr,
    InstrCmp,
    InstrLoad,
    InstrStore,
    InstrXchg,
    InstrControl
  } instr_kind_e;

  typedef enum int unsigned {
    CmpEq,
    CmpNe,
    CmpLt,
    CmpGe
  } cmp_e;

  // Roles that the checks and case counters look for
  typedef enum int unsigned {
    MarkNone,
    MarkSpin,     // back edge of a spin loop
    MarkAcquire,  // exchange that takes a lock
    MarkEnter,    // first instruction of a critical section
    MarkLeave,    // store that frees the lock
    MarkHandoff,  // load of a flag that another thread sets
    MarkCase      // instruction whose predicated threads are counted
  } mark_e;

  typedef enum int unsigned {
    CheckAlone,
    CheckShared,
    CheckFault
  } check_kind_e;

  typedef enum int unsigned {
    CountDivergent,
    CountBreaks,
    CountExitRelease,
    CountHandovers,
    CountWarpsync,
    CountHandoffs,
    CountTargets,
    CountSingle,
    CountYields,
    CountFaults
  } counter_e;

  // Forms of path check, each named in its own error lines
  typedef enum int unsigned {
    FormGroup,      // a response against the threads' own state
    FormSync,       // a thread leaves WARPSYNC before its sync set arrives
    FormDone,       // a done response
    FormFault,      // a fault response, or the lack of one
    FormEnd,        // the run never ends, or a response follows its end
    FormPath,       // path of a thread against its run alone
    FormCollapsed,  // the same with spin iterations dropped
    FormRegisters,  // final registers against the run alone
    FormMemory,     // final memory
    FormExclusion,  // one thread at a time in a critical section
    FormEntries     // one critical-section entry per thread
  } path_form_e;

  function automatic string form_name(path_form_e form);
    case (form)
      FormGroup:     return "group";
      FormSync:      return "sync";
      FormDone:      return "done";
      FormFault:     return "fault";
      FormEnd:       return "end";
      FormPath:      return "path";
      FormCollapsed: return "collapsed";
      FormRegisters: return "registers";
      FormMemory:    return "memory";
      FormExclusion: return "exclusion";
      default:       return "entries";
    endcase
  endfunction

  // Registers are per thread and the memory is shared by the warp. Inside the
  // executor a PC is an instruction index, and pc_of() gives the byte PC.
  typedef struct {
    instr_kind_e  kind;
    simt_op_e     op;
    cmp_e         cmp;
    int unsigned  dst;
    int unsigned  src_a;
    int unsigned  src_b;
    bit           use_imm;
    int           imm;
    int           pred;
    bit           pred_not;
    int unsigned  barrier;
    thread_mask_t sync;
    int unsigned  target;
    mark_e        mark;
  } instr_t;

  typedef int unsigned index_queue_t[$];

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // Every executor draws from a generator of its own. $urandom(seed) reseeds
  // the calling process, which would make one warp's program depend on the
  // order in which the harness builds the others, and the two simulators
  // give different streams for it.
  class simt_rand;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 64'h1;
      repeat (8) void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int unsigned word();
      longint unsigned value;
      value = next();
      return value[63:32];
    endfunction

    function int unsigned below(int unsigned count);
      if (count == 0) return 0;
      return word() % count;
    endfunction
  endclass

  function automatic int unsigned lowest_thread(thread_mask_t mask);
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (mask[t]) return t;
    end
    return NumThreads;
  endfunction

  function automatic int unsigned random_thread(simt_rand rng, thread_mask_t mask);
    int unsigned pick;
    pick = rng.below($countones(mask));
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (mask[t]) begin
        if (pick == 0) return t;
        pick--;
      end
    end
    return NumThreads;
  endfunction

  // ==========================================================================
  // Program base class
  // ==========================================================================

  virtual class simt_program;
    string        name;
    check_kind_e  check_kind;
    counter_e     counter;
    instr_t       code[$];
    thread_mask_t launched;
    string        owner;
    int           init_regs[NumThreads][NumRegs];
    int           init_mem[MemWords];
    int unsigned  errors;

    protected int          labels[string];
    protected int unsigned fix_index[$];
    protected string       fix_label[$];

    function new(string label, check_kind_e check, counter_e count_kind);
      name       = label;
      owner      = label;
      check_kind = check;
      counter    = count_kind;
      errors     = 0;
      launched   = '0;
      foreach (init_regs[t, r]) init_regs[t][r] = (r == RegTid) ? t : 0;
      foreach (init_mem[a]) init_mem[a] = 0;
    endfunction

    pure virtual function void build();

    pure virtual function void init_data(simt_rand rng);

    // Final memory that the program leaves on every correct schedule
    virtual function void expected_memory(output int mem[MemWords]);
      mem = init_mem;
    endfunction

    virtual function int unsigned check_memory(int mem[MemWords]);
      int expected[MemWords];
      expected_memory(expected);
      return compare_memory(expected, mem);
    endfunction

    function void prepare(thread_mask_t mask, simt_rand rng);
      launched = mask;
      build();
      resolve();
      init_data(rng);
    endfunction

    function void error(string text);
      errors++;
      $display("ERROR program %s: %s", name, text);
    endfunction

    protected function void memory_error(string text);
      $display("ERROR path check %s: %s: %s", form_name(FormMemory), owner, text);
    endfunction

    function bit has_mark(mark_e mark);
      foreach (code[i]) begin
        if (code[i].mark == mark) return 1;
      end
      return 0;
    endfunction

    protected function int unsigned compare_memory(int expected[MemWords], int actual[MemWords]);
      int unsigned failures;
      failures = 0;
      foreach (expected[a]) begin
        if (expected[a] != actual[a]) begin
          failures++;
          memory_error($sformatf("memory word %0d is %0d, expected %0d", a, actual[a],
                                 expected[a]));
        end
      end
      return failures;
    endfunction

    protected function int label_index(string label_name);
      if (!labels.exists(label_name)) begin
        error($sformatf("no label %s", label_name));
        return 0;
      end
      return labels[label_name];
    endfunction

    // ========================================================================
    // Assembly
    // ========================================================================

    function void label(string label_name);
      if (labels.exists(label_name)) error($sformatf("label %s defined twice", label_name));
      labels[label_name] = code.size();
    endfunction

    protected function instr_t blank(instr_kind_e kind);
      instr_t instr;
      instr.kind     = kind;
      instr.op       = OpBra;
      instr.cmp      = CmpEq;
      instr.dst      = 0;
      instr.src_a    = 0;
      instr.src_b    = 0;
      instr.use_imm  = 0;
      instr.imm      = 0;
      instr.pred     = NoPred;
      instr.pred_not = 0;
      instr.barrier  = 0;
      instr.sync     = '0;
      instr.target   = 0;
      instr.mark     = MarkNone;
      return instr;
    endfunction

    protected function void add(instr_t instr);
      if (instr.kind != InstrControl && instr.kind != InstrStore && instr.dst == RegZero) begin
        error($sformatf("instruction %0d writes the zero register", code.size()));
      end
      if (instr.kind == InstrControl && instr.barrier >= NumBarriers) begin
        error($sformatf("instruction %0d names barrier %0d", code.size(), instr.barrier));
      end
      code.push_back(instr);
    endfunction

    protected function void fix(string label_name);
      fix_index.push_back(code.size() - 1);
      fix_label.push_back(label_name);
    endfunction

    protected function void resolve();
      instr_t instr;
      foreach (fix_index[k]) begin
        instr = code[fix_index[k]];
        if (instr.kind == InstrSet) instr.imm = label_index(fix_label[k]);
        else instr.target = label_index(fix_label[k]);
        code[fix_index[k]] = instr;
      end
    endfunction

    function void mark(mark_e role);
      instr_t instr;
      instr = code[code.size()-1];
      instr.mark = role;
      code[code.size()-1] = instr;
    endfunction

    function void op_set(int unsigned rd, int value);
      instr_t instr;
      instr     = blank(InstrSet);
      instr.dst = rd;
      instr.imm = value;
      add(instr);
    endfunction

    function void op_set_label(int unsigned rd, string label_name);
      op_set(rd, 0);
      fix(label_name);
    endfunction

    function void op_alu(instr_kind_e kind, int unsigned rd, int unsigned ra, int unsigned rb);
      instr_t instr;
      instr       = blank(kind);
      instr.dst   = rd;
      instr.src_a = ra;
      instr.src_b = rb;
      add(instr);
    endfunction

    function void op_alu_imm(instr_kind_e kind, int unsigned rd, int unsigned ra, int value);
      instr_t instr;
      instr         = blank(kind);
      instr.dst     = rd;
      instr.src_a   = ra;
      instr.use_imm = 1;
      instr.imm     = value;
      add(instr);
    endfunction

    function void op_cmp(cmp_e cmp, int unsigned rd, int unsigned ra, int unsigned rb);
      instr_t instr;
      instr       = blank(InstrCmp);
      instr.cmp   = cmp;
      instr.dst   = rd;
      instr.src_a = ra;
      instr.src_b = rb;
      add(instr);
    endfunction

    function void op_cmp_imm(cmp_e cmp, int unsigned rd, int unsigned ra, int value);
      instr_t instr;
      instr         = blank(InstrCmp);
      instr.cmp     = cmp;
      instr.dst     = rd;
      instr.src_a   = ra;
      instr.use_imm = 1;
      instr.imm     = value;
      add(instr);
    endfunction

    function void op_load(int unsigned rd, int unsigned ra, int offset);
      instr_t instr;
      instr       = blank(InstrLoad);
      instr.dst   = rd;
      instr.src_a = ra;
      instr.imm   = offset;
      add(instr);
    endfunction

    function void op_store(int unsigned ra, int offset, int unsigned rb);
      instr_t instr;
      instr       = blank(InstrStore);
      instr.src_a = ra;
      instr.src_b = rb;
      instr.imm   = offset;
      add(instr);
    endfunction

    function void op_xchg(int unsigned rd, int unsigned ra, int offset, int unsigned rb);
      instr_t instr;
      instr       = blank(InstrXchg);
      instr.dst   = rd;
      instr.src_a = ra;
      instr.src_b = rb;
      instr.imm   = offset;
      add(instr);
    endfunction

    protected function instr_t control(simt_op_e op, int pred, bit pred_not);
      instr_t instr;
      instr          = blank(InstrControl);
      instr.op       = op;
      instr.pred     = pred;
      instr.pred_not = pred_not;
      return instr;
    endfunction

    function void op_bra(string label_name, int pred = NoPred, bit pred_not = 0);
      add(control(OpBra, pred, pred_not));
      fix(label_name);
    endfunction

    function void op_brx(int unsigned rt, int pred = NoPred);
      instr_t instr;
      instr       = control(OpBrx, pred, 0);
      instr.src_a = rt;
      add(instr);
    endfunction

    function void op_bssy(int unsigned b);
      instr_t instr;
      instr         = control(OpBssy, NoPred, 0);
      instr.barrier = b;
      add(instr);
    endfunction

    function void op_bsync(int unsigned b);
      instr_t instr;
      instr         = control(OpBsync, NoPred, 0);
      instr.barrier = b;
      add(instr);
    endfunction

    function void op_break(int unsigned b, int pred = NoPred);
      instr_t instr;
      instr         = control(OpBreak, pred, 0);
      instr.barrier = b;
      add(instr);
    endfunction

    function void op_warpsync(thread_mask_t mask);
      instr_t instr;
      instr      = control(OpWarpsync, NoPred, 0);
      instr.sync = mask;
      add(instr);
    endfunction

    function void op_yield();
      add(control(OpYield, NoPred, 0));
    endfunction

    function void op_exit(int pred = NoPred);
      add(control(OpExit, pred, 0));
    endfunction
  endclass

  // ==========================================================================
  // Register and memory state of one warp
  // ==========================================================================

  class simt_machine;
    int regs[NumThreads][NumRegs];
    int mem[MemWords];
    int writer[MemWords];

    function new(simt_program prog);
      regs = prog.init_regs;
      mem  = prog.init_mem;
      foreach (writer[a]) writer[a] = NoWriter;
    endfunction

    function bit predicate(int unsigned thread, instr_t instr);
      if (instr.pred == NoPred) return 1;
      return (regs[thread][instr.pred] != 0) ^ instr.pred_not;
    endfunction

    // Returns 0 when the address is outside the memory
    function bit execute(int unsigned thread, instr_t instr, output int value,
                         output int last_writer);
      int a;
      int b;
      int address;
      a           = regs[thread][instr.src_a];
      b           = instr.use_imm ? instr.imm : regs[thread][instr.src_b];
      value       = 0;
      last_writer = NoWriter;

      case (instr.kind)
        InstrSet: regs[thread][instr.dst] = instr.imm;
        InstrAdd: regs[thread][instr.dst] = a + b;
        InstrSub: regs[thread][instr.dst] = a - b;
        InstrMul: regs[thread][instr.dst] = a * b;
        InstrAnd: regs[thread][instr.dst] = a & b;
        InstrXor: regs[thread][instr.dst] = a ^ b;
        InstrShr: regs[thread][instr.dst] = int'($unsigned(a) >> b);
        InstrCmp: begin
          case (instr.cmp)
            CmpEq:   regs[thread][instr.dst] = int'(a == b);
            CmpNe:   regs[thread][instr.dst] = int'(a != b);
            CmpLt:   regs[thread][instr.dst] = int'(a < b);
            default: regs[thread][instr.dst] = int'(a >= b);
          endcase
        end
        InstrLoad, InstrStore, InstrXchg: begin
          address = a + instr.imm;
          if (address < 0 || address >= int'(MemWords)) return 0;
          value       = mem[address];
          last_writer = writer[address];
          if (instr.kind != InstrStore) regs[thread][instr.dst] = value;
          if (instr.kind != InstrLoad) begin
            mem[address]    = b;
            writer[address] = thread;
          end
        end
        default: ;
      endcase
      return 1;
    endfunction
  endclass

  // ==========================================================================
  // Programs
  // ==========================================================================

  // Nested if-else on three bits of a per-thread value
  class prog_nested_if extends simt_program;
    function new();
      super.new("nested_if", CheckAlone, CountDivergent);
    endfunction

    virtual function void build();
      op_bssy(0);
      op_alu_imm(InstrAnd, 3, RegData, 1);
      op_cmp_imm(CmpEq, 4, 3, 0);
      op_bra("even", 4);

      // Odd values
      op_alu_imm(InstrAdd, 5, 5, 10);
      op_bssy(1);
      op_alu_imm(InstrAnd, 3, RegData, 2);
      op_cmp_imm(CmpNe, 4, 3, 0);
      op_bra("odd_high", 4);
      op_alu_imm(InstrAdd, 5, 5, 100);
      op_bssy(3);
      op_alu_imm(InstrAnd, 3, RegData, 8);
      op_cmp_imm(CmpNe, 4, 3, 0);
      op_bra("odd_low_set", 4);
      op_alu_imm(InstrMul, 5, 5, 3);
      op_bra("odd_low_join");
      label("odd_low_set");
      op_alu_imm(InstrXor, 5, 5, 'h55);
      label("odd_low_join");
      op_bsync(3);
      op_bra("odd_join");
      label("odd_high");
      op_alu_imm(InstrAdd, 5, 5, 200);
      label("odd_join");
      op_bsync(1);
      op_alu_imm(InstrAdd, 5, 5, 1);
      op_bra("join");

      // Even values
      label("even");
      op_alu_imm(InstrAdd, 5, 5, 20);
      op_bssy(2);
      op_alu_imm(InstrAnd, 3, RegData, 4);
      op_cmp_imm(CmpNe, 4, 3, 0);
      op_bra("even_high", 4);
      op_alu_imm(InstrAdd, 5, 5, 300);
      op_bra("even_join");
      label("even_high");
      op_alu_imm(InstrAdd, 5, 5, 400);
      label("even_join");
      op_bsync(2);

      label("join");
      op_bsync(0);
      op_store(RegTid, MemOut, 5);
      op_exit();
    endfunction

    virtual function void init_data(simt_rand rng);
      thread_mask_t odd;
      int unsigned  pick;
      odd = '0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        init_regs[t][RegData] = int'(rng.word());
        odd[t]                = init_regs[t][RegData][0];
      end

      // Both sides of the first branch
      if ($countones(launched) > 1 && ((odd & launched) == '0 || (odd & launched) == launched))
      begin
        pick = random_thread(rng, launched);
        init_regs[pick][RegData] ^= 1;
      end
    endfunction

    virtual function void expected_memory(output int mem[MemWords]);
      int value;
      int data;
      mem = init_mem;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (!launched[t]) continue;
        data  = init_regs[t][RegData];
        value = 0;
        if (data[0]) begin
          value += 10;
          if (data[1]) begin
            value += 200;
          end else begin
            value += 100;
            if (data[3]) value ^= 'h55;
            else value *= 3;
          end
          value += 1;
        end else begin
          value += 20;
          value += data[2] ? 400 : 300;
        end
        mem[MemOut+t] = value;
      end
    endfunction
  endclass

  // Two nested loops with per-thread trip counts, left early by BREAK
  class prog_loop_break extends simt_program;
    function new();
      super.new("loop_break", CheckAlone, CountBreaks);
    endfunction

    virtual function void build();
      op_set(4, 0);
      op_set(6, 0);
      op_bssy(0);

      label("outer");
      op_bssy(1);
      op_set(5, 0);

      label("inner");
      op_alu(InstrAdd, 4, 4, 5);
      op_alu(InstrAdd, 7, RegAux, 6);
      op_cmp(CmpEq, 8, 5, 7);
      op_break(1, 8);
      mark(MarkCase);
      op_break(0, 8);
      op_bra("done", 8);
      op_alu_imm(InstrAdd, 5, 5, 1);
      op_cmp(CmpLt, 8, 5, RegData);
      op_bra("inner", 8);
      op_bsync(1);

      op_alu_imm(InstrMul, 4, 4, 3);
      op_alu_imm(InstrAdd, 6, 6, 1);
      op_cmp(CmpLt, 8, 6, 3);
      op_bra("outer", 8);
      op_bsync(0);

      label("done");
      op_store(RegTid, MemOut, 4);
      op_exit();
    endfunction

    // Inner trips in r1, break index in r2, outer trips in r3
    virtual function void init_data(simt_rand rng);
      int unsigned pick;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        init_regs[t][RegData] = 1 + rng.below(6);
        init_regs[t][RegAux]  = rng.below(10);
        init_regs[t][3]       = 1 + rng.below(3);
      end

      // At least one thread breaks in its first outer pass
      if (launched != '0) begin
        pick = random_thread(rng, launched);
        init_regs[pick][RegAux] = rng.below(init_regs[pick][RegData]);
      end
    endfunction

    virtual function void expected_memory(output int mem[MemWords]);
      int acc;
      int inner;
      bit broken;
      mem = init_mem;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (!launched[t]) continue;
        acc    = 0;
        broken = 0;
        for (int outer = 0; outer < init_regs[t][3] && !broken; outer++) begin
          inner = 0;
          do begin
            acc += inner;
            if (inner == init_regs[t][RegAux] + outer) broken = 1;
            else inner++;
          end while (!broken && inner < init_regs[t][RegData]);
          if (!broken) acc *= 3;
        end
        mem[MemOut+t] = acc;
      end
    endfunction
  endclass

  // Threads that exit inside a region release the others' BSYNC
  class prog_exit_region extends simt_program;
    function new();
      super.new("exit_region", CheckAlone, CountExitRelease);
    endfunction

    virtual function void build();
      op_alu_imm(InstrAdd, 4, RegAux, 0);
      op_bssy(0);
      op_cmp_imm(CmpEq, 3, RegData, 1);
      op_bra("leave_first", 3);
      op_alu_imm(InstrAdd, 4, 4, 7);
      op_bsync(0);

      op_bssy(1);
      op_cmp_imm(CmpEq, 3, RegData, 2);
      op_bra("leave_second", 3);
      op_alu_imm(InstrXor, 4, 4, 'h3c);
      op_bsync(1);
      op_store(RegTid, MemOut, 4);
      op_exit();

      label("leave_first");
      op_alu_imm(InstrMul, 4, 4, 5);
      op_alu_imm(InstrAnd, 3, RegAux, 1);
      op_bra("leave_first_odd", 3);
      op_store(RegTid, MemOut, 4);
      op_exit();
      label("leave_first_odd");
      op_alu_imm(InstrAdd, 4, 4, 1);
      op_store(RegTid, MemOut, 4);
      op_exit();

      label("leave_second");
      op_alu_imm(InstrSub, 4, 4, 9);
      op_store(RegTid, MemOut, 4);
      op_exit();
    endfunction

    // r1 is the region in which a thread exits (0 for none). The lowest
    // launched thread stays, so that the staying threads reach each BSYNC
    // first under both policies while no rotation is due.
    virtual function void init_data(simt_rand rng);
      int unsigned  first;
      thread_mask_t leavers;
      int unsigned  pick;
      first   = lowest_thread(launched);
      leavers = '0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        init_regs[t][RegAux] = rng.below(1000);
        case (rng.below(4))
          0, 1:    init_regs[t][RegData] = 1;
          2:       init_regs[t][RegData] = 2;
          default: init_regs[t][RegData] = 0;
        endcase
        if (t == first) init_regs[t][RegData] = 0;
        if (init_regs[t][RegData] == 1) leavers[t] = 1;
      end

      if ($countones(launched) > 1 && (leavers & launched) == '0) begin
        pick = random_thread(rng, launched & ~(thread_mask_t'(1) << first));
        init_regs[pick][RegData] = 1;
      end
    endfunction

    virtual function void expected_memory(output int mem[MemWords]);
      int value;
      mem = init_mem;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (!launched[t]) continue;
        value = init_regs[t][RegAux];
        if (init_regs[t][RegData] == 1) begin
          value *= 5;
          if (init_regs[t][RegAux][0]) value += 1;
        end else begin
          value += 7;
          if (init_regs[t][RegData] == 2) value -= 9;
          else value ^= 'h3c;
        end
        mem[MemOut+t] = value;
      end
    endfunction
  endclass

  // Spin lock taken inside a BSSY/BSYNC region, released after the BSYNC
  class prog_spin_lock extends simt_program;
    function new();
      super.new("spin_lock", CheckShared, CountHandovers);
    endfunction

    virtual function void build();
      op_bssy(0);
      label("spin");
      op_set(3, 1);
      op_xchg(4, RegZero, MemLock, 3);
      mark(MarkAcquire);
      op_cmp_imm(CmpNe, 5, 4, 0);
      op_bra("spin", 5);
      mark(MarkSpin);

      // Critical section, with the holder waiting at the BSYNC
      op_load(6, RegZero, MemCount);
      mark(MarkEnter);
      op_alu_imm(InstrAdd, 6, 6, 1);
      op_store(RegZero, MemCount, 6);
      op_load(7, RegZero, MemSum);
      op_alu(InstrAdd, 7, 7, RegData);
      op_store(RegZero, MemSum, 7);
      op_store(6, MemOrder - 1, RegTid);
      op_store(RegTid, MemOut, 6);
      op_bsync(0);
      op_set(3, 0);
      op_store(RegZero, MemLock, 3);
      mark(MarkLeave);
      op_exit();
    endfunction

    virtual function void init_data(simt_rand rng);
      for (int unsigned t = 0; t < NumThreads; t++) begin
        init_regs[t][RegData] = rng.below(1000);
      end
    endfunction

    // The order of the holders depends on the schedule, so the tickets are
    // checked to be a permutation, each matching its entry in the order list
    virtual function int unsigned check_memory(int mem[MemWords]);
      int           expected[MemWords];
      int unsigned  holders;
      int           sum;
      int unsigned  failures;
      int           ticket;

      expected = init_mem;
      holders  = $countones(launched);
      sum      = 0;
      failures = 0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (launched[t]) sum += init_regs[t][RegData];
      end
      expected[MemLock]  = 0;
      expected[MemCount] = holders;
      expected[MemSum]   = sum;

      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (!launched[t]) continue;
        ticket = mem[MemOut+t];
        if (ticket < 1 || ticket > int'(holders) || mem[MemOrder+ticket-1] != int'(t)) begin
          failures++;
          memory_error($sformatf("thread %0d holds ticket %0d, given to %0d in the order list", t,
                                 ticket,
                                 (ticket >= 1 && ticket <= int'(holders)) ?
                                 mem[MemOrder+ticket-1] : -1));
        end else begin
          expected[MemOut+t]          = ticket;
          expected[MemOrder+ticket-1] = t;
        end
      end
      return failures + compare_memory(expected, mem);
    endfunction
  endclass

  // Tree reduction over the warp with WARPSYNC between the steps
  class prog_warpsync_reduce extends simt_program;
    function new();
      super.new("warpsync_reduce", CheckShared, CountWarpsync);
    endfunction

    virtual function void build();
      string skip;
      op_store(RegTid, MemData, RegData);
      op_warpsync('1);
      for (int unsigned stride = NumThreads / 2; stride >= 1; stride /= 2) begin
        skip = $sformatf("skip_%0d", stride);
        op_cmp_imm(CmpLt, 3, RegTid, stride);
        op_bra(skip, 3, 1);
        op_load(4, RegTid, MemData);
        op_load(5, RegTid, MemData + stride);
        op_alu(InstrAdd, 4, 4, 5);
        op_store(RegTid, MemData, 4);
        label(skip);
        op_warpsync('1);
      end
      op_load(6, RegZero, MemData);
      op_store(RegTid, MemOut, 6);
      op_exit();
    endfunction

    virtual function void init_data(simt_rand rng);
      for (int unsigned t = 0; t < NumThreads; t++) begin
        init_regs[t][RegData] = rng.below(100000);
      end
    endfunction

    // Threads that were not launched add nothing and do not step
    virtual function void expected_memory(output int mem[MemWords]);
      int data[NumThreads];
      mem = init_mem;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        data[t] = launched[t] ? init_regs[t][RegData] : init_mem[MemData+t];
      end
      for (int unsigned stride = NumThreads / 2; stride >= 1; stride /= 2) begin
        for (int unsigned t = 0; t < stride; t++) begin
          if (launched[t]) data[t] += data[t+stride];
        end
      end
      for (int unsigned t = 0; t < NumThreads; t++) begin
        mem[MemData+t] = data[t];
        if (launched[t]) mem[MemOut+t] = data[0];
      end
    endfunction
  endclass

  // Two disjoint WARPSYNC sets split by BRX, with a flag from one to the other.
  // The launched threads take the roles 0 to 3 in turn: roles 0 and 1 form
  // set A and roles 2 and 3 set B, so the full mask gives sets of pairs
  // (0x33... and 0xcc...). Threads that were not launched are in both masks.
  class prog_warpsync_disjoint extends simt_program;
    thread_mask_t set_a;
    thread_mask_t set_b;
    int unsigned  rank_of[NumThreads];
    int unsigned  thread_of[NumThreads];
    int unsigned  ranks;

    function new();
      super.new("warpsync_disjoint", CheckShared, CountHandoffs);
    endfunction

    // Partner value after the sync, from the thread of the neighbouring rank
    protected function void finish();
      op_load(6, 12, MemData);
      op_alu(InstrAdd, 6, 6, RegData);
      op_store(RegTid, MemOut, 6);
      op_exit();
    endfunction

    virtual function void build();
      ranks = 0;
      set_a = ~launched;
      set_b = ~launched;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (!launched[t]) continue;
        rank_of[t]       = ranks;
        thread_of[ranks] = t;
        if (ranks % 4 < 2) set_a[t] = 1;
        else set_b[t] = 1;
        ranks++;
      end

      op_load(4, 3, MemTable);
      op_brx(4);

      // Role 0, first of set A
      label("first_a");
      op_store(RegTid, MemData, RegData);
      op_warpsync(set_a);
      finish();

      // Role 2, first of set B
      label("first_b");
      op_store(RegTid, MemData, RegData);
      op_warpsync(set_b);
      finish();

      // Role 1, sets its quad's flag after the sync of set A
      label("second_a");
      op_alu_imm(InstrMul, 7, RegData, 3);
      op_alu_imm(InstrAdd, 7, 7, 1);
      op_store(RegTid, MemData, RegData);
      op_warpsync(set_a);
      op_set(9, 1);
      op_store(11, MemFlag, 9);
      finish();

      // Role 3, spins on its quad's flag before the sync of set B
      label("second_b");
      label("wait_flag");
      op_load(9, 11, MemFlag);
      mark(MarkHandoff);
      op_cmp_imm(CmpEq, 10, 9, 0);
      op_bra("wait_flag", 10);
      mark(MarkSpin);
      op_store(RegTid, MemData, RegData);
      op_warpsync(set_b);
      finish();
    endfunction

    // Role in r3, quad in r11, partner in r12
    virtual function void init_data(simt_rand rng);
      init_mem[MemTable+0] = label_index("first_a");
      init_mem[MemTable+1] = label_index("second_a");
      init_mem[MemTable+2] = label_index("first_b");
      init_mem[MemTable+3] = label_index("second_b");
      for (int unsigned t = 0; t < NumThreads; t++) begin
        init_regs[t][RegData] = rng.below(100000);
        if (!launched[t]) continue;
        init_regs[t][3]  = rank_of[t] % 4;
        init_regs[t][11] = rank_of[t] / 4;
        init_regs[t][12] = ((rank_of[t] ^ 1) < ranks) ? thread_of[rank_of[t]^1] : t;
      end

      // A quad without its flag setter starts with the flag set
      for (int unsigned quad = 0; 4 * quad < ranks; quad++) begin
        if (4 * quad + 1 >= ranks) init_mem[MemFlag+quad] = 1;
      end
    endfunction

    virtual function void expected_memory(output int mem[MemWords]);
      int unsigned partner;
      mem = init_mem;
      for (int unsigned quad = 0; 4 * quad < ranks; quad++) begin
        mem[MemFlag+quad] = 1;
      end
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (!launched[t]) continue;
        partner        = init_regs[t][12];
        mem[MemData+t] = init_regs[t][RegData];
        mem[MemOut+t]  = init_regs[t][RegData] + init_regs[partner][RegData];
      end
    endfunction
  endclass

  // Calls and returns through BRX, with per-thread function pointers
  class prog_brx_call extends simt_program;
    function new();
      super.new("brx_call", CheckAlone, CountTargets);
    endfunction

    virtual function void build();
      op_alu_imm(InstrAdd, 4, RegAux, 0);
      op_set_label(13, "leaf");

      // Every thread calls through its own pointer
      op_bssy(0);
      op_alu_imm(InstrAnd, 3, RegData, 3);
      op_load(5, 3, MemTable);
      op_set_label(RegLink, "back_first");
      op_brx(5);
      label("back_first");
      op_bsync(0);

      // Some threads call a second time, the others fall through
      op_bssy(0);
      op_alu_imm(InstrShr, 3, RegData, 2);
      op_alu_imm(InstrAnd, 3, 3, 3);
      op_load(5, 3, MemTable);
      op_alu_imm(InstrShr, 6, RegData, 4);
      op_alu_imm(InstrAnd, 6, 6, 1);
      op_set_label(RegLink, "back_second");
      op_brx(5, 6);
      label("back_second");
      op_bsync(0);
      op_store(RegTid, MemOut, 4);
      op_exit();

      // Functions
      label("func_add");
      op_alu(InstrAdd, 4, 4, RegData);
      op_brx(RegLink);
      label("func_mul");
      op_alu_imm(InstrMul, 4, 4, 3);
      op_alu_imm(InstrAdd, 4, 4, 1);
      op_brx(RegLink);
      label("func_xor");
      op_alu_imm(InstrXor, 4, 4, 'h5a);
      op_brx(RegLink);
      label("func_nest");
      op_alu_imm(InstrAdd, 12, RegLink, 0);
      op_set_label(RegLink, "nest_back");
      op_brx(13);
      label("nest_back");
      op_alu_imm(InstrAdd, 4, 4, 2);
      op_brx(12);
      label("leaf");
      op_alu_imm(InstrSub, 4, 4, 5);
      op_brx(RegLink);
    endfunction

    virtual function void init_data(simt_rand rng);
      init_mem[MemTable+0] = label_index("func_add");
      init_mem[MemTable+1] = label_index("func_mul");
      init_mem[MemTable+2] = label_index("func_xor");
      init_mem[MemTable+3] = label_index("func_nest");
      for (int unsigned t = 0; t < NumThreads; t++) begin
        init_regs[t][RegData] = rng.below(32);
        init_regs[t][RegAux]  = rng.below(1000);
      end
    endfunction

    protected function int call(int unsigned func, int value, int data);
      case (func)
        0:       return value + data;
        1:       return value * 3 + 1;
        2:       return value ^ 'h5a;
        default: return value - 5 + 2;
      endcase
    endfunction

    virtual function void expected_memory(output int mem[MemWords]);
      int value;
      int data;
      mem = init_mem;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (!launched[t]) continue;
        data  = init_regs[t][RegData];
        value = call(data & 3, init_regs[t][RegAux], data);
        if (data[4]) value = call((data >> 2) & 3, value, data);
        mem[MemOut+t] = value;
      end
    endfunction
  endclass

  // BRX to one block per way, then a BRA tree over the bits of the way
  class prog_diverge extends simt_program;
    typedef enum int unsigned {
      StepNode,
      StepElse,
      StepJoin
    } step_e;

    typedef struct {
      step_e       step;
      int unsigned level;
      int unsigned prefix;
    } tree_step_t;

    int unsigned ways;
    int unsigned levels;

    function new(string label, int unsigned way_count);
      super.new(label, CheckAlone, CountSingle);
      ways   = way_count;
      levels = $clog2(way_count);
    endfunction

    protected function tree_step_t tree_step(step_e step, int unsigned level, int unsigned prefix);
      tree_step_t item;
      item.step   = step;
      item.level  = level;
      item.prefix = prefix;
      return item;
    endfunction

    // Depth first, with an explicit stack
    protected function void build_tree();
      tree_step_t stack[$];
      tree_step_t item;
      string      one_label;
      string      join_label;
      stack.push_back(tree_step(StepNode, 0, 0));
      while (stack.size() > 0) begin
        item = stack.pop_back();
        one_label  = $sformatf("tree_%0d_%0d_one", item.level, item.prefix);
        join_label = $sformatf("tree_%0d_%0d_join", item.level, item.prefix);
        case (item.step)
          StepNode: begin
            if (item.level == levels) begin
              op_alu_imm(InstrAdd, 4, 4, 5 * item.prefix + 2);
            end else begin
              op_bssy(item.level + 1);
              op_alu_imm(InstrShr, 5, RegData, item.level);
              op_alu_imm(InstrAnd, 5, 5, 1);
              op_bra(one_label, 5);
              stack.push_back(tree_step(StepJoin, item.level, item.prefix));
              stack.push_back(tree_step(StepElse, item.level, item.prefix));
              stack.push_back(tree_step(StepNode, item.level + 1, item.prefix));
            end
          end
          StepElse: begin
            op_bra(join_label);
            label(one_label);
            stack.push_back(tree_step(StepNode, item.level + 1,
                                      item.prefix | (1 << item.level)));
          end
          default: begin
            label(join_label);
            op_bsync(item.level + 1);
          end
        endcase
      end
    endfunction

    virtual function void build();
      if (ways > NumThreads || levels + 1 > NumBarriers) begin
        error($sformatf("needs %0d threads and %0d barriers", ways, levels + 1));
      end
      op_bssy(0);
      op_load(3, RegData, MemTable);
      op_brx(3);
      for (int unsigned way = 0; way < ways; way++) begin
        label($sformatf("way_%0d", way));
        op_alu_imm(InstrAdd, 4, 4, 3 * way + 1);
        op_bra("ways_join");
      end
      label("ways_join");
      op_bsync(0);
      build_tree();
      op_store(RegTid, MemOut, 4);
      op_exit();
    endfunction

    // r1 is a random permutation of the threads, folded onto the ways
    virtual function void init_data(simt_rand rng);
      int unsigned order[NumThreads];
      int unsigned pick;
      int unsigned swap;
      for (int unsigned way = 0; way < ways; way++) begin
        init_mem[MemTable+way] = label_index($sformatf("way_%0d", way));
      end
      foreach (order[t]) order[t] = t;
      for (int unsigned t = NumThreads - 1; t > 0; t--) begin
        pick        = rng.below(t + 1);
        swap        = order[t];
        order[t]    = order[pick];
        order[pick] = swap;
      end
      for (int unsigned t = 0; t < NumThreads; t++) begin
        init_regs[t][RegData] = order[t] % ways;
      end
    endfunction

    virtual function void expected_memory(output int mem[MemWords]);
      int way;
      mem = init_mem;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (!launched[t]) continue;
        way           = init_regs[t][RegData];
        mem[MemOut+t] = (3 * way + 1) + (5 * way + 2);
      end
    endfunction
  endclass

  // YIELD in a loop with per-thread trip counts
  class prog_yield_loop extends simt_program;
    function new();
      super.new("yield_loop", CheckAlone, CountYields);
    endfunction

    virtual function void build();
      op_set(4, 0);
      op_set(5, 0);
      op_bssy(0);
      label("loop");
      op_alu(InstrAdd, 4, 4, 5);
      op_alu(InstrXor, 4, 4, RegAux);
      op_yield();
      op_alu_imm(InstrAdd, 5, 5, 1);
      op_cmp(CmpLt, 6, 5, RegData);
      op_bra("loop", 6);
      op_bsync(0);
      op_store(RegTid, MemOut, 4);
      op_exit();
    endfunction

    virtual function void init_data(simt_rand rng);
      for (int unsigned t = 0; t < NumThreads; t++) begin
        init_regs[t][RegData] = 1 + rng.below(8);
        init_regs[t][RegAux]  = rng.below(1000);
      end
    endfunction

    virtual function void expected_memory(output int mem[MemWords]);
      int value;
      int count;
      mem = init_mem;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (!launched[t]) continue;
        value = 0;
        count = 0;
        do begin
          value = (value + count) ^ init_regs[t][RegAux];
          count++;
        end while (count < init_regs[t][RegData]);
        mem[MemOut+t] = value;
      end
    endfunction
  endclass

  // Two regions whose BSYNCs each half of the warp reaches in the other order
  class prog_misnested extends simt_program;
    function new();
      super.new("misnested", CheckFault, CountFaults);
    endfunction

    virtual function void build();
      op_bssy(0);
      op_bssy(1);
      op_alu_imm(InstrAnd, 3, RegData, 1);
      op_bra("other", 3);
      op_bsync(0);
      op_bsync(1);
      op_exit();
      label("other");
      op_bsync(1);
      op_bsync(0);
      op_exit();
    endfunction

    virtual function void init_data(simt_rand rng);
      thread_mask_t odd;
      int unsigned  pick;
      odd = '0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        init_regs[t][RegData] = rng.below(2);
        odd[t]                = init_regs[t][RegData][0];
      end
      if ($countones(launched) > 1 && ((odd & launched) == '0 || (odd & launched) == launched))
      begin
        pick = random_thread(rng, launched);
        init_regs[pick][RegData] ^= 1;
      end
    endfunction
  endclass

  // ==========================================================================
  // Program library
  // ==========================================================================

  function automatic simt_program make_program(string name);
    case (name)
      "nested_if": begin
        prog_nested_if prog = new();
        return prog;
      end
      "loop_break": begin
        prog_loop_break prog = new();
        return prog;
      end
      "exit_region": begin
        prog_exit_region prog = new();
        return prog;
      end
      "spin_lock": begin
        prog_spin_lock prog = new();
        return prog;
      end
      "warpsync_reduce": begin
        prog_warpsync_reduce prog = new();
        return prog;
      end
      "warpsync_disjoint": begin
        prog_warpsync_disjoint prog = new();
        return prog;
      end
      "brx_call": begin
        prog_brx_call prog = new();
        return prog;
      end
      "diverge32": begin
        prog_diverge prog = new(name, 32);
        return prog;
      end
      "diverge8": begin
        prog_diverge prog = new(name, 8);
        return prog;
      end
      "yield_loop": begin
        prog_yield_loop prog = new();
        return prog;
      end
      "misnested": begin
        prog_misnested prog = new();
        return prog;
      end
      default: return null;
    endcase
  endfunction

  // ==========================================================================
  // Executor
  // ==========================================================================

  class simt_exec;
    simt_program  prog;
    simt_machine  machine;
    simt_rand     rng;
    string        program_name;
    int unsigned  warp;
    thread_mask_t launched;
    pc_t          base;
    simt_launch_t launch;

    // Thread state as the program sees it
    int unsigned  thread_pc[NumThreads];
    thread_mask_t exited;
    thread_mask_t conv_wait;
    int unsigned  conv_barrier[NumThreads];
    thread_mask_t members[NumBarriers];
    thread_mask_t sync_wait;
    thread_mask_t sync_set[NumThreads];
    int unsigned  sync_arrivals[NumThreads];
    int unsigned  path[NumThreads][$];

    // Critical sections
    thread_mask_t in_section;
    int unsigned  entries[NumThreads];
    bit           lock_taken;

    // Fairness limit and counter, and whether the last event's pass rotated
    int unsigned  limit;
    int unsigned  counter;
    bit           due;

    // Run
    bit           done_seen;
    bit           fault_seen;
    bit           aborted;
    bit           after_exit;
    int unsigned  errors;
    int unsigned  program_errors;
    int unsigned  cases;
    bit           targets_seen[int unsigned];

    function new(string name, int unsigned warp, logic [NumThreads-1:0] mask,
                 int unsigned seed);
      this.warp      = warp;
      program_name   = name;
      launched       = mask;
      rng            = new({32'(seed), 32'(warp)});
      base           = (pc_t'(1) << BaseShift) | (pc_t'(warp) << WarpShift);
      exited         = ~mask;
      conv_wait      = '0;
      sync_wait      = '0;
      in_section     = '0;
      lock_taken     = 0;
      counter        = 0;
      due            = 0;
      done_seen      = 0;
      fault_seen     = 0;
      aborted        = 0;
      after_exit     = 0;
      errors         = 0;
      program_errors = 0;
      cases          = 0;
      foreach (thread_pc[t]) begin
        thread_pc[t]     = 0;
        conv_barrier[t]  = 0;
        sync_set[t]      = '0;
        sync_arrivals[t] = 0;
        entries[t]       = 0;
      end
      foreach (members[b]) members[b] = '0;

      // The harness writes this limit to CTRL before the first launch and
      // keeps it for the whole run, with the same default
      if (!$value$plusargs("limit=%d", limit)) limit = LimitMax;
      if (limit < 1 || limit > LimitMax) begin
        program_error($sformatf("fairness limit %0d is outside 1 to %0d", limit, LimitMax));
      end

      prog = make_program(name);
      if (prog == null) begin
        program_error("no such program");
        aborted = 1;
      end else begin
        prog.owner = $sformatf("warp %0d %s", warp, name);
        prog.prepare(mask, rng);
        errors += prog.errors;
        if (prog.code.size() << InstrShift > (1 << WarpShift)) begin
          program_error($sformatf("%0d instructions do not fit the code space",
                                  prog.code.size()));
        end
        if (errors != 0) aborted = 1;
        machine = new(prog);
      end

      launch.warp = simt_warp_t'(warp);
      launch.pc   = base | pc_t'(rng.below(1 << InstrShift));
      launch.mask = mask;
    endfunction

    function simt_launch_t launch_request();
      return launch;
    endfunction

    function bit finished();
      return done_seen || fault_seen || aborted;
    endfunction

    function bit faulted();
      return fault_seen;
    endfunction

    function int unsigned case_count();
      return cases;
    endfunction

    protected function void report(path_form_e form, string text);
      errors++;
      $display("ERROR path check %s: warp %0d %s: %s", form_name(form), warp, program_name, text);
    endfunction

    // The program or the executor itself is at fault, not the unit
    protected function void program_error(string text);
      errors++;
      program_errors++;
      $display("ERROR program check: warp %0d %s: %s", warp, program_name, text);
    endfunction

    protected function pc_t pc_of(int unsigned index);
      return base + pc_t'(index << InstrShift);
    endfunction

    protected function bit index_of(pc_t pc, output int unsigned index);
      pc_t offset;
      offset = pc - base;
      index  = offset >> InstrShift;
      return pc[InstrShift-1:0] == '0 && pc >= base && index < prog.code.size();
    endfunction

    // Two draws in a fixed order, for fields of up to 64 bits
    protected function longint unsigned garbage();
      longint unsigned value;
      value = rng.word();
      value = (value << 32) | rng.word();
      return value;
    endfunction

    protected function pc_t garbage_pc();
      return pc_t'(garbage());
    endfunction

    protected function thread_mask_t garbage_mask();
      return thread_mask_t'(garbage());
    endfunction

    // ========================================================================
    // Responses
    // ========================================================================

    function bit on_response(simt_resp_t resp, output simt_event_t ev);
      ev = '0;
      if (finished()) begin
        if (!aborted) report(FormEnd, "response after the end of the run");
        return 0;
      end
      if (resp.warp != simt_warp_t'(warp)) begin
        report(FormGroup, $sformatf("response for warp %0d", resp.warp));
        aborted = 1;
        return 0;
      end

      case (resp.kind)
        RespGroup: return run_group(resp, ev);
        RespDone: begin
          done_seen = 1;
          if (resp.pc != '0 || resp.mask != '0) begin
            report(FormDone, $sformatf("done with PC %h and mask %h", resp.pc, resp.mask));
          end
          if (exited != '1) begin
            report(FormDone, $sformatf("done while threads %h have not exited", ~exited));
          end
          return 0;
        end
        RespFault: begin
          fault_seen = 1;
          if (prog.counter == CountFaults) cases++;
          if (resp.pc != '0 || resp.mask != '0) begin
            report(FormFault, $sformatf("fault with PC %h and mask %h", resp.pc, resp.mask));
          end
          if ((~exited & ~conv_wait & ~sync_wait) != '0) begin
            report(FormFault, $sformatf("fault while threads %h are ready",
                                        ~exited & ~conv_wait & ~sync_wait));
          end
          if (exited == '1) report(FormFault, "fault after every thread has exited");
          return 0;
        end
        default: begin
          report(FormGroup, $sformatf("response kind %0d", resp.kind));
          aborted = 1;
          return 0;
        end
      endcase
    endfunction

    // A wrong group is reported and then run as the fetch side would run it,
    // every thread of the mask from the group's PC, so that the later checks
    // see what it does. Only a group that cannot be run stops the warp.
    protected function bit run_group(simt_resp_t resp, output simt_event_t ev);
      thread_mask_t group;
      thread_mask_t here;
      int unsigned  index;
      int unsigned  steps;
      int unsigned  program_before;

      ev             = '0;
      group          = resp.mask;
      program_before = program_errors;

      // The group against the threads' own state
      if (group == '0) report(FormGroup, "group with an empty mask");
      if ((group & exited) != '0) begin
        report(FormGroup, $sformatf("group %h holds exited threads %h", group, group & exited));
      end
      if (!index_of(resp.pc, index)) begin
        report(FormGroup, $sformatf("group PC %h is outside the program", resp.pc));
        aborted = 1;
        return 0;
      end
      here = '0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (exited[t]) continue;
        if (thread_pc[t] == index) here[t] = 1;
        else if (group[t]) begin
          report(FormGroup, $sformatf("thread %0d in group at PC %h is at PC %h", t, resp.pc,
                                      pc_of(thread_pc[t])));
        end
      end
      check_barriers(group, resp.pc);
      if ((here & ~conv_wait & ~sync_wait & ~group) != '0) begin
        report(FormGroup, $sformatf("ready threads %h at PC %h are left out of group %h",
                                    here & ~conv_wait & ~sync_wait & ~group, resp.pc, group));
      end
      check_sync(group);
      if (group == '0) begin
        aborted = 1;
        return 0;
      end

      if (prog.counter == CountSingle && $countones(group) == 1) cases++;
      if (prog.counter == CountExitRelease && after_exit && index > 0
          && prog.code[index-1].kind == InstrControl && prog.code[index-1].op == OpBsync) begin
        cases++;
      end

      // The fetch side runs the mask from the group's PC
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (group[t]) thread_pc[t] = index;
      end
      exited    &= ~group;
      conv_wait &= ~group;
      sync_wait &= ~group;

      // Straight-line instructions in lock step, in thread order
      steps = 0;
      while (prog.code[index].kind != InstrControl) begin
        for (int unsigned t = 0; t < NumThreads; t++) begin
          if (!group[t]) continue;
          path[t].push_back(index);
          execute_data(t, index);
        end
        index++;
        steps++;
        if (index >= prog.code.size() || steps > StepLimit) begin
          program_error($sformatf("no control instruction after PC %h", resp.pc));
        end
        if (program_errors != program_before) begin
          aborted = 1;
          return 0;
        end
      end

      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (group[t]) path[t].push_back(index);
      end
      ev = issue_control(index, group);
      if (program_errors != program_before) begin
        aborted = 1;
        return 0;
      end
      return 1;
    endfunction

    // A thread that waits at a convergence barrier joins a group only once
    // the barrier has released. Releases by rule are applied when the event
    // is issued, so what is left is an early release, which needs a rotation.
    // Every pass that gives a group rotates exactly when a rotation is due,
    // because a group needs a ready thread and a ready thread is a candidate.
    // The leader of an early release joins the group, so the group names the
    // barrier, and the other threads waiting there leave it with the leader.
    protected function void check_barriers(thread_mask_t group, pc_t pc);
      thread_mask_t joined;
      thread_mask_t early;
      int unsigned  barrier;
      string        why;

      joined = group & conv_wait;
      early  = '0;
      if (joined == '0) return;
      barrier = conv_barrier[lowest_thread(joined)];
      if (due) early = waiting_at(barrier);

      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (!joined[t] || early[t]) continue;
        why = due ? $sformatf("while barrier %0d releases early", barrier) :
                    $sformatf("for threads %h, and no rotation is due",
                              missing_at(conv_barrier[t]));
        report(FormGroup, $sformatf("thread %0d in group at PC %h waits at barrier %0d %s", t, pc,
                                    conv_barrier[t], why));
      end

      conv_wait        &= ~early;
      members[barrier] &= ~early;
    endfunction

    protected function thread_mask_t waiting_at(int unsigned barrier);
      thread_mask_t waiting;
      waiting = '0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (conv_wait[t] && conv_barrier[t] == barrier) waiting[t] = 1;
      end
      return waiting;
    endfunction

    protected function thread_mask_t missing_at(int unsigned barrier);
      return members[barrier] & ~waiting_at(barrier) & ~exited;
    endfunction

    // Releases by rule, after the event of the pass
    protected function void release_barriers();
      thread_mask_t waiting;
      for (int unsigned b = 0; b < NumBarriers; b++) begin
        waiting = waiting_at(b);
        if (waiting != '0 && missing_at(b) == '0) conv_wait &= ~waiting;
      end
    endfunction

    // A thread leaves the sync barrier only after every thread of its sync
    // mask has arrived as often as it has, or has exited. Every sync set of
    // the programs meets the same number of times.
    protected function void check_sync(thread_mask_t group);
      thread_mask_t early;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (!(group[t] && sync_wait[t])) continue;
        early = '0;
        for (int unsigned u = 0; u < NumThreads; u++) begin
          if (sync_set[t][u] && !exited[u] && sync_arrivals[u] < sync_arrivals[t]) early[u] = 1;
        end
        if (early != '0) begin
          report(FormSync, $sformatf("thread %0d left WARPSYNC %0d before threads %h arrived",
                                     t, sync_arrivals[t], early));
        end
      end
    endfunction

    protected function void execute_data(int unsigned thread, int unsigned index);
      instr_t instr;
      int     value;
      int     last_writer;
      instr = prog.code[index];
      if (!machine.execute(thread, instr, value, last_writer)) begin
        program_error($sformatf("thread %0d at PC %h addresses outside the memory", thread,
                                pc_of(index)));
        return;
      end

      case (instr.mark)
        MarkEnter: begin
          if (in_section != '0) begin
            report(FormExclusion, $sformatf(
                   "thread %0d enters its critical section while %h are inside", thread,
                   in_section));
          end
          in_section[thread] = 1;
          entries[thread]++;
        end
        MarkLeave: begin
          if (!in_section[thread]) begin
            report(FormExclusion, $sformatf("thread %0d leaves a section it is not in", thread));
          end
          in_section[thread] = 0;
        end
        MarkAcquire: begin
          if (value == 0) begin
            if (lock_taken && prog.counter == CountHandovers) cases++;
            lock_taken = 1;
          end
        end
        MarkHandoff: begin
          if (value != 0 && last_writer != NoWriter && last_writer != int'(thread)
              && prog.counter == CountHandoffs) begin
            cases++;
          end
        end
        default: ;
      endcase
    endfunction

    // ========================================================================
    // Events
    // ========================================================================

    // Fields that the operation does not name carry random values, and so do
    // the predicate bits outside the group and the PCs' low bits
    protected function simt_event_t issue_control(int unsigned index, thread_mask_t group);
      simt_event_t  ev;
      instr_t       instr;
      thread_mask_t taken;
      int           target;
      int unsigned  fall;

      instr = prog.code[index];
      fall  = index + 1;
      taken = '0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (group[t] && machine.predicate(t, instr)) taken[t] = 1;
      end

      ev.warp    = simt_warp_t'(warp);
      ev.op      = instr.op;
      ev.pc      = pc_of(index) | pc_t'(rng.below(1 << InstrShift));
      ev.barrier = barrier_t'(rng.word());
      ev.target  = garbage_pc();
      ev.pred    = (instr.op == OpYield) ? garbage_mask() : (taken | (garbage_mask() & ~group));
      ev.sync    = (instr.op == OpWarpsync) ? instr.sync : garbage_mask();
      if (instr.op inside {OpBssy, OpBsync, OpBreak}) ev.barrier = barrier_t'(instr.barrier);
      if (instr.op == OpBra) ev.target = pc_of(instr.target) | pc_t'(rng.below(1 << InstrShift));

      for (int unsigned t = 0; t < NumThreads; t++) begin
        ev.targets[t] = garbage_pc();
        if (!group[t]) continue;
        thread_pc[t] = fall;
        case (instr.op)
          OpBra: if (taken[t]) thread_pc[t] = instr.target;
          OpBrx: begin
            if (taken[t]) begin
              target = machine.regs[t][instr.src_a];
              if (target < 0 || target >= int'(prog.code.size())) begin
                program_error($sformatf("thread %0d branches to instruction %0d", t, target));
              end else begin
                thread_pc[t]              = target;
                ev.targets[t]             = pc_of(target) | pc_t'(rng.below(1 << InstrShift));
                targets_seen[target]      = 1;
              end
            end
          end
          OpBsync: begin
            if (taken[t] && members[instr.barrier][t]) begin
              conv_wait[t]    = 1;
              conv_barrier[t] = instr.barrier;
            end
          end
          OpWarpsync: begin
            if (taken[t] && instr.sync[t]) begin
              sync_wait[t] = 1;
              sync_set[t]  = instr.sync;
              sync_arrivals[t]++;
            end
          end
          OpExit: begin
            if (taken[t]) begin
              exited[t] = 1;
              if (in_section[t]) begin
                report(FormExclusion, $sformatf("thread %0d exits inside its critical section", t));
              end
            end
          end
          default: ;
        endcase
      end

      // Member masks, releases and the fairness counter of the pass
      if (instr.op == OpBssy) members[instr.barrier] = taken;
      if (instr.op == OpBreak) members[instr.barrier] &= ~taken;
      release_barriers();
      due     = instr.op == OpYield || counter + 1 >= limit;
      counter = due ? 0 : counter + 1;

      // Case counters
      case (prog.counter)
        CountDivergent: if (instr.op == OpBra && taken != '0 && taken != group) cases++;
        CountBreaks: if (instr.op == OpBreak && instr.mark == MarkCase) cases += $countones(taken);
        CountWarpsync: if (instr.op == OpWarpsync) cases++;
        CountTargets: cases = targets_seen.num();
        CountYields: if (instr.op == OpYield) cases++;
        default: ;
      endcase
      after_exit = (instr.op == OpExit);
      return ev;
    endfunction

    // ========================================================================
    // Path checks
    // ========================================================================

    // Every check here runs even after an earlier error or a run that was
    // cut short, so that the log lists each form that a fault trips
    function int unsigned check();
      int unsigned failures;
      failures = errors;
      if (prog == null) return failures;
      if (!done_seen && !fault_seen) begin
        report(FormEnd, "the run did not end with done or fault");
        failures++;
      end

      if (prog.check_kind == CheckFault) begin
        if (done_seen) begin
          report(FormFault, "the run ended with done, expected a fault");
          failures++;
        end
        return failures;
      end
      if (fault_seen) begin
        report(FormFault, "the run ended with a fault");
        failures++;
      end

      failures += check_paths();
      failures += prog.check_memory(machine.mem);
      if (prog.has_mark(MarkEnter)) begin
        for (int unsigned t = 0; t < NumThreads; t++) begin
          if (launched[t] && entries[t] != 1) begin
            report(FormEntries, $sformatf("thread %0d entered its critical section %0d times", t,
                                          entries[t]));
            failures++;
          end
        end
      end
      return failures;
    endfunction

    protected function int unsigned check_paths();
      int unsigned  failures;
      index_queue_t seen;
      index_queue_t expected;
      int           alone_regs[NumRegs];
      int unsigned  length;
      path_form_e   form;

      // Threads of a shared program may spin, so their paths are collapsed
      form     = (prog.check_kind == CheckAlone) ? FormPath : FormCollapsed;
      failures = 0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (!launched[t]) begin
          if (path[t].size() != 0) begin
            report(form, $sformatf("thread %0d ran without being launched", t));
            failures++;
          end
          continue;
        end

        seen = collapse(t);
        if (!run_alone(t, expected, alone_regs)) begin
          failures++;
          continue;
        end
        length = (seen.size() < expected.size()) ? seen.size() : expected.size();
        for (int unsigned i = 0; i <= length; i++) begin
          if (i == length && seen.size() == expected.size()) break;
          if (i == length || seen[i] != expected[i]) begin
            report(form, $sformatf("thread %0d path differs at step %0d: PC %s, expected %s", t,
                                   i, (i < seen.size()) ? $sformatf("%h", pc_of(seen[i])) : "none",
                                   (i < expected.size()) ? $sformatf("%h", pc_of(expected[i])) :
                                   "none"));
            failures++;
            break;
          end
        end

        if (prog.check_kind == CheckAlone) begin
          for (int unsigned r = 0; r < NumRegs; r++) begin
            if (alone_regs[r] != machine.regs[t][r]) begin
              report(FormRegisters, $sformatf("thread %0d ends with r%0d = %0d, alone %0d", t, r,
                                              machine.regs[t][r], alone_regs[r]));
              failures++;
            end
          end
        end
      end
      return failures;
    endfunction

    // Drops every iteration of a spin loop that ended in its back edge
    protected function index_queue_t collapse(int unsigned thread);
      index_queue_t result;
      instr_t       instr;
      int unsigned  index;
      result = {};
      for (int unsigned i = 0; i < path[thread].size(); i++) begin
        index = path[thread][i];
        instr = prog.code[index];
        if (instr.mark == MarkSpin && i + 1 < path[thread].size()
            && path[thread][i+1] == instr.target) begin
          while (result.size() > 0 && result[result.size()-1] != instr.target) begin
            void'(result.pop_back());
          end
          if (result.size() > 0) void'(result.pop_back());
          continue;
        end
        result.push_back(index);
      end
      return result;
    endfunction

    // The thread on its own: barriers fall through and spin loops leave at
    // once, as if every other thread had already done its part
    protected function bit run_alone(int unsigned thread, output index_queue_t alone_path,
                                     output int alone_regs[NumRegs]);
      simt_machine alone;
      instr_t      instr;
      int unsigned index;
      int          target;
      int          value;
      int          last_writer;

      alone      = new(prog);
      alone_path = {};
      index      = 0;
      foreach (alone_regs[r]) alone_regs[r] = 0;
      for (int unsigned steps = 0; steps < AloneLimit; steps++) begin
        if (index >= prog.code.size()) break;
        instr = prog.code[index];
        alone_path.push_back(index);
        if (instr.kind != InstrControl) begin
          if (!alone.execute(thread, instr, value, last_writer)) break;
          index++;
          continue;
        end

        case (instr.op)
          OpBra: begin
            if (alone.predicate(thread, instr) && instr.mark != MarkSpin) index = instr.target;
            else index++;
          end
          OpBrx: begin
            target = alone.regs[thread][instr.src_a];
            if (!alone.predicate(thread, instr)) index++;
            else if (target >= 0 && target < int'(prog.code.size())) index = target;
            else break;
          end
          OpExit: begin
            if (alone.predicate(thread, instr)) begin
              foreach (alone_regs[r]) alone_regs[r] = alone.regs[thread][r];
              return 1;
            end
            index++;
          end
          default: index++;
        endcase
      end
      program_error($sformatf("thread %0d does not reach EXIT when run alone", thread));
      return 0;
    endfunction
  endclass

endpackage
