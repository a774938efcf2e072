// ============================================================================
// tb_frontend_ref.sv
// Reference model of intake, warp scheduling and scoreboard
// ============================================================================

package tb_frontend_ref_pkg;

  import ttc_pkg::*;

  localparam int NumWarps = TtcCfg.NumWarps;
  localparam int NumRegs = TtcCfg.NumRegs;
  localparam int Depth = TtcCfg.IbufDepth;
  localparam int NumPorts = NumWrSources;

  localparam int SlotVec = 0;
  localparam int SlotSca = 1;

  // Warp states
  localparam int StFree = 0;
  localparam int StActive = 1;
  localparam int StWaiting = 2;
  localparam int StDraining = 3;

  // Instruction kinds
  localparam int KindCtrl = 0;
  localparam int KindAlu = 1;
  localparam int KindSfu = 2;
  localparam int KindMem = 3;

  // ==========================================================================
  // Instruction set
  // ==========================================================================

  // Written from the opcode list, apart from the package decode functions.

  function automatic bit isa_defined(logic [OpWidth-1:0] op);
    int code;
    code = int'(op);
    if (code <= 'h02) return 1;
    if (code >= 'h10 && code <= 'h1d) return 1;
    if (code >= 'h20 && code <= 'h29) return 1;
    if (code >= 'h30 && code <= 'h36) return 1;
    if (code >= 'h40 && code <= 'h47) return 1;
    if (code >= 'h50 && code <= 'h55) return 1;
    if (code >= 'h60 && code <= 'h62) return 1;
    return 0;
  endfunction

  function automatic int isa_kind(logic [OpWidth-1:0] op);
    int code;
    code = int'(op);
    if (!isa_defined(op) || code < 'h10) return KindCtrl;
    if (code >= 'h50 && code < 'h60) return KindSfu;
    if (code >= 'h60) return KindMem;
    return KindAlu;
  endfunction

  function automatic bit isa_scalar(logic [OpWidth-1:0] op);
    int code;
    code = int'(op);
    return isa_defined(op) && code >= 'h10 && code < 'h40;
  endfunction

  function automatic int isa_num_src(logic [OpWidth-1:0] op);
    int code;
    code = int'(op);
    if (!isa_defined(op)) return 0;
    if (code <= 'h02 || code == 'h46) return 0;
    if (code == 'h13 || code == 'h23 || code == 'h61 || code == 'h62) return 3;
    if ((code >= 'h26 && code <= 'h29) || code == 'h47 || isa_kind(op) == KindSfu) return 1;
    return 2;
  endfunction

  function automatic bit isa_has_dst(logic [OpWidth-1:0] op);
    return isa_kind(op) != KindCtrl && int'(op) != 'h61;
  endfunction

  function automatic bit [NumSrc-1:0] isa_reg_srcs(logic [OpWidth-1:0] op, logic imm_valid);
    bit [NumSrc-1:0] regs;
    int              count;
    count = isa_num_src(op);
    regs  = '0;
    for (int s = 0; s < count; s++) begin
      regs[s] = 1'b1;
    end
    if (imm_valid && count > 0) begin
      regs[count-1] = 1'b0;
    end
    return regs;
  endfunction

  // Each register once, however often the instruction names it
  function automatic bit [NumSrc-1:0] isa_distinct(logic [NumSrc-1:0][RegWidth-1:0] src,
                                                   bit [NumSrc-1:0] regs);
    bit [NumSrc-1:0] keep;
    keep = regs;
    for (int s = 0; s < NumSrc; s++) begin
      for (int t = 0; t < s; t++) begin
        if (regs[s] && regs[t] && src[s] == src[t]) begin
          keep[s] = 1'b0;
        end
      end
    end
    return keep;
  endfunction

  // ==========================================================================
  // Model
  // ==========================================================================

  class frontend_ref;

    // State
    int                         state           [  NumWarps];
    bit                         launched        [  NumWarps];
    gen_t                       gen             [  NumWarps];
    ttc_decode_t                fifo            [  NumWarps] [      $];
    bit                         pend_write      [  NumWarps] [NumRegs];
    int                         pend_reads      [  NumWarps] [NumRegs];
    bit                         uniform         [  NumWarps] [NumRegs];
    int                         order           [         $];
    int                         owed            [  NumWarps];
    int                         greedy          [         2];

    // Inputs of the cycle
    bit                         i_slot_valid    [         2];
    ttc_decode_t                i_slot          [         2];
    bit                         i_launch_valid;
    int                         i_launch_warp;
    gen_t                       i_launch_gen;
    bit                         i_bar_release   [  NumWarps];
    ttc_mode_t                  i_mode;
    bit                         i_free_alu;
    bit                         i_free_sfu;
    bit                         i_free_lsu;
    bit                         i_scu_free;
    bit                         i_mem_pending   [  NumWarps];
    bit                         i_busy          [  NumWarps];
    bit                         i_release_valid [NumRelease];
    ttc_release_t               i_release       [NumRelease];
    bit                         i_wdone_valid   [  NumPorts];
    ttc_wdone_t                 i_wdone         [  NumPorts];
    int                         i_lookup_warp   [  NumPorts];
    int                         i_lookup_reg    [  NumPorts];

    // Outputs of the cycle
    bit                         o_slot_ready    [         2];
    bit                         o_slot_take     [         2];
    bit                         o_head_valid    [  NumWarps];
    ttc_decode_t                o_head          [  NumWarps];
    bit                         o_hazard        [  NumWarps];
    bit            [NumSrc-1:0] o_src_u         [  NumWarps];
    bit                         o_warp_pending  [  NumWarps];
    bit                         o_sb_idle;
    bit                         o_ibuf_idle;
    bit                         o_lookup_pending[  NumPorts];
    bit                         o_lookup_u      [  NumPorts];
    bit                         o_accept        [  NumWarps];
    bit                         o_launched      [  NumWarps];
    gen_t                       o_gen           [  NumWarps];
    bit                         o_clear_valid;
    int                         o_clear_warp;
    int                         o_pick          [         2];
    bit                         o_issue_valid   [         2];
    ttc_issue_t                 o_issue         [         2];
    bit                         o_scalar        [  NumWarps];
    bit                         o_pop           [  NumWarps];
    bit                         o_flush         [  NumWarps];
    int                         o_stale         [  NumWarps];

    // Registered outputs of the next cycle
    ttc_sched_ev_t              n_ev;
    bit                         n_err_decode;
    bit                         n_err_launch;
    bit                         n_err_release;
    bit                         n_err_opcode;
    bit                         n_arrive        [  NumWarps];
    bit                         n_done          [  NumWarps];
    bit                         n_credit        [  NumWarps];
    bit                         n_space         [  NumWarps];

    function new();
      reset();
    endfunction

    function void reset();
      for (int w = 0; w < NumWarps; w++) begin
        state[w]    = StFree;
        launched[w] = 0;
        gen[w]      = '0;
        fifo[w].delete();
        for (int r = 0; r < NumRegs; r++) begin
          pend_write[w][r] = 0;
          pend_reads[w][r] = 0;
          uniform[w][r]    = 0;
        end
        n_arrive[w]      = 0;
        n_done[w]        = 0;
        n_credit[w]      = 0;
        n_space[w]       = 0;
        owed[w]          = 0;
        o_stale[w]       = 0;
        i_bar_release[w] = 0;
        i_mem_pending[w] = 0;
        i_busy[w]        = 0;
      end
      order.delete();
      greedy[0]     = -1;
      greedy[1]     = -1;
      n_ev          = '0;
      n_err_decode  = 0;
      n_err_launch  = 0;
      n_err_release = 0;
      n_err_opcode  = 0;
    endfunction

    function bit warp_pending(int w);
      for (int r = 0; r < NumRegs; r++) begin
        if (pend_write[w][r] || pend_reads[w][r] != 0) return 1;
      end
      return 0;
    endfunction

    function bit accepts(int w);
      return state[w] == StActive || state[w] == StWaiting;
    endfunction

    // ------------------------------------------------------------------------
    // Outputs from state and inputs
    // ------------------------------------------------------------------------

    function void evaluate();
      bit vec_cand[NumWarps];
      bit sca_cand[NumWarps];
      bit clear[NumWarps];
      bit retire[NumWarps];
      bit lacks_vcu;
      bit scalar_blocked;
      ttc_decode_t h;

      // Warp states seen by the buffer
      for (int w = 0; w < NumWarps; w++) begin
        o_accept[w]   = accepts(w);
        o_launched[w] = launched[w];
        o_gen[w]      = gen[w];
      end

      // Intake
      n_err_decode = 0;
      for (int k = 0; k < 2; k++) begin
        int w;
        bit known;
        bit live;
        int count;
        w               = int'(i_slot[k].warp);
        known           = launched[w];
        live            = accepts(w) && i_slot[k].gen == gen[w];
        o_slot_ready[k] = 1;
        o_slot_take[k]  = 0;
        if (known && live) begin
          count = fifo[w].size();
          if (k == 1 && o_slot_take[0] && int'(i_slot[0].warp) == w) count++;
          o_slot_ready[k] = count < Depth;
          o_slot_take[k]  = i_slot_valid[k] && count < Depth;
        end
        if (i_slot_valid[k] && !known) n_err_decode = 1;
      end

      // Slots of an earlier program dropped from an active or waiting warp,
      // each of which the fetch side paid for with a credit (Section 4.2)
      for (int w = 0; w < NumWarps; w++) o_stale[w] = 0;
      for (int k = 0; k < 2; k++) begin
        int w;
        w = int'(i_slot[k].warp);
        if (i_slot_valid[k] && launched[w] && accepts(w) && i_slot[k].gen != gen[w]) begin
          o_stale[w]++;
        end
      end

      // Heads and scoreboard view
      o_sb_idle   = 1;
      o_ibuf_idle = 1;
      for (int w = 0; w < NumWarps; w++) begin
        o_head_valid[w]   = fifo[w].size() > 0;
        o_warp_pending[w] = warp_pending(w);
        if (o_warp_pending[w]) o_sb_idle = 0;
        if (o_head_valid[w]) o_ibuf_idle = 0;
        o_hazard[w] = 0;
        o_src_u[w]  = '0;
        o_scalar[w] = 0;
        vec_cand[w] = 0;
        sca_cand[w] = 0;
        clear[w]    = 0;
        retire[w]   = 0;
        if (o_head_valid[w]) begin
          bit [NumSrc-1:0] regs;
          bit              has_dst;
          bit              all_u;
          bit              live;
          bit              kind_free;
          int              kind;
          h         = fifo[w][0];
          o_head[w] = h;
          regs      = isa_reg_srcs(h.op, h.imm_valid);
          has_dst   = isa_has_dst(h.op);
          kind      = isa_kind(h.op);
          all_u     = 1;
          for (int s = 0; s < NumSrc; s++) begin
            if (regs[s]) begin
              if (pend_write[w][h.src[s]]) o_hazard[w] = 1;
              o_src_u[w][s] = uniform[w][h.src[s]];
              if (!uniform[w][h.src[s]]) all_u = 0;
            end
          end
          if (has_dst && (pend_write[w][h.dst] || pend_reads[w][h.dst] != 0)) o_hazard[w] = 1;

          retire[w] = kind == KindCtrl || h.mask == '0;
          o_scalar[w] = isa_scalar(h.op) && h.mask != '0 && i_mode.scal_mode != SCAL_OFF &&
              (h.hint || (i_mode.scal_mode == SCAL_HINT_U && all_u));
          live = state[w] == StActive;
          clear[w] = live && !o_hazard[w];
          case (kind)
            KindSfu: kind_free = i_free_sfu;
            KindMem: kind_free = i_free_lsu;
            default: kind_free = i_free_alu;
          endcase
          if (live && retire[w]) begin
            vec_cand[w] = 1;
          end else if (clear[w] && !retire[w]) begin
            if (o_scalar[w]) begin
              if (i_scu_free) begin
                sca_cand[w] = 1;
              end else if (i_mode.overflow_en && i_free_alu) begin
                vec_cand[w] = 1;
              end
            end else if (kind_free) begin
              vec_cand[w] = 1;
            end
          end
        end
      end

      // Picks
      for (int k = 0; k < 2; k++) begin
        o_pick[k] = -1;
        if (greedy[k] >= 0 && (k == SlotVec ? vec_cand[greedy[k]] : sca_cand[greedy[k]])) begin
          o_pick[k] = greedy[k];
        end else begin
          foreach (order[i]) begin
            if (o_pick[k] < 0 && (k == SlotVec ? vec_cand[order[i]] : sca_cand[order[i]])) begin
              o_pick[k] = order[i];
            end
          end
        end
      end

      for (int w = 0; w < NumWarps; w++) begin
        o_pop[w]   = o_pick[SlotVec] == w || o_pick[SlotSca] == w;
        o_flush[w] = o_pick[SlotVec] == w && fifo[w][0].op == OP_EXIT;
      end

      for (int k = 0; k < 2; k++) begin
        o_issue_valid[k] = 0;
        o_issue[k]       = '0;
        if (o_pick[k] >= 0 && !retire[o_pick[k]]) begin
          int w;
          w                    = o_pick[k];
          h                    = fifo[w][0];
          o_issue_valid[k]     = 1;
          o_issue[k].warp      = warp_t'(w);
          o_issue[k].op        = h.op;
          o_issue[k].rm        = h.rm;
          o_issue[k].dst_valid = isa_has_dst(h.op);
          o_issue[k].dst       = h.dst;
          o_issue[k].src       = h.src;
          o_issue[k].src_reg   = isa_reg_srcs(h.op, h.imm_valid);
          o_issue[k].src_u     = o_src_u[w];
          o_issue[k].imm_valid = h.imm_valid;
          o_issue[k].imm       = h.imm;
          o_issue[k].mask      = h.mask;
        end
      end

      // Events
      lacks_vcu      = 0;
      scalar_blocked = 0;
      for (int w = 0; w < NumWarps; w++) begin
        if (clear[w] && !retire[w]) begin
          int kind;
          bit kind_free;
          kind = isa_kind(fifo[w][0].op);
          case (kind)
            KindSfu: kind_free = i_free_sfu;
            KindMem: kind_free = i_free_lsu;
            default: kind_free = i_free_alu;
          endcase
          if (!o_scalar[w] && !kind_free) lacks_vcu = 1;
          if (o_scalar[w] && !i_scu_free && i_mode.overflow_en && !i_free_alu) lacks_vcu = 1;
          if (o_scalar[w] && !i_scu_free) scalar_blocked = 1;
        end
      end

      n_ev = '0;
      if (o_pick[SlotVec] >= 0) begin
        int w;
        w = o_pick[SlotVec];
        h = fifo[w][0];
        if (isa_kind(h.op) == KindCtrl) begin
          n_ev.issue_ctrl = 1;
          n_ev.retire     = 1;
        end else if (h.mask == '0) begin
          n_ev.issue_zero = 1;
          n_ev.retire     = 1;
        end else if (o_scalar[w]) begin
          n_ev.issue_ovf = 1;
        end else begin
          n_ev.issue_vec = 1;
        end
      end
      if (o_pick[SlotSca] >= 0) n_ev.issue_sca = 1;
      n_ev.stall_vcu = o_pick[SlotVec] < 0 && lacks_vcu;
      n_ev.stall_scu = scalar_blocked;

      // Errors
      n_err_opcode   = o_pick[SlotVec] >= 0 && !isa_defined(fifo[o_pick[SlotVec]][0].op);
      n_err_launch   = i_launch_valid && state[i_launch_warp] != StFree;
      n_err_release  = 0;
      for (int w = 0; w < NumWarps; w++) begin
        if (i_bar_release[w] && state[w] != StWaiting) n_err_release = 1;
      end
      o_clear_valid = i_launch_valid && state[i_launch_warp] == StFree;
      o_clear_warp  = i_launch_warp;

      // Writeback lookups
      for (int i = 0; i < NumPorts; i++) begin
        o_lookup_pending[i] = pend_write[i_lookup_warp[i]][i_lookup_reg[i]];
        o_lookup_u[i]       = uniform[i_lookup_warp[i]][i_lookup_reg[i]];
      end

      // Barrier and completion
      for (int w = 0; w < NumWarps; w++) begin
        n_arrive[w] = state[w] == StWaiting && !i_mem_pending[w] && !i_bar_release[w];
        n_done[w]   = state[w] == StDraining && fifo[w].size() == 0 && !i_busy[w]
                   && !o_warp_pending[w];
        // The credit of an issue goes out first. The credits of stale slots
        // are owed and paid one per cycle in a cycle without an issue of the
        // warp; an EXIT forfeits them, those of its own cycle included.
        if (o_flush[w] || o_pop[w]) begin
          n_credit[w] = 1;
        end else begin
          n_credit[w] = owed[w] + o_stale[w] > 0;
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // State update at the end of the cycle
    // ------------------------------------------------------------------------

    function void commit();
      int next_state[NumWarps];

      // Buffer
      for (int w = 0; w < NumWarps; w++) begin
        if (o_pop[w]) void'(fifo[w].pop_front());
      end
      for (int k = 0; k < 2; k++) begin
        if (o_slot_take[k]) fifo[int'(i_slot[k].warp)].push_back(i_slot[k]);
      end
      for (int w = 0; w < NumWarps; w++) begin
        if (o_flush[w]) fifo[w].delete();
        n_space[w] = accepts(w) && !o_flush[w] && fifo[w].size() < Depth;
      end

      // Credits owed for stale slots
      for (int w = 0; w < NumWarps; w++) begin
        if (o_flush[w]) begin
          owed[w] = 0;
        end else begin
          owed[w] = owed[w] + o_stale[w];
          if (!o_pop[w] && n_credit[w]) owed[w]--;
        end
      end

      // Scoreboard
      if (o_clear_valid) begin
        for (int r = 0; r < NumRegs; r++) uniform[i_launch_warp][r] = 0;
      end
      for (int k = 0; k < 2; k++) begin
        if (o_issue_valid[k]) begin
          int              w;
          bit [NumSrc-1:0] keep;
          w    = int'(o_issue[k].warp);
          keep = isa_distinct(o_issue[k].src, o_issue[k].src_reg);
          if (o_issue[k].dst_valid) pend_write[w][o_issue[k].dst] = 1;
          for (int s = 0; s < NumSrc; s++) begin
            if (keep[s]) pend_reads[w][o_issue[k].src[s]]++;
          end
        end
      end
      for (int p = 0; p < NumRelease; p++) begin
        if (i_release_valid[p]) begin
          int              w;
          bit [NumSrc-1:0] keep;
          w    = int'(i_release[p].warp);
          keep = isa_distinct(i_release[p].src, i_release[p].src_reg);
          for (int s = 0; s < NumSrc; s++) begin
            if (keep[s]) pend_reads[w][i_release[p].src[s]]--;
          end
        end
      end
      for (int i = 0; i < NumPorts; i++) begin
        if (i_wdone_valid[i]) begin
          pend_write[i_wdone[i].warp][i_wdone[i].dst] = 0;
          uniform[i_wdone[i].warp][i_wdone[i].dst]    = i_wdone[i].uniform;
        end
      end

      // Warp states
      for (int w = 0; w < NumWarps; w++) begin
        next_state[w] = state[w];
        case (state[w])
          StFree: begin
            if (o_clear_valid && i_launch_warp == w) next_state[w] = StActive;
          end
          StActive: begin
            if (o_pick[SlotVec] == w && o_head[w].op == OP_BAR) next_state[w] = StWaiting;
            if (o_pick[SlotVec] == w && o_head[w].op == OP_EXIT) next_state[w] = StDraining;
          end
          StWaiting: begin
            if (i_bar_release[w]) next_state[w] = StActive;
          end
          default: begin
            if (n_done[w]) next_state[w] = StFree;
          end
        endcase
      end
      for (int w = 0; w < NumWarps; w++) state[w] = next_state[w];

      if (o_clear_valid) begin
        int w;
        w           = i_launch_warp;
        gen[w]      = i_launch_gen;
        launched[w] = 1;
        foreach (order[i]) begin
          if (order[i] == w) begin
            order.delete(i);
            break;
          end
        end
        order.push_back(w);
      end

      for (int k = 0; k < 2; k++) begin
        if (o_pick[k] >= 0) greedy[k] = o_pick[k];
      end
    endfunction

  endclass

endpackage
