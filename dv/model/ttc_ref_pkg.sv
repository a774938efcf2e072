// ============================================================================
// ttc_ref_pkg.sv
// Transaction-level reference model of the block
// ============================================================================

package ttc_ref_pkg;

  import ttc_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned NumWarps    = TtcCfg.NumWarps;
  localparam int unsigned NumRegs     = TtcCfg.NumRegs;
  localparam int unsigned NumLanes    = TtcCfg.NumLanes;
  localparam int unsigned NumQuads    = TtcCfg.NumQuads;
  localparam int unsigned NumBanks    = TtcCfg.NumBanks;
  localparam lane_mask_t  FullMask    = '1;
  localparam int unsigned WbErrWindow = 48;

  typedef enum int unsigned {
    PORT_SIMD0 = 0,
    PORT_SIMD1 = 1,
    PORT_SFU   = 2,
    PORT_LSU   = 3
  } port_e;

  typedef enum int unsigned {
    PATH_NONE   = 0,
    PATH_RETIRE = 1,
    PATH_VECTOR = 2,
    PATH_SCALAR = 3
  } path_e;

  typedef enum int unsigned {
    WARP_NEVER    = 0,
    WARP_FREE     = 1,
    WARP_ACTIVE   = 2,
    WARP_WAITING  = 3,
    WARP_DRAINING = 4
  } warp_state_e;

  // ==========================================================================
  // Binary32 arithmetic
  // ==========================================================================

  import "DPI-C" function int unsigned ttc_fp_op(
    input int unsigned op,
    input int unsigned rm,
    input int unsigned ftz,
    input int unsigned a,
    input int unsigned b,
    input int unsigned c
  );

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // xorshift64, so both simulators draw the same streams
  class ttc_rand;
    longint unsigned state;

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

    function int unsigned between(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // ==========================================================================
  // Lane functions
  // ==========================================================================

  // SFU stand-in, a fixed mix of the operand bits per function
  function automatic word_t sfu_func(logic [OpWidth-1:0] op, word_t a);
    logic [31:0] x;
    x = a ^ ({25'd0, op} * 32'h9e37_79b9);
    x = x ^ (x >> 16);
    x = x * 32'h85eb_ca6b;
    x = x ^ (x >> 13);
    x = x * 32'hc2b2_ae35;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic word_t alu_lane(logic [OpWidth-1:0] op, logic rm, logic ftz,
                                     word_t a, word_t b, word_t c, int unsigned lane);
    logic signed [31:0] sa;
    logic signed [31:0] sb;
    sa = a;
    sb = b;
    case (op)
      OP_IADD:     return a + b;
      OP_ISUB:     return a - b;
      OP_IMUL:     return a * b;
      OP_IMAD:     return a * b + c;
      OP_IMIN:     return (sa < sb) ? a : b;
      OP_IMAX:     return (sa > sb) ? a : b;
      OP_UMIN:     return (a < b) ? a : b;
      OP_UMAX:     return (a > b) ? a : b;
      OP_ICMP_EQ:  return {31'd0, a == b};
      OP_ICMP_NE:  return {31'd0, a != b};
      OP_ICMP_LT:  return {31'd0, sa < sb};
      OP_ICMP_LE:  return {31'd0, sa <= sb};
      OP_ICMP_ULT: return {31'd0, a < b};
      OP_ICMP_ULE: return {31'd0, a <= b};
      OP_AND:      return a & b;
      OP_OR:       return a | b;
      OP_XOR:      return a ^ b;
      OP_SHL:      return a << b[4:0];
      OP_SHR:      return a >> b[4:0];
      OP_SRA:      return sa >>> b[4:0];
      OP_LANE:     return lane;
      OP_MOV:      return a;
      OP_RCP, OP_RSQ, OP_SIN, OP_COS, OP_EX2, OP_LG2:
        return sfu_func(op, a);
      default: begin
        if (op_is_fp(op)) return ttc_fp_op({25'd0, op}, {31'd0, rm}, {31'd0, ftz}, a, b, c);
        return '0;
      end
    endcase
  endfunction

  // Word of memory that nothing has written, the same for model and LSU
  function automatic word_t mem_default(word_t address);
    return sfu_func(7'h7f, address ^ 32'h5a5a_0000);
  endfunction

  function automatic int unsigned count_quads(lane_mask_t mask);
    quad_mask_t quads;
    int unsigned count;
    quads = lane_quads(mask);
    count = 0;
    for (int unsigned q = 0; q < NumQuads; q++) count += quads[q];
    return count;
  endfunction

  function automatic bit is_uniform_vec(vec_t value, lane_mask_t mask);
    bit    seen;
    word_t first;
    seen  = 0;
    first = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (mask[l]) begin
        if (!seen) begin
          first = value[l];
          seen  = 1;
        end else if (value[l] != first) begin
          return 0;
        end
      end
    end
    return 1;
  endfunction

  function automatic string mode_name(ttc_mode_t mode);
    string scal;
    case (mode.scal_mode)
      SCAL_OFF:  scal = "off";
      SCAL_HINT: scal = "hint";
      default:   scal = "hintu";
    endcase
    return $sformatf("%s%s%s%s", scal, mode.overflow_en ? ",ovf" : "",
                     mode.compress_en ? ",comp" : "", mode.ftz ? ",ftz" : "");
  endfunction

  function automatic ttc_mode_t word_mode(logic [31:0] data);
    ttc_mode_t mode;
    mode.scal_mode   = ttc_scal_mode_e'(data[1:0]);
    mode.overflow_en = data[2];
    mode.compress_en = data[3];
    mode.ftz         = data[4];
    return mode;
  endfunction

  function automatic logic [31:0] mode_word(ttc_mode_t mode);
    return {27'd0, mode.ftz, mode.compress_en, mode.overflow_en, mode.scal_mode};
  endfunction

  // ==========================================================================
  // Instruction record
  // ==========================================================================

  class ttc_instr;
    int unsigned id;
    int unsigned warp;
    int unsigned seq;
    bit          junk;
    logic [OpWidth-1:0] op;
    logic        rm;
    int unsigned dst;
    int unsigned src[NumSrc];
    logic        imm_valid;
    word_t       imm;
    lane_mask_t  mask;
    logic        hint;

    // issue, whose cycle is exact unless the credit pulses left a choice
    bit          issued;
    longint      issue_cycle;
    bit          issue_exact;
    ttc_mode_t   mode;
    path_e       path;
    bit          eligible;
    bit          src_u[NumSrc];
    vec_t        operand[NumSrc];
    vec_t        result;
    bit          result_known;

    // dispatch and writeback
    bit          dispatched;
    port_e       port;
    longint      dispatch_cycle;
    bit          wb_done;

    // port events seen by the testbench
    longint      accept_cycle;
    longint      wb_cycle;

    // register file activity
    int unsigned act_wr;
    int unsigned act_exp;

    function new();
      path         = PATH_NONE;
      accept_cycle = -1;
      wb_cycle     = -1;
    endfunction

    function ttc_class_e cls();
      return op_class(op);
    endfunction

    function bit has_dst();
      return op_has_dst(op);
    endfunction

    function bit retires_at_issue();
      return cls() == CLS_CTRL || mask == '0;
    endfunction

    function logic [NumSrc-1:0] reg_sources();
      return op_src_regs(op, imm_valid);
    endfunction

    function bit known_scalar();
      return eligible && !mode.overflow_en;
    endfunction

    function ttc_decode_t to_slot(gen_t gen);
      ttc_decode_t slot;
      slot.gen       = gen;
      slot.warp      = warp_t'(warp);
      slot.op        = op;
      slot.rm        = ttc_rm_e'(rm);
      slot.dst       = reg_t'(dst);
      for (int k = 0; k < NumSrc; k++) slot.src[k] = reg_t'(src[k]);
      slot.imm_valid = imm_valid;
      slot.imm       = imm;
      slot.mask      = mask;
      slot.hint      = hint;
      return slot;
    endfunction

    function string text();
      return $sformatf("w%0d#%0d op=%02x dst=r%0d src=r%0d,r%0d,r%0d imm=%0d:%08x mask=%08x hint=%0d",
                       warp, seq, op, dst, src[0], src[1], src[2], imm_valid, imm,
                       32'(mask), hint);
    endfunction
  endclass

  // ==========================================================================
  // Credit accounts
  // ==========================================================================

  // One account of a warp's credit pulses since its last settled point: the
  // issues it assumes and their cycles, the credits still owed and the
  // barrier and EXIT timing that follows. A pulse can come from an issue or
  // from an owed credit, so several accounts may hold at once. An issue is
  // committed to the model once every account holds it.
  class ttc_account;
    longint      issue_at[$];
    int unsigned owed;
    longint      active_from;
    longint      wait_from;
    longint      exit_at;

    function new(longint active_from = 0);
      this.owed        = 0;
      this.active_from = active_from;
      this.wait_from   = -1;
      this.exit_at     = -1;
    endfunction

    function ttc_account copy();
      ttc_account other;
      other             = new(active_from);
      other.issue_at    = issue_at;
      other.owed        = owed;
      other.wait_from   = wait_from;
      other.exit_at     = exit_at;
      return other;
    endfunction

    function bit same(ttc_account other);
      return issue_at == other.issue_at && owed == other.owed && active_from == other.active_from &&
             wait_from == other.wait_from && exit_at == other.exit_at;
    endfunction

    function bit waiting(longint at);
      return wait_from >= 0 && at >= wait_from;
    endfunction
  endclass

  // ==========================================================================
  // Per-warp state
  // ==========================================================================

  class ttc_warp;
    warp_state_e state;
    ttc_instr    code[$];
    int unsigned next_issue;
    ttc_instr    issued[$];
    int unsigned mem_head;
    gen_t        gen;
    int unsigned launches;
    vec_t        value[NumRegs];
    lane_mask_t  defined[NumRegs];
    bit          u[NumRegs];
    bit          mem_pending[NumRegs];
    bit          written[NumRegs];
    int unsigned outstanding;

    // credits
    ttc_account  accounts[$];
    longint      stale_cycle;
    int unsigned stale_count;

    function new();
      state = WARP_NEVER;
    endfunction
  endclass

  // ==========================================================================
  // Counter expectations
  // ==========================================================================

  typedef struct {
    longint unsigned value[NumCounters];
    bit              any_eligible;
  } ttc_counts_t;

  // ==========================================================================
  // Model
  // ==========================================================================

  class ttc_ref_model;
    ttc_warp     warp[NumWarps];
    word_t       memory[word_t];
    ttc_mode_t   mode;
    bit          counting;
    ttc_instr    window[$];
    ttc_instr    fresh[$];
    int unsigned next_id;
    longint      cycle;

    // errors
    logic [NumErrors-1:0] err_expected;
    longint               err_set_cycle[NumErrors];
    logic [NumErrors-1:0] err_enable;
    longint               irq_off_deadline;

    // totals
    longint unsigned total_issued;
    int unsigned     stale_drops;
    int unsigned     open_issues;
    int unsigned     errors;
    int unsigned     test_errors;
    int unsigned     max_errors;

    function new();
      max_errors = 20;
      for (int w = 0; w < NumWarps; w++) warp[w] = new();
      reset();
    endfunction

    // ------------------------------------------------------------------------
    // Reporting
    // ------------------------------------------------------------------------

    function void fail(string message);
      errors++;
      $error("[%0d] %s", cycle, message);
      if (errors >= max_errors) $fatal(1, "too many errors");
    endfunction

    // A fault of the stimulus rather than of the block
    function void test_error(string message);
      test_errors++;
      fail({"TEST ERROR: ", message});
    endfunction

    // ------------------------------------------------------------------------
    // Reset and launch
    // ------------------------------------------------------------------------

    function void reset();
      for (int w = 0; w < NumWarps; w++) begin
        warp[w].state       = WARP_NEVER;
        warp[w].code     = {};
        warp[w].issued      = {};
        warp[w].next_issue  = 0;
        warp[w].mem_head    = 0;
        warp[w].outstanding = 0;
        warp[w].gen         = '0;
        warp[w].accounts    = {};
        warp[w].stale_cycle = -1;
        warp[w].stale_count = 0;
        for (int r = 0; r < NumRegs; r++) begin
          warp[w].u[r]           = 0;
          warp[w].defined[r]     = '0;
          warp[w].mem_pending[r] = 0;
          warp[w].written[r]     = 0;
        end
      end
      memory.delete();
      mode             = '0;
      counting         = 1;
      window           = {};
      fresh            = {};
      err_expected     = '0;
      err_enable       = '0;
      irq_off_deadline = 0;
      for (int e = 0; e < NumErrors; e++) err_set_cycle[e] = 0;
    endfunction

    function bit is_free(int unsigned w);
      return warp[w].state == WARP_NEVER || warp[w].state == WARP_FREE;
    endfunction

    function bit running(int unsigned w);
      return warp[w].state == WARP_ACTIVE || warp[w].state == WARP_WAITING;
    endfunction

    function void expect_error(ttc_err_e code, longint when = -1);
      if (!err_expected[code]) err_set_cycle[code] = (when < 0) ? cycle : when;
      err_expected[code] = 1;
    endfunction

    // Returns whether the launch is accepted
    function bit launch(int unsigned w, gen_t gen, ttc_instr code[$]);
      ttc_account account;
      if (!is_free(w)) begin
        expect_error(ERR_LAUNCH);
        return 0;
      end
      warp[w].state      = WARP_ACTIVE;
      warp[w].gen        = gen;
      warp[w].code    = code;
      warp[w].issued     = {};
      warp[w].next_issue = 0;
      warp[w].mem_head   = 0;
      warp[w].launches++;
      account             = new(cycle + 1);
      warp[w].accounts    = {account};
      warp[w].stale_cycle = -1;
      for (int r = 0; r < NumRegs; r++) begin
        warp[w].u[r]           = 0;
        warp[w].defined[r]     = '0;
        warp[w].mem_pending[r] = 0;
        warp[w].written[r]     = 0;
      end
      return 1;
    endfunction

    // ------------------------------------------------------------------------
    // Decode slots
    // ------------------------------------------------------------------------

    // Every slot that the fetch model presents holds a credit or is meant to
    // be dropped, so the block must take it in the same cycle. A taken slot
    // of an older generation of an active or waiting warp owes its credit,
    // unless an EXIT of the warp issues in the same cycle, which only the
    // pulses of the next cycle tell.
    function void slot(int unsigned index, ttc_decode_t value, bit ready, bit credited);
      int unsigned w;
      w = value.warp;
      if (warp[w].state == WARP_NEVER) expect_error(ERR_DECODE);
      if (!ready && credited) begin
        fail($sformatf("decode slot %0d for warp %0d (state %0d, gen %0d) not taken although the fetch side holds a credit",
                       index, w, warp[w].state, value.gen));
      end
      if (ready && value.gen != warp[w].gen &&
          (warp[w].state == WARP_ACTIVE || warp[w].state == WARP_WAITING)) begin
        if (warp[w].stale_cycle != cycle) warp[w].stale_count = 0;
        warp[w].stale_cycle = cycle;
        warp[w].stale_count++;
        stale_drops++;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Credits (interface specification, Section 4.2)
    // ------------------------------------------------------------------------

    // An issue of the warp in cycle t returns a credit in t+1. A cycle
    // without an issue pays one owed credit in the next cycle, counting the
    // stale drops of the cycle itself. An EXIT voids what is owed and the
    // drops of its own cycle.
    function bit can_issue(ttc_warp ws, ttc_account account, longint at);
      int unsigned index;
      index = ws.next_issue + account.issue_at.size();
      if (index >= ws.code.size() || account.exit_at >= 0 || account.wait_from >= 0) return 0;
      if (at < account.active_from) return 0;
      return ws.code[index].accept_cycle >= 0 && ws.code[index].accept_cycle <= at;
    endfunction

    function void add_account(ref ttc_account accounts[$], input ttc_account account);
      foreach (accounts[i]) if (accounts[i].same(account)) return;
      accounts.push_back(account);
    endfunction

    // The account after one cycle, with or without an issue of the warp
    function ttc_account advance(ttc_warp ws, ttc_account account, bit issues, longint at, int unsigned drops,
                                 output bit pulse);
      ttc_account         next;
      logic [OpWidth-1:0] op;
      int unsigned        owed;
      op    = issues ? ws.code[ws.next_issue + account.issue_at.size()].op : OP_NOP;
      owed  = account.owed + ((op == OP_EXIT || account.exit_at >= 0) ? 0 : drops);
      pulse = issues || owed > 0;
      next  = account.copy();
      if (issues) next.issue_at.push_back(at);
      if (issues && op == OP_BAR) next.wait_from = at + 1;
      if (op == OP_EXIT) begin
        next.exit_at = at;
        next.owed    = 0;
      end else if (issues) begin
        next.owed = owed;
      end else if (owed > 0) begin
        next.owed = owed - 1;
      end
      return next;
    endfunction

    // Called for every warp in every cycle with the pulse seen in that
    // cycle, which answers for the cycle before.
    function void credit(int unsigned w, bit pulse);
      ttc_warp     ws;
      ttc_account  kept[$];
      ttc_account  account;
      longint      at;
      int unsigned drops;
      bit          expected;
      ws = warp[w];
      at = cycle - 1;
      if (ws.state == WARP_NEVER || ws.state == WARP_FREE) begin
        if (pulse) fail($sformatf("dec_credit_o[%0d] high while the warp is free", w));
        return;
      end
      drops = (ws.stale_cycle == at) ? ws.stale_count : 0;

      // a settled account with nothing owed stays as it is without a pulse
      if (!pulse && drops == 0 && ws.accounts.size() == 1 && ws.accounts[0].owed == 0 &&
          ws.accounts[0].issue_at.size() == 0) return;

      foreach (ws.accounts[a]) begin
        for (int i = 0; i < 2; i++) begin
          if (i == 1 && !can_issue(ws, ws.accounts[a], at)) continue;
          account = advance(ws, ws.accounts[a], i, at, drops, expected);
          if (expected == pulse) add_account(kept, account);
        end
      end

      // carry on as if the pulse were an issue, so that one fault is
      // reported once
      if (kept.size() == 0) begin
        if (pulse) fail($sformatf("dec_credit_o[%0d] high in cycle %0d with no issue or owed credit to return", w, cycle));
        else       fail($sformatf("dec_credit_o[%0d] low in cycle %0d although a credit is owed (%0d drops in the cycle before)",
                                  w, cycle, drops));
        if (ws.accounts.size() != 0) account = ws.accounts[0];
        else                         account = new(at);
        account      = advance(ws, account, pulse && can_issue(ws, account, at), at, 0, expected);
        account.owed = 0;
        kept         = {account};
      end

      if (kept.size() > 64) test_error($sformatf("%0d credit accounts of warp %0d", kept.size(), w));
      ws.accounts = kept;
      settle(w);
    endfunction

    // Commits the issues that every account holds, at the earliest cycle
    // that any account gives
    function void settle(int unsigned w);
      ttc_warp    ws;
      ttc_account merged[$];
      longint     first;
      longint     last;
      ws = warp[w];
      forever begin
        if (ws.accounts.size() == 0) return;
        foreach (ws.accounts[a]) if (ws.accounts[a].issue_at.size() == 0) begin
          merged = {};
          foreach (ws.accounts[b]) add_account(merged, ws.accounts[b]);
          ws.accounts = merged;
          return;
        end
        first = ws.accounts[0].issue_at[0];
        last  = first;
        foreach (ws.accounts[a]) begin
          if (ws.accounts[a].issue_at[0] < first) first = ws.accounts[a].issue_at[0];
          if (ws.accounts[a].issue_at[0] > last)  last  = ws.accounts[a].issue_at[0];
          void'(ws.accounts[a].issue_at.pop_front());
        end
        issue(w, first, first == last);
      end
    endfunction

    // Keeps the accounts that agree with an event at the ports. Returns 0,
    // and keeps them all, when none does.
    function bit narrow(int unsigned w, ttc_account keep[$]);
      if (keep.size() == 0) return 0;
      warp[w].accounts = keep;
      settle(w);
      return 1;
    endfunction

    // A dispatch in cycle t shows an issue by t-2 (interface specification,
    // Section 11)
    function bit next_issued_by(int unsigned w, longint limit);
      ttc_account keep[$];
      foreach (warp[w].accounts[a]) begin
        if (warp[w].accounts[a].issue_at.size() != 0 && warp[w].accounts[a].issue_at[0] <= limit) begin
          keep.push_back(warp[w].accounts[a]);
        end
      end
      return narrow(w, keep);
    endfunction

    function bit settled(int unsigned w);
      return warp[w].accounts.size() <= 1 &&
             (warp[w].accounts.size() == 0 || warp[w].accounts[0].issue_at.size() == 0);
    endfunction

    function string owed_text(int unsigned w);
      string text;
      text = "";
      foreach (warp[w].accounts[a]) text = {text, $sformatf("%s%0d", (a == 0) ? "" : "/", warp[w].accounts[a].owed)};
      return text;
    endfunction

    // ------------------------------------------------------------------------
    // Issue, committed from the credit accounts
    // ------------------------------------------------------------------------

    function void issue(int unsigned w, longint issue_cycle, bit exact = 1);
      ttc_warp  ws;
      ttc_instr ins;
      ws = warp[w];
      if (ws.state != WARP_ACTIVE) begin
        fail($sformatf("warp %0d issued while in state %0d", w, ws.state));
        return;
      end
      if (ws.next_issue >= ws.code.size()) begin
        fail($sformatf("warp %0d issued beyond the end of its program", w));
        return;
      end
      ins = ws.code[ws.next_issue];
      ws.next_issue++;
      ins.issued      = 1;
      ins.issue_cycle = issue_cycle;
      ins.issue_exact = exact;
      if (!exact) open_issues++;
      ins.mode        = mode;
      total_issued++;
      if (counting) window.push_back(ins);
      fresh.push_back(ins);

      if (ins.retires_at_issue()) begin
        ins.path = PATH_RETIRE;
        if (ins.cls() == CLS_CTRL) begin
          if (!op_is_defined(ins.op)) begin
            expect_error(ERR_OPCODE, issue_cycle);
          end else if (ins.op == OP_BAR) begin
            ws.state = WARP_WAITING;
          end else if (ins.op == OP_EXIT) begin
            ws.state = WARP_DRAINING;
          end
        end
        return;
      end

      evaluate(ws, ins);
      ws.issued.push_back(ins);
    endfunction

    function void evaluate(ttc_warp ws, ttc_instr ins);
      logic [NumSrc-1:0] regs;
      int unsigned       count;
      bit                all_u;
      regs  = ins.reg_sources();
      count = op_num_src(ins.op);
      all_u = 1;

      // sources
      for (int k = 0; k < NumSrc; k++) begin
        ins.src_u[k]   = 0;
        ins.operand[k] = '0;
        if (k >= count) continue;
        if (!regs[k]) begin
          for (int l = 0; l < NumLanes; l++) ins.operand[k][l] = ins.imm;
          continue;
        end
        if (ws.mem_pending[ins.src[k]]) begin
          fail($sformatf("RAW: %s issued before the memory result for r%0d reached the LSU",
                         ins.text(), ins.src[k]));
        end
        if ((ws.defined[ins.src[k]] & ins.mask) != ins.mask) begin
          test_error($sformatf("%s reads undefined lanes %08x of r%0d", ins.text(),
                               32'(ins.mask & ~ws.defined[ins.src[k]]), ins.src[k]));
        end
        ins.operand[k] = ws.value[ins.src[k]];
        ins.src_u[k]   = ws.u[ins.src[k]];
        all_u          = all_u && ws.u[ins.src[k]];
        if (ins.hint && !is_uniform_vec(ins.operand[k], ins.mask)) begin
          test_error($sformatf("%s is hinted but r%0d is not uniform over its active lanes",
                               ins.text(), ins.src[k]));
        end
      end
      if (ins.has_dst() && ws.mem_pending[ins.dst]) begin
        fail($sformatf("WAW: %s issued before the memory result for r%0d reached the LSU",
                       ins.text(), ins.dst));
      end

      // scalarization
      ins.eligible = op_is_scalar(ins.op) && ins.mode.scal_mode != SCAL_OFF &&
                     (ins.hint || (ins.mode.scal_mode == SCAL_HINT_U && all_u));
      if (ins.known_scalar()) ins.path = PATH_SCALAR;

      // result
      if (ins.cls() == CLS_MEM) begin
        if (ins.has_dst()) ws.mem_pending[ins.dst] = 1;
        return;
      end
      for (int l = 0; l < NumLanes; l++) begin
        ins.result[l] = ins.mask[l] ?
            alu_lane(ins.op, ins.rm, ins.mode.ftz, ins.operand[0][l], ins.operand[1][l],
                     ins.operand[2][l], l) : '0;
      end
      ins.result_known = 1;
      write(ws, ins);
    endfunction

    // Register write under the uniform tag rules
    function void write(ttc_warp ws, ttc_instr ins);
      bit detect;
      bit uniform;
      int unsigned d;
      d       = ins.dst;
      detect  = ins.mode.scal_mode == SCAL_HINT_U || ins.mode.compress_en;
      uniform = ins.mask == FullMask && is_uniform_vec(ins.result, FullMask);
      ins.act_wr  = 0;
      ins.act_exp = 0;
      if (uniform && detect) begin
        ins.act_wr = ins.mode.compress_en ? 1 : NumQuads;
        ws.u[d]    = 1;
      end else if (ins.mask == FullMask) begin
        ins.act_wr = NumQuads;
        ws.u[d]    = 0;
      end else if (!ws.u[d]) begin
        ins.act_wr = count_quads(ins.mask);
      end else begin
        ins.act_exp = 1;
        ins.act_wr  = NumQuads;
        ws.u[d]     = 0;
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (ins.mask[l]) ws.value[d][l] = ins.result[l];
      end
      ws.defined[d] |= ins.mask;
      ws.written[d] = 1;
    endfunction

    // ------------------------------------------------------------------------
    // Dispatch
    // ------------------------------------------------------------------------

    function ttc_instr dispatch(port_e port, ttc_dispatch_t d);
      ttc_warp  ws;
      ttc_instr ins;
      int unsigned w;
      w  = d.warp;
      ws = warp[w];
      ins = find_dispatched(ws, port, d);

      // an issue that the credit pulses left open must have taken place
      while ((ins == null || ins.dispatched) && next_issued_by(w, cycle - 2)) ins = find_dispatched(ws, port, d);
      if (ins == null) begin
        fail($sformatf("port %s dispatched warp %0d op %02x dst r%0d, which has no issued instruction to match",
                       port.name(), w, d.op, d.dst));
        return null;
      end
      if (ins.dispatched) begin
        fail($sformatf("port %s dispatched %s a second time", port.name(), ins.text()));
        return null;
      end
      check_port(port, ins);
      check_payload(port, ins, d);
      ins.dispatched     = 1;
      ins.port           = port;
      ins.dispatch_cycle = cycle;
      if (ins.eligible && ins.cls() == CLS_ALU) begin
        if (!ins.mode.overflow_en) fail($sformatf("%s is scalar-eligible with overflow forbidden but was dispatched", ins.text()));
      end
      ins.path = PATH_VECTOR;
      if (ins.has_dst()) ws.outstanding++;
      if (port == PORT_LSU) begin
        while (ws.mem_head < ws.issued.size() && (ws.issued[ws.mem_head].cls() != CLS_MEM ||
               ws.issued[ws.mem_head].dispatched)) ws.mem_head++;
        execute_memory(ws, ins);
      end
      return ins;
    endfunction

    function ttc_instr find_dispatched(ttc_warp ws, port_e port, ttc_dispatch_t d);
      if (port == PORT_LSU) begin
        for (int i = ws.mem_head; i < ws.issued.size(); i++) begin
          if (ws.issued[i].cls() == CLS_MEM && !ws.issued[i].dispatched) return ws.issued[i];
        end
        return null;
      end
      for (int i = ws.issued.size() - 1; i >= 0; i--) begin
        if (ws.issued[i].has_dst() && ws.issued[i].dst == d.dst && ws.issued[i].path != PATH_SCALAR) begin
          return ws.issued[i];
        end
      end
      return null;
    endfunction

    function void check_port(port_e port, ttc_instr ins);
      bit ok;
      case (ins.cls())
        CLS_ALU: ok = port == PORT_SIMD0 || port == PORT_SIMD1;
        CLS_SFU: ok = port == PORT_SFU;
        CLS_MEM: ok = port == PORT_LSU;
        default: ok = 0;
      endcase
      if (!ok) fail($sformatf("%s dispatched on port %s", ins.text(), port.name()));
    endfunction

    function void check_payload(port_e port, ttc_instr ins, ttc_dispatch_t d);
      logic [NumSrc-1:0] regs;
      int unsigned count;
      count = op_num_src(ins.op);
      regs  = ins.reg_sources();
      if (d.op != ins.op || d.rm != ins.rm || d.mask != ins.mask || d.ftz != ins.mode.ftz ||
          (ins.has_dst() && d.dst != reg_t'(ins.dst))) begin
        fail($sformatf("port %s payload op=%02x rm=%0d ftz=%0d dst=r%0d mask=%08x, expected %s rm=%0d ftz=%0d",
                       port.name(), d.op, d.rm, d.ftz, d.dst, 32'(d.mask), ins.text(), ins.rm, ins.mode.ftz));
        return;
      end
      for (int k = 0; k < NumSrc; k++) begin
        if (k >= count) continue;
        for (int l = 0; l < NumLanes; l++) begin
          if (ins.mask[l] && d.operand[k][l] != ins.operand[k][l]) begin
            fail($sformatf("port %s %s operand %0d lane %0d is %08x, expected %08x (%s, source U %0d)",
                           port.name(), ins.text(), k, l, d.operand[k][l], ins.operand[k][l],
                           regs[k] ? "register" : "immediate", ins.src_u[k]));
            if (regs[k]) history(ins, ins.src[k], l);
            return;
          end
        end
      end
    endfunction

    function word_t load_memory(word_t address);
      return memory.exists(address) ? memory[address] : mem_default(address);
    endfunction

    // Writers of a register before the given instruction, for triage
    function void history(ttc_instr reader, int unsigned register, int unsigned lane);
      ttc_warp ws;
      int      shown;
      ws = warp[reader.warp];
      shown = 0;
      for (int i = reader.seq - 1; i >= 0 && shown < 4; i--) begin
        ttc_instr ins;
        ins = ws.code[i];
        if (!ins.has_dst() || ins.dst != register || !ins.issued || ins.path == PATH_RETIRE) continue;
        shown++;
        $display("    writer %s path %0d eligible %0d mode %s issued %0d dispatched %0d src_u %0d%0d%0d",
                 ins.text(), ins.path, ins.eligible, mode_name(ins.mode), ins.issue_cycle, ins.dispatched,
                 ins.src_u[0], ins.src_u[1], ins.src_u[2]);
        $display("      lane %0d: a=%08x b=%08x c=%08x result=%08x act_wr=%0d act_exp=%0d", lane,
                 ins.operand[0][lane], ins.operand[1][lane], ins.operand[2][lane], ins.result[lane],
                 ins.act_wr, ins.act_exp);
      end
    endfunction

    // Memory instructions are carried out at the LSU handshake, lanes in
    // ascending order, with the operands of the model.
    function void execute_memory(ttc_warp ws, ttc_instr ins);
      word_t address;
      word_t old;
      for (int l = 0; l < NumLanes; l++) begin
        ins.result[l] = '0;
        if (!ins.mask[l]) continue;
        address = ins.operand[0][l] + ins.operand[1][l];
        old = load_memory(address);
        case (ins.op)
          OP_LD:       ins.result[l] = old;
          OP_ST:       memory[address] = ins.operand[2][l];
          default: begin
            ins.result[l]   = old;
            memory[address] = old + ins.operand[2][l];
          end
        endcase
      end
      if (ins.has_dst()) begin
        ins.result_known = 1;
        ws.mem_pending[ins.dst] = 0;
        write(ws, ins);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Writeback of a neighbour result (null for an injected fault)
    // ------------------------------------------------------------------------

    function void writeback(ttc_instr ins, ttc_wb_t result);
      if (ins == null) begin
        expect_error(ERR_WB);
        return;
      end
      if (ins.wb_done) fail($sformatf("result of %s returned twice", ins.text()));
      ins.wb_done = 1;
      if (warp[ins.warp].outstanding > 0) warp[ins.warp].outstanding--;
      for (int l = 0; l < NumLanes; l++) begin
        if (ins.mask[l] && result.data[l] != ins.result[l]) begin
          fail($sformatf("neighbour result of %s lane %0d is %08x, model %08x", ins.text(), l,
                         result.data[l], ins.result[l]));
          return;
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Barrier and warp end
    // ------------------------------------------------------------------------

    // An arrive bit in cycle t shows a warp waiting in t-1
    function void arrive_check(int unsigned w, bit arrive, bit arrive_before);
      ttc_warp    ws;
      ttc_account keep[$];
      ws = warp[w];
      if (!arrive) return;
      foreach (ws.accounts[a]) if (ws.accounts[a].waiting(cycle - 1)) keep.push_back(ws.accounts[a]);
      void'(narrow(w, keep));
      if (ws.state != WARP_WAITING) begin
        fail($sformatf("bar_arrive_o[%0d] high while the warp is not waiting (state %0d)", w, ws.state));
        return;
      end
      if (arrive_before) return;
      foreach (ws.issued[i]) begin
        if (ws.issued[i].cls() == CLS_MEM && !ws.issued[i].dispatched) begin
          fail($sformatf("bar_arrive_o[%0d] rose before %s reached the LSU", w, ws.issued[i].text()));
          return;
        end
      end
    endfunction

    // Returns whether the release applies. The stimulus releases only a warp
    // whose barrier is settled in every account.
    function bit release_warp(int unsigned w);
      ttc_warp     ws;
      int unsigned waiting;
      ws = warp[w];
      waiting = 0;
      foreach (ws.accounts[a]) waiting += ws.accounts[a].waiting(cycle);
      if (waiting != 0 && waiting != ws.accounts.size()) begin
        test_error($sformatf("release of warp %0d while its credit accounts disagree on its barrier", w));
      end
      if (ws.state != WARP_WAITING || waiting == 0) begin
        expect_error(ERR_RELEASE);
        return 0;
      end
      foreach (ws.accounts[a]) begin
        ws.accounts[a].wait_from   = -1;
        ws.accounts[a].active_from = cycle + 1;
      end
      ws.state = WARP_ACTIVE;
      return 1;
    endfunction

    // A warp ends two cycles after its EXIT issues at the earliest
    // (interface specification, Section 4.4)
    function void done(int unsigned w);
      ttc_warp    ws;
      ttc_account keep[$];
      ws = warp[w];
      foreach (ws.accounts[a]) begin
        if (ws.accounts[a].exit_at >= 0 && ws.accounts[a].exit_at <= cycle - 2) keep.push_back(ws.accounts[a]);
      end
      void'(narrow(w, keep));
      if (ws.state == WARP_ACTIVE && ws.next_issue < ws.code.size() &&
          ws.code[ws.next_issue].op == OP_EXIT) begin
        fail($sformatf("warp_done_o[%0d] without a credit for the issue of its EXIT two cycles before", w));
        issue(w, cycle - 2);
      end
      if (ws.state != WARP_DRAINING) begin
        fail($sformatf("warp_done_o[%0d] while the warp is in state %0d", w, ws.state));
      end
      foreach (ws.issued[i]) begin
        ttc_instr ins;
        ins = ws.issued[i];
        if (ins.path == PATH_SCALAR || (ins.eligible && !ins.dispatched && ins.mode.overflow_en)) continue;
        if (!ins.dispatched) begin
          fail($sformatf("warp %0d done but %s was never dispatched", w, ins.text()));
          break;
        end
        if (ins.has_dst() && !ins.wb_done) begin
          fail($sformatf("warp %0d done while the result of %s is still outside the block", w, ins.text()));
          break;
        end
      end
      ws.state    = WARP_FREE;
      ws.accounts = {};
    endfunction

    // A register whose last write has landed, because a later reader of it
    // was dispatched, and which the rest of the program never writes. A result
    // injected for it must be dropped and leave it unchanged, which its later
    // reads show. Returns -1 when there is none.
    function int settled_register(int unsigned w, ttc_rand rng);
      ttc_warp ws;
      int      found[$];
      ws = warp[w];
      if (ws.state != WARP_ACTIVE && ws.state != WARP_WAITING) return -1;
      for (int r = 0; r < NumRegs; r++) begin
        int  writer;
        bit  read_after;
        bit  written_later;
        writer = -1;
        for (int i = 0; i < ws.issued.size(); i++) begin
          if (ws.issued[i].has_dst() && ws.issued[i].dst == r) writer = i;
        end
        if (writer < 0 || !ws.issued[writer].result_known) continue;
        read_after = 0;
        for (int i = writer + 1; i < ws.issued.size(); i++) begin
          logic [NumSrc-1:0] used;
          used = ws.issued[i].reg_sources();
          for (int k = 0; k < NumSrc; k++) begin
            if (used[k] && ws.issued[i].src[k] == r && ws.issued[i].dispatched) read_after = 1;
          end
        end
        written_later = 0;
        for (int i = ws.next_issue; i < ws.code.size(); i++) begin
          if (ws.code[i].has_dst() && ws.code[i].dst == r) written_later = 1;
        end
        if (read_after && !written_later) found.push_back(r);
      end
      if (found.size() == 0) return -1;
      return found[rng.below(found.size())];
    endfunction

    // ------------------------------------------------------------------------
    // Counters
    // ------------------------------------------------------------------------

    function ttc_counts_t counts();
      ttc_counts_t result;
      for (int n = 0; n < NumCounters; n++) result.value[n] = 0;
      result.any_eligible = 0;
      foreach (window[i]) begin
        ttc_instr ins;
        path_e    path;
        logic [NumSrc-1:0] regs;
        ins = window[i];
        result.value[CNT_RETIRED]++;
        if (ins.path == PATH_RETIRE) begin
          if (ins.cls() == CLS_CTRL) result.value[CNT_ISSUE_CTRL]++;
          else                       result.value[CNT_ISSUE_ZERO]++;
          continue;
        end
        result.any_eligible |= ins.eligible;
        path = ins.dispatched ? PATH_VECTOR : (ins.eligible ? PATH_SCALAR : PATH_VECTOR);
        if (path == PATH_SCALAR)  result.value[CNT_ISSUE_SCA]++;
        else if (ins.eligible)    result.value[CNT_ISSUE_OVF]++;
        else                      result.value[CNT_ISSUE_VEC]++;
        regs = ins.reg_sources();
        for (int k = 0; k < NumSrc; k++) begin
          if (!regs[k]) continue;
          if (path == PATH_SCALAR || ins.src_u[k]) result.value[CNT_ACT_RD] += 1;
          else                                     result.value[CNT_ACT_RD] += count_quads(ins.mask);
        end
        result.value[CNT_ACT_WR]  += ins.act_wr;
        result.value[CNT_ACT_EXP] += ins.act_exp;
      end
      return result;
    endfunction

    function void clear_counts();
      window = {};
    endfunction
  endclass

endpackage
