// ============================================================================
// ttc_warp_sched.sv
// Warp states, barrier and greedy-then-oldest issue
// ============================================================================

module ttc_warp_sched
  import ttc_pkg::*;
#(
  parameter ttc_cfg_t Cfg      = ttc_pkg::TtcCfg,
  parameter type      decode_t = ttc_pkg::ttc_decode_t
) (
  input logic      clk_i,
  input logic      rst_ni,
  // Compression and subnormal modes act downstream of issue.
  // verilator lint_off UNUSEDSIGNAL
  input ttc_mode_t mode_i,
  // verilator lint_on UNUSEDSIGNAL

  // Launch
  input  logic  launch_valid_i,
  input  warp_t launch_warp_i,
  input  gen_t  launch_gen_i,
  output logic  warp_clear_valid_o,
  output warp_t warp_clear_o,

  // Barrier and completion
  input  logic [Cfg.NumWarps-1:0] bar_release_i,
  output logic [Cfg.NumWarps-1:0] bar_arrive_o,
  output logic [Cfg.NumWarps-1:0] warp_done_o,

  // Warp states to the buffer
  output logic [Cfg.NumWarps-1:0] warp_accept_o,
  output logic [Cfg.NumWarps-1:0] warp_launched_o,
  output gen_t [Cfg.NumWarps-1:0] warp_gen_o,

  // Heads
  input  logic    [Cfg.NumWarps-1:0] head_valid_i,
  input  decode_t [Cfg.NumWarps-1:0] head_i,
  output logic    [Cfg.NumWarps-1:0] pop_o,
  output logic    [Cfg.NumWarps-1:0] flush_o,

  // Scoreboard
  input logic [Cfg.NumWarps-1:0]             head_hazard_i,
  input logic [Cfg.NumWarps-1:0][NumSrc-1:0] head_src_u_i,
  input logic [Cfg.NumWarps-1:0]             warp_pending_i,

  // Collectors
  input logic                    vcu_free_alu_i,
  input logic                    vcu_free_sfu_i,
  input logic                    vcu_free_lsu_i,
  input logic                    scu_free_i,
  input logic [Cfg.NumWarps-1:0] warp_mem_pending_i,
  input logic [Cfg.NumWarps-1:0] warp_busy_i,

  // Issue
  output logic       vec_issue_valid_o,
  output ttc_issue_t vec_issue_o,
  output logic       sca_issue_valid_o,
  output ttc_issue_t sca_issue_o,

  // Events and errors
  output ttc_sched_ev_t ev_o,
  output logic          err_launch_o,
  output logic          err_release_o,
  output logic          err_opcode_o
);

  // verilog_format: off
  localparam int unsigned NumWarps = Cfg.NumWarps;
  localparam int unsigned NumSlots = 2;
  localparam int unsigned SlotVec = 0;
  localparam int unsigned SlotSca = 1;
  localparam int unsigned HeadWidth = $bits(decode_t);
  // verilog_format: on

  typedef enum logic [1:0] {
    WARP_FREE     = 2'd0,
    WARP_ACTIVE   = 2'd1,
    WARP_WAITING  = 2'd2,
    WARP_DRAINING = 2'd3
  } warp_state_e;

  typedef logic [NumWarps-1:0] warp_vec_t;

  warp_state_e [NumWarps-1:0] state_q;
  gen_t        [NumWarps-1:0] gen_q;
  warp_vec_t                  launched_q;

  // ==========================================================================
  // Head decode
  // ==========================================================================

  warp_vec_t                  head_defined;
  warp_vec_t                  head_ctrl;
  warp_vec_t                  head_zero;
  warp_vec_t                  head_retire;
  warp_vec_t                  head_bar;
  warp_vec_t                  head_exit;
  warp_vec_t                  head_scalar;
  warp_vec_t                  head_kind_free;
  warp_vec_t                  warp_active;

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      logic       all_uniform;
      ttc_class_e op_kind;

      op_kind = op_class(head_i[w].op);
      head_defined[w] = op_is_defined(head_i[w].op);
      head_ctrl[w] = op_kind == CLS_CTRL;
      head_zero[w] = head_i[w].mask == '0;
      head_retire[w] = head_ctrl[w] || head_zero[w];
      head_bar[w] = head_i[w].op == OP_BAR;
      head_exit[w] = head_i[w].op == OP_EXIT;
      warp_active[w] = state_q[w] == WARP_ACTIVE;

      // Immediates and unused operands count as uniform
      all_uniform = &(head_src_u_i[w] | ~op_src_regs(head_i[w].op, head_i[w].imm_valid));
      head_scalar[w] = op_is_scalar(head_i[w].op) && !head_zero[w] && (mode_i.scal_mode != SCAL_OFF)
          && (head_i[w].hint || (mode_i.scal_mode == SCAL_HINT_U && all_uniform));

      unique case (op_kind)
        CLS_SFU: head_kind_free[w] = vcu_free_sfu_i;
        CLS_MEM: head_kind_free[w] = vcu_free_lsu_i;
        default: head_kind_free[w] = vcu_free_alu_i;
      endcase
    end
  end

  // ==========================================================================
  // Readiness
  // ==========================================================================

  warp_vec_t head_live;
  warp_vec_t head_clear;
  warp_vec_t overflow_ok;
  warp_vec_t vec_cand;
  warp_vec_t sca_cand;
  warp_vec_t lacks_vcu;

  always_comb begin
    head_live = warp_active & head_valid_i;
    head_clear = head_live & ~head_hazard_i;
    overflow_ok = head_scalar & {NumWarps{!scu_free_i && mode_i.overflow_en}};

    sca_cand = head_clear & head_scalar & {NumWarps{scu_free_i}};
    vec_cand    = (head_live & head_retire)
                | (head_clear & ~head_retire & ~head_scalar & head_kind_free)
                | (head_clear & overflow_ok & {NumWarps{vcu_free_alu_i}});
    lacks_vcu   = (head_clear & ~head_retire & ~head_scalar & ~head_kind_free)
                | (head_clear & overflow_ok & {NumWarps{!vcu_free_alu_i}});
  end

  // ==========================================================================
  // Picks
  // ==========================================================================

  // A head sits in at most one candidate set, so the two slots never meet on
  // one warp and both picks run in parallel.

  warp_vec_t [NumSlots-1:0] cand;
  warp_vec_t [NumSlots-1:0] oldest;
  warp_vec_t [NumSlots-1:0] greedy_q;
  warp_vec_t [NumSlots-1:0] pick;
  logic      [NumSlots-1:0] pick_any;
  logic                     launch_ok;

  assign cand[SlotVec] = vec_cand;
  assign cand[SlotSca] = sca_cand;

  ttc_age_matrix #(
    .Num     (NumWarps),
    .NumPicks(NumSlots)
  ) u_age (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .update_i      (launch_ok),
    .update_index_i(launch_warp_i),
    .request_i     (cand),
    .oldest_o      (oldest)
  );

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      pick[k]     = (|(greedy_q[k] & cand[k])) ? greedy_q[k] : oldest[k];
      pick_any[k] = |cand[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      greedy_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumSlots; k++) begin
        if (pick_any[k]) begin
          greedy_q[k] <= pick[k];
        end
      end
    end
  end

  assign pop_o   = pick[SlotVec] | pick[SlotSca];
  assign flush_o = pick[SlotVec] & head_exit;

  // ==========================================================================
  // Issue payloads
  // ==========================================================================

  ttc_issue_t [NumSlots-1:0] issue;
  logic       [NumSlots-1:0] issue_valid;

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) begin
      logic    [HeadWidth-1:0] head_bits;
      logic    [   NumSrc-1:0] src_u;
      warp_t                   warp;
      // The payload takes the warp from the pick, and gen and hint end here.
      // verilator lint_off UNUSEDSIGNAL
      decode_t                 head;
      // verilator lint_on UNUSEDSIGNAL

      head_bits = '0;
      src_u     = '0;
      warp      = '0;
      for (int unsigned w = 0; w < NumWarps; w++) begin
        head_bits = head_bits | ({HeadWidth{pick[k][w]}} & head_i[w]);
        src_u     = src_u | ({NumSrc{pick[k][w]}} & head_src_u_i[w]);
        warp      = warp | ({$bits(warp_t) {pick[k][w]}} & warp_t'(w));
      end
      head               = decode_t'(head_bits);

      issue[k].warp      = warp;
      issue[k].op        = head.op;
      issue[k].rm        = head.rm;
      issue[k].dst_valid = op_has_dst(head.op);
      issue[k].dst       = head.dst;
      issue[k].src       = head.src;
      issue[k].src_reg   = op_src_regs(head.op, head.imm_valid);
      issue[k].src_u     = src_u;
      issue[k].imm_valid = head.imm_valid;
      issue[k].imm       = head.imm;
      issue[k].mask      = head.mask;

      issue_valid[k]     = |(pick[k] & ~head_retire);
    end
  end

  assign vec_issue_valid_o = issue_valid[SlotVec];
  assign vec_issue_o       = issue[SlotVec];
  assign sca_issue_valid_o = issue_valid[SlotSca];
  assign sca_issue_o       = issue[SlotSca];

  // ==========================================================================
  // Warp states
  // ==========================================================================

  warp_state_e [NumWarps-1:0] state_d;
  warp_vec_t                  launch_hit;
  warp_vec_t                  drained;
  warp_vec_t                  release_bad;
  warp_vec_t                  arrive_d;
  warp_vec_t                  arrive_q;
  warp_vec_t                  done_q;

  assign launch_ok = launch_valid_i && state_q[launch_warp_i] == WARP_FREE;

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      launch_hit[w] = launch_ok && launch_warp_i == warp_t'(w);
      drained[w]     = state_q[w] == WARP_DRAINING && !head_valid_i[w]
                    && !warp_busy_i[w] && !warp_pending_i[w];
      release_bad[w] = bar_release_i[w] && state_q[w] != WARP_WAITING;
      arrive_d[w] = state_q[w] == WARP_WAITING && !warp_mem_pending_i[w] && !bar_release_i[w];

      state_d[w] = state_q[w];
      unique case (state_q[w])
        WARP_FREE: begin
          if (launch_hit[w]) begin
            state_d[w] = WARP_ACTIVE;
          end
        end
        WARP_ACTIVE: begin
          if (pick[SlotVec][w] && head_bar[w]) begin
            state_d[w] = WARP_WAITING;
          end else if (pick[SlotVec][w] && head_exit[w]) begin
            state_d[w] = WARP_DRAINING;
          end
        end
        WARP_WAITING: begin
          if (bar_release_i[w]) begin
            state_d[w] = WARP_ACTIVE;
          end
        end
        WARP_DRAINING: begin
          if (drained[w]) begin
            state_d[w] = WARP_FREE;
          end
        end
        default: begin
          state_d[w] = WARP_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= {NumWarps{WARP_FREE}};
      gen_q      <= '0;
      launched_q <= '0;
      arrive_q   <= '0;
      done_q     <= '0;
    end else begin
      state_q  <= state_d;
      arrive_q <= arrive_d;
      done_q   <= drained;
      for (int unsigned w = 0; w < NumWarps; w++) begin
        if (launch_hit[w]) begin
          gen_q[w]      <= launch_gen_i;
          launched_q[w] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < NumWarps; w++) begin
      warp_accept_o[w] = state_q[w] == WARP_ACTIVE || state_q[w] == WARP_WAITING;
    end
  end

  assign warp_launched_o    = launched_q;
  assign warp_gen_o         = gen_q;
  assign warp_clear_valid_o = launch_ok;
  assign warp_clear_o       = launch_warp_i;
  assign bar_arrive_o       = arrive_q;
  assign warp_done_o        = done_q;

  // ==========================================================================
  // Events and errors
  // ==========================================================================

  ttc_sched_ev_t ev_d;
  ttc_sched_ev_t ev_q;
  logic          err_launch_q;
  logic          err_release_q;
  logic          err_opcode_q;
  logic          vec_overflow;
  logic          vec_zero;
  logic          vec_ctrl;

  always_comb begin
    vec_overflow    = |(pick[SlotVec] & head_scalar);
    vec_ctrl        = |(pick[SlotVec] & head_ctrl);
    vec_zero        = |(pick[SlotVec] & head_zero & ~head_ctrl);

    ev_d            = '0;
    ev_d.issue_vec  = {1'b0, issue_valid[SlotVec] && !vec_overflow};
    ev_d.issue_ovf  = {1'b0, vec_overflow};
    ev_d.issue_sca  = {1'b0, issue_valid[SlotSca]};
    ev_d.issue_zero = {1'b0, vec_zero};
    ev_d.issue_ctrl = {1'b0, vec_ctrl};
    ev_d.retire     = {1'b0, vec_zero || vec_ctrl};
    ev_d.stall_vcu  = !pick_any[SlotVec] && (|lacks_vcu);
    ev_d.stall_scu  = !scu_free_i && (|(head_clear & head_scalar));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q          <= '0;
      err_launch_q  <= 1'b0;
      err_release_q <= 1'b0;
      err_opcode_q  <= 1'b0;
    end else begin
      ev_q          <= ev_d;
      err_launch_q  <= launch_valid_i && !launch_ok;
      err_release_q <= |release_bad;
      err_opcode_q  <= |(pick[SlotVec] & ~head_defined);
    end
  end

  assign ev_o          = ev_q;
  assign err_launch_o  = err_launch_q;
  assign err_release_o = err_release_q;
  assign err_opcode_o  = err_opcode_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // The assertions sample the reset as a disable condition only.
  // verilator lint_off SYNCASYNCNET
  for (genvar k = 0; k < NumSlots; k++) begin : g_assert_slot
    a_pick_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick[k]));

    a_pick_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (pick[k] & ~head_live) == '0);

  end

  a_cand_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (vec_cand & sca_cand) == '0);

  a_slots_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pick[SlotVec] & pick[SlotSca]) == '0);

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_o & ~head_valid_i) == '0);

  a_issue_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_o & ~warp_active) == '0);

  a_scalar_slot_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_any[SlotSca] |-> issue_valid[SlotSca] && scu_free_i);

  a_retire_no_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vec_issue_valid_o |-> (issue[SlotVec].mask != '0) && op_class(
      issue[SlotVec].op
  ) != CLS_CTRL);

  a_flush_exit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (flush_o & ~pop_o) == '0);

  a_clear_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    warp_clear_valid_o |-> state_q[warp_clear_o] == WARP_FREE);
  // verilator lint_on SYNCASYNCNET
`endif

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Simulation and the proofs both read these, so each is one clocked
  // expression.
`ifndef SYNTHESIS
`define TTC_INVARIANTS
`endif
`ifdef FORMAL
`define TTC_INVARIANTS
`endif
`ifdef TTC_INVARIANTS
  // verilator lint_off SYNCASYNCNET
  for (genvar k = 0; k < NumSlots; k++) begin : g_invariant_slot
    a_greedy_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (greedy_q[k] & (greedy_q[k] - 1'b1)) == '0);
  end
  // verilator lint_on SYNCASYNCNET
`undef TTC_INVARIANTS
`endif
// verilog_format: on

endmodule
