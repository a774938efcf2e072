// ============================================================================
// ttc_lsu_smem.sv
// Shared memory path of the load-store unit
// ============================================================================

module ttc_lsu_smem
  import ttc_lsu_pkg::*;
#(
  parameter ttc_lsu_cfg_t Cfg = ttc_lsu_pkg::LsuCfg
) (
  input logic clk_i,
  // The reset also disables the assertions, which read it as a sync net
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Shared instructions from the intake
  input  logic           op_valid_i,
  output logic           op_ready_o,
  input  lsu_shared_op_t op_i,

  // Load results to the writeback
  output logic          result_valid_o,
  input  logic          result_ready_i,
  output lsu_result_t   result_o,

  // Store completion
  output lsu_count_ev_t done_o,

  output logic      idle_o,
  output lsu_stat_t stat_o
);

  // verilog_format: off
  localparam int unsigned CreditWidth = $clog2(ResultDepth + 1);

  typedef logic [CreditWidth-1:0] credit_t;

  localparam credit_t MaxCredit = credit_t'(ResultDepth);
  // verilog_format: on

  // ==========================================================================
  // Pass queue
  // ==========================================================================

  logic           queue_full;
  logic           head_valid;
  logic           head_pop;
  lsu_shared_op_t head;

  ttc_fifo #(
    .entry_t (lsu_shared_op_t),
    .Depth   (Cfg.SharedDepth)
  ) u_queue (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (op_valid_i && !queue_full),
    .data_i  (op_i),
    .full_o  (queue_full),
    .pop_i   (head_pop),
    .valid_o (head_valid),
    .data_o  (head)
  );

  assign op_ready_o = !queue_full;

  // ==========================================================================
  // Pass selection
  // ==========================================================================

  logic                                accept;
  logic                                credit;
  logic                                pass_valid;
  lsu_shared_op_t                      pass_op;
  lane_mask_t                          pass_served;
  logic [LaneCount-1:0][WordBytes-1:0] pass_win;
  logic                                pass_first;
  logic                                pass_last;
  logic                                select_idle;

  ttc_lsu_smem_select #(
    .Cfg (Cfg)
  ) u_select (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .head_valid_i  (head_valid),
    .head_pop_o    (head_pop),
    .head_i        (head),
    .accept_i      (accept),
    .credit_i      (credit),
    .pass_valid_o  (pass_valid),
    .pass_op_o     (pass_op),
    .pass_served_o (pass_served),
    .pass_win_o    (pass_win),
    .pass_first_o  (pass_first),
    .pass_last_o   (pass_last),
    .idle_o        (select_idle)
  );

  // ==========================================================================
  // Banks and read path
  // ==========================================================================

  logic        push;
  lsu_result_t push_result;
  logic        bank_idle;

  ttc_lsu_smem_bank #(
    .Cfg (Cfg)
  ) u_bank (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pass_valid_i  (pass_valid),
    .accept_o      (accept),
    .pass_op_i     (pass_op),
    .pass_served_i (pass_served),
    .pass_win_i    (pass_win),
    .pass_first_i  (pass_first),
    .pass_last_i   (pass_last),
    .push_o        (push),
    .push_result_o (push_result),
    .done_o        (done_o),
    .idle_o        (bank_idle),
    .stat_o        (stat_o)
  );

  // ==========================================================================
  // Results
  // ==========================================================================

  logic    result_full;
  logic    result_pop;
  logic    reserve;
  credit_t reserved_q;

  assign result_pop = result_valid_o && result_ready_i;
  assign reserve    = pass_valid && !pass_op.store && pass_first;

  ttc_fifo #(
    .entry_t (lsu_result_t),
    .Depth   (ResultDepth)
  ) u_result (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (push),
    .data_i  (push_result),
    .full_o  (result_full),
    .pop_i   (result_pop),
    .valid_o (result_valid_o),
    .data_o  (result_o)
  );

  // Slots held by loads from their first pass until their result leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else if (reserve != result_pop) begin
      reserved_q <= reserve ? reserved_q + credit_t'(1) : reserved_q - credit_t'(1);
    end
  end

  assign credit = reserved_q < MaxCredit;
  assign idle_o = !head_valid && select_idle && bank_idle && !result_valid_o;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == LsuCfg)
    else $fatal(1, "ttc_lsu_smem: Cfg must be the package configuration");
  end

  // Conflict degree from the lanes alone: the most distinct words that live
  // lanes touch in one bank, and at least one
  localparam int unsigned WordAddrWidth = SharedAddrWidth - BankLsb;

  typedef logic [WordAddrWidth-1:0] word_addr_t;

  function automatic int unsigned passes_of(lane_mask_t live, word_addr_t [LaneCount-1:0] words);
    int unsigned count [Cfg.NumBanks];
    int unsigned most;
    for (int unsigned b = 0; b < Cfg.NumBanks; b++) begin
      count[b] = 0;
    end
    for (int unsigned i = 0; i < LaneCount; i++) begin
      logic fresh;
      fresh = live[i];
      for (int unsigned j = 0; j < i; j++) begin
        if (live[j] && words[j] == words[i]) begin
          fresh = 1'b0;
        end
      end
      if (fresh) begin
        count[words[i][BankWidth-1:0]]++;
      end
    end
    most = 1;
    for (int unsigned b = 0; b < Cfg.NumBanks; b++) begin
      if (count[b] > most) begin
        most = count[b];
      end
    end
    return most;
  endfunction

  word_addr_t [LaneCount-1:0] pass_words;

  for (genvar i = 0; i < LaneCount; i++) begin : g_pass_word
    assign pass_words[i] = pass_op.addr[i][SharedAddrWidth-1:BankLsb];
  end

  int unsigned passes_q;
  int unsigned results_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_q  <= 0;
      results_q <= 0;
    end else begin
      if (pass_valid) begin
        passes_q <= pass_last ? 0 : passes_q + 1;
      end
      results_q <= results_q + (push ? 1 : 0) - (result_pop ? 1 : 0);
    end
  end

  a_pass_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_valid |-> (pass_last ? passes_q + 1 == passes_of(pass_op.live, pass_words)
                              : passes_q + 1 < passes_of(pass_op.live, pass_words)));

  a_result_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_o && !result_ready_i |=> result_valid_o && $stable(result_o));

  a_result_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> !result_full);

  a_reserved_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserved_q <= MaxCredit && results_q <= reserved_q);

  a_known_control : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({op_ready_o, result_valid_o, done_o.valid, idle_o}));
`endif
  // verilog_format: on

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Simulation and the proofs both read these, so each is one clocked
  // expression.
  // verilog_format: off
`ifndef SYNTHESIS
`define TTC_INVARIANTS
`endif
`ifdef FORMAL
`define TTC_INVARIANTS
`endif
`ifdef TTC_INVARIANTS
  a_credit_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserved_q <= MaxCredit);

  a_idle_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !idle_o || (reserved_q == '0 && !done_o.valid && !stat_o.shared_pass));
`undef TTC_INVARIANTS
`endif
  // verilog_format: on

endmodule
