// ============================================================================
// tb_frontend.sv
// Unit testbench of instruction buffer, scheduler and scoreboard
// ============================================================================

module tb_frontend;

  import ttc_pkg::*;
  import tb_frontend_ref_pkg::*;

  localparam ttc_cfg_t Cfg = TtcCfg;
  localparam int NumVcu = Cfg.NumVcu;
  localparam int NumScu = Cfg.NumScu;
  localparam int NumColl = NumVcu + NumScu;
  localparam int Watchdog = 4000;
  localparam int MaxErrors = 20;
  localparam int MaxCycles = 400000;

  // Tag states
  localparam int TagAccepted = 1;
  localparam int TagPopped = 2;
  localparam int TagFlushed = 3;

  // ==========================================================================
  // Clock, reset and nets
  // ==========================================================================

  logic clk_i;
  logic rst_ni;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  logic          [             1:0]             slot_valid;
  ttc_decode_t   [             1:0]             slot;
  logic          [             1:0]             slot_ready;
  logic          [    NumWarps-1:0]             space;
  logic          [    NumWarps-1:0]             credit;
  logic          [    NumWarps-1:0]             warp_accept;
  logic          [    NumWarps-1:0]             warp_launched;
  gen_t          [    NumWarps-1:0]             warp_gen;
  logic          [    NumWarps-1:0]             head_valid;
  ttc_decode_t   [    NumWarps-1:0]             head;
  logic          [    NumWarps-1:0]             head_pop;
  logic          [    NumWarps-1:0]             head_flush;
  logic                                         err_decode;
  logic                                         ibuf_idle;

  ttc_mode_t                                    mode;
  logic                                         launch_valid;
  warp_t                                        launch_warp;
  gen_t                                         launch_gen;
  logic                                         warp_clear_valid;
  warp_t                                        warp_clear;
  logic          [    NumWarps-1:0]             bar_release;
  logic          [    NumWarps-1:0]             bar_arrive;
  logic          [    NumWarps-1:0]             warp_done;
  logic          [    NumWarps-1:0]             head_hazard;
  logic          [    NumWarps-1:0][NumSrc-1:0] head_src_u;
  logic          [    NumWarps-1:0]             warp_pending;
  logic                                         vcu_free_alu;
  logic                                         vcu_free_sfu;
  logic                                         vcu_free_lsu;
  logic                                         scu_free;
  logic          [    NumWarps-1:0]             warp_mem_pending;
  logic          [    NumWarps-1:0]             warp_busy;
  logic                                         vec_issue_valid;
  ttc_issue_t                                   vec_issue;
  logic                                         sca_issue_valid;
  ttc_issue_t                                   sca_issue;
  ttc_sched_ev_t                                sched_ev;
  logic                                         err_launch;
  logic                                         err_release;
  logic                                         err_opcode;

  logic          [  NumRelease-1:0]             release_valid;
  ttc_release_t  [  NumRelease-1:0]             release_req;
  logic          [NumWrSources-1:0]             wdone_valid;
  ttc_wdone_t    [NumWrSources-1:0]             wdone;
  warp_t         [NumWrSources-1:0]             lookup_warp;
  reg_t          [NumWrSources-1:0]             lookup_reg;
  logic          [NumWrSources-1:0]             lookup_pending;
  logic          [NumWrSources-1:0]             lookup_u;
  logic                                         sb_idle;

  // ==========================================================================
  // Units under test
  // ==========================================================================

  ttc_ibuf #(
    .Cfg     (Cfg),
    .decode_t(ttc_decode_t)
  ) u_ibuf (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .slot_valid_i   (slot_valid),
    .slot_i         (slot),
    .slot_ready_o   (slot_ready),
    .space_o        (space),
    .credit_o       (credit),
    .warp_accept_i  (warp_accept),
    .warp_launched_i(warp_launched),
    .warp_gen_i     (warp_gen),
    .head_valid_o   (head_valid),
    .head_o         (head),
    .pop_i          (head_pop),
    .flush_i        (head_flush),
    .err_decode_o   (err_decode),
    .idle_o         (ibuf_idle)
  );

  ttc_warp_sched #(
    .Cfg     (Cfg),
    .decode_t(ttc_decode_t)
  ) u_warp_sched (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .mode_i            (mode),
    .launch_valid_i    (launch_valid),
    .launch_warp_i     (launch_warp),
    .launch_gen_i      (launch_gen),
    .warp_clear_valid_o(warp_clear_valid),
    .warp_clear_o      (warp_clear),
    .bar_release_i     (bar_release),
    .bar_arrive_o      (bar_arrive),
    .warp_done_o       (warp_done),
    .warp_accept_o     (warp_accept),
    .warp_launched_o   (warp_launched),
    .warp_gen_o        (warp_gen),
    .head_valid_i      (head_valid),
    .head_i            (head),
    .pop_o             (head_pop),
    .flush_o           (head_flush),
    .head_hazard_i     (head_hazard),
    .head_src_u_i      (head_src_u),
    .warp_pending_i    (warp_pending),
    .vcu_free_alu_i    (vcu_free_alu),
    .vcu_free_sfu_i    (vcu_free_sfu),
    .vcu_free_lsu_i    (vcu_free_lsu),
    .scu_free_i        (scu_free),
    .warp_mem_pending_i(warp_mem_pending),
    .warp_busy_i       (warp_busy),
    .vec_issue_valid_o (vec_issue_valid),
    .vec_issue_o       (vec_issue),
    .sca_issue_valid_o (sca_issue_valid),
    .sca_issue_o       (sca_issue),
    .ev_o              (sched_ev),
    .err_launch_o      (err_launch),
    .err_release_o     (err_release),
    .err_opcode_o      (err_opcode)
  );

  ttc_scoreboard #(
    .Cfg     (Cfg),
    .decode_t(ttc_decode_t)
  ) u_scoreboard (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .head_valid_i     (head_valid),
    .head_i           (head),
    .head_hazard_o    (head_hazard),
    .head_src_u_o     (head_src_u),
    .vec_issue_valid_i(vec_issue_valid),
    .vec_issue_i      (vec_issue),
    .sca_issue_valid_i(sca_issue_valid),
    .sca_issue_i      (sca_issue),
    .release_valid_i  (release_valid),
    .release_i        (release_req),
    .wdone_valid_i    (wdone_valid),
    .wdone_i          (wdone),
    .clear_valid_i    (warp_clear_valid),
    .clear_warp_i     (warp_clear),
    .lookup_warp_i    (lookup_warp),
    .lookup_reg_i     (lookup_reg),
    .lookup_pending_o (lookup_pending),
    .lookup_u_o       (lookup_u),
    .warp_pending_o   (warp_pending),
    .idle_o           (sb_idle)
  );

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  frontend_ref model;

  int          now;
  int          errors;
  int          last_progress;
  string       case_name;
  int          case_errors;
  int          cases_passed;
  int          cases_failed;

  // Fetch side
  bit          fetch_live         [    NumWarps];
  bit          fetch_ever         [    NumWarps];
  bit          fetch_old_valid    [    NumWarps];
  gen_t        fetch_gen          [    NumWarps];
  gen_t        fetch_old_gen      [    NumWarps];
  int          credits            [    NumWarps];
  ttc_decode_t prog               [    NumWarps] [      $];
  int unsigned next_tag;
  bit          auto_fetch;
  int          fetch_rate;
  bit          honour_credits;
  bit          inject_slots;
  bit          held_valid         [           2];
  ttc_decode_t held_slot          [           2];
  bit          held_charge        [           2];
  bit          held_from_prog     [           2];

  // Directed drive, one cycle
  bit          drv_slot_valid     [           2];
  ttc_decode_t drv_slot           [           2];
  bit          drv_launch;
  int          drv_launch_warp;
  gen_t        drv_launch_gen;
  bit          drv_release        [    NumWarps];

  // Slots of the current cycle
  bit          cur_charge         [           2];
  bit          cur_from_prog      [           2];
  bit          cur_scripted;

  // Launches
  bit          auto_launch;
  int          launch_budget;
  int          launch_rate;
  bit          inject_launch;
  bit          cur_auto_launch;

  // Barrier unit
  bit          auto_barrier;
  int          bar_delay_max;
  int          bar_due            [    NumWarps];
  bit          inject_release;
  int          early_release_rate;
  int          st_arrive_cycles;

  // Collectors
  bit          coll_valid         [     NumColl];
  ttc_issue_t  coll_issue         [     NumColl];
  int          coll_kind          [     NumColl];
  int          coll_ready_time    [     NumColl];
  bit          coll_released      [     NumColl];
  int          coll_disp_time     [     NumColl];
  bit          coll_releasing     [     NumColl];
  bit          hold_releases;
  bit          force_vcu_busy;
  bit          force_scu_busy;
  int          vblock_until;
  int          sblock_until;
  int          block_rate;
  int          release_delay_max;
  int          dispatch_delay_max;
  int          wb_delay_max;
  int          uniform_rate;

  // Writeback completions
  ttc_wdone_t  wbq                [           $];
  int          wbq_time           [           $];
  bit          wb_sending         [NumWrSources];
  int          wb_index           [NumWrSources];

  // Independent hazard bookkeeping
  int          writers            [    NumWarps] [NumRegs];
  int          readers            [    NumWarps] [NumRegs];

  // Tags
  int          tag_state          [int unsigned];
  int          tag_issues         [int unsigned];
  bit          tag_retire         [int unsigned];
  int unsigned last_pop_tag       [    NumWarps];
  bit          pop_seen           [    NumWarps];

  // Statistics of the current case
  int          st_issue_vec;
  int          st_issue_sca;
  int          st_issue_ovf;
  int          st_issue_zero;
  int          st_issue_ctrl;
  int          st_retire;
  int          st_stall_vcu;
  int          st_stall_scu;
  int          st_err_decode;
  int          st_err_launch;
  int          st_err_release;
  int          st_err_opcode;
  int          st_done;
  int          st_arrive_busy;
  int          st_max_reads;
  int          st_stale_drop;
  int          st_stale_credit;

  // Per-cycle trace of one warp's pops and credit pulses, for directed checks
  string       trace_pop;
  string       trace_credit;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic int rnd(int n);
    return (n <= 1) ? 0 : int'($urandom_range(n - 1, 0));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99, 0)) < percent;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("[cycle %0d] %s: %s", now, case_name, msg);
    if (errors == MaxErrors) stop_run();
  endtask

  task automatic stop_run();
    cases_failed++;
    $display("tb_frontend: %0d passed, %0d failed", cases_passed, cases_failed);
    $finish;
  endtask

  task automatic expect_that(bit condition, string msg);
    if (!condition) fail(msg);
  endtask

  function automatic ttc_decode_t instr(logic [OpWidth-1:0] op, int dst, int src0, int src1,
                                        int src2, lane_mask_t mask = '1, bit hint = 1'b0,
                                        bit imm_valid = 1'b0);
    ttc_decode_t d;
    d           = '0;
    d.op        = op;
    d.dst       = reg_t'(dst);
    d.src[0]    = reg_t'(src0);
    d.src[1]    = reg_t'(src1);
    d.src[2]    = reg_t'(src2);
    d.mask      = mask;
    d.hint      = hint;
    d.imm_valid = imm_valid;
    return d;
  endfunction

  // Stamps the warp and a unique tag, carried in the immediate field
  function automatic ttc_decode_t stamp(ttc_decode_t d, int w, gen_t g);
    ttc_decode_t s;
    s      = d;
    s.warp = warp_t'(w);
    s.gen  = g;
    s.imm  = next_tag;
    next_tag++;
    return s;
  endfunction

  function automatic logic [OpWidth-1:0] random_op();
    int pick;
    pick = rnd(100);
    if (pick < 30) return OpWidth'('h10 + rnd(14));
    if (pick < 38) return OpWidth'('h20 + rnd(10));
    if (pick < 45) return OpWidth'('h30 + rnd(7));
    if (pick < 55) return OpWidth'('h40 + rnd(8));
    if (pick < 63) return OpWidth'('h50 + rnd(6));
    if (pick < 74) return OpWidth'('h60 + rnd(3));
    if (pick < 79) return OP_NOP;
    if (pick < 81) return OP_BAR;
    if (pick < 83) begin
      case (rnd(
          6
      ))
        0:       return OpWidth'('h03);
        1:       return OpWidth'('h1e);
        2:       return OpWidth'('h37);
        3:       return OpWidth'('h48);
        4:       return OpWidth'('h63);
        default: return OpWidth'('h7f);
      endcase
    end
    return OpWidth'('h10 + rnd(14));
  endfunction

  function automatic lane_mask_t random_mask();
    lane_mask_t m;
    int         pick;
    pick = rnd(100);
    if (pick < 70) return '1;
    if (pick < 78) return '0;
    if (pick < 86) begin
      m = '0;
      m[rnd(Cfg.NumLanes)] = 1'b1;
      return m;
    end
    for (int l = 0; l < Cfg.NumLanes; l++) m[l] = chance(50);
    return m;
  endfunction

  function automatic ttc_decode_t random_instr(int pool);
    return instr(
        random_op(),
        rnd(
            pool
        ),
        rnd(
            pool
        ),
        rnd(
            pool
        ),
        rnd(
            pool
        ),
        random_mask(),
        chance(
            50
        ),
        chance(
            20)
    );
  endfunction

  function automatic void push_prog(int w, ttc_decode_t d);
    prog[w].push_back(stamp(d, w, '0));
  endfunction

  function automatic void random_program(int w);
    int length;
    int pool;
    length = 3 + rnd(25);
    case (rnd(
        3
    ))
      0:       pool = 2;
      1:       pool = 4;
      default: pool = NumRegs;
    endcase
    prog[w].delete();
    for (int i = 0; i < length; i++) push_prog(w, random_instr(pool));
    push_prog(w, instr(OP_EXIT, 0, 0, 0, 0));
    for (int i = rnd(4); i > 0; i--) push_prog(w, random_instr(pool));
  endfunction

  function automatic bit env_empty();
    for (int c = 0; c < NumColl; c++) begin
      if (coll_valid[c]) return 0;
    end
    return wbq.size() == 0;
  endfunction

  function automatic bit all_done();
    for (int w = 0; w < NumWarps; w++) begin
      if (fetch_live[w] || model.state[w] != StFree) return 0;
    end
    return env_empty() && model.o_ibuf_idle && model.o_sb_idle;
  endfunction

  function automatic int kind_of(ttc_issue_t issue, bit scalar_slot);
    if (scalar_slot) return KindAlu;
    return isa_kind(issue.op);
  endfunction

  function automatic void clear_stats();
    st_issue_vec     = 0;
    st_issue_sca     = 0;
    st_issue_ovf     = 0;
    st_issue_zero    = 0;
    st_issue_ctrl    = 0;
    st_retire        = 0;
    st_stall_vcu     = 0;
    st_stall_scu     = 0;
    st_err_decode    = 0;
    st_err_launch    = 0;
    st_err_release   = 0;
    st_err_opcode    = 0;
    st_done          = 0;
    st_arrive_busy   = 0;
    st_max_reads     = 0;
    st_stale_drop    = 0;
    st_stale_credit  = 0;
    st_arrive_cycles = 0;
  endfunction

  // ==========================================================================
  // Environment reset
  // ==========================================================================

  function automatic void env_reset();
    for (int w = 0; w < NumWarps; w++) begin
      fetch_live[w]      = 0;
      fetch_ever[w]      = 0;
      fetch_old_valid[w] = 0;
      fetch_gen[w]       = '0;
      fetch_old_gen[w]   = '0;
      credits[w]         = 0;
      prog[w].delete();
      bar_due[w]      = -1;
      drv_release[w]  = 0;
      last_pop_tag[w] = 0;
      pop_seen[w]     = 0;
      for (int r = 0; r < NumRegs; r++) begin
        writers[w][r] = 0;
        readers[w][r] = 0;
      end
    end
    for (int k = 0; k < 2; k++) begin
      held_valid[k]     = 0;
      drv_slot_valid[k] = 0;
    end
    for (int c = 0; c < NumColl; c++) begin
      coll_valid[c]     = 0;
      coll_releasing[c] = 0;
    end
    wbq.delete();
    wbq_time.delete();
    tag_state.delete();
    tag_issues.delete();
    tag_retire.delete();
    drv_launch         = 0;
    auto_fetch         = 0;
    fetch_rate         = 100;
    honour_credits     = 1;
    inject_slots       = 0;
    auto_launch        = 0;
    launch_budget      = 0;
    launch_rate        = 20;
    inject_launch      = 0;
    auto_barrier       = 1;
    bar_delay_max      = 4;
    inject_release     = 0;
    early_release_rate = 2;
    hold_releases      = 0;
    force_vcu_busy     = 0;
    force_scu_busy     = 0;
    vblock_until       = 0;
    sblock_until       = 0;
    block_rate         = 0;
    release_delay_max  = 3;
    dispatch_delay_max = 2;
    wb_delay_max       = 4;
    uniform_rate       = 50;
    mode               = '0;
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  // One process runs every cycle, so the large tasks below are instantiated
  // once; the cases only wait for the end of a cycle.
  event cycle_done;

  initial begin
    wait (rst_ni === 1'b1);
    forever begin
      @(posedge clk_i);
      #1;
      now++;
      if (rst_ni !== 1'b1) begin
        hold_in_reset();
        ->cycle_done;
        continue;
      end
      check_registered();
      drive_inputs();
      #4;
      check_combinational();
      account_tags();
      model.commit();
      update_env();
      watchdog();
      ->cycle_done;
    end
  end

  // The neighbour models share the reset of the units, so everything in
  // flight is dropped with them
  task automatic hold_in_reset();
    model.reset();
    env_reset();
    slot_valid       = '0;
    launch_valid     = 1'b0;
    bar_release      = '0;
    vcu_free_alu     = 1'b0;
    vcu_free_sfu     = 1'b0;
    vcu_free_lsu     = 1'b0;
    scu_free         = 1'b0;
    warp_busy        = '0;
    warp_mem_pending = '0;
    release_valid    = '0;
    wdone_valid      = '0;
    last_progress    = now;
  endtask

  task automatic step();
    @(cycle_done);
  endtask

  task automatic steps(int count);
    for (int i = 0; i < count; i++) step();
  endtask

  task automatic watchdog();
    bit busy;
    busy = !env_empty() || !model.o_ibuf_idle;
    for (int w = 0; w < NumWarps; w++) begin
      if (model.state[w] != StFree || prog[w].size() != 0) busy = 1;
    end
    if (!busy) begin
      last_progress = now;
    end
    if (now - last_progress > Watchdog || now > MaxCycles) begin
      fail($sformatf("watchdog: no progress for %0d cycles", Watchdog));
      if (errors < MaxErrors) stop_run();
    end
  endtask

  task automatic run_until_done(int limit);
    int start;
    start = now;
    while (!all_done()) begin
      if (now - start > limit) begin
        fail("work did not finish in time");
        return;
      end
      step();
    end
    expect_that(ibuf_idle && sb_idle, "unit idle outputs low with no work left");
  endtask

  // ==========================================================================
  // Registered outputs
  // ==========================================================================

  task automatic check_registered();
    for (int w = 0; w < NumWarps; w++) begin
      if (credit[w] !== model.n_credit[w])
        fail($sformatf("credit[%0d] %b, expected %b", w, credit[w], model.n_credit[w]));
      if (space[w] !== model.n_space[w])
        fail($sformatf("space[%0d] %b, expected %b", w, space[w], model.n_space[w]));
      if (bar_arrive[w] !== model.n_arrive[w])
        fail($sformatf("bar_arrive[%0d] %b, expected %b", w, bar_arrive[w], model.n_arrive[w]));
      if (warp_done[w] !== model.n_done[w])
        fail($sformatf("warp_done[%0d] %b, expected %b", w, warp_done[w], model.n_done[w]));
    end
    if (sched_ev !== model.n_ev) fail($sformatf("events %h, expected %h", sched_ev, model.n_ev));
    if (err_decode !== model.n_err_decode)
      fail($sformatf("err_decode %b, expected %b", err_decode, model.n_err_decode));
    if (err_launch !== model.n_err_launch)
      fail($sformatf("err_launch %b, expected %b", err_launch, model.n_err_launch));
    if (err_release !== model.n_err_release)
      fail($sformatf("err_release %b, expected %b", err_release, model.n_err_release));
    if (err_opcode !== model.n_err_opcode)
      fail($sformatf("err_opcode %b, expected %b", err_opcode, model.n_err_opcode));

    // Statistics
    st_issue_vec += int'(sched_ev.issue_vec);
    st_issue_sca += int'(sched_ev.issue_sca);
    st_issue_ovf += int'(sched_ev.issue_ovf);
    st_issue_zero += int'(sched_ev.issue_zero);
    st_issue_ctrl += int'(sched_ev.issue_ctrl);
    st_retire += int'(sched_ev.retire);
    st_stall_vcu += int'(sched_ev.stall_vcu);
    st_stall_scu += int'(sched_ev.stall_scu);
    st_err_decode += int'(err_decode);
    st_err_launch += int'(err_launch);
    st_err_release += int'(err_release);
    st_err_opcode += int'(err_opcode);

    // Fetch side reacts to credits and completions
    for (int w = 0; w < NumWarps; w++) begin
      if (credit[w] && fetch_live[w]) begin
        credits[w]++;
        if (honour_credits && credits[w] > Cfg.IbufDepth) begin
          fail($sformatf("warp %0d holds %0d credits", w, credits[w]));
        end
      end
      if (warp_done[w]) begin
        st_done++;
        if (!fetch_live[w]) fail($sformatf("warp_done[%0d] for a warp that was not running", w));
        fetch_live[w] = 0;
        credits[w]    = 0;
        prog[w].delete();
        last_progress = now;
      end
    end

    // Barrier unit sees arrive
    for (int w = 0; w < NumWarps; w++) begin
      if (bar_arrive[w]) begin
        st_arrive_cycles++;
        if (warp_busy[w] === 1'b1) st_arrive_busy++;
        if (auto_barrier && bar_due[w] < 0) bar_due[w] = now + rnd(bar_delay_max + 1);
      end
    end
  endtask

  // ==========================================================================
  // Inputs
  // ==========================================================================

  task automatic drive_inputs();
    int free_vec;
    int free_sca;
    int sfu_count;
    int lsu_count;
    bit vblocked;
    bit sblocked;
    bit mem_pend  [NumWarps];
    bit busy      [NumWarps];
    int sent;
    int used      [NumWarps];

    // Collector availability
    if (block_rate > 0 && now >= vblock_until && chance(block_rate))
      vblock_until = now + 1 + rnd(20);
    if (block_rate > 0 && now >= sblock_until && chance(block_rate))
      sblock_until = now + 1 + rnd(20);
    vblocked  = force_vcu_busy || now < vblock_until;
    sblocked  = force_scu_busy || now < sblock_until;
    free_vec  = 0;
    free_sca  = 0;
    sfu_count = 0;
    lsu_count = 0;
    for (int w = 0; w < NumWarps; w++) begin
      mem_pend[w] = 0;
      busy[w]     = 0;
    end
    for (int c = 0; c < NumColl; c++) begin
      if (!coll_valid[c]) begin
        if (c < NumVcu) free_vec++;
        else free_sca++;
      end else begin
        busy[coll_issue[c].warp] = 1;
        if (c < NumVcu && coll_kind[c] == KindSfu) sfu_count++;
        if (c < NumVcu && coll_kind[c] == KindMem) begin
          lsu_count++;
          mem_pend[coll_issue[c].warp] = 1;
        end
        // A scalar collector that leaves this cycle counts as free
        if (c >= NumVcu && coll_released[c] && now >= coll_disp_time[c]) free_sca++;
      end
    end
    vcu_free_alu = free_vec > 0 && !vblocked;
    vcu_free_sfu = free_vec > 0 && !vblocked && sfu_count < Cfg.SfuCap;
    vcu_free_lsu = free_vec > 0 && !vblocked && lsu_count < Cfg.LsuCap;
    scu_free     = free_sca > 0 && !sblocked;
    for (int w = 0; w < NumWarps; w++) begin
      warp_busy[w]        = busy[w];
      warp_mem_pending[w] = mem_pend[w];
    end

    // Read releases, oldest collectors first
    release_valid = '0;
    release_req   = '0;
    sent          = 0;
    for (int c = 0; c < NumColl; c++) begin
      coll_releasing[c] = 0;
      if (sent < NumRelease && coll_valid[c] && !coll_released[c] && !hold_releases
          && now >= coll_ready_time[c]) begin
        release_valid[sent]       = 1'b1;
        release_req[sent].warp    = coll_issue[c].warp;
        release_req[sent].src     = coll_issue[c].src;
        release_req[sent].src_reg = coll_issue[c].src_reg;
        coll_releasing[c]         = 1;
        sent++;
      end
    end

    // Writeback completions
    wdone_valid = '0;
    wdone       = '0;
    sent        = 0;
    for (int i = 0; i < NumWrSources; i++) wb_sending[i] = 0;
    for (int q = 0; q < wbq.size() && sent < NumWrSources; q++) begin
      if (wbq_time[q] <= now) begin
        int port;
        port = rnd(NumWrSources);
        while (wb_sending[port]) port = (port + 1) % NumWrSources;
        wdone_valid[port]   = 1'b1;
        wdone[port]         = wbq[q];
        wdone[port].uniform = chance(uniform_rate);
        wb_sending[port]    = 1;
        wb_index[port]      = q;
        sent++;
      end
    end
    for (int i = 0; i < NumWrSources; i++) begin
      if (wdone_valid[i]) begin
        lookup_warp[i] = wdone[i].warp;
        lookup_reg[i]  = wdone[i].dst;
      end else begin
        lookup_warp[i] = warp_t'(rnd(NumWarps));
        lookup_reg[i]  = reg_t'(rnd(NumRegs));
      end
    end

    // Decode slots
    for (int w = 0; w < NumWarps; w++) used[w] = 0;
    slot_valid   = '0;
    slot         = '0;
    cur_scripted = drv_slot_valid[0] || drv_slot_valid[1];
    for (int k = 0; k < 2; k++) begin
      cur_charge[k]    = 0;
      cur_from_prog[k] = 0;
      if (cur_scripted) begin
        slot_valid[k] = drv_slot_valid[k];
        slot[k] = drv_slot[k];
        // Section 4.2: every slot presented for a running warp takes a
        // credit, a stale one included
        cur_charge[k] = drv_slot_valid[k] && honour_credits && fetch_live[drv_slot[k].warp];
      end else if (held_valid[k]) begin
        slot_valid[k]    = 1'b1;
        slot[k]          = held_slot[k];
        cur_charge[k]    = held_charge[k];
        cur_from_prog[k] = held_from_prog[k];
      end
      if (slot_valid[k] && cur_from_prog[k]) used[slot[k].warp]++;
    end
    if (!cur_scripted && auto_fetch) begin
      for (int k = 0; k < 2; k++) begin
        int cand[$];
        if (slot_valid[k] || !chance(fetch_rate)) continue;
        for (int w = 0; w < NumWarps; w++) begin
          if (fetch_live[w] && prog[w].size() > used[w]
              && (!honour_credits || credits[w] > used[w]))
            cand.push_back(w);
        end
        // Slot 1 never carries a warp that a held slot 0 still owes
        if (k == 1 && held_valid[0]) begin
          foreach (cand[i]) begin
            if (cand[i] == int'(held_slot[0].warp)) cand.delete(i);
          end
        end
        if (cand.size() == 0) continue;
        begin
          int w;
          w = cand[rnd(cand.size())];
          if (k == 1 && slot_valid[0] && cur_from_prog[0] && chance(40) && cand.size() > 0) begin
            foreach (cand[i]) begin
              if (cand[i] == int'(slot[0].warp)) w = cand[i];
            end
          end
          slot_valid[k]    = 1'b1;
          slot[k]          = prog[w][used[w]];
          slot[k].warp     = warp_t'(w);
          slot[k].gen      = fetch_gen[w];
          cur_charge[k]    = honour_credits;
          cur_from_prog[k] = 1;
          used[w]++;
        end
      end
    end
    if (!cur_scripted && inject_slots) begin
      for (int k = 0; k < 2; k++) begin
        if (slot_valid[k]) continue;
        for (int w = 0; w < NumWarps; w++) begin
          int charged;
          if (slot_valid[k]) break;
          // A stale slot of a running warp is paid for like any other
          charged = 0;
          for (int j = 0; j < 2; j++) begin
            if (slot_valid[j] && cur_charge[j] && int'(slot[j].warp) == w) charged++;
          end
          if (!fetch_ever[w] && chance(2)) begin
            slot_valid[k] = 1'b1;
            slot[k]       = stamp(random_instr(NumRegs), w, gen_t'(rnd(4)));
          end else if (fetch_live[w] && fetch_old_valid[w]
                       && (!honour_credits || credits[w] > charged) && chance(10)) begin
            slot_valid[k] = 1'b1;
            slot[k]       = stamp(random_instr(NumRegs), w, fetch_old_gen[w]);
            cur_charge[k] = honour_credits;
          end else if (fetch_ever[w] && !fetch_live[w] && chance(2)) begin
            slot_valid[k] = 1'b1;
            slot[k]       = stamp(random_instr(NumRegs), w, fetch_gen[w]);
          end
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (slot_valid[k] && cur_charge[k] && credits[slot[k].warp] < 1 + ((k == 1 && cur_charge[0]
          && slot[0].warp == slot[1].warp) ? 1 : 0)) begin
        fail("testbench presented a slot without a credit");
      end
    end

    // Launch
    launch_valid    = 1'b0;
    launch_warp     = '0;
    launch_gen      = '0;
    cur_auto_launch = 0;
    if (drv_launch) begin
      launch_valid = 1'b1;
      launch_warp  = warp_t'(drv_launch_warp);
      launch_gen   = drv_launch_gen;
      drv_launch   = 0;
    end else if (auto_launch && launch_budget > 0 && chance(launch_rate)) begin
      int cand[$];
      for (int w = 0; w < NumWarps; w++) begin
        if (!fetch_live[w]) cand.push_back(w);
      end
      if (cand.size() > 0) begin
        int w;
        w               = cand[rnd(cand.size())];
        launch_valid    = 1'b1;
        launch_warp     = warp_t'(w);
        launch_gen      = fetch_gen[w] + 1'b1;
        cur_auto_launch = 1;
      end
    end else if (inject_launch && chance(1)) begin
      int cand[$];
      for (int w = 0; w < NumWarps; w++) begin
        if (fetch_live[w]) cand.push_back(w);
      end
      if (cand.size() > 0) begin
        launch_valid = 1'b1;
        launch_warp  = warp_t'(cand[rnd(cand.size())]);
        launch_gen   = gen_t'(rnd(4));
      end
    end

    // Barrier releases
    bar_release = '0;
    for (int w = 0; w < NumWarps; w++) begin
      if (drv_release[w] || (bar_due[w] >= 0 && bar_due[w] <= now)) begin
        bar_release[w] = 1'b1;
      end else if (auto_barrier && model.state[w] == StWaiting && chance(early_release_rate)) begin
        bar_release[w] = 1'b1;
      end else if (inject_release && chance(1) && chance(100 / NumWarps)) begin
        bar_release[w] = 1'b1;
      end
      if (bar_release[w]) bar_due[w] = -1;
      drv_release[w] = 0;
    end

    // Reference inputs
    for (int k = 0; k < 2; k++) begin
      model.i_slot_valid[k] = slot_valid[k];
      model.i_slot[k]       = slot[k];
    end
    model.i_launch_valid = launch_valid;
    model.i_launch_warp  = int'(launch_warp);
    model.i_launch_gen   = launch_gen;
    model.i_mode         = mode;
    model.i_free_alu     = vcu_free_alu;
    model.i_free_sfu     = vcu_free_sfu;
    model.i_free_lsu     = vcu_free_lsu;
    model.i_scu_free     = scu_free;
    for (int w = 0; w < NumWarps; w++) begin
      model.i_bar_release[w] = bar_release[w];
      model.i_mem_pending[w] = warp_mem_pending[w];
      model.i_busy[w]        = warp_busy[w];
    end
    for (int p = 0; p < NumRelease; p++) begin
      model.i_release_valid[p] = release_valid[p];
      model.i_release[p]       = release_req[p];
    end
    for (int i = 0; i < NumWrSources; i++) begin
      model.i_wdone_valid[i] = wdone_valid[i];
      model.i_wdone[i]       = wdone[i];
      model.i_lookup_warp[i] = int'(lookup_warp[i]);
      model.i_lookup_reg[i]  = int'(lookup_reg[i]);
    end
  endtask

  // ==========================================================================
  // Combinational outputs
  // ==========================================================================

  task automatic check_issue(string port, logic valid, ttc_issue_t actual, int k);
    if (valid !== model.o_issue_valid[k]) begin
      fail($sformatf(
           "%s valid %b, expected %b (pick %0d)",
           port,
           valid,
           model.o_issue_valid[k],
           model.o_pick[k]
           ));
    end else if (valid && actual !== model.o_issue[k]) begin
      fail($sformatf("%s payload %h, expected %h", port, actual, model.o_issue[k]));
    end
  endtask

  task automatic check_combinational();
    model.evaluate();

    for (int k = 0; k < 2; k++) begin
      if (slot_valid[k] && slot_ready[k] !== model.o_slot_ready[k]) begin
        fail($sformatf("slot_ready[%0d] %b, expected %b", k, slot_ready[k], model.o_slot_ready[k]));
      end
    end
    for (int w = 0; w < NumWarps; w++) begin
      if (warp_accept[w] !== model.o_accept[w]) fail($sformatf("warp_accept[%0d] wrong", w));
      if (warp_launched[w] !== model.o_launched[w]) fail($sformatf("warp_launched[%0d] wrong", w));
      if (model.o_launched[w] && warp_gen[w] !== model.o_gen[w])
        fail($sformatf("warp_gen[%0d] wrong", w));
      if (head_valid[w] !== model.o_head_valid[w]) begin
        fail($sformatf("head_valid[%0d] %b, expected %b", w, head_valid[w], model.o_head_valid[w]));
      end else if (head_valid[w]) begin
        if (head[w] !== model.o_head[w])
          fail($sformatf("head[%0d] %h, expected %h", w, head[w], model.o_head[w]));
        if (head_src_u[w] !== model.o_src_u[w])
          fail($sformatf("head_src_u[%0d] %b, expected %b", w, head_src_u[w], model.o_src_u[w]));
      end
      if (head_hazard[w] !== model.o_hazard[w]) begin
        fail($sformatf("head_hazard[%0d] %b, expected %b", w, head_hazard[w], model.o_hazard[w]));
      end
      if (warp_pending[w] !== model.o_warp_pending[w])
        fail($sformatf(
             "warp_pending[%0d] %b, expected %b", w, warp_pending[w], model.o_warp_pending[w]));
      if (head_pop[w] !== model.o_pop[w])
        fail($sformatf("pop[%0d] %b, expected %b", w, head_pop[w], model.o_pop[w]));
      if (head_flush[w] !== model.o_flush[w])
        fail($sformatf("flush[%0d] %b, expected %b", w, head_flush[w], model.o_flush[w]));
    end
    if (sb_idle !== model.o_sb_idle)
      fail($sformatf("scoreboard idle %b, expected %b", sb_idle, model.o_sb_idle));
    if (ibuf_idle !== model.o_ibuf_idle)
      fail($sformatf("buffer idle %b, expected %b", ibuf_idle, model.o_ibuf_idle));
    for (int i = 0; i < NumWrSources; i++) begin
      if (lookup_pending[i] !== model.o_lookup_pending[i])
        fail($sformatf("lookup_pending[%0d] wrong", i));
      if (lookup_u[i] !== model.o_lookup_u[i]) fail($sformatf("lookup_u[%0d] wrong", i));
      if (wdone_valid[i] && lookup_pending[i] !== 1'b1)
        fail("completion for a register with no pending write");
    end
    if (warp_clear_valid !== model.o_clear_valid) fail("warp_clear_valid wrong");
    if (warp_clear_valid && int'(warp_clear) != model.o_clear_warp) fail("warp_clear wrong");
    check_issue("vec_issue", vec_issue_valid, vec_issue, SlotVec);
    check_issue("sca_issue", sca_issue_valid, sca_issue, SlotSca);

    // Stale slots whose credit returns, and owed credits paid
    for (int w = 0; w < NumWarps; w++) begin
      if (!model.o_flush[w]) st_stale_drop += model.o_stale[w];
      if (!model.o_pop[w] && model.n_credit[w]) st_stale_credit++;
    end
  endtask

  // ==========================================================================
  // Tag accounting, before the reference commits
  // ==========================================================================

  task automatic account_tags();
    for (int w = 0; w < NumWarps; w++) begin
      if (head_pop[w] === 1'b1) begin
        int unsigned tag;
        tag           = head[w].imm;
        last_progress = now;
        if (!tag_state.exists(tag) || tag_state[tag] != TagAccepted) begin
          fail($sformatf("pop of tag %0d that was not waiting", tag));
        end
        if (pop_seen[w] && tag <= last_pop_tag[w]) fail($sformatf("warp %0d out of order", w));
        pop_seen[w]     = 1;
        last_pop_tag[w] = tag;
        tag_state[tag]  = TagPopped;
        tag_retire[tag] = head[w].mask == '0 || isa_kind(head[w].op) == KindCtrl;
        if (tag_retire[tag] && ((vec_issue_valid === 1'b1 && int'(vec_issue.warp) == w)
                                || (sca_issue_valid === 1'b1 && int'(sca_issue.warp) == w))) begin
          fail("retire-at-issue instruction was issued");
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (model.o_slot_take[k]) tag_state[slot[k].imm] = TagAccepted;
    end
    for (int w = 0; w < NumWarps; w++) begin
      if (head_flush[w] === 1'b1) begin
        for (int i = 1; i < model.fifo[w].size(); i++) tag_state[model.fifo[w][i].imm] = TagFlushed;
        for (int k = 0; k < 2; k++) begin
          if (model.o_slot_take[k] && int'(slot[k].warp) == w) tag_state[slot[k].imm] = TagFlushed;
        end
      end
    end
  endtask

  // Every accepted instruction left the buffer exactly once, and every popped
  // one that does not retire at issue was issued exactly once
  task automatic check_tags();
    foreach (tag_state[tag]) begin
      if (tag_state[tag] == TagAccepted) fail($sformatf("tag %0d still waiting", tag));
      if (tag_state[tag] == TagPopped && !tag_retire[tag] && !tag_issues.exists(tag)) begin
        fail($sformatf("tag %0d popped but never issued", tag));
      end
      if (tag_state[tag] == TagFlushed && tag_issues.exists(tag))
        fail($sformatf("flushed tag %0d issued", tag));
    end
    tag_state.delete();
    tag_issues.delete();
    tag_retire.delete();
  endtask

  // ==========================================================================
  // Environment update at the end of the cycle
  // ==========================================================================

  // Checks on issue that stand apart from the reference: collector kinds and
  // caps, hazards against the modelled reads and writes, tags and order.
  task automatic take_issue(ttc_issue_t issue, bit scalar_slot);
    int              w;
    int              first;
    int              last;
    int              slot_index;
    int              kind;
    int              sfu_count;
    int              lsu_count;
    bit [NumSrc-1:0] regs;
    bit [NumSrc-1:0] keep;

    w    = int'(issue.warp);
    kind = kind_of(issue, scalar_slot);
    regs = isa_reg_srcs(issue.op, issue.imm_valid);
    keep = isa_distinct(issue.src, regs);

    // Tag: popped this cycle from this warp
    if (!head_pop[w] || head[w].imm !== issue.imm) fail("issue without a matching pop");
    if (tag_issues.exists(issue.imm)) fail($sformatf("tag %0d issued twice", issue.imm));
    tag_issues[issue.imm] = 1;

    // Mode rules
    if (issue.mask == '0 || isa_kind(issue.op) == KindCtrl)
      fail("retire-at-issue instruction on an issue port");
    if (scalar_slot && !model.o_scalar[w])
      fail("scalar slot took a head that is not scalar-eligible");
    if (scalar_slot && !scu_free) fail("scalar issue with no scalar collector free");
    if (!scalar_slot && model.o_scalar[w] && (scu_free || !mode.overflow_en))
      fail("overflow broke the mode rules");

    // Hazards against the modelled reads and writes
    for (int s = 0; s < NumSrc; s++) begin
      if (regs[s] && writers[w][issue.src[s]] > 0)
        fail($sformatf("RAW on warp %0d r%0d", w, issue.src[s]));
    end
    if (issue.dst_valid && writers[w][issue.dst] > 0)
      fail($sformatf("WAW on warp %0d r%0d", w, issue.dst));
    if (issue.dst_valid && readers[w][issue.dst] > 0)
      fail($sformatf("WAR on warp %0d r%0d", w, issue.dst));
    if (issue.dst_valid) writers[w][issue.dst]++;
    for (int s = 0; s < NumSrc; s++) begin
      if (keep[s]) readers[w][issue.src[s]]++;
    end

    // Collector
    first     = scalar_slot ? NumVcu : 0;
    last      = scalar_slot ? NumColl : NumVcu;
    sfu_count = 0;
    lsu_count = 0;
    for (int c = 0; c < NumVcu; c++) begin
      if (coll_valid[c] && coll_kind[c] == KindSfu) sfu_count++;
      if (coll_valid[c] && coll_kind[c] == KindMem) lsu_count++;
    end
    if (kind == KindSfu && sfu_count >= Cfg.SfuCap) fail("SFU cap exceeded");
    if (kind == KindMem && lsu_count >= Cfg.LsuCap) fail("load-store cap exceeded");
    slot_index = -1;
    for (int c = first; c < last; c++) begin
      if (!coll_valid[c] && slot_index < 0) slot_index = c;
    end
    if (slot_index < 0) begin
      fail("issue with no free collector");
      return;
    end
    coll_valid[slot_index]      = 1;
    coll_issue[slot_index]      = issue;
    coll_kind[slot_index]       = kind;
    coll_ready_time[slot_index] = now + 2 + rnd(release_delay_max + 1);
    coll_released[slot_index]   = 0;
  endtask

  task automatic update_env();
    // Slots
    for (int k = 0; k < 2; k++) begin
      if (!slot_valid[k]) continue;
      if (slot_ready[k] === 1'b1) begin
        if (cur_charge[k]) credits[slot[k].warp]--;
        if (cur_from_prog[k]) void'(prog[slot[k].warp].pop_front());
        held_valid[k] = 0;
        if (cur_scripted) drv_slot_valid[k] = 0;
      end else begin
        if (cur_charge[k] && honour_credits) fail("a credited slot waited");
        if (!cur_scripted) begin
          held_valid[k]     = 1;
          held_slot[k]      = slot[k];
          held_charge[k]    = cur_charge[k];
          held_from_prog[k] = cur_from_prog[k];
        end
      end
    end
    // A slot taken from the program keeps the program's order only if its
    // older slot 0 was taken first
    if (held_valid[1] && !held_valid[0] && held_from_prog[1] && slot_valid[0] && cur_from_prog[0]
        && slot[0].warp == slot[1].warp) begin
      fail("slot 1 waited behind a taken slot 0 of the same warp");
    end

    // Releases taken
    for (int c = 0; c < NumColl; c++) begin
      if (coll_releasing[c]) begin
        bit [NumSrc-1:0] keep;
        keep = isa_distinct(coll_issue[c].src, coll_issue[c].src_reg);
        for (int s = 0; s < NumSrc; s++) begin
          if (keep[s]) readers[coll_issue[c].warp][coll_issue[c].src[s]]--;
        end
        coll_released[c]  = 1;
        coll_disp_time[c] = now + 1 + rnd(dispatch_delay_max + 1);
        coll_releasing[c] = 0;
        last_progress     = now;
      end
    end

    // Completions taken
    for (int i = NumWrSources - 1; i >= 0; i--) begin
      if (wb_sending[i]) begin
        writers[wdone[i].warp][wdone[i].dst]--;
        last_progress = now;
      end
    end
    begin
      int drop[$];
      for (int i = 0; i < NumWrSources; i++) begin
        if (wb_sending[i]) drop.push_back(wb_index[i]);
      end
      drop.rsort();
      foreach (drop[i]) begin
        wbq.delete(drop[i]);
        wbq_time.delete(drop[i]);
      end
    end

    // Dispatch frees collectors before this cycle's issues are placed, which
    // lets a scalar collector that leaves now take the next instruction
    for (int c = 0; c < NumColl; c++) begin
      if (coll_valid[c] && coll_released[c] && now >= coll_disp_time[c]) begin
        coll_valid[c] = 0;
        if (coll_issue[c].dst_valid) begin
          ttc_wdone_t entry;
          entry      = '0;
          entry.warp = coll_issue[c].warp;
          entry.dst  = coll_issue[c].dst;
          wbq.push_back(entry);
          wbq_time.push_back(now + 1 + rnd(wb_delay_max + 1));
        end
      end
    end

    // Issues
    if (vec_issue_valid === 1'b1) take_issue(vec_issue, 1'b0);
    if (sca_issue_valid === 1'b1) take_issue(sca_issue, 1'b1);

    // Launches
    if (model.o_clear_valid) begin
      int w;
      w                  = model.o_clear_warp;
      fetch_old_valid[w] = fetch_ever[w];
      fetch_old_gen[w]   = fetch_gen[w];
      fetch_gen[w]       = launch_gen;
      fetch_live[w]      = 1;
      fetch_ever[w]      = 1;
      credits[w]         = Cfg.IbufDepth;
      bar_due[w]         = -1;
      last_progress      = now;
      if (cur_auto_launch) begin
        launch_budget--;
        random_program(w);
      end
    end

    // Reads in flight
    for (int w = 0; w < NumWarps; w++) begin
      for (int r = 0; r < NumRegs; r++) begin
        if (model.pend_reads[w][r] > st_max_reads) st_max_reads = model.pend_reads[w][r];
        if (model.pend_reads[w][r] < 0) fail("reference read count below zero");
      end
    end
  endtask


  // ==========================================================================
  // Directed cases
  // ==========================================================================

  task automatic begin_case(string name);
    case_name   = name;
    case_errors = errors;
    clear_stats();
  endtask

  task automatic end_case();
    check_tags();
    if ($test$plusargs("verbose")) begin
      $display(
          "%s: cycles %0d vec %0d sca %0d ovf %0d zero %0d ctrl %0d stall_vcu %0d stall_scu %0d errs %0d/%0d/%0d/%0d done %0d reads %0d stale %0d/%0d",
          case_name, now, st_issue_vec, st_issue_sca, st_issue_ovf, st_issue_zero, st_issue_ctrl,
          st_stall_vcu, st_stall_scu, st_err_decode, st_err_launch, st_err_release, st_err_opcode,
          st_done, st_max_reads, st_stale_drop, st_stale_credit);
    end
    if (errors == case_errors) cases_passed++;
    else cases_failed++;
  endtask

  task automatic launch(int w);
    drv_launch      = 1;
    drv_launch_warp = w;
    drv_launch_gen  = fetch_gen[w] + 1'b1;
    step();
    expect_that(fetch_live[w] && fetch_gen[w] == drv_launch_gen, "launch not taken");
  endtask

  task automatic present(int k, ttc_decode_t d);
    drv_slot_valid[k] = 1;
    drv_slot[k]       = d;
  endtask

  // Presents a slot and notes its tag, to check later whether it was taken
  task automatic present_noted(int k, ttc_decode_t d, ref int unsigned tags[$]);
    tags.push_back(d.imm);
    present(k, d);
  endtask

  task automatic wait_head(int w, logic [OpWidth-1:0] op, int limit);
    int start;
    start = now;
    while (!(model.fifo[w].size() > 0 && model.fifo[w][0].op == op)) begin
      if (now - start > limit) begin
        fail($sformatf("warp %0d head never showed opcode %h", w, op));
        return;
      end
      step();
    end
  endtask

  task automatic run_script(int limit);
    int start;
    start = now;
    step();
    while (drv_slot_valid[0] || drv_slot_valid[1]) begin
      if (now - start > limit) begin
        fail("scripted slots were never taken");
        drv_slot_valid[0] = 0;
        drv_slot_valid[1] = 0;
        return;
      end
      step();
    end
  endtask

  // Slots for warps never launched, and DR-13: a slot in the launch cycle and
  // one in the cycle after
  task automatic case_decode_errors();
    ttc_decode_t d;
    int unsigned taken_tag;
    begin_case("decode_errors");
    present(0, stamp(instr(OP_IADD, 1, 2, 3, 0), 0, '0));
    present(1, stamp(instr(OP_NOP, 0, 0, 0, 0), NumWarps - 1, '0));
    step();
    step();
    expect_that(st_err_decode == 1, "two bad slots in one cycle gave other than one pulse");

    drv_launch      = 1;
    drv_launch_warp = 0;
    drv_launch_gen  = fetch_gen[0] + 1'b1;
    present(0, stamp(instr(OP_IADD, 1, 2, 3, 0), 0, drv_launch_gen));
    step();
    d = stamp(instr(OP_IADD, 4, 2, 3, 0), 0, fetch_gen[0]);
    taken_tag = d.imm;
    present(0, d);
    step();
    step();
    expect_that(st_err_decode == 2, "slot in the launch cycle not refused with an error");
    expect_that(tag_state.exists(taken_tag), "slot in the cycle after launch not taken");

    push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
    auto_fetch = 1;
    run_until_done(500);
    expect_that(tag_issues.exists(taken_tag), "instruction taken after launch never issued");
    auto_fetch = 0;
    end_case();
  endtask

  // DR-13: release in the BAR cycle, in the first waiting cycle and in the
  // first cycle arrive is high; arrive waits for memory work
  task automatic case_barrier_timing();
    begin_case("barrier_timing");
    auto_barrier       = 0;
    early_release_rate = 0;
    launch(0);
    push_prog(0, instr(OP_IADD, 1, 2, 3, 0));
    push_prog(0, instr(OP_BAR, 0, 0, 0, 0));
    push_prog(0, instr(OP_IADD, 4, 1, 1, 0));
    push_prog(0, instr(OP_BAR, 0, 0, 0, 0));
    push_prog(0, instr(OP_LD, 5, 4, 0, 0));
    push_prog(0, instr(OP_BAR, 0, 0, 0, 0));
    push_prog(0, instr(OP_IADD, 6, 5, 4, 0));
    push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
    auto_fetch = 1;

    // Release in the cycle BAR issues is an error, then arrive releases
    wait_head(0, OP_BAR, 200);
    drv_release[0] = 1;
    step();
    expect_that(model.state[0] == StWaiting, "BAR did not stop the warp");
    auto_barrier  = 1;
    bar_delay_max = 0;
    wait_head(0, OP_BAR, 400);
    expect_that(st_arrive_cycles == 1, "arrive not high for exactly one cycle");

    // Release in the first waiting cycle, before arrive
    auto_barrier = 0;
    step();
    expect_that(model.state[0] == StWaiting, "second BAR did not stop the warp");
    drv_release[0] = 1;
    step();
    expect_that(model.state[0] == StActive, "early release not taken");

    // Arrive waits for the load to leave its collector
    dispatch_delay_max = 12;
    release_delay_max  = 8;
    auto_barrier       = 1;
    bar_delay_max      = 0;
    run_until_done(800);
    expect_that(st_err_release == 1, "release errors other than one");
    auto_fetch = 0;
    end_case();
  endtask

  // DR-02: zero-mask writer, then a reader of its destination and a writer of
  // its sources; idle and a mode change afterwards
  task automatic case_zero_mask();
    begin_case("dr02_zero_mask");
    mode.scal_mode = SCAL_HINT_U;
    launch(0);
    push_prog(0, instr(OP_IADD, 5, 1, 2, 0, '0));
    push_prog(0, instr(OP_IADD, 6, 5, 5, 0));
    push_prog(0, instr(OP_IADD, 1, 3, 4, 0));
    push_prog(0, instr(OP_LD, 7, 5, 0, 0, '0));
    push_prog(0, instr(OP_RCP, 2, 1, 0, 0, '0));
    push_prog(0, instr(OP_ST, 0, 5, 6, 7, '0));
    push_prog(0, instr(OP_FADD, 3, 5, 6, 0, '0, 1'b1));
    push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
    auto_fetch = 1;
    run_until_done(500);
    expect_that(st_issue_zero == 5, "zero-mask count wrong");
    expect_that(st_issue_ctrl == 1 && st_retire == 6, "retire count wrong");
    expect_that(st_issue_sca == 0, "zero-mask instruction went to the scalar slot");

    mode = '{scal_mode: SCAL_HINT, overflow_en: 1'b0, compress_en: 1'b0, ftz: 1'b0};
    launch(0);
    push_prog(0, instr(OP_IADD, 1, 2, 3, 0, '1, 1'b1));
    push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
    run_until_done(500);
    expect_that(st_issue_sca == 1, "scalar issue after the mode change missing");
    auto_fetch = 0;
    end_case();
  endtask

  // DR-03: EXIT with slots of the same warp behind it in the same and the
  // next cycle, relaunch with a new generation, stale slots dropped
  task automatic case_exit_flush();
    ttc_decode_t d;
    int unsigned behind_tag;
    int unsigned same_cycle_tag;
    int unsigned late_tag;
    int unsigned stale_tag;
    gen_t        old_gen;
    begin_case("dr03_exit_flush");
    launch(0);
    present(0, stamp(instr(OP_EXIT, 0, 0, 0, 0), 0, fetch_gen[0]));
    d          = stamp(instr(OP_IADD, 1, 2, 3, 0), 0, fetch_gen[0]);
    behind_tag = d.imm;
    present(1, d);
    step();
    step();
    expect_that(model.state[0] == StDraining, "EXIT did not drain the warp");
    for (int i = 0; i < 10 && credits[0] == 0; i++) step();
    expect_that(credits[0] == 1, "EXIT returned no credit");
    d        = stamp(instr(OP_IADD, 4, 2, 3, 0), 0, fetch_gen[0]);
    late_tag = d.imm;
    present(0, d);
    step();
    expect_that(tag_state.exists(behind_tag) && tag_state[behind_tag] == TagFlushed,
                "slot behind EXIT not flushed");
    expect_that(!tag_state.exists(late_tag), "slot after EXIT taken");

    if (NumWarps > 1) begin
      launch(NumWarps - 1);
      present(0, stamp(instr(OP_EXIT, 0, 0, 0, 0), NumWarps - 1, fetch_gen[NumWarps-1]));
      step();
      d              = stamp(instr(OP_IADD, 1, 2, 3, 0), NumWarps - 1, fetch_gen[NumWarps-1]);
      same_cycle_tag = d.imm;
      present(0, d);
      step();
      expect_that(tag_state.exists(same_cycle_tag) && tag_state[same_cycle_tag] == TagFlushed,
                  "slot taken in the EXIT cycle not flushed");
    end
    run_until_done(500);

    old_gen = fetch_gen[0];
    launch(0);
    d         = stamp(instr(OP_IADD, 1, 2, 3, 0), 0, old_gen);
    stale_tag = d.imm;
    present(0, d);
    step();
    expect_that(!tag_state.exists(stale_tag), "stale slot taken after relaunch");
    push_prog(0, instr(OP_IADD, 1, 2, 3, 0));
    push_prog(0, instr(OP_IADD, 2, 1, 1, 0));
    push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
    auto_fetch = 1;
    run_until_done(500);
    expect_that(st_err_decode == 0, "silent drops raised a decode error");
    expect_that(st_done == ((NumWarps > 1) ? 3 : 2), "warp_done count wrong");
    auto_fetch = 0;
    end_case();
  endtask

  // One cycle, with warp w's pop (x for an EXIT) and credit pulse traced
  task automatic tick(int w);
    step();
    trace_pop    = {trace_pop, (head_flush[w] === 1'b1) ? "x"
                                 : (head_pop[w] === 1'b1) ? "1" : "0"};
    trace_credit = {trace_credit, (credit[w] === 1'b1) ? "1" : "0"};
  endtask

  task automatic ticks(int w, int count);
    for (int i = 0; i < count; i++) tick(w);
  endtask

  task automatic trace_begin();
    trace_pop    = "";
    trace_credit = "";
  endtask

  task automatic trace_expect(string what, string pops, string credits);
    expect_that(trace_pop == pops, $sformatf(
                "%s: pops %s, expected %s", what, trace_pop, pops));
    expect_that(trace_credit == credits, $sformatf(
                "%s: credit pulses %s, expected %s", what, trace_credit, credits));
  endtask

  // Sections 4.2 and 4.3: after a relaunch, a slot of an earlier program is
  // dropped and returns the credit the fetch side paid for it. Two in one
  // cycle, in consecutive cycles, beside an accepted slot, in a cycle in which
  // the warp issues (the issue's credit goes first), while the warp waits at
  // a barrier, and in the cycle of an EXIT (no credit). The warp then runs its
  // new program on the credits it got back.
  task automatic case_stale_credit();
    int          w;
    gen_t        old_gen;
    gen_t        older_gen;
    ttc_decode_t d;
    int unsigned stale_tags[$];
    int unsigned new_tags[$];
    begin_case("stale_slot_credit");
    mode               = '0;
    w                  = NumWarps - 1;
    auto_barrier       = 0;
    early_release_rate = 0;

    // Two earlier programs, each ended by its EXIT
    for (int i = 0; i < 2; i++) begin
      launch(w);
      push_prog(w, instr(OP_IADD, 1, 2, 3, 0));
      push_prog(w, instr(OP_EXIT, 0, 0, 0, 0));
      auto_fetch = 1;
      run_until_done(500);
      auto_fetch = 0;
    end
    older_gen = fetch_gen[w] - 1'b1;
    old_gen   = fetch_gen[w];
    launch(w);
    expect_that(credits[w] == Cfg.IbufDepth, "relaunch did not give the fetch side its credits");

    // Two stale slots in the first cycle after the relaunch, no issue
    trace_begin();
    present_noted(0, stamp(instr(OP_IADD, 4, 5, 6, 0), w, old_gen), stale_tags);
    present_noted(1, stamp(instr(OP_IADD, 5, 6, 7, 0), w, older_gen), stale_tags);
    ticks(w, 4);
    trace_expect("two stale slots in one cycle", "0000", "0110");
    expect_that(credits[w] == Cfg.IbufDepth, "credits of two stale slots not all back");

    // Two stale slots in one cycle and one more in the next, paid with the
    // first credit that came back
    trace_begin();
    present_noted(0, stamp(instr(OP_IADD, 4, 5, 6, 0), w, old_gen), stale_tags);
    present_noted(1, stamp(instr(OP_IADD, 5, 6, 7, 0), w, old_gen), stale_tags);
    tick(w);
    present_noted(0, stamp(instr(OP_IADD, 6, 7, 8, 0), w, older_gen), stale_tags);
    ticks(w, 4);
    trace_expect("stale slots in consecutive cycles", "00000", "01110");
    expect_that(credits[w] == Cfg.IbufDepth, "credits of consecutive stale slots not all back");

    // A stale slot beside an accepted slot of the new program, in both orders
    trace_begin();
    present_noted(0, stamp(instr(OP_NOP, 0, 0, 0, 0), w, fetch_gen[w]), new_tags);
    present_noted(1, stamp(instr(OP_IADD, 4, 5, 6, 0), w, old_gen), stale_tags);
    ticks(w, 4);
    trace_expect("stale slot 1 behind an accepted slot 0", "0100", "0110");
    trace_begin();
    present_noted(0, stamp(instr(OP_IADD, 4, 5, 6, 0), w, old_gen), stale_tags);
    present_noted(1, stamp(instr(OP_NOP, 0, 0, 0, 0), w, fetch_gen[w]), new_tags);
    ticks(w, 4);
    trace_expect("stale slot 0 ahead of an accepted slot 1", "0100", "0110");
    expect_that(credits[w] == Cfg.IbufDepth, "credits beside accepted slots not all back");

    // A stale slot in the cycle the warp issues: the issue's credit first,
    // the stale slot's in the next cycle
    trace_begin();
    present_noted(0, stamp(instr(OP_NOP, 0, 0, 0, 0), w, fetch_gen[w]), new_tags);
    tick(w);
    present_noted(0, stamp(instr(OP_IADD, 4, 5, 6, 0), w, old_gen), stale_tags);
    ticks(w, 4);
    trace_expect("stale slot in an issue cycle", "01000", "00110");
    expect_that(credits[w] == Cfg.IbufDepth, "credit of a stale slot beside an issue not back");

    // Stale slots in consecutive cycles, the first with an issue: the owed
    // credit of the first waits for the issue's, then both go out in turn
    trace_begin();
    present_noted(0, stamp(instr(OP_NOP, 0, 0, 0, 0), w, fetch_gen[w]), new_tags);
    tick(w);
    present_noted(0, stamp(instr(OP_IADD, 4, 5, 6, 0), w, old_gen), stale_tags);
    tick(w);
    present_noted(0, stamp(instr(OP_IADD, 5, 6, 7, 0), w, older_gen), stale_tags);
    ticks(w, 4);
    trace_expect("stale slots after an issue cycle", "010000", "001110");
    expect_that(credits[w] == Cfg.IbufDepth, "credits of stale slots after an issue not back");

    // A stale slot while the warp waits at a barrier
    trace_begin();
    present_noted(0, stamp(instr(OP_BAR, 0, 0, 0, 0), w, fetch_gen[w]), new_tags);
    ticks(w, 2);
    expect_that(model.state[w] == StWaiting, "BAR did not stop the warp");
    present_noted(0, stamp(instr(OP_IADD, 4, 5, 6, 0), w, old_gen), stale_tags);
    ticks(w, 3);
    trace_expect("stale slot of a waiting warp", "01000", "00110");
    expect_that(model.state[w] == StWaiting, "warp left the barrier unreleased");
    drv_release[w] = 1;
    step();
    expect_that(model.state[w] == StActive, "barrier release not taken");
    expect_that(credits[w] == Cfg.IbufDepth, "credit of a stale slot at a barrier not back");

    // The new program runs on the credits that came back
    push_prog(w, instr(OP_IADD, 1, 2, 3, 0));
    push_prog(w, instr(OP_IADD, 2, 1, 1, 0));
    push_prog(w, instr(OP_IADD, 3, 2, 1, 0));
    push_prog(w, instr(OP_EXIT, 0, 0, 0, 0));
    foreach (prog[w][i]) new_tags.push_back(prog[w][i].imm);
    auto_fetch = 1;
    run_until_done(500);
    auto_fetch = 0;
    foreach (new_tags[i]) begin
      expect_that(tag_state.exists(new_tags[i]) && tag_state[new_tags[i]] == TagPopped,
                  $sformatf("tag %0d of the new program did not issue", new_tags[i]));
    end
    foreach (stale_tags[i]) begin
      expect_that(!tag_state.exists(stale_tags[i]), $sformatf(
                  "stale tag %0d taken", stale_tags[i]));
    end
    expect_that(st_issue_vec == 5, "issues of the new programs wrong");

    // A stale slot in the cycle of an EXIT of the warp returns no credit
    old_gen = fetch_gen[w];
    launch(w);
    trace_begin();
    d = stamp(instr(OP_EXIT, 0, 0, 0, 0), w, fetch_gen[w]);
    present(0, d);
    tick(w);
    present_noted(0, stamp(instr(OP_IADD, 4, 5, 6, 0), w, old_gen), stale_tags);
    tick(w);
    // and one while the warp drains, which returns none either
    expect_that(model.state[w] == StDraining, "EXIT did not drain the warp");
    present_noted(0, stamp(instr(OP_IADD, 5, 6, 7, 0), w, old_gen), stale_tags);
    ticks(w, 4);
    trace_expect("stale slots in an EXIT cycle and after", "0x0000", "001000");
    run_until_done(500);

    // The warp runs again after it
    old_gen = fetch_gen[w];
    launch(w);
    present_noted(0, stamp(instr(OP_IADD, 4, 5, 6, 0), w, old_gen), stale_tags);
    step();
    push_prog(w, instr(OP_IADD, 1, 2, 3, 0));
    push_prog(w, instr(OP_EXIT, 0, 0, 0, 0));
    auto_fetch = 1;
    run_until_done(500);
    auto_fetch = 0;
    foreach (stale_tags[i]) begin
      expect_that(!tag_state.exists(stale_tags[i]), $sformatf(
                  "stale tag %0d taken", stale_tags[i]));
    end
    expect_that(st_issue_vec == 6, "issue of the program after the EXIT missing");
    expect_that(st_err_decode == 0, "stale slots raised a decode error");
    auto_barrier       = 1;
    early_release_rate = 2;
    end_case();
  endtask

  // DR-07: back-to-back RAW, WAR and WAW in one warp, on both slots
  task automatic case_back_to_back();
    begin_case("dr07_back_to_back");
    for (int pass = 0; pass < 2; pass++) begin
      bit hint;
      hint              = pass == 1;
      mode.scal_mode    = hint ? SCAL_HINT : SCAL_OFF;
      release_delay_max = 6;
      wb_delay_max      = 6;
      launch(0);
      push_prog(0, instr(OP_IADD, 3, 1, 2, 0, '1, hint));
      push_prog(0, instr(OP_IADD, 4, 3, 3, 0));
      push_prog(0, instr(OP_IADD, 1, 5, 6, 0, '1, hint));
      push_prog(0, instr(OP_IADD, 4, 7, 7, 0));
      push_prog(0, instr(OP_IADD, 5, 1, 1, 0, '1, hint));
      push_prog(0, instr(OP_IADD, 1, 2, 2, 0));
      push_prog(0, instr(OP_IADD, 2, 0, 0, 0, '1, hint));
      push_prog(0, instr(OP_IADD, 2, 0, 0, 0));
      push_prog(0, instr(OP_FFMA, 0, 2, 1, 2, '1, hint));
      push_prog(0, instr(OP_IMAD, 2, 0, 0, 0, '1, hint, 1'b1));
      push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
      auto_fetch = 1;
      run_until_done(800);
    end
    auto_fetch = 0;
    end_case();
  endtask

  // DR-11: twelve readers of one register in flight, then its writer
  task automatic case_many_readers();
    int readers_wanted;
    int start;
    begin_case("dr11_many_readers");
    mode.scal_mode = SCAL_HINT;
    hold_releases  = 1;
    launch(0);
    if (NumRegs >= 14) begin
      readers_wanted = NumVcu + NumScu;
      for (int i = 0; i < readers_wanted; i++) begin
        push_prog(0, instr(OP_IADD, 2 + i, 1, 1, 0, '1, i % 3 == 0));
      end
    end else begin
      readers_wanted = 0;
      for (int i = 0; i < NumRegs && readers_wanted < NumScu + 3; i++) begin
        if (i == 1) continue;
        push_prog(0, instr(OP_IADD, i, 1, 1, 0, '1, readers_wanted < NumScu));
        readers_wanted++;
      end
      for (int i = 0; i < Cfg.LsuCap; i++) begin
        push_prog(0, instr(OP_ST, 0, 1, 1, 1));
        readers_wanted++;
      end
    end
    push_prog(0, instr(OP_IADD, 1, 1, 1, 0));
    push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
    auto_fetch = 1;
    start      = now;
    while (model.pend_reads[0][1] < readers_wanted && now - start < 400) step();
    expect_that(model.pend_reads[0][1] == readers_wanted, "readers did not all issue");
    steps(10);
    expect_that(int'(u_scoreboard.reads_q[0][1]) == readers_wanted, "scoreboard count differs");
    expect_that(head_hazard[0] === 1'b1, "writer not held by WAR");
    hold_releases = 0;
    run_until_done(800);
    expect_that(st_max_reads == readers_wanted, "peak read count wrong");
    auto_fetch = 0;
    end_case();
  endtask

  // A barrier that releases while scalar work is still in collectors
  task automatic case_barrier_scalar();
    int start;
    begin_case("barrier_scalar_in_flight");
    mode.scal_mode = SCAL_HINT;
    hold_releases  = 1;
    launch(0);
    push_prog(0, instr(OP_IADD, 1, 2, 3, 0, '1, 1'b1));
    push_prog(0, instr(OP_IADD, 4, 2, 3, 0, '1, 1'b1));
    push_prog(0, instr(OP_FMUL, 5, 2, 3, 0, '1, 1'b1));
    push_prog(0, instr(OP_BAR, 0, 0, 0, 0));
    push_prog(0, instr(OP_IADD, 6, 1, 4, 0));
    push_prog(0, instr(OP_FADD, 7, 5, 5, 0, '1, 1'b1));
    push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
    auto_fetch    = 1;
    bar_delay_max = 2;
    start         = now;
    while (bar_arrive[0] !== 1'b1 && now - start < 200) step();
    expect_that(bar_arrive[0] === 1'b1 && warp_busy[0] === 1'b1,
                "arrive not raised with scalar work in collectors");
    steps(4);
    expect_that(model.state[0] == StActive, "barrier not released");
    hold_releases = 0;
    run_until_done(800);
    expect_that(st_issue_sca == 4, "scalar issues wrong");
    auto_fetch = 0;
    end_case();
  endtask

  // Every scalar collector busy, with overflow allowed and forbidden
  task automatic case_scalar_busy();
    begin_case("scalar_busy_overflow");
    mode           = '{scal_mode: SCAL_HINT, overflow_en: 1'b1, compress_en: 1'b0, ftz: 1'b0};
    force_scu_busy = 1;
    auto_fetch     = 1;
    launch(0);
    for (int i = 0; i < 6; i++) push_prog(0, instr(OP_IADD, (i + 1) % NumRegs, 0, 0, 0, '1, 1'b1));
    push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
    run_until_done(500);
    expect_that(st_issue_ovf == 6 && st_issue_sca == 0, "overflow issues wrong");
    expect_that(st_stall_scu > 0, "no scalar stall counted");

    clear_stats();
    mode.overflow_en = 1'b0;
    launch(0);
    for (int i = 0; i < 6; i++) push_prog(0, instr(OP_IADD, (i + 1) % NumRegs, 0, 0, 0, '1, 1'b1));
    push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
    steps(40);
    expect_that(st_issue_ovf == 0 && st_issue_sca == 0,
                "scalar work issued with overflow forbidden");
    expect_that(st_stall_scu >= 30, "scalar stalls not counted");
    force_scu_busy = 0;
    run_until_done(500);
    expect_that(st_issue_sca == 6, "scalar issues after the stall wrong");

    clear_stats();
    mode.overflow_en = 1'b1;
    force_scu_busy   = 1;
    force_vcu_busy   = 1;
    launch(0);
    push_prog(0, instr(OP_IADD, 1, 0, 0, 0, '1, 1'b1));
    push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
    steps(20);
    expect_that(st_stall_vcu >= 10 && st_issue_ovf == 0, "vector stall with overflow wrong");
    force_vcu_busy = 0;
    run_until_done(500);
    expect_that(st_issue_ovf == 1, "overflow issue after the stall missing");
    force_scu_busy = 0;
    auto_fetch     = 0;
    end_case();
  endtask

  // Control and reserved opcodes retire at issue
  task automatic case_control();
    begin_case("control_and_reserved");
    mode = '0;
    launch(0);
    push_prog(0, instr(OP_NOP, 0, 0, 0, 0));
    push_prog(0, instr(OpWidth'('h03), 1, 2, 3, 0));
    push_prog(0, instr(OP_NOP, 0, 0, 0, 0, '0));
    push_prog(0, instr(OpWidth'('h7f), 1, 1, 1, 1, '0));
    push_prog(0, instr(OP_IADD, 1, 2, 3, 0));
    push_prog(0, instr(OpWidth'('h48), 2, 1, 1, 0));
    push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
    auto_fetch = 1;
    run_until_done(500);
    expect_that(st_err_opcode == 3, "reserved opcode errors wrong");
    expect_that(st_issue_ctrl == 6 && st_issue_zero == 0 && st_issue_vec == 1,
                "control counts wrong");
    auto_fetch = 0;
    end_case();
  endtask

  // Launch of a running warp and release of a warp that is not waiting
  task automatic case_launch_release_errors();
    begin_case("launch_release_errors");
    launch(0);
    drv_launch      = 1;
    drv_launch_warp = 0;
    drv_launch_gen  = fetch_gen[0] + 1'b1;
    step();
    expect_that(fetch_gen[0] != drv_launch_gen, "launch of a running warp taken");
    drv_release[0] = 1;
    step();
    for (int w = 0; w < NumWarps; w++) drv_release[w] = 1;
    step();
    step();
    expect_that(st_err_launch == 1 && st_err_release == 2, "error pulses wrong");
    push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
    auto_fetch = 1;
    run_until_done(500);
    auto_fetch = 0;
    end_case();
  endtask

  // Slots without credits: ready low on a full buffer, slot 1 kept behind
  // slot 0 of the same warp, another warp's slot 1 still taken
  task automatic case_backpressure();
    ttc_decode_t d;
    begin_case("ibuf_backpressure");
    honour_credits     = 0;
    auto_barrier       = 0;
    early_release_rate = 0;
    launch(0);
    if (NumWarps > 1) launch(1);
    present(0, stamp(instr(OP_BAR, 0, 0, 0, 0), 0, fetch_gen[0]));
    run_script(20);
    for (int i = 0; i < 20 && model.state[0] != StWaiting; i++) step();
    present(0, stamp(instr(OP_IADD, 1, 2, 3, 0), 0, fetch_gen[0]));
    present(1, stamp(instr(OP_IADD, 2, 3, 4, 0), 0, fetch_gen[0]));
    run_script(20);
    present(0, stamp(instr(OP_IADD, 3, 4, 5, 0), 0, fetch_gen[0]));
    present(1, stamp(instr(OP_IADD, 4, 5, 6, 0), 0, fetch_gen[0]));
    steps(3);
    expect_that(drv_slot_valid[0] && drv_slot_valid[1] && slot_ready === 2'b00,
                "full buffer took a slot");
    if (NumWarps > 1) begin
      d = stamp(instr(OP_IADD, 1, 2, 3, 0), 1, fetch_gen[1]);
      present(1, stamp(instr(OP_IADD, 4, 5, 6, 0), 0, fetch_gen[0]));
      drv_slot[1] = d;
      step();
      expect_that(!drv_slot_valid[1] && drv_slot_valid[0],
                  "other warp's slot 1 held behind slot 0");
      present(1, stamp(instr(OP_IADD, 4, 5, 6, 0), 0, fetch_gen[0]));
    end
    drv_release[0] = 1;
    run_script(100);
    present(0, stamp(instr(OP_EXIT, 0, 0, 0, 0), 0, fetch_gen[0]));
    run_script(100);
    if (NumWarps > 1) begin
      present(0, stamp(instr(OP_EXIT, 0, 0, 0, 0), 1, fetch_gen[1]));
      run_script(100);
    end
    run_until_done(500);
    honour_credits = 1;
    auto_barrier   = 1;
    end_case();
  endtask

  // Sustained issue: one vector and one scalar stream, each free of hazards,
  // keep both slots busy every cycle once the buffers are full
  task automatic case_throughput();
    localparam int Length = 40;
    int start;
    int both;
    int dst_count;
    begin_case("throughput");
    mode               = '{scal_mode: SCAL_HINT, overflow_en: 1'b0, compress_en: 1'b0, ftz: 1'b0};
    release_delay_max  = 0;
    dispatch_delay_max = 0;
    wb_delay_max       = 0;
    dst_count          = NumRegs - 2;
    launch(0);
    launch(NumWarps - 1);
    for (int i = 0; i < Length; i++) begin
      push_prog(0, instr(OP_IADD, i % dst_count, NumRegs - 1, NumRegs - 2, 0));
      push_prog(NumWarps - 1, instr(OP_IADD, i % dst_count, NumRegs - 1, NumRegs - 2, 0, '1, 1'b1));
    end
    push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
    push_prog(NumWarps - 1, instr(OP_EXIT, 0, 0, 0, 0));
    auto_fetch = 1;
    both       = 0;
    start      = now;
    while ((st_issue_vec < Length || st_issue_sca < Length) && now - start < 4 * Length) begin
      step();
      if (vec_issue_valid === 1'b1 && sca_issue_valid === 1'b1) both++;
    end
    expect_that(now - start <= Length + 8, $sformatf(
                "%0d issues per slot took %0d cycles", Length, now - start));
    expect_that(both >= Length - 2, $sformatf("both slots issued in only %0d cycles", both));
    run_until_done(500);
    auto_fetch = 0;
    end_case();
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  task automatic case_random(int phase, int launches);
    int start;
    begin_case($sformatf("random_phase_%0d", phase));
    mode               = '0;
    mode.scal_mode     = ttc_scal_mode_e'(phase % 3);
    mode.overflow_en   = (phase / 3) % 2 == 1;
    auto_fetch         = 1;
    fetch_rate         = 60 + rnd(41);
    auto_launch        = 1;
    launch_budget      = launches;
    launch_rate        = 10 + rnd(40);
    inject_slots       = 1;
    inject_launch      = 1;
    inject_release     = 1;
    block_rate         = 1 + rnd(5);
    release_delay_max  = 1 + rnd(6);
    dispatch_delay_max = rnd(4);
    wb_delay_max       = rnd(12);
    uniform_rate       = 30 + rnd(60);
    bar_delay_max      = rnd(6);
    start              = now;
    while (launch_budget > 0 || !all_done()) begin
      if (now - start > 100 * launches + 2000) begin
        fail("random phase did not finish");
        break;
      end
      step();
    end
    auto_launch    = 0;
    inject_slots   = 0;
    inject_launch  = 0;
    inject_release = 0;
    block_rate     = 0;
    auto_fetch     = 0;
    steps(4);
    end_case();
  endtask

  // Reset in mid-traffic, then a launch and slots in the first cycle after it
  task automatic case_reset_under_traffic(int phase);
    int start;
    begin_case($sformatf("reset_under_traffic_%0d", phase));
    mode.scal_mode   = ttc_scal_mode_e'(phase % 3);
    mode.overflow_en = 1'b1;
    auto_fetch       = 1;
    auto_launch      = 1;
    launch_budget    = 1000;
    launch_rate      = 40;
    block_rate       = 2;
    hold_releases    = phase == 1;
    steps(100 + rnd(200));
    expect_that(!model.o_ibuf_idle || !env_empty(), "no traffic when the reset came");
    rst_ni = 1'b0;
    steps(2 + rnd(3));
    @(posedge clk_i);
    #2;
    rst_ni = 1'b1;
    expect_that(env_empty() && !auto_fetch, "environment not cleared by the reset");

    // First cycle after reset
    drv_launch      = 1;
    drv_launch_warp = 0;
    drv_launch_gen  = 1;
    present(0, stamp(instr(OP_IADD, 1, 2, 3, 0), 0, 1));
    present(1, stamp(instr(OP_NOP, 0, 0, 0, 0), NumWarps - 1, 0));
    step();
    expect_that(fetch_live[0], "launch in the first cycle after reset not taken");
    step();
    expect_that(st_err_decode == 1, "slots for warps not yet launched not refused");
    push_prog(0, instr(OP_IADD, 1, 2, 3, 0));
    push_prog(0, instr(OP_EXIT, 0, 0, 0, 0));
    auto_fetch    = 1;
    auto_launch   = 1;
    launch_budget = (NumWarps > 4) ? 20 : 8;
    inject_slots  = 1;
    start         = now;
    while (launch_budget > 0 || !all_done()) begin
      if (now - start > 20000) begin
        fail("traffic after reset did not finish");
        break;
      end
      step();
    end
    auto_launch  = 0;
    inject_slots = 0;
    auto_fetch   = 0;
    block_rate   = 0;
    steps(4);
    end_case();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int seed;
    model        = new();
    now          = 0;
    errors       = 0;
    cases_passed = 0;
    cases_failed = 0;
    next_tag     = 1;
    case_name    = "reset";
    env_reset();
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    rst_ni           = 1'b0;
    slot_valid       = '0;
    slot             = '0;
    launch_valid     = 1'b0;
    launch_warp      = '0;
    launch_gen       = '0;
    bar_release      = '0;
    vcu_free_alu     = 1'b0;
    vcu_free_sfu     = 1'b0;
    vcu_free_lsu     = 1'b0;
    scu_free         = 1'b0;
    warp_busy        = '0;
    warp_mem_pending = '0;
    release_valid    = '0;
    release_req      = '0;
    wdone_valid      = '0;
    wdone            = '0;
    lookup_warp      = '0;
    lookup_reg       = '0;
    repeat (3) @(posedge clk_i);
    #2;
    rst_ni = 1'b1;

    case_decode_errors();
    case_barrier_timing();
    case_zero_mask();
    case_exit_flush();
    case_stale_credit();
    case_back_to_back();
    case_many_readers();
    case_barrier_scalar();
    case_scalar_busy();
    case_control();
    case_launch_release_errors();
    case_backpressure();
    case_throughput();
    case_reset_under_traffic(0);
    case_reset_under_traffic(1);
    for (int phase = 0; phase < 6; phase++) begin
      case_random(phase, (NumWarps > 4) ? 80 : 30);
    end

    $display("tb_frontend: %0d passed, %0d failed", cases_passed, cases_failed);
    $finish;
  end

endmodule
