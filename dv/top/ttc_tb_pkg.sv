// ============================================================================
// ttc_tb_pkg.sv
// Stimulus, neighbour models and environment of the top testbench
// ============================================================================

package ttc_tb_pkg;

  import ttc_pkg::*;
  import ttc_ref_pkg::*;

  // ==========================================================================
  // Port bundles
  // ==========================================================================

  typedef struct packed {
    logic [1:0]                      dec_valid;
    ttc_decode_t [1:0]               dec_slot;
    logic                            launch_valid;
    warp_t                           launch_warp;
    gen_t                            launch_gen;
    logic [NumWarps-1:0]             bar_release;
    logic                            simd0_ready;
    logic                            simd1_ready;
    logic                            sfu_ready;
    logic                            lsu_ready;
    logic [NumWbPorts-1:0]           wb_valid;
    ttc_wb_t [NumWbPorts-1:0]        wb;
  } tb_in_t;

  typedef struct packed {
    logic [1:0]                      dec_ready;
    logic [NumWarps-1:0]             dec_space;
    logic [NumWarps-1:0]             dec_credit;
    logic [NumWarps-1:0]             bar_arrive;
    logic [NumWarps-1:0]             warp_done;
    logic                            simd0_valid;
    ttc_dispatch_t                   simd0;
    logic                            simd1_valid;
    ttc_dispatch_t                   simd1;
    logic                            sfu_valid;
    ttc_dispatch_t                   sfu;
    logic                            lsu_valid;
    ttc_dispatch_t                   lsu;
    logic [NumWbPorts-1:0]           wb_ready;
    logic                            pready;
    logic                            pslverr;
    logic                            irq;
  } tb_out_t;

  // ==========================================================================
  // Memory layout of the generated programs
  // ==========================================================================

  localparam word_t MemBase  = 32'h0000_1000;
  localparam word_t DumpBase = 32'h0010_0000;

  // ==========================================================================
  // Knobs
  // ==========================================================================

  class ttc_knobs;
    // program shape
    int unsigned length_min      = 20;
    int unsigned length_max      = 80;
    int unsigned regs_min        = 6;
    int unsigned regs_max        = 16;
    bit          bank0_only      = 0;
    int unsigned programs_min    = 1;
    int unsigned programs_max    = 3;
    int unsigned warps_used      = NumWarps;

    // instruction mix, in weights
    int unsigned w_scalar_int    = 20;
    int unsigned w_scalar_fp     = 25;
    int unsigned w_vector        = 12;
    int unsigned w_sfu           = 8;
    int unsigned w_mem           = 12;
    int unsigned w_nop           = 2;
    int unsigned w_bar           = 2;
    int unsigned w_reserved      = 0;

    // masks, in weights
    int unsigned m_full          = 55;
    int unsigned m_partial       = 20;
    int unsigned m_single        = 10;
    int unsigned m_quad          = 10;
    int unsigned m_zero          = 5;

    // operands and hints, in percent
    int unsigned pct_hint        = 70;
    int unsigned pct_imm         = 25;
    int unsigned pct_dump        = 60;
    int unsigned pct_uniform_reg = 50;
    int unsigned pct_lane_source = 100;
    int unsigned junk_max        = 2;
    int unsigned mem_words       = 64;

    // fetch, in percent
    int unsigned pct_present     = 85;
    int unsigned pct_same_warp   = 40;
    bit          fast_credit     = 0;
    bit          exit_pair       = 0;
    int unsigned pct_launch      = 60;
    int unsigned pct_borrow      = 0;

    // neighbours, in percent or cycles
    int unsigned ready_pct[4]    = '{85, 85, 80, 80};
    int unsigned burst_pct       = 2;
    int unsigned burst_max       = 40;
    int unsigned latency_min[4]  = '{1, 1, 3, 2};
    int unsigned latency_max[4]  = '{8, 8, 20, 16};
    int unsigned pct_wb_send     = 75;
    bit          barrier_group   = 1;
    int unsigned release_max     = 4;
    int unsigned pct_early       = 2;

    // faults, per thousand cycles
    int unsigned inject_rate     = 0;
  endclass

  // ==========================================================================
  // Program
  // ==========================================================================

  class ttc_program;
    ttc_instr    code[$];
    ttc_instr    junk[$];
    int unsigned spare[$];
  endclass

  // ==========================================================================
  // Random program generator
  // ==========================================================================

  class ttc_gen;
    ttc_rand     rng;
    ttc_knobs    knobs;
    int unsigned next_id;

    // per program
    int unsigned warp;
    int unsigned seq;
    int unsigned regs[$];
    int unsigned body_regs[$];
    int unsigned lane_reg;
    int unsigned base_reg;
    lane_mask_t  uniform[NumRegs];
    word_t       base_value;

    function new(ttc_rand rng, ttc_knobs knobs);
      this.rng   = rng;
      this.knobs = knobs;
    endfunction

    // ------------------------------------------------------------------------
    // Values
    // ------------------------------------------------------------------------

    function word_t special();
      case (rng.below(24))
        0:  return 32'h0000_0000;
        1:  return 32'h8000_0000;
        2:  return 32'h0000_0001;
        3:  return 32'h807f_ffff;
        4:  return 32'h0080_0000;
        5:  return 32'h8080_0000;
        6:  return 32'h7f7f_ffff;
        7:  return 32'h7f80_0000;
        8:  return 32'hff80_0000;
        9:  return 32'h7fc0_0000;
        10: return 32'h7f80_0001;
        11: return 32'hffc0_0001;
        12: return 32'h3f80_0000;
        13: return 32'hbf80_0000;
        14: return 32'h3f00_0000;
        15: return 32'h4f00_0000;
        16: return 32'hcf00_0000;
        17: return 32'h4f80_0000;
        18: return 32'h3f7f_ffff;
        19: return 32'h0040_0000;
        20: return 32'hffff_ffff;
        21: return 32'h7fff_ffff;
        22: return 32'h0000_001f;
        default: return 32'h0000_0003;
      endcase
    endfunction

    function word_t value();
      case (rng.below(4))
        0:       return special();
        1:       return rng.below(64);
        2:       return (rng.word() & 32'h81ff_ffff) | 32'h3e00_0000;
        default: return rng.word();
      endcase
    endfunction

    function lane_mask_t pick_mask();
      int unsigned total;
      int unsigned pick;
      lane_mask_t  mask;
      int unsigned quad;
      total = knobs.m_full + knobs.m_partial + knobs.m_single + knobs.m_quad + knobs.m_zero;
      pick  = rng.below(total);
      if (pick < knobs.m_full) return FullMask;
      pick -= knobs.m_full;
      if (pick < knobs.m_partial) begin
        mask = lane_mask_t'(rng.next());
        if (mask == '0 || mask == FullMask) mask = lane_mask_t'(1) << rng.below(NumLanes);
        return mask;
      end
      pick -= knobs.m_partial;
      if (pick < knobs.m_single) return lane_mask_t'(1) << rng.below(NumLanes);
      pick -= knobs.m_single;
      if (pick < knobs.m_quad) begin
        quad = rng.below(NumQuads);
        mask = '0;
        for (int l = 0; l < LanesPerQuad; l++) begin
          if (rng.chance(60) || l == 0) mask[quad * LanesPerQuad + l] = 1;
        end
        return mask;
      end
      return '0;
    endfunction

    // ------------------------------------------------------------------------
    // Instructions
    // ------------------------------------------------------------------------

    function ttc_instr make(logic [OpWidth-1:0] op, int unsigned dst, int unsigned s0,
                            int unsigned s1, int unsigned s2, bit imm_valid, word_t imm,
                            lane_mask_t mask);
      ttc_instr ins;
      ins           = new();
      ins.id        = next_id++;
      ins.warp      = warp;
      ins.seq       = seq++;
      ins.op        = op;
      ins.rm        = rng.chance(50);
      ins.dst       = dst;
      ins.src[0]    = s0;
      ins.src[1]    = s1;
      ins.src[2]    = s2;
      ins.imm_valid = imm_valid;
      ins.imm       = imm;
      ins.mask      = mask;
      ins.hint      = 0;
      return ins;
    endfunction

    function bit uniform_over(int unsigned register, lane_mask_t mask);
      if ($countones(mask) <= 1) return 1;
      return (mask & ~uniform[register]) == '0;
    endfunction

    function bit sources_uniform(ttc_instr ins);
      logic [NumSrc-1:0] used;
      used = ins.reg_sources();
      for (int k = 0; k < NumSrc; k++) begin
        if (used[k] && !uniform_over(ins.src[k], ins.mask)) return 0;
      end
      return 1;
    endfunction

    // Hints are given only where the tracked sources are uniform, and the
    // destination keeps a lane set over which its value is known to be one.
    function void finish(ttc_instr ins, bit result_uniform);
      if (ins.retires_at_issue()) return;
      if (sources_uniform(ins) && rng.chance(knobs.pct_hint)) ins.hint = 1;
      if (!ins.has_dst()) return;
      if (result_uniform) uniform[ins.dst] = ins.mask;
      else                uniform[ins.dst] = uniform[ins.dst] & ~ins.mask;
    endfunction

    // The lane register is never uniform, so it can be kept out of sources
    function int unsigned any_reg();
      int unsigned pick;
      pick = regs[rng.below(regs.size())];
      if (pick == lane_reg && !rng.chance(knobs.pct_lane_source)) pick = base_reg;
      return pick;
    endfunction

    function int unsigned body_dst();
      return body_regs[rng.below(body_regs.size())];
    endfunction

    function logic [OpWidth-1:0] pick_op(int unsigned kind);
      logic [OpWidth-1:0] ints[14];
      logic [OpWidth-1:0] fps[17];
      logic [OpWidth-1:0] vecs[8];
      logic [OpWidth-1:0] reserved[16];
      ints     = '{OP_IADD, OP_ISUB, OP_IMUL, OP_IMAD, OP_IMIN, OP_IMAX, OP_UMIN, OP_UMAX,
                   OP_ICMP_EQ, OP_ICMP_NE, OP_ICMP_LT, OP_ICMP_LE, OP_ICMP_ULT, OP_ICMP_ULE};
      fps      = '{OP_FADD, OP_FSUB, OP_FMUL, OP_FFMA, OP_FMIN, OP_FMAX, OP_F2I, OP_F2U,
                   OP_I2F, OP_U2F, OP_FCMP_EQ, OP_FCMP_LT, OP_FCMP_LE, OP_FCMP_NE,
                   OP_FCMP_UNO, OP_FCMP_ULT, OP_FCMP_ULE};
      vecs     = '{OP_AND, OP_OR, OP_XOR, OP_SHL, OP_SHR, OP_SRA, OP_LANE, OP_MOV};
      reserved = '{7'h03, 7'h0f, 7'h1e, 7'h1f, 7'h2a, 7'h2f, 7'h37, 7'h3f,
                   7'h48, 7'h4f, 7'h56, 7'h5f, 7'h63, 7'h6f, 7'h70, 7'h7f};
      case (kind)
        0:       return ints[rng.below(14)];
        1:       return fps[rng.below(17)];
        2:       return vecs[rng.below(8)];
        3:       return 7'h50 + 7'(rng.below(6));
        default: return reserved[rng.below(16)];
      endcase
    endfunction

    function ttc_instr alu(logic [OpWidth-1:0] op);
      ttc_instr ins;
      bit       imm;
      int unsigned count;
      count = op_num_src(op);
      imm   = count > 0 && rng.chance(knobs.pct_imm);
      ins   = make(op, body_dst(), any_reg(), any_reg(), any_reg(), imm, value(), pick_mask());
      if (op == OP_LANE) finish(ins, 0);
      else               finish(ins, sources_uniform(ins));
      return ins;
    endfunction

    function ttc_instr memory_op();
      ttc_instr   ins;
      lane_mask_t mask;
      int unsigned form;
      mask = pick_mask();
      form = rng.below(6);
      case (rng.below(3))
        0: begin
          case (form)
            0, 1:    ins = make(OP_LD, body_dst(), base_reg, 0, 0, 1, rng.below(NumLanes), mask);
            2, 3:    ins = make(OP_LD, body_dst(), lane_reg, base_reg, 0, 0, '0, mask);
            4:       ins = make(OP_LD, body_dst(), base_reg, lane_reg, 0, 0, '0, mask);
            default: ins = make(OP_LD, body_dst(), any_reg(), any_reg(), 0, 0, '0, mask);
          endcase
          finish(ins, sources_uniform(ins));
        end
        1: begin
          case (form)
            0, 1, 2: ins = make(OP_ST, 0, base_reg, lane_reg, any_reg(), rng.chance(20), value(), mask);
            3:       ins = make(OP_ST, 0, lane_reg, base_reg, any_reg(), 0, '0, mask);
            4:       ins = make(OP_ST, 0, base_reg, base_reg, any_reg(), 0, '0, mask);
            default: ins = make(OP_ST, 0, any_reg(), any_reg(), any_reg(), 0, '0, mask);
          endcase
          finish(ins, 0);
        end
        default: begin
          if (form < 3) ins = make(OP_ATOM_ADD, body_dst(), base_reg, lane_reg, any_reg(), rng.chance(30), rng.below(9), mask);
          else          ins = make(OP_ATOM_ADD, body_dst(), base_reg, base_reg, any_reg(), rng.chance(30), rng.below(9), mask);
          finish(ins, $countones(mask) <= 1);
        end
      endcase
      return ins;
    endfunction

    function ttc_instr body_instr();
      int unsigned weights[8];
      int unsigned total;
      int unsigned pick;
      int unsigned kind;
      ttc_instr    ins;
      weights = '{knobs.w_scalar_int, knobs.w_scalar_fp, knobs.w_vector, knobs.w_sfu,
                  knobs.w_mem, knobs.w_nop, knobs.w_bar, knobs.w_reserved};
      total = 0;
      foreach (weights[i]) total += weights[i];
      pick = rng.below(total);
      kind = 0;
      while (pick >= weights[kind]) begin
        pick -= weights[kind];
        kind++;
      end
      case (kind)
        0, 1, 2, 3: ins = alu(pick_op(kind));
        4:          ins = memory_op();
        5:          ins = make(OP_NOP, 0, 0, 0, 0, 0, '0, pick_mask());
        6:          ins = make(OP_BAR, 0, 0, 0, 0, 0, '0, pick_mask());
        default:    ins = make(pick_op(4), body_dst(), any_reg(), any_reg(), any_reg(), 0, '0, pick_mask());
      endcase
      return ins;
    endfunction

    // ------------------------------------------------------------------------
    // Directed programs
    // ------------------------------------------------------------------------

    function void start(int unsigned w);
      warp = w;
      seq  = 0;
    endfunction

    function ttc_instr emit(ttc_program prog, logic [OpWidth-1:0] op, int unsigned dst, int unsigned s0,
                            int unsigned s1, int unsigned s2, bit imm_valid, word_t imm,
                            lane_mask_t mask, bit hint);
      ttc_instr ins;
      ins      = make(op, dst, s0, s1, s2, imm_valid, imm, mask);
      ins.rm   = 0;
      ins.hint = hint;
      prog.code.push_back(ins);
      return ins;
    endfunction

    // ------------------------------------------------------------------------
    // Whole program
    // ------------------------------------------------------------------------

    function void choose_regs();
      int unsigned pool[$];
      int unsigned count;
      int unsigned pick;
      pool = {};
      for (int r = 0; r < NumRegs; r++) begin
        if (!knobs.bank0_only || ((r + warp) % NumBanks) == 0) pool.push_back(r);
      end
      count = rng.between(knobs.regs_min, knobs.regs_max);
      if (count > pool.size() - 3) count = pool.size() - 3;
      if (count < 3) count = 3;
      regs = {};
      while (regs.size() < count) begin
        pick = rng.below(pool.size());
        regs.push_back(pool[pick]);
        pool.delete(pick);
      end
      lane_reg  = regs[0];
      base_reg  = regs[1];
      body_regs = regs[2:$];
    endfunction

    function ttc_program make_program(int unsigned w, int unsigned index);
      ttc_program  prog;
      ttc_instr    ins;
      int unsigned length;
      int unsigned scratch[2];
      int unsigned free_regs[$];
      word_t       factor;
      prog = new();
      warp = w;
      seq  = 0;
      for (int r = 0; r < NumRegs; r++) uniform[r] = '0;
      choose_regs();
      free_regs = {};
      for (int r = 0; r < NumRegs; r++) begin
        bit used;
        used = 0;
        foreach (regs[i]) used |= regs[i] == r;
        if (!used) free_regs.push_back(r);
      end

      // prologue
      prog.code.push_back(make(OP_LANE, lane_reg, 0, 0, 0, 0, '0, FullMask));
      base_value = MemBase + rng.below(knobs.mem_words - NumLanes + 1);
      ins = make(OP_MOV, base_reg, 0, 0, 0, 1, base_value, FullMask);
      uniform[base_reg] = FullMask;
      prog.code.push_back(ins);
      foreach (body_regs[i]) begin
        int unsigned r;
        r = body_regs[i];
        if (rng.chance(knobs.pct_uniform_reg)) begin
          ins = make(OP_MOV, r, 0, 0, 0, 1, value(), FullMask);
          ins.hint = rng.chance(50);
          uniform[r] = FullMask;
          prog.code.push_back(ins);
        end else begin
          factor = rng.word() | 1;
          case (rng.below(3))
            0: begin
              prog.code.push_back(make(OP_IMUL, r, lane_reg, 0, 0, 1, factor, FullMask));
              prog.code.push_back(make(OP_XOR, r, r, 0, 0, 1, rng.word(), FullMask));
            end
            1: begin
              prog.code.push_back(make(OP_I2F, r, lane_reg, 0, 0, 0, '0, FullMask));
              prog.code.push_back(make(OP_FMUL, r, r, 0, 0, 1, special(), FullMask));
            end
            default: begin
              prog.code.push_back(make(OP_IADD, r, lane_reg, 0, 0, 1, special(), FullMask));
            end
          endcase
        end
      end

      // body
      length = rng.between(knobs.length_min, knobs.length_max);
      repeat (length) prog.code.push_back(body_instr());

      // register dump through stores
      if (rng.chance(knobs.pct_dump) && free_regs.size() >= 2) begin
        scratch[0] = free_regs[0];
        scratch[1] = free_regs[1];
        free_regs  = free_regs[2:$];
        prog.code.push_back(make(OP_LANE, scratch[0], 0, 0, 0, 0, '0, FullMask));
        prog.code.push_back(make(OP_IADD, scratch[0], scratch[0], 0, 0, 1,
                                 DumpBase + w * NumRegs * NumLanes, FullMask));
        foreach (regs[i]) begin
          prog.code.push_back(make(OP_MOV, scratch[1], 0, 0, 0, 1, regs[i] * NumLanes, FullMask));
          prog.code.push_back(make(OP_ST, 0, scratch[0], scratch[1], regs[i], 0, '0, FullMask));
        end
      end
      prog.code.push_back(make(OP_EXIT, 0, 0, 0, 0, 0, '0, pick_mask()));

      // slots decoded beyond the exit
      repeat (rng.below(knobs.junk_max + 1)) begin
        ins = alu(pick_op(rng.below(4)));
        ins.junk = 1;
        prog.junk.push_back(ins);
      end
      prog.spare = free_regs;
      return prog;
    endfunction
  endclass

  // ==========================================================================
  // Trace file
  // ==========================================================================

  class ttc_trace;
    ttc_program  prog[NumWarps];
    int unsigned warps[$];
    word_t       init_addr[$];
    word_t       init_data[$];
    word_t       expect_addr[$];
    word_t       expect_data[$];
    int unsigned count;

    function bit load(string path);
      int          fd;
      string       line;
      string       word;
      int          fields;
      int unsigned line_no;
      int unsigned w;
      int unsigned a;
      int unsigned b;
      int unsigned f[11];
      ttc_instr    ins;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $error("cannot open trace %s", path);
        return 0;
      end
      for (int i = 0; i < NumWarps; i++) prog[i] = new();
      line_no = 0;
      count   = 0;
      while ($fgets(line, fd) > 0) begin
        line_no++;
        for (int i = 0; i < line.len(); i++) begin
          if (line[i] == "#") begin
            line = line.substr(0, i - 1);
            break;
          end
        end
        word = "";
        fields = $sscanf(line, "%s", word);
        if (fields < 1 || word.len() == 0) continue;
        if (word == "mem" || word == "expect") begin
          fields = $sscanf(line, "%s %h %h", word, a, b);
          if (fields != 3) begin
            $error("trace %s line %0d: bad %s record", path, line_no, word);
            return 0;
          end
          if (word == "mem") begin
            init_addr.push_back(a);
            init_data.push_back(b);
          end else begin
            expect_addr.push_back(a);
            expect_data.push_back(b);
          end
        end else if (word == "warp") begin
          fields = $sscanf(line, "%s %h", word, w);
          if (fields != 2 || w >= NumWarps) begin
            $error("trace %s line %0d: bad warp record", path, line_no);
            return 0;
          end
          warps.push_back(w);
        end else if (word == "i") begin
          fields = $sscanf(line, "%s %h %h %h %h %h %h %h %h %h %h %h", word,
                           f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7], f[8], f[9], f[10]);
          if (fields != 12 || f[0] >= NumWarps || f[3] >= NumRegs || f[4] >= NumRegs ||
              f[5] >= NumRegs || f[6] >= NumRegs) begin
            $error("trace %s line %0d: bad instruction record", path, line_no);
            return 0;
          end
          ins           = new();
          ins.id        = count;
          ins.warp      = f[0];
          ins.seq       = prog[f[0]].code.size();
          ins.op        = f[1];
          ins.rm        = f[2][0];
          ins.dst       = f[3];
          ins.src[0]    = f[4];
          ins.src[1]    = f[5];
          ins.src[2]    = f[6];
          ins.imm_valid = f[7][0];
          ins.imm       = f[8];
          ins.mask      = lane_mask_t'(f[9]);
          ins.hint      = f[10][0];
          prog[f[0]].code.push_back(ins);
          count++;
        end else begin
          $error("trace %s line %0d: unknown record '%s'", path, line_no, word);
          return 0;
        end
      end
      $fclose(fd);
      foreach (warps[i]) begin
        ttc_program p;
        p = prog[warps[i]];
        if (p.code.size() == 0 || p.code[p.code.size() - 1].op != OP_EXIT) begin
          $error("trace %s: warp %0d does not end with EXIT", path, warps[i]);
          return 0;
        end
      end
      return 1;
    endfunction
  endclass

  // ==========================================================================
  // Fetch and decode model
  // ==========================================================================

  class ttc_fetch_warp;
    ttc_program  todo[$];
    ttc_instr    queue[$];
    ttc_program  current;
    bit          running;
    bit          ever;
    gen_t        gen;
    int          credits;
    int          credit_next;
    longint      grant_cycle;
    longint      hold_until;
    int unsigned presented;
    bit          gate;
    int          stop_seq;
  endclass

  class ttc_fetch;
    ttc_rand       rng;
    ttc_knobs      knobs;
    ttc_ref_model  model;
    ttc_fetch_warp fw[NumWarps];
    bit            pause;
    int            stop_seq;
    bit            hold_valid[2];
    ttc_decode_t   hold_slot[2];
    ttc_instr      hold_ins[2];
    ttc_instr      slot_ins[2];
    bit            slot_borrowed[2];
    bit            hold_borrowed[2];
    int unsigned   borrowed_waits;
    int unsigned   borrowed_pairs;
    ttc_program    launch_prog;
    bit            inject_decode;
    bit            inject_stale;
    bit            inject_launch;
    longint        cycle;

    // Slots that a directed test places in the next cycle, in place of the
    // fetch side's own choice
    bit            plan_valid[2];
    bit            plan_stale[2];
    int unsigned   plan_warp[2];
    ttc_decode_t   plan_slot[2];

    function new(ttc_rand rng, ttc_knobs knobs, ttc_ref_model model);
      this.rng   = rng;
      this.knobs = knobs;
      this.model = model;
      for (int w = 0; w < NumWarps; w++) fw[w] = new();
      reset();
    endfunction

    function void reset();
      for (int w = 0; w < NumWarps; w++) begin
        fw[w].todo        = {};
        fw[w].queue       = {};
        fw[w].running     = 0;
        fw[w].ever        = 0;
        fw[w].gen         = '0;
        fw[w].credits     = 0;
        fw[w].credit_next = 0;
        fw[w].grant_cycle = -1;
        fw[w].hold_until  = 0;
        fw[w].presented   = 0;
        fw[w].gate        = 0;
        fw[w].stop_seq    = -1;
      end
      plan_valid    = '{0, 0};
      plan_stale    = '{0, 0};
      hold_valid    = '{0, 0};
      hold_borrowed = '{0, 0};
      slot_borrowed = '{0, 0};
      slot_ins      = '{null, null};
      pause         = 0;
      stop_seq      = -1;
      inject_decode = 0;
      inject_stale  = 0;
      inject_launch = 0;
    endfunction

    function bit round_done();
      for (int w = 0; w < NumWarps; w++) begin
        if (fw[w].todo.size() != 0 || fw[w].running) return 0;
      end
      return 1;
    endfunction

    // Every presented program slot of every warp has issued
    function bit all_issued();
      for (int w = 0; w < NumWarps; w++) begin
        if (fw[w].running && model.warp[w].next_issue < fw[w].presented) return 0;
      end
      return 1;
    endfunction

    function ttc_decode_t junk_slot(int unsigned w, gen_t gen);
      ttc_decode_t slot;
      slot      = '0;
      slot.gen  = gen;
      slot.warp = warp_t'(w);
      slot.op   = OP_IADD;
      slot.dst  = reg_t'(rng.below(NumRegs));
      slot.src  = '0;
      slot.mask = FullMask;
      return slot;
    endfunction

    function void drive(tb_out_t live, ref tb_in_t v);
      int unsigned candidates[$];
      int unsigned w0;
      int unsigned w1;

      // credits
      for (int w = 0; w < NumWarps; w++) begin
        if (cycle == fw[w].grant_cycle) begin
          fw[w].credits     = 2;
          fw[w].credit_next = 0;
        end else if (fw[w].running && cycle > fw[w].grant_cycle) begin
          fw[w].credits += fw[w].credit_next;
          fw[w].credit_next = 0;
          if (live.dec_credit[w]) begin
            if (knobs.fast_credit) fw[w].credits++;
            else                   fw[w].credit_next++;
          end
        end
        if (live.warp_done[w]) begin
          fw[w].running = 0;
          fw[w].queue   = {};
        end
      end

      // launch
      launch_prog = null;
      if (!pause) begin
        candidates = {};
        for (int w = 0; w < NumWarps; w++) begin
          if (!fw[w].running && fw[w].todo.size() != 0 && cycle >= fw[w].hold_until) candidates.push_back(w);
        end
        if (candidates.size() != 0 && rng.chance(knobs.pct_launch)) begin
          launch(candidates[rng.below(candidates.size())], v);
        end else if (inject_launch) begin
          candidates = {};
          for (int w = 0; w < NumWarps; w++) begin
            if (model.running(w) && !live.warp_done[w]) candidates.push_back(w);
          end
          if (candidates.size() != 0) begin
            w0 = candidates[rng.below(candidates.size())];
            v.launch_valid = 1;
            v.launch_warp  = warp_t'(w0);
            v.launch_gen   = fw[w0].gen + 2;
            inject_launch  = 0;
          end
        end
      end

      // slots
      slot_ins      = '{null, null};
      slot_borrowed = '{0, 0};
      if (hold_valid[0] || hold_valid[1]) begin
        for (int i = 0; i < 2; i++) begin
          v.dec_valid[i]   = hold_valid[i];
          v.dec_slot[i]    = hold_slot[i];
          slot_ins[i]      = hold_ins[i];
          slot_borrowed[i] = hold_borrowed[i];
        end
        return;
      end
      if (plan_valid[0] || plan_valid[1]) begin
        follow_plan(v);
        return;
      end
      if (pause) return;
      candidates = {};
      for (int w = 0; w < NumWarps; w++) begin
        if (fw[w].running && fw[w].queue.size() != 0 && fw[w].credits > 0 && cycle >= fw[w].grant_cycle &&
            !stopped(w)) begin
          candidates.push_back(w);
        end
      end
      if (candidates.size() != 0 && rng.chance(knobs.pct_present)) begin
        w0 = candidates[rng.below(candidates.size())];
        present(0, w0, v);
        if (fw[w0].queue.size() != 0 && fw[w0].credits > 0 &&
            (rng.chance(knobs.pct_same_warp) || (knobs.exit_pair && fw[w0].queue[0].junk))) begin
          present(1, w0, v);
        end else if (candidates.size() > 1 && rng.chance(knobs.pct_present)) begin
          do w1 = candidates[rng.below(candidates.size())]; while (w1 == w0);
          present(1, w1, v);
        end
      end else if (candidates.size() != 0 && rng.chance(20)) begin
        present(1, candidates[rng.below(candidates.size())], v);
      end

      // A slot without a credit, which waits while both entries are taken.
      // Next to a slot of the same warp it checks that the entry test of
      // slot 1 counts the entry that slot 0 takes.
      if (knobs.pct_borrow != 0 && !v.dec_valid[1] && rng.chance(knobs.pct_borrow)) begin
        candidates = {};
        for (int w = 0; w < NumWarps; w++) begin
          if (fw[w].running && fw[w].queue.size() != 0 && !fw[w].queue[0].junk && fw[w].credits == 0 &&
              cycle >= fw[w].grant_cycle && !stopped(w) && buffer_moves(w) && model.settled(w)) begin
            candidates.push_back(w);
          end
        end
        if (candidates.size() != 0) begin
          w0 = candidates[rng.below(candidates.size())];
          if (v.dec_valid[0]) begin
            present(1, w0, v);
            slot_borrowed[1] = 1;
          end else begin
            present(0, w0, v);
            slot_borrowed[0] = 1;
          end
        end
      end

      // injected slots that the block drops
      for (int i = 0; i < 2; i++) begin
        if (v.dec_valid[i]) continue;
        if (inject_decode) begin
          candidates = {};
          for (int w = 0; w < NumWarps; w++) begin
            if (model.warp[w].state == WARP_NEVER && !(v.launch_valid && v.launch_warp == warp_t'(w))) begin
              candidates.push_back(w);
            end
          end
          if (candidates.size() != 0) begin
            w0 = candidates[rng.below(candidates.size())];
            v.dec_valid[i] = 1;
            v.dec_slot[i]  = junk_slot(w0, rng.below(4));
            inject_decode  = 0;
          end
        end else if (inject_stale) begin
          // a stale slot of a running warp takes a credit, which the block
          // returns while the warp is active or waiting
          candidates = {};
          for (int w = 0; w < NumWarps; w++) begin
            if (fw[w].ever && model.warp[w].state != WARP_NEVER && (!fw[w].running || fw[w].credits > 0)) begin
              candidates.push_back(w);
            end
          end
          if (candidates.size() != 0) begin
            w0 = candidates[rng.below(candidates.size())];
            if (fw[w0].running) fw[w0].credits--;
            v.dec_valid[i] = 1;
            v.dec_slot[i]  = junk_slot(w0, fw[w0].gen - 1 - rng.below(3));
            inject_stale   = 0;
          end
        end
      end
    endfunction

    // A held slot blocks the decode port, so a slot is presented without a
    // credit only for an active warp with no barrier among its entries.
    function bit buffer_moves(int unsigned w);
      if (model.warp[w].state != WARP_ACTIVE) return 0;
      for (int i = model.warp[w].next_issue; i < fw[w].presented; i++) begin
        if (model.warp[w].code[i].op == OP_BAR) return 0;
      end
      return 1;
    endfunction

    function bit stopped(int unsigned w);
      if (fw[w].gate) return 1;
      if (fw[w].queue.size() == 0 || fw[w].queue[0].junk) return 0;
      return (stop_seq >= 0 && fw[w].queue[0].seq >= stop_seq) ||
             (fw[w].stop_seq >= 0 && fw[w].queue[0].seq >= fw[w].stop_seq);
    endfunction

    // Each planned slot takes a credit of its warp, as any other slot does.
    // A planned program slot is the next one of its warp.
    function void follow_plan(ref tb_in_t v);
      for (int i = 0; i < 2; i++) begin
        if (!plan_valid[i]) continue;
        if (plan_stale[i]) begin
          if (fw[plan_warp[i]].running) fw[plan_warp[i]].credits--;
          v.dec_valid[i] = 1;
          v.dec_slot[i]  = plan_slot[i];
        end else begin
          present(i, plan_warp[i], v);
        end
      end
      plan_valid = '{0, 0};
      plan_stale = '{0, 0};
    endfunction

    function void plan(int unsigned index, int unsigned w, bit stale, ttc_decode_t slot = '0);
      plan_valid[index] = 1;
      plan_stale[index] = stale;
      plan_warp[index]  = w;
      plan_slot[index]  = slot;
    endfunction

    // Every running warp waits at the stop point with nothing left to issue
    function bit all_stopped();
      for (int w = 0; w < NumWarps; w++) begin
        if (fw[w].todo.size() != 0) return 0;
        if (fw[w].running && !stopped(w)) return 0;
      end
      return all_issued();
    endfunction

    function void launch(int unsigned w, ref tb_in_t v);
      fw[w].current     = fw[w].todo.pop_front();
      fw[w].queue       = {fw[w].current.code, fw[w].current.junk};
      fw[w].running     = 1;
      fw[w].ever        = 1;
      fw[w].gen         = fw[w].gen + 1;
      fw[w].credits     = 0;
      fw[w].credit_next = 0;
      fw[w].grant_cycle = cycle + 1;
      fw[w].presented   = 0;
      launch_prog       = fw[w].current;
      v.launch_valid    = 1;
      v.launch_warp     = warp_t'(w);
      v.launch_gen      = fw[w].gen;
    endfunction

    function void present(int unsigned index, int unsigned w, ref tb_in_t v);
      ttc_instr ins;
      ins = fw[w].queue.pop_front();
      fw[w].credits--;
      v.dec_valid[index] = 1;
      v.dec_slot[index]  = ins.to_slot(fw[w].gen);
      slot_ins[index]    = ins;
    endfunction

    // Issues of the previous cycle are already counted, so the entries in
    // use are the accepted slots less the issued instructions.
    function void sample(tb_out_t o, tb_in_t v);
      for (int i = 0; i < 2; i++) begin
        hold_valid[i] = 0;
        if (!v.dec_valid[i]) continue;
        model.slot(i, v.dec_slot[i], o.dec_ready[i], !slot_borrowed[i]);
        if (slot_borrowed[i] && model.settled(slot_ins[i].warp)) begin
          int unsigned w;
          int          used;
          bit          room;
          w    = slot_ins[i].warp;
          used = fw[w].presented - model.warp[w].next_issue;
          room = used < 2;
          if (!room) borrowed_waits++;
          if (i == 1 && v.dec_valid[0] && v.dec_slot[0].warp == v.dec_slot[1].warp) borrowed_pairs++;
          if (o.dec_ready[i] != room) begin
            model.fail($sformatf("slot %0d for warp %0d without a credit, %0d entries in use: ready %0d, expected %0d",
                                 i, w, used, o.dec_ready[i], room));
          end
        end
        if (o.dec_ready[i]) begin
          if (slot_ins[i] != null && !slot_ins[i].junk) fw[slot_ins[i].warp].presented++;
          if (slot_ins[i] != null) slot_ins[i].accept_cycle = cycle;
        end else begin
          hold_valid[i]    = 1;
          hold_slot[i]     = v.dec_slot[i];
          hold_ins[i]      = slot_ins[i];
          hold_borrowed[i] = slot_borrowed[i];
        end
      end
      // A slot 1 that the block drops is taken whatever slot 0 does
      if (v.dec_valid == 2'b11 && o.dec_ready == 2'b10 && v.dec_slot[0].warp == v.dec_slot[1].warp &&
          model.running(v.dec_slot[1].warp) && v.dec_slot[1].gen == model.warp[v.dec_slot[1].warp].gen) begin
        model.fail($sformatf("slot 1 accepted ahead of slot 0 of warp %0d: slot 0 gen %0d op %02x %s, slot 1 gen %0d op %02x %s, warp gen %0d state %0d",
                             v.dec_slot[0].warp, v.dec_slot[0].gen, v.dec_slot[0].op,
                             slot_borrowed[0] ? "without credit" : "with credit", v.dec_slot[1].gen,
                             v.dec_slot[1].op, (slot_ins[1] == null) ? "injected" : "program",
                             model.warp[v.dec_slot[0].warp].gen, model.warp[v.dec_slot[0].warp].state));
      end
    endfunction
  endclass

  // ==========================================================================
  // Execution neighbours
  // ==========================================================================

  class ttc_pending;
    ttc_wb_t  result;
    ttc_instr ins;
    longint   due;
  endclass

  class ttc_unit;
    port_e        port;
    ttc_rand      rng;
    ttc_knobs     knobs;
    int unsigned  stall_left;
    bit           ready;
    ttc_pending   out[$];
    word_t        memory[word_t];
    longint       cycle;

    function new(port_e port, ttc_rand rng, ttc_knobs knobs);
      this.port  = port;
      this.rng   = rng;
      this.knobs = knobs;
    endfunction

    function void reset();
      stall_left = 0;
      ready      = 0;
      out        = {};
    endfunction

    function bit drive();
      if (stall_left > 0) begin
        stall_left--;
        ready = 0;
      end else if (rng.below(1000) < knobs.burst_pct * 10) begin
        stall_left = rng.between(1, knobs.burst_max);
        ready = 0;
      end else begin
        ready = rng.chance(knobs.ready_pct[port]);
      end
      return ready;
    endfunction

    function word_t load(word_t address);
      return memory.exists(address) ? memory[address] : mem_default(address);
    endfunction

    // The result is computed from the dispatched payload alone.
    function void accept(ttc_dispatch_t d, ttc_instr ins);
      ttc_pending p;
      word_t      address;
      word_t      old;
      p = new();
      p.ins           = ins;
      p.result.warp   = d.warp;
      p.result.dst    = d.dst;
      p.result.mask   = d.mask;
      for (int l = 0; l < NumLanes; l++) begin
        p.result.data[l] = rng.word();
        if (!d.mask[l]) continue;
        if (port == PORT_LSU) begin
          address = d.operand[0][l] + d.operand[1][l];
          old     = load(address);
          case (d.op)
            OP_LD:   p.result.data[l] = old;
            OP_ST:   memory[address] = d.operand[2][l];
            default: begin
              p.result.data[l] = old;
              memory[address]  = old + d.operand[2][l];
            end
          endcase
        end else begin
          p.result.data[l] = alu_lane(d.op, d.rm, d.ftz, d.operand[0][l], d.operand[1][l],
                                      d.operand[2][l], l);
        end
      end
      if (!op_has_dst(d.op)) return;
      p.due = cycle + rng.between(knobs.latency_min[port], knobs.latency_max[port]);
      out.push_back(p);
    endfunction
  endclass

  // ==========================================================================
  // Writeback driver
  // ==========================================================================

  class ttc_wb_driver;
    ttc_rand      rng;
    ttc_knobs     knobs;
    ttc_pending   pool[$];
    ttc_pending   hold[NumWbPorts];
    ttc_instr     taken[$];
    longint       cycle;
    longint       last_inject;

    function new(ttc_rand rng, ttc_knobs knobs);
      this.rng   = rng;
      this.knobs = knobs;
      reset();
    endfunction

    function void reset();
      pool  = {};
      taken = {};
      for (int p = 0; p < NumWbPorts; p++) hold[p] = null;
      last_inject = -1000;
    endfunction

    function bit empty();
      if (pool.size() != 0) return 0;
      for (int p = 0; p < NumWbPorts; p++) if (hold[p] != null) return 0;
      return 1;
    endfunction

    function void inject(int unsigned w, int unsigned r);
      pool.push_back(fault(w, r));
      last_inject = cycle;
    endfunction

    function ttc_pending fault(int unsigned w, int unsigned r);
      ttc_pending p;
      p = new();
      p.ins         = null;
      p.result.warp = warp_t'(w);
      p.result.dst  = reg_t'(r);
      p.result.mask = lane_mask_t'(rng.next()) | lane_mask_t'(1);
      for (int l = 0; l < NumLanes; l++) p.result.data[l] = rng.word();
      p.due = cycle;
      return p;
    endfunction

    function void drive(ref tb_in_t v);
      int unsigned order[NumWbPorts];
      int unsigned ready_idx[$];
      int unsigned pick;
      for (int p = 0; p < NumWbPorts; p++) order[p] = p;
      for (int p = NumWbPorts - 1; p > 0; p--) begin
        int unsigned j;
        int unsigned t;
        j = rng.below(p + 1);
        t = order[p];
        order[p] = order[j];
        order[j] = t;
      end
      foreach (order[i]) begin
        int unsigned p;
        p = order[i];
        if (hold[p] == null && rng.chance(knobs.pct_wb_send)) begin
          ready_idx = {};
          foreach (pool[k]) if (pool[k].due <= cycle) ready_idx.push_back(k);
          if (ready_idx.size() != 0) begin
            pick    = ready_idx[rng.below(ready_idx.size())];
            hold[p] = pool[pick];
            pool.delete(pick);
          end
        end
        if (hold[p] != null) begin
          v.wb_valid[p] = 1;
          v.wb[p]       = hold[p].result;
        end
      end
    endfunction

    function void sample(tb_out_t o, ttc_ref_model model);
      taken = {};
      for (int p = 0; p < NumWbPorts; p++) begin
        if (hold[p] != null && o.wb_ready[p]) begin
          if (hold[p].ins != null) begin
            hold[p].ins.wb_cycle = cycle;
            taken.push_back(hold[p].ins);
          end
          model.writeback(hold[p].ins, hold[p].result);
          hold[p] = null;
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // Barrier unit
  // ==========================================================================

  // In group mode every warp that is launched and has not exited forms one
  // thread block. In solo mode each warp is its own block. The arrive bits
  // are registered, so a release can go out in the first cycle they show.
  class ttc_barrier;
    ttc_rand      rng;
    ttc_knobs     knobs;
    ttc_ref_model model;
    longint       due[NumWarps];
    bit           releasing[NumWarps];
    longint       released_at[NumWarps];
    bit           inject;
    longint       cycle;

    function new(ttc_rand rng, ttc_knobs knobs, ttc_ref_model model);
      this.rng   = rng;
      this.knobs = knobs;
      this.model = model;
      reset();
    endfunction

    function void reset();
      for (int w = 0; w < NumWarps; w++) begin
        releasing[w]   = 0;
        released_at[w] = -10;
        due[w]         = 0;
      end
      inject = 0;
    endfunction

    function bit busy();
      for (int w = 0; w < NumWarps; w++) if (releasing[w]) return 1;
      return 0;
    endfunction

    function void drive(tb_out_t live, ttc_fetch fetch, ref tb_in_t v);
      bit arrived[NumWarps];
      bit all_in;
      bit any_in;
      int unsigned candidates[$];

      // a warp released in the last cycle shows its arrive bit no longer
      for (int w = 0; w < NumWarps; w++) arrived[w] = live.bar_arrive[w] && released_at[w] != cycle - 1;

      // new releases
      if (knobs.barrier_group) begin
        if (!busy()) begin
          all_in = 1;
          any_in = 0;
          for (int w = 0; w < NumWarps; w++) begin
            if (model.running(w)) begin
              all_in = all_in && arrived[w];
              any_in = 1;
            end
          end
          if (all_in && any_in) begin
            for (int w = 0; w < NumWarps; w++) begin
              if (model.running(w)) begin
                releasing[w] = 1;
                due[w]       = cycle + rng.below(knobs.release_max + 1);
              end
            end
          end
        end
      end else begin
        for (int w = 0; w < NumWarps; w++) begin
          if (arrived[w] && !releasing[w]) begin
            releasing[w] = 1;
            due[w]       = cycle + rng.below(knobs.release_max + 1);
          end else if (!arrived[w] && !releasing[w] && model.warp[w].state == WARP_WAITING &&
                       rng.below(1000) < knobs.pct_early * 10) begin
            // a waiting warp released before its arrive bit rises
            v.bar_release[w] = 1;
            released_at[w]   = cycle;
          end
        end
      end

      // releases that are due
      for (int w = 0; w < NumWarps; w++) begin
        if (releasing[w] && cycle >= due[w] && arrived[w]) begin
          v.bar_release[w] = 1;
          releasing[w]     = 0;
          released_at[w]   = cycle;
        end
      end

      // a release of a warp that is not waiting
      if (inject) begin
        candidates = {};
        for (int w = 0; w < NumWarps; w++) begin
          if (v.bar_release[w]) continue;
          if (model.is_free(w) && !(v.launch_valid && v.launch_warp == warp_t'(w))) candidates.push_back(w);
          else if (model.warp[w].state == WARP_ACTIVE && fetch.fw[w].running &&
                   model.warp[w].next_issue == fetch.fw[w].presented &&
                   !fetch.hold_valid[0] && !fetch.hold_valid[1]) candidates.push_back(w);
        end
        if (candidates.size() != 0) begin
          v.bar_release[candidates[rng.below(candidates.size())]] = 1;
          inject = 0;
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // Environment
  // ==========================================================================

  class ttc_env;
    ttc_rand      rng;
    ttc_knobs     knobs;
    ttc_ref_model model;
    ttc_gen       gen;
    ttc_fetch     fetch;
    ttc_unit      unit[4];
    ttc_wb_driver wb;
    ttc_barrier   barrier;
    longint       cycle;
    longint       last_progress;
    tb_in_t       driven;
    tb_out_t      previous;
    warp_state_e  state_before[NumWarps];
    bit           first_cycle_poke;
    bit           reset_poke;
    ttc_decode_t [1:0] poke_slot;
    int unsigned  injections;
    int unsigned  injected_settled;

    function new(longint unsigned seed);
      rng     = new(seed);
      knobs   = new();
      model   = new();
      gen     = new(rng, knobs);
      fetch   = new(rng, knobs, model);
      wb      = new(rng, knobs);
      barrier = new(rng, knobs, model);
      for (int p = 0; p < 4; p++) unit[p] = new(port_e'(p), rng, knobs);
      reset();
    endfunction

    // Every neighbour shares the reset of the block
    function void reset();
      model.reset();
      fetch.reset();
      wb.reset();
      barrier.reset();
      for (int p = 0; p < 4; p++) begin
        unit[p].reset();
        unit[p].memory.delete();
      end
      driven   = '0;
      previous = '0;
      for (int w = 0; w < NumWarps; w++) state_before[w] = WARP_NEVER;
      last_progress = cycle;
    endfunction

    function bit neighbours_empty();
      for (int p = 0; p < 4; p++) if (unit[p].out.size() != 0) return 0;
      return wb.empty() && !barrier.busy();
    endfunction

    function void preset_memory(word_t address, word_t data);
      model.memory[address]          = data;
      unit[PORT_LSU].memory[address] = data;
    endfunction

    // ------------------------------------------------------------------------
    // Drive, just after the rising edge
    // ------------------------------------------------------------------------

    function tb_in_t drive(tb_out_t live, bit in_reset);
      tb_in_t v;
      v = '0;
      cycle++;
      fetch.cycle   = cycle;
      wb.cycle      = cycle;
      barrier.cycle = cycle;
      for (int p = 0; p < 4; p++) unit[p].cycle = cycle;

      if (in_reset) begin
        if (reset_poke) begin
          v.dec_valid   = 2'b11;
          v.dec_slot    = poke_slot;
          for (int p = 0; p < NumWbPorts; p++) begin
            v.wb_valid[p] = 1;
            v.wb[p]       = wb.hold[p].result;
          end
          v.simd0_ready = 1;
          v.simd1_ready = 1;
          v.sfu_ready   = 1;
          v.lsu_ready   = 1;
        end
        driven = v;
        return v;
      end

      if (first_cycle_poke) begin
        first_cycle_poke = 0;
        first_cycle(v);
        driven = v;
        return v;
      end

      fetch.drive(live, v);
      barrier.drive(live, fetch, v);
      v.simd0_ready = unit[PORT_SIMD0].drive();
      v.simd1_ready = unit[PORT_SIMD1].drive();
      v.sfu_ready   = unit[PORT_SFU].drive();
      v.lsu_ready   = unit[PORT_LSU].drive();
      for (int p = 0; p < 4; p++) begin
        while (unit[p].out.size() != 0 && unit[p].out[0].due <= cycle) begin
          wb.pool.push_back(unit[p].out.pop_front());
        end
      end
      wb.drive(v);
      driven = v;
      return v;
    endfunction

    // An access on every port in the first cycle after reset. Warp 0 is
    // launched while slots for warps 0 and the last one arrive, which see
    // the state before the launch, so both are dropped with ERR_DECODE.
    // Every writeback port carries a result for the last warp, which has no
    // pending write. The slots and the results are already driven during
    // reset, with the same payload, and are taken in this cycle.
    function void arm_poke();
      poke_slot[0] = fetch.junk_slot(0, fetch.fw[0].gen + 1);
      poke_slot[1] = fetch.junk_slot(NumWarps - 1, '0);
      for (int p = 0; p < NumWbPorts; p++) wb.hold[p] = wb.fault(NumWarps - 1, 1 + p);
      fetch.fw[NumWarps - 1].hold_until = cycle + 64;
      reset_poke   = 1;
    endfunction

    function void first_cycle(ref tb_in_t v);
      fetch.slot_ins      = '{null, null};
      fetch.slot_borrowed = '{0, 0};
      fetch.launch_prog   = null;
      if (fetch.fw[0].todo.size() != 0) fetch.launch(0, v);
      v.dec_valid      = 2'b11;
      v.dec_slot       = poke_slot;
      v.bar_release[0] = 1;
      v.simd0_ready    = 1;
      v.simd1_ready    = 1;
      v.sfu_ready      = 1;
      v.lsu_ready      = 1;
      wb.drive(v);
    endfunction

    // ------------------------------------------------------------------------
    // Sample, at the falling edge
    // ------------------------------------------------------------------------

    function void sample(tb_out_t o, bit in_reset);
      tb_in_t v;
      v = driven;
      model.cycle = cycle;
      if (in_reset) begin
        check_reset(o);
        previous = o;
        return;
      end

      // warp end, issue and owed credits seen through the credit pulses,
      // then slots, which see the state before a launch
      for (int w = 0; w < NumWarps; w++) begin
        if (o.warp_done[w]) begin
          model.done(w);
          last_progress = cycle;
        end
      end
      for (int w = 0; w < NumWarps; w++) begin
        model.credit(w, o.dec_credit[w]);
        if (o.dec_credit[w]) last_progress = cycle;
      end
      fetch.sample(o, v);
      if (v.launch_valid) begin
        ttc_instr none[$];
        bit       accepted;
        none = {};
        if (fetch.launch_prog != null) accepted = model.launch(v.launch_warp, v.launch_gen, fetch.launch_prog.code);
        else                           accepted = model.launch(v.launch_warp, v.launch_gen, none);
        if (accepted && fetch.launch_prog == null) begin
          model.fail($sformatf("TEST ERROR: injected launch of warp %0d, which the model holds free", v.launch_warp));
        end else if (!accepted && fetch.launch_prog != null) begin
          model.fail($sformatf("TEST ERROR: fetch model launched warp %0d, which is not free", v.launch_warp));
        end
        last_progress = cycle;
      end

      // barrier
      for (int w = 0; w < NumWarps; w++) begin
        model.arrive_check(w, o.bar_arrive[w], previous.bar_arrive[w]);
      end
      for (int w = 0; w < NumWarps; w++) begin
        if (v.bar_release[w]) void'(model.release_warp(w));
      end

      // dispatch
      dispatch_port(PORT_SIMD0, o.simd0_valid, v.simd0_ready, o.simd0);
      dispatch_port(PORT_SIMD1, o.simd1_valid, v.simd1_ready, o.simd1);
      dispatch_port(PORT_SFU,   o.sfu_valid,   v.sfu_ready,   o.sfu);
      dispatch_port(PORT_LSU,   o.lsu_valid,   v.lsu_ready,   o.lsu);
      if (o.simd0_valid && o.simd1_valid && o.simd0.warp == o.simd1.warp && o.simd0.dst == o.simd1.dst) begin
        model.fail($sformatf("warp %0d r%0d offered on both SIMD ports", o.simd0.warp, o.simd0.dst));
      end

      // writeback
      for (int p = 0; p < NumWbPorts; p++) if (v.wb_valid[p] && o.wb_ready[p]) last_progress = cycle;
      wb.sample(o, model);

      // advisory and level outputs
      for (int w = 0; w < NumWarps; w++) begin
        if (o.dec_space[w] && !(state_before[w] == WARP_ACTIVE || state_before[w] == WARP_WAITING)) begin
          model.fail($sformatf("dec_space_o[%0d] high for a warp that was in state %0d", w, state_before[w]));
        end
      end
      check_irq(o);
      for (int w = 0; w < NumWarps; w++) state_before[w] = model.warp[w].state;
      previous = o;
    endfunction

    function void dispatch_port(port_e port, logic valid, logic ready, ttc_dispatch_t d);
      ttc_instr ins;
      if (!(valid && ready)) return;
      last_progress = cycle;
      ins = model.dispatch(port, d);
      unit[port].accept(d, ins);
    endfunction

    function void check_reset(tb_out_t o);
      if (o.dec_ready != '0 || o.wb_ready != '0 || o.pready || o.simd0_valid || o.simd1_valid ||
          o.sfu_valid || o.lsu_valid || o.dec_space != '0 || o.dec_credit != '0 ||
          o.bar_arrive != '0 || o.warp_done != '0 || o.irq) begin
        model.fail("an output is not low during reset");
      end
    endfunction

    function void check_irq(tb_out_t o);
      logic [NumErrors-1:0] enabled;
      enabled = model.err_expected & model.err_enable;
      if (cycle <= model.irq_off_deadline) return;
      if (o.irq && enabled == '0) model.fail("irq_o high with no enabled error expected");
      for (int e = 0; e < NumErrors; e++) begin
        int unsigned limit;
        limit = (e == ERR_WB) ? WbErrWindow : 2;
        if (enabled[e] && !o.irq && cycle > model.err_set_cycle[e] + limit) begin
          model.fail($sformatf("irq_o low although error %0d is expected and enabled since cycle %0d",
                               e, model.err_set_cycle[e]));
          model.err_set_cycle[e] = cycle;
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Fault injection, from the test sequence
    // ------------------------------------------------------------------------

    function void inject_random();
      int unsigned w;
      int unsigned r;
      case (rng.below(5))
        0: fetch.inject_decode = 1;
        1: fetch.inject_launch = 1;
        2: barrier.inject = 1;
        3: fetch.inject_stale = 1;
        default: begin
          // a settled register, one that the program never writes, or a free warp
          int settled;
          w = rng.below(NumWarps);
          settled = fetch.fw[w].running ? model.settled_register(w, rng) : -1;
          if (settled >= 0 && rng.chance(70)) begin
            wb.inject(w, settled);
            injected_settled++;
          end else if (model.is_free(w) && !fetch.fw[w].running) begin
            fetch.fw[w].hold_until = cycle + 64;
            wb.inject(w, rng.below(NumRegs));
          end else if (fetch.fw[w].running && fetch.fw[w].current != null &&
                       fetch.fw[w].current.spare.size() != 0) begin
            r = fetch.fw[w].current.spare[rng.below(fetch.fw[w].current.spare.size())];
            wb.inject(w, r);
          end
        end
      endcase
      injections++;
    endfunction
  endclass

endpackage
